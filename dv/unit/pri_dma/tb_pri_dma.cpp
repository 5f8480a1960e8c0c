// =============================================================================
// tb_pri_dma.cpp : pri_dma unit testbench
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vpri_dma_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// =============================================================================
// Constants
// =============================================================================

namespace {

constexpr int kDescBeats = 4;
constexpr int kMaxReadsOut = 8;
constexpr int kMaxWritesOut = 4;
constexpr int kOpmemWords = 2048;
constexpr int kReadLatency = 2;
constexpr uint64_t kCommandBound = 40000;  // cycles from acceptance to response
constexpr uint64_t kDrainBound = 200000;   // cycles for a test group to go idle

enum Kind : uint8_t { kDesc = 0, kOperand = 1, kResult = 2, kRecord = 3 };

enum Status : uint8_t {
  kOk = 0x00,
  kOperandLong = 0x20,
  kAxiRead = 0x40,
  kAxiWrite = 0x41,
  kOpmemParity = 0x42,
  kAborted = 0x45,
  kSecretTag = 0x4d,
};

enum Resp : uint8_t { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };

bool is_error(Resp resp) { return resp == kSlverr || resp == kDecerr; }

const char* status_name(int status) {
  switch (status) {
    case kOk: return "OK";
    case kOperandLong: return "OPERAND_LONG";
    case kAxiRead: return "AXI_READ";
    case kAxiWrite: return "AXI_WRITE";
    case kOpmemParity: return "OPMEM_PARITY";
    case kAborted: return "ABORTED";
    case kSecretTag: return "SECRET_TAG";
    default: return "?";
  }
}

// =============================================================================
// Failure reporting
// =============================================================================

std::string g_test = "pri_dma";
std::string g_group = "setup";
int g_failures = 0;
int g_group_failures = 0;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

void fail(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  if (g_group_failures < 6) std::printf("ERROR [%s] %s\n", g_group.c_str(), text);
  g_failures++;
  g_group_failures++;
}

[[noreturn]] void abort_test(const std::string& reason) {
  std::printf("FAIL %s: [%s] %s\n", g_test.c_str(), g_group.c_str(), reason.c_str());
  std::exit(1);
}

// =============================================================================
// Wide-signal access
// =============================================================================

template <std::size_t N>
void get_bytes(const VlWide<N>& wide, int offset, int count, uint8_t* out) {
  for (int i = 0; i < count; i++) {
    int bit = 8 * (offset + i);
    out[i] = static_cast<uint8_t>(wide[bit / 32] >> (bit % 32));
  }
}

template <std::size_t N>
void set_bytes(VlWide<N>& wide, int offset, int count, const uint8_t* in) {
  for (int i = 0; i < count; i++) {
    int bit = 8 * (offset + i);
    uint32_t mask = 0xffu << (bit % 32);
    wide[bit / 32] = (wide[bit / 32] & ~mask) | (static_cast<uint32_t>(in[i]) << (bit % 32));
  }
}

uint64_t load_le64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

void store_le64(uint64_t value, uint8_t* bytes) {
  for (int i = 0; i < 8; i++) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

// =============================================================================
// Reference conversion (OpenSSL BIGNUM)
// =============================================================================

struct BnDeleter {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnDeleter>;

// Big-endian octet string to its bit length and the low field_words words
void ref_operand(const std::vector<uint8_t>& octets, int field_words, int* bits,
                 std::vector<uint64_t>* words) {
  Bn value(BN_bin2bn(octets.data(), static_cast<int>(octets.size()), nullptr));
  if (!value) abort_test("BN_bin2bn failed");
  *bits = BN_num_bits(value.get());
  int length = std::max(BN_num_bytes(value.get()), field_words * 8);
  std::vector<uint8_t> little(static_cast<std::size_t>(length) + 8, 0);
  if (BN_bn2lebinpad(value.get(), little.data(), length) != length) abort_test("BN_bn2lebinpad");
  words->assign(field_words, 0);
  for (int j = 0; j < field_words; j++) (*words)[j] = load_le64(&little[8 * j]);
}

// Little-endian words to an I2OSP octet string of byte_len bytes
std::vector<uint8_t> ref_result(const std::vector<uint64_t>& words, int byte_len) {
  std::vector<uint8_t> little(words.size() * 8);
  for (std::size_t j = 0; j < words.size(); j++) store_le64(words[j], &little[8 * j]);
  Bn value(BN_lebin2bn(little.data(), static_cast<int>(little.size()), nullptr));
  std::vector<uint8_t> out(byte_len, 0);
  if (byte_len > 0 && BN_bn2binpad(value.get(), out.data(), byte_len) != byte_len) {
    abort_test("result value does not fit its length");
  }
  return out;
}

// =============================================================================
// Host memory and AXI4 subordinate
// =============================================================================

struct ErrorRange {
  uint64_t low;
  uint64_t high;  // exclusive
  Resp resp;
};

struct AxiConfig {
  double ar_ready = 1.0;
  double r_valid = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double b_valid = 1.0;
  int latency_min = 0;
  int latency_max = 0;
};

class HostMemory {
 public:
  uint8_t read(uint64_t addr) const {
    auto it = bytes_.find(addr);
    if (it != bytes_.end()) return it->second;
    uint64_t mix = addr * 0x9e3779b97f4a7c15ull;
    return static_cast<uint8_t>(mix >> 56);
  }
  void write(uint64_t addr, uint8_t value) {
    bytes_[addr] = value;
    written_.insert(addr);
  }
  void preset(uint64_t addr, uint8_t value) {
    bytes_[addr] = value;
    written_.erase(addr);
  }
  bool written(uint64_t addr) const { return written_.count(addr) != 0; }

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
  std::unordered_set<uint64_t> written_;
};

class AxiSubordinate {
 public:
  AxiSubordinate(HostMemory* memory, std::mt19937_64* rng) : memory_(memory), rng_(rng) {}

  AxiConfig config;
  std::vector<ErrorRange> errors;
  int max_reads_out = 0;
  int max_writes_out = 0;
  uint64_t r_beats = 0;
  uint64_t w_beats = 0;
  uint64_t aw_bursts = 0;
  uint64_t page_ends = 0;  // bursts cut short by a 4 KiB boundary
  uint64_t first_r_cycle = 0;
  uint64_t last_r_cycle = 0;
  uint64_t first_w_cycle = 0;
  uint64_t last_w_cycle = 0;

  Resp resp_of(uint64_t addr) const {
    for (const auto& range : errors) {
      if (addr >= range.low && addr < range.high) return range.resp;
    }
    return kOkay;
  }

  bool idle() const {
    return reads_.empty() && writes_.empty() && w_queue_.empty() && b_queue_.empty() &&
           !r_presented_ && !b_presented_;
  }

  void reset() {
    reads_.clear();
    writes_.clear();
    w_queue_.clear();
    b_queue_.clear();
    r_presented_ = false;
    b_presented_ = false;
    writes_out_ = 0;
  }

  void drive(Vpri_dma_tb* top, uint64_t cycle) {
    top->m_axi_arready = chance(config.ar_ready);
    top->m_axi_awready = chance(config.aw_ready);
    top->m_axi_wready = chance(config.w_ready);

    if (!r_presented_ && !reads_.empty() && reads_.front().ready_cycle <= cycle &&
        chance(config.r_valid)) {
      r_presented_ = true;
    }
    top->m_axi_rvalid = r_presented_;
    top->m_axi_rid = 0;
    if (r_presented_) {
      const Burst& burst = reads_.front();
      uint64_t addr = burst.addr + 16ull * burst.beat;
      uint8_t data[16];
      for (int i = 0; i < 16; i++) data[i] = memory_->read(addr + i);
      set_bytes(top->m_axi_rdata, 0, 16, data);
      top->m_axi_rresp = resp_of(addr);
      top->m_axi_rlast = (burst.beat == burst.len);
    }

    if (!b_presented_ && !b_queue_.empty() && b_queue_.front().ready_cycle <= cycle &&
        chance(config.b_valid)) {
      b_presented_ = true;
    }
    top->m_axi_bvalid = b_presented_;
    top->m_axi_bid = 0;
    if (b_presented_) top->m_axi_bresp = b_queue_.front().resp;
  }

  void sample(Vpri_dma_tb* top, uint64_t cycle) {
    if (top->m_axi_arvalid && top->m_axi_arready) {
      Burst burst = address_phase(top->m_axi_araddr, top->m_axi_arlen, top->m_axi_arsize,
                                  top->m_axi_arburst, top->m_axi_arcache, top->m_axi_arprot,
                                  top->m_axi_arid, "AR");
      burst.ready_cycle = cycle + 1 + latency();
      reads_.push_back(burst);
      max_reads_out = std::max<int>(max_reads_out, static_cast<int>(reads_.size()));
      if (static_cast<int>(reads_.size()) > kMaxReadsOut) {
        fail("%zu reads outstanding", reads_.size());
      }
    }
    if (top->m_axi_rvalid && top->m_axi_rready) {
      Burst& burst = reads_.front();
      if (r_beats == 0) first_r_cycle = cycle;
      last_r_cycle = cycle;
      r_beats++;
      r_presented_ = false;
      if (burst.beat == burst.len) {
        reads_.pop_front();
      } else {
        burst.beat++;
      }
    }
    if (top->m_axi_awvalid && top->m_axi_awready) {
      Burst burst = address_phase(top->m_axi_awaddr, top->m_axi_awlen, top->m_axi_awsize,
                                  top->m_axi_awburst, top->m_axi_awcache, top->m_axi_awprot,
                                  top->m_axi_awid, "AW");
      writes_.push_back(burst);
      aw_bursts++;
      writes_out_++;
      max_writes_out = std::max(max_writes_out, writes_out_);
      if (writes_out_ > kMaxWritesOut) fail("%d writes outstanding", writes_out_);
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      WriteBeat beat;
      get_bytes(top->m_axi_wdata, 0, 16, beat.data.data());
      beat.strb = top->m_axi_wstrb;
      beat.last = top->m_axi_wlast;
      w_queue_.push_back(beat);
      if (w_beats == 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
      w_beats++;
    }
    if (top->m_axi_bvalid && top->m_axi_bready) {
      b_queue_.pop_front();
      b_presented_ = false;
      writes_out_--;
    }
    match_writes(cycle);
  }

 private:
  struct Burst {
    uint64_t addr = 0;
    int len = 0;  // beats - 1
    int beat = 0;
    uint64_t ready_cycle = 0;
  };
  struct WriteBeat {
    std::array<uint8_t, 16> data{};
    uint32_t strb = 0;
    bool last = false;
  };
  struct Response {
    uint64_t ready_cycle;
    Resp resp;
  };

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(*rng_) < probability;
  }
  int latency() {
    return std::uniform_int_distribution<int>(config.latency_min, config.latency_max)(*rng_);
  }

  Burst address_phase(uint64_t addr, int len, int size, int burst_type, int cache, int prot,
                      int id, const char* channel) {
    if (size != 4) fail("%s size %d", channel, size);
    if (burst_type != 1) fail("%s burst type %d", channel, burst_type);
    if (cache != 3) fail("%s cache %d", channel, cache);
    if (prot != 0) fail("%s prot %d", channel, prot);
    if (id != 0) fail("%s id %d", channel, id);
    if (len > 15) fail("%s length %d beats", channel, len + 1);
    if (addr % 16 != 0) fail("%s address %#llx unaligned", channel, (unsigned long long)addr);
    if ((addr & 0xfff) + 16ull * (len + 1) > 4096) {
      fail("%s burst at %#llx of %d beats crosses 4 KiB", channel, (unsigned long long)addr,
           len + 1);
    }
    if ((addr & 0xfff) + 16ull * (len + 1) == 4096 && len < 15) page_ends++;
    Burst burst;
    burst.addr = addr;
    burst.len = len;
    return burst;
  }

  // A burst completes once its address and all of its data have arrived
  void match_writes(uint64_t cycle) {
    while (!writes_.empty()) {
      const Burst& burst = writes_.front();
      std::size_t count = 0;
      bool complete = false;
      for (; count < w_queue_.size(); count++) {
        if (w_queue_[count].last) {
          complete = true;
          break;
        }
        if (static_cast<int>(count) == burst.len) break;
      }
      if (static_cast<int>(count) == burst.len && count < w_queue_.size() &&
          !w_queue_[count].last) {
        fail("WLAST missing on beat %d of a %d-beat burst", burst.len + 1, burst.len + 1);
        complete = true;
      }
      if (!complete) return;
      if (static_cast<int>(count) != burst.len) {
        fail("WLAST after %zu beats of a %d-beat burst", count + 1, burst.len + 1);
      }
      Resp worst = kOkay;
      for (std::size_t beat = 0; beat <= count; beat++) {
        uint64_t addr = burst.addr + 16 * beat;
        Resp resp = resp_of(addr);
        if (is_error(resp) && !is_error(worst)) worst = resp;
        if (resp == kExokay && worst == kOkay) worst = kExokay;
        if (resp == kDecerr) continue;
        for (int i = 0; i < 16; i++) {
          if (w_queue_[beat].strb >> i & 1) memory_->write(addr + i, w_queue_[beat].data[i]);
        }
      }
      w_queue_.erase(w_queue_.begin(), w_queue_.begin() + count + 1);
      b_queue_.push_back({cycle + 1 + latency(), worst});
      writes_.pop_front();
    }
  }

  HostMemory* memory_;
  std::mt19937_64* rng_;
  std::deque<Burst> reads_;
  std::deque<Burst> writes_;
  std::deque<WriteBeat> w_queue_;
  std::deque<Response> b_queue_;
  bool r_presented_ = false;
  bool b_presented_ = false;
  int writes_out_ = 0;
};

// =============================================================================
// Operand memory port
// =============================================================================

class OperandMemory {
 public:
  explicit OperandMemory(std::mt19937_64* rng) : rng_(rng) {}

  double grant = 1.0;
  std::array<uint64_t, kOpmemWords> words{};
  std::array<bool, kOpmemWords> parity_bad{};
  std::array<bool, kOpmemWords> secret{};
  std::array<uint64_t, kOpmemWords> write_cycle{};
  uint64_t writes = 0;

  void reset() { pending_.clear(); }
  bool idle() const { return pending_.empty(); }

  void drive(Vpri_dma_tb* top, uint64_t cycle) {
    top->op_rvalid_i = 0;
    top->op_parity_i = 0;
    top->op_secret_i = 0;
    for (auto it = pending_.begin(); it != pending_.end();) {
      if (it->cycle == cycle) {
        int lane = it->lane;
        top->op_rvalid_i |= 1u << lane;
        uint8_t bytes[8];
        store_le64(words[it->addr], bytes);
        set_bytes(top->op_rdata_i, 8 * lane, 8, bytes);
        if (parity_bad[it->addr]) top->op_parity_i |= 1u << lane;
        if (secret[it->addr]) top->op_secret_i |= 1u << lane;
        it = pending_.erase(it);
      } else {
        ++it;
      }
    }
  }

  void arbitrate(Vpri_dma_tb* top) {
    uint32_t gnt = 0;
    for (int lane = 0; lane < 4; lane++) {
      if ((top->op_valid_o >> lane & 1) &&
          std::uniform_real_distribution<double>(0.0, 1.0)(*rng_) < grant) {
        gnt |= 1u << lane;
      }
    }
    top->op_gnt_i = gnt;
  }

  void sample(Vpri_dma_tb* top, uint64_t cycle, uint32_t cancel) {
    for (int lane = 0; lane < 4; lane++) {
      if (!(top->op_gnt_i >> lane & 1)) continue;
      int addr = static_cast<int>(top->op_addr_o >> (11 * lane) & 0x7ff);
      if ((addr & 3) != lane) fail("lane %d addressed word %#x", lane, addr);
      if (top->op_write_o >> lane & 1) {
        int window = addr >> 10;
        if (cancel >> window & 1) fail("operand write to %#x while window %d cancelled", addr, window);
        uint8_t bytes[8];
        get_bytes(top->op_wdata_o, 8 * lane, 8, bytes);
        words[addr] = load_le64(bytes);
        parity_bad[addr] = false;
        secret[addr] = false;
        write_cycle[addr] = cycle;
        writes++;
      } else {
        pending_.push_back({cycle + kReadLatency, lane, addr});
      }
    }
  }

 private:
  struct Pending {
    uint64_t cycle;
    int lane;
    int addr;
  };
  std::mt19937_64* rng_;
  std::vector<Pending> pending_;
};

// =============================================================================
// Commands and their checks
// =============================================================================

struct Command {
  int id = 0;
  int slot = -1;
  Kind kind = kOperand;
  int window = 0;
  int ring = 0;
  uint64_t host_addr = 0;
  uint32_t byte_len = 0;
  int field_bits = 0;
  int field_words = 0;
  int opmem_addr = 0;
  std::array<uint8_t, 16> record{};

  // Expectations
  std::vector<uint8_t> octets;        // operand string or expected result string
  std::vector<uint64_t> words;        // expected operand words
  std::vector<uint64_t> canary;       // operand-memory words around the field
  std::vector<std::pair<int, uint64_t>> opmem_init;  // written when the command is taken
  int bits = 0;
  int expect_status = kOk;
  bool may_abort = false;

  uint64_t accept_cycle = 0;
  uint64_t cancel_cycle = 0;  // first cycle its window was cancelled, 0 if never
  std::vector<std::array<uint8_t, 16>> desc_beats;
};

constexpr int kCanaryWords = 4;
constexpr int kSlotWords = 144;  // a field of 128 words, its canaries and an offset
constexpr int kSlotsPerWindow = 7;

class Bench {
 public:
  explicit Bench(uint64_t seed)
      : rng_(seed), axi_(&memory_, &rng_), opmem_(&rng_), top_(new Vpri_dma_tb) {}

  ~Bench() {
    top_->final();
    delete top_;
  }

  std::mt19937_64& rng() { return rng_; }
  AxiSubordinate& axi() { return axi_; }
  OperandMemory& opmem() { return opmem_; }
  HostMemory& memory() { return memory_; }
  uint64_t cycle() const { return cycle_; }
  int completed() const { return completed_; }

  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  void reset(int cycles) {
    // Drop the reset between edges so the asynchronous reset takes effect
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    top_->cmd_valid_i = 0;
    axi_.reset();
    opmem_.reset();
    pending_.clear();
    reads_.clear();
    writes_.clear();
    busy_count_ = {0, 0};
    slot_busy_.fill(false);
    cancel_ = 0;
    cancel_request_ = 0;
    for (int i = 0; i < cycles; i++) {
      step();
      if (top_->cmd_ready_o || top_->m_axi_arvalid || top_->m_axi_awvalid ||
          top_->m_axi_wvalid || top_->m_axi_rready || top_->m_axi_bready || top_->op_valid_o) {
        fail("a valid or ready output is high in reset");
      }
    }
    top_->rst_ni = 1;
  }

  // ---------------------------------------------------------------------------
  // Command builders
  // ---------------------------------------------------------------------------

  Command operand(std::vector<uint8_t> octets, int field_words, int field_bits, uint64_t host_addr,
                  int opmem_addr, int window) {
    Command cmd;
    cmd.kind = kOperand;
    cmd.window = window;
    cmd.ring = random(0, 7);
    cmd.host_addr = host_addr;
    cmd.byte_len = static_cast<uint32_t>(octets.size());
    cmd.field_bits = field_bits;
    cmd.field_words = field_words;
    cmd.opmem_addr = opmem_addr;
    cmd.octets = std::move(octets);
    ref_operand(cmd.octets, field_words, &cmd.bits, &cmd.words);
    for (std::size_t i = 0; i < cmd.octets.size(); i++) memory_.preset(host_addr + i, cmd.octets[i]);
    bool read_error = false;
    for (uint64_t beat = 0; beat < (cmd.byte_len + 15) / 16; beat++) {
      if (is_error(axi_.resp_of(host_addr + 16 * beat))) read_error = true;
    }
    cmd.expect_status = read_error ? kAxiRead : (cmd.bits > field_bits ? kOperandLong : kOk);
    return cmd;
  }

  Command result(const std::vector<uint64_t>& value, uint32_t byte_len, uint64_t host_addr,
                 int opmem_addr, int window) {
    Command cmd;
    cmd.kind = kResult;
    cmd.window = window;
    cmd.ring = random(0, 7);
    cmd.host_addr = host_addr;
    cmd.byte_len = byte_len;
    cmd.field_words = static_cast<int>(value.size());
    cmd.opmem_addr = opmem_addr;
    cmd.octets = ref_result(value, static_cast<int>(byte_len));
    bool write_error = false;
    for (uint64_t beat = 0; beat < (byte_len + 15) / 16; beat++) {
      if (is_error(axi_.resp_of(host_addr + 16 * beat))) write_error = true;
    }
    bool parity = false;
    bool tagged = false;
    for (std::size_t j = 0; j < value.size(); j++) {
      int addr = (opmem_addr + static_cast<int>(j)) & (kOpmemWords - 1);
      cmd.opmem_init.push_back({addr, value[j]});
      parity |= opmem_.parity_bad[addr];
      tagged |= opmem_.secret[addr];
    }
    cmd.expect_status = parity ? kOpmemParity : tagged ? kSecretTag : write_error ? kAxiWrite : kOk;
    for (uint32_t i = 0; i < byte_len + 64; i++) {
      memory_.preset(host_addr - 32 + i, static_cast<uint8_t>(random(0, 255)));
    }
    return cmd;
  }

  Command record(uint64_t host_addr) {
    Command cmd;
    cmd.kind = kRecord;
    cmd.ring = random(0, 7);
    cmd.window = random(0, 1);
    cmd.host_addr = host_addr;
    cmd.byte_len = 16;
    for (auto& byte : cmd.record) byte = static_cast<uint8_t>(random(0, 255));
    for (int i = 0; i < 16; i++) memory_.preset(host_addr + i, static_cast<uint8_t>(~cmd.record[i]));
    cmd.expect_status = is_error(axi_.resp_of(host_addr)) ? kAxiWrite : kOk;
    return cmd;
  }

  Command descriptor(uint64_t host_addr) {
    Command cmd;
    cmd.kind = kDesc;
    cmd.ring = random(0, 7);
    cmd.window = random(0, 1);
    cmd.host_addr = host_addr;
    cmd.byte_len = 64;
    bool read_error = false;
    for (int beat = 0; beat < kDescBeats; beat++) {
      if (is_error(axi_.resp_of(host_addr + 16 * beat))) read_error = true;
    }
    cmd.expect_status = read_error ? kAxiRead : kOk;
    return cmd;
  }

  void submit(Command cmd) {
    cmd.id = next_id_++;
    if (cmd.kind == kOperand || cmd.kind == kResult) {
      cmd.slot = last_slot_;
      last_slot_ = -1;
    }
    if (cmd.kind == kOperand) {
      cmd.canary.clear();
      for (int i = -kCanaryWords; i < cmd.field_words + kCanaryWords; i++) {
        int addr = (cmd.opmem_addr + i) & (kOpmemWords - 1);
        uint64_t word = rng_();
        cmd.opmem_init.push_back({addr, word});
        cmd.canary.push_back(word);
      }
    }
    pending_.push_back(std::move(cmd));
  }

  // Operand-memory space for one command, free again at its response
  int claim(int window) {
    uint64_t start = cycle_;
    for (;;) {
      for (int k = 0; k < kSlotsPerWindow; k++) {
        int slot = window * kSlotsPerWindow + k;
        if (!slot_busy_[slot]) {
          slot_busy_[slot] = true;
          last_slot_ = slot;
          return window * 1024 + k * kSlotWords + kCanaryWords;
        }
      }
      step();
      if (cycle_ - start > kDrainBound) abort_test("watchdog: no operand-memory slot freed");
    }
  }

  // Holds the window cancelled until the unit reports it idle
  void cancel(int window) { cancel_request_ |= 1u << window; }

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------

  void step() {
    if (top_->rst_ni && cancel_request_) {
      for (int window = 0; window < 2; window++) {
        if (cancel_request_ >> window & 1) {
          cancel_ |= 1u << window;
          cancel_request_ &= ~(1u << window);
          for (auto* queue : {&reads_, &writes_}) {
            for (auto& cmd : *queue) {
              if (cmd.window == window && cmd.cancel_cycle == 0 &&
                  (cmd.kind == kOperand || cmd.kind == kResult)) {
                cmd.cancel_cycle = cycle_;
              }
            }
          }
        }
      }
    }
    top_->cancel_i = cancel_;

    if (!pending_.empty() && top_->rst_ni) {
      const Command& cmd = pending_.front();
      // A cancelled window gets no new loads or stores, as from the ring
      if ((cancel_ >> cmd.window & 1) && (cmd.kind == kOperand || cmd.kind == kResult)) {
        top_->cmd_valid_i = 0;
      } else {
        drive_command(cmd);
      }
    } else {
      top_->cmd_valid_i = 0;
    }
    axi_.drive(top_, cycle_);
    opmem_.drive(top_, cycle_);
    top_->eval();
    opmem_.arbitrate(top_);
    top_->eval();

    if (top_->rst_ni) {
      axi_.sample(top_, cycle_);
      opmem_.sample(top_, cycle_, cancel_);
      sample_unit();
    }

    Verilated::timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    Verilated::timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    if (Verilated::gotError() || Verilated::gotFinish()) {
      abort_test("assertion failure in the design at cycle " + std::to_string(cycle_));
    }
    cycle_++;
  }

  bool idle() const {
    return pending_.empty() && reads_.empty() && writes_.empty() && axi_.idle() &&
           opmem_.idle() && cancel_ == 0 && cancel_request_ == 0;
  }

  void drain() {
    uint64_t start = cycle_;
    while (!idle()) {
      step();
      if (cycle_ - start > kDrainBound) abort_test("watchdog: unit did not go idle");
    }
    for (int i = 0; i < 4; i++) step();
    if (top_->busy_o != 0) fail("busy with no command outstanding");
  }

 private:
  void drive_command(const Command& cmd) {
    top_->cmd_valid_i = 1;
    top_->cmd_kind_i = cmd.kind;
    top_->cmd_window_i = cmd.window;
    top_->cmd_ring_i = cmd.ring;
    top_->cmd_host_addr_i = cmd.host_addr;
    top_->cmd_byte_len_i = cmd.byte_len;
    top_->cmd_field_bits_i = cmd.field_bits;
    top_->cmd_field_words_i = cmd.field_words;
    top_->cmd_opmem_addr_i = cmd.opmem_addr;
    set_bytes(top_->cmd_record_i, 0, 16, cmd.record.data());
  }

  void sample_unit() {
    // Responses finish commands in this cycle
    if (top_->rsp_valid_o) {
      bool read_side = top_->rsp_kind_o == kDesc || top_->rsp_kind_o == kOperand;
      auto& queue = read_side ? reads_ : writes_;
      if (queue.empty()) {
        fail("response with no command outstanding");
      } else {
        Command cmd = std::move(queue.front());
        queue.pop_front();
        check_response(cmd);
        last_latency = cycle_ - cmd.accept_cycle;
        if (cmd.slot >= 0) slot_busy_[cmd.slot] = false;
        busy_count_[cmd.window]--;
        completed_++;
      }
    }

    if (top_->desc_valid_o) {
      if (reads_.empty() || reads_.front().kind != kDesc) {
        fail("descriptor beat with no descriptor read outstanding");
      } else {
        Command& cmd = reads_.front();
        if (top_->desc_beat_o != cmd.desc_beats.size()) {
          fail("descriptor beat %d arrived as beat %zu", top_->desc_beat_o, cmd.desc_beats.size());
        }
        if (top_->desc_ring_o != cmd.ring) fail("descriptor beat for ring %d", top_->desc_ring_o);
        std::array<uint8_t, 16> beat;
        get_bytes(top_->desc_data_o, 0, 16, beat.data());
        cmd.desc_beats.push_back(beat);
      }
    }

    for (int window = 0; window < 2; window++) {
      bool expected = busy_count_[window] > 0;
      bool seen = top_->busy_o >> window & 1;
      if (expected != seen) fail("busy[%d] is %d with %d commands outstanding", window, seen,
                                 busy_count_[window]);
      if ((cancel_ >> window & 1) && !seen) cancel_ &= ~(1u << window);
    }

    if (top_->chk_value_o != static_cast<uint32_t>(~top_->chk_value_n_o)) {
      fail("state copy mismatch %08x %08x", top_->chk_value_o, top_->chk_value_n_o);
    }

    for (auto* queue : {&reads_, &writes_}) {
      for (const auto& cmd : *queue) {
        if (cycle_ - cmd.accept_cycle > kCommandBound) {
          abort_test("watchdog: command " + std::to_string(cmd.id) + " got no response within " +
                     std::to_string(kCommandBound) + " cycles");
        }
      }
    }

    if (top_->cmd_valid_i && top_->cmd_ready_o) {
      Command cmd = std::move(pending_.front());
      pending_.pop_front();
      cmd.accept_cycle = cycle_;
      for (const auto& [addr, word] : cmd.opmem_init) {
        opmem_.words[addr] = word;
        if (cmd.kind == kOperand) opmem_.parity_bad[addr] = opmem_.secret[addr] = false;
      }
      busy_count_[cmd.window]++;
      bool read_side = cmd.kind == kDesc || cmd.kind == kOperand;
      (read_side ? reads_ : writes_).push_back(std::move(cmd));
    }
  }

  // A cancel counts once it is at least three cycles older than the response,
  // which covers the response register and the status decision before it.
  bool cancel_applies(const Command& cmd) const {
    return (cmd.kind == kOperand || cmd.kind == kResult) && cmd.cancel_cycle != 0 &&
           cmd.cancel_cycle + 3 <= cycle_;
  }

  void check_response(const Command& cmd) {
    int status = top_->rsp_status_o;
    if (top_->rsp_kind_o != cmd.kind) fail("command %d answered as kind %d", cmd.id, top_->rsp_kind_o);
    if (top_->rsp_ring_o != cmd.ring) fail("command %d answered for ring %d", cmd.id, top_->rsp_ring_o);
    if (top_->rsp_window_o != cmd.window) fail("command %d answered for window %d", cmd.id,
                                               top_->rsp_window_o);

    bool cancelled = cmd.cancel_cycle != 0;
    bool allowed = status == cmd.expect_status;
    if (cancelled) {
      bool earlier_error = cmd.expect_status == kAxiRead || cmd.expect_status == kAxiWrite ||
                           cmd.expect_status == kOpmemParity || cmd.expect_status == kSecretTag;
      if (status == kAborted) allowed = true;
      if (cancel_applies(cmd) && status == cmd.expect_status && !earlier_error) allowed = false;
    }
    if (!allowed) {
      fail("command %d (kind %d, %u bytes): status %s, expected %s%s", cmd.id, cmd.kind,
           cmd.byte_len, status_name(status), status_name(cmd.expect_status),
           cancelled ? " or ABORTED" : "");
    }

    tally[{cmd.kind, status}]++;
    switch (cmd.kind) {
      case kDesc: check_descriptor(cmd); break;
      case kOperand: check_operand(cmd, status); break;
      case kResult: check_result(cmd, status); break;
      case kRecord: check_record(cmd, status); break;
    }
  }

  void check_descriptor(const Command& cmd) {
    if (cmd.desc_beats.size() != kDescBeats) {
      fail("descriptor %d delivered %zu beats", cmd.id, cmd.desc_beats.size());
      return;
    }
    for (int beat = 0; beat < kDescBeats; beat++) {
      for (int i = 0; i < 16; i++) {
        uint8_t expected = memory_.read(cmd.host_addr + 16 * beat + i);
        if (cmd.desc_beats[beat][i] != expected) {
          fail("descriptor %d beat %d byte %d: %02x, expected %02x", cmd.id, beat, i,
               cmd.desc_beats[beat][i], expected);
          return;
        }
      }
    }
  }

  void check_operand(const Command& cmd, int status) {
    for (int i = -kCanaryWords; i < 0; i++) {
      int addr = (cmd.opmem_addr + i) & (kOpmemWords - 1);
      if (opmem_.words[addr] != cmd.canary[i + kCanaryWords]) {
        fail("operand %d wrote below its field at %#x", cmd.id, addr);
      }
    }
    for (int i = cmd.field_words; i < cmd.field_words + kCanaryWords; i++) {
      int addr = (cmd.opmem_addr + i) & (kOpmemWords - 1);
      if (opmem_.words[addr] != cmd.canary[i + kCanaryWords]) {
        fail("operand %d wrote above its field at %#x", cmd.id, addr);
      }
    }
    if (status != kOk && status != kOperandLong) return;
    if (top_->rsp_bits_o != cmd.bits) {
      fail("operand %d (%u bytes): %d bits, expected %d", cmd.id, cmd.byte_len, top_->rsp_bits_o,
           cmd.bits);
    }
    for (int j = 0; j < cmd.field_words; j++) {
      int addr = (cmd.opmem_addr + j) & (kOpmemWords - 1);
      if (opmem_.words[addr] != cmd.words[j]) {
        fail("operand %d (%u bytes) word %d: %016llx, expected %016llx", cmd.id, cmd.byte_len, j,
             (unsigned long long)opmem_.words[addr], (unsigned long long)cmd.words[j]);
        return;
      }
    }
  }

  void check_result(const Command& cmd, int status) {
    for (int i = -32; i < 0; i++) {
      if (memory_.written(cmd.host_addr + i)) fail("result %d wrote below its buffer", cmd.id);
    }
    for (uint32_t i = cmd.byte_len; i < cmd.byte_len + 32; i++) {
      if (memory_.written(cmd.host_addr + i)) {
        fail("result %d (%u bytes) wrote byte %u past its buffer", cmd.id, cmd.byte_len, i);
        return;
      }
    }
    if (status == kOk) {
      for (uint32_t i = 0; i < cmd.byte_len; i++) {
        uint8_t seen = memory_.read(cmd.host_addr + i);
        if (seen != cmd.octets[i] || !memory_.written(cmd.host_addr + i)) {
          fail("result %d (%u bytes) byte %u: %02x, expected %02x", cmd.id, cmd.byte_len, i, seen,
               cmd.octets[i]);
          return;
        }
      }
      return;
    }
    // A failed result leaves no byte of its value in memory
    int written = 0;
    for (uint32_t i = 0; i < cmd.byte_len; i++) {
      if (!memory_.written(cmd.host_addr + i)) continue;
      written++;
      if (memory_.read(cmd.host_addr + i) != 0) {
        fail("failed result %d (%s) left byte %u = %02x in memory", cmd.id, status_name(status), i,
             memory_.read(cmd.host_addr + i));
        return;
      }
    }
    if ((status == kOpmemParity || status == kSecretTag) && written != 0) {
      fail("refused result %d wrote %d bytes", cmd.id, written);
    }
    if (status == kAxiWrite) zeroed_bytes += written;
    if (status == kAborted && written != 0) aborted_after_write++;
  }

  void check_record(const Command& cmd, int status) {
    if (status != kOk) return;
    for (int i = 0; i < 16; i++) {
      if (memory_.read(cmd.host_addr + i) != cmd.record[i]) {
        fail("record %d byte %d: %02x, expected %02x", cmd.id, i, memory_.read(cmd.host_addr + i),
             cmd.record[i]);
        return;
      }
    }
  }

 public:
  int zeroed_bytes = 0;
  uint64_t last_latency = 0;  // cycles from acceptance to response
  int aborted_after_write = 0;
  std::map<std::pair<int, int>, int> tally;  // (kind, status) to responses

  int count(Kind kind, int status) const {
    auto it = tally.find({kind, status});
    return it == tally.end() ? 0 : it->second;
  }

  // Responses of a group: counts are taken relative to the group's start
  void start_count() {
    tally.clear();
    zeroed_bytes = 0;
    aborted_after_write = 0;
  }

 private:
  std::mt19937_64 rng_;
  HostMemory memory_;
  AxiSubordinate axi_;
  OperandMemory opmem_;
  Vpri_dma_tb* top_;
  uint64_t cycle_ = 0;
  int next_id_ = 1;
  int completed_ = 0;
  std::deque<Command> pending_;
  std::deque<Command> reads_;
  std::deque<Command> writes_;
  std::array<int, 2> busy_count_{0, 0};
  std::array<bool, 2 * kSlotsPerWindow> slot_busy_{};
  int last_slot_ = -1;
  uint32_t cancel_ = 0;
  uint32_t cancel_request_ = 0;
};

// =============================================================================
// Stimulus helpers
// =============================================================================

std::vector<uint8_t> random_octets(Bench& bench, int length, int leading_zeros) {
  std::vector<uint8_t> octets(length);
  for (auto& byte : octets) byte = static_cast<uint8_t>(bench.random(0, 255));
  for (int i = 0; i < std::min(leading_zeros, length); i++) octets[i] = 0;
  if (leading_zeros < length && octets[leading_zeros] == 0) octets[leading_zeros] = 1;
  return octets;
}

// Result value of `words` words that fits in byte_len bytes
std::vector<uint64_t> random_value(Bench& bench, int words, int byte_len) {
  std::vector<uint64_t> value(words);
  for (auto& word : value) word = bench.rng()();
  for (int byte = byte_len; byte < 8 * words; byte++) {
    value[byte / 8] &= ~(0xffull << (8 * (byte % 8)));
  }
  return value;
}

void busy_config(Bench& bench, int latency_max) {
  AxiConfig config;
  config.ar_ready = 0.7;
  config.r_valid = 0.75;
  config.aw_ready = 0.7;
  config.w_ready = 0.75;
  config.b_valid = 0.7;
  config.latency_min = 1;
  config.latency_max = latency_max;
  bench.axi().config = config;
  bench.opmem().grant = 0.6;
}

void free_config(Bench& bench, int latency) {
  AxiConfig config;
  config.latency_min = latency;
  config.latency_max = latency;
  bench.axi().config = config;
  bench.opmem().grant = 1.0;
}

// Host buffers come from a bump allocator so no two commands share bytes
uint64_t g_host_next = 0x10000;

uint64_t host_buffer(Bench& bench, uint32_t bytes, bool near_page_end) {
  uint64_t base = (g_host_next + 0xfff) & ~0xfffull;
  uint64_t addr = near_page_end ? base + 4096 - 16ull * bench.random(1, 24)
                                : base + 16ull * bench.random(2, 200);
  g_host_next = addr + bytes + 4096;
  return addr;
}

// =============================================================================
// Test groups
// =============================================================================

void group_operand_lengths(Bench& bench) {
  busy_config(bench, 40);
  uint64_t page_ends = bench.axi().page_ends;
  int slot = 0;
  for (int length = 1; length <= 513; length++) {
    int leading = (length % 3 == 0) ? bench.random(1, length) : 0;
    auto octets = random_octets(bench, length, leading);
    int words = (length + 7) / 8;
    int field_words = std::min(128, words + bench.random(0, 3));
    int window = slot & 1;
    int opmem_addr = bench.claim(window) + bench.random(0, 3);
    slot++;
    uint64_t host = host_buffer(bench, length, bench.random(0, 3) == 0);
    Command cmd = bench.operand(octets, field_words, 8191, host, opmem_addr, window);
    cmd.field_bits = std::max(1, cmd.bits + bench.random(0, 2));
    cmd.expect_status = kOk;
    bench.submit(cmd);
  }
  // An empty string is the value zero
  for (int i = 0; i < 4; i++) {
    bench.submit(bench.operand({}, bench.random(1, 128), 1, host_buffer(bench, 16, false),
                               bench.claim(i & 1), i & 1));
  }
  int index = 0;
  for (int length : {520, 640, 777, 1000, 1023, 1024}) {
    auto octets = random_octets(bench, length, bench.random(0, 12));
    uint64_t host = host_buffer(bench, length, true);
    int window = index & 1;
    bench.submit(bench.operand(octets, 128, 8191, host, bench.claim(window), window));
    index++;
  }
  // Buffers across 2^38 and 2^50 carry the page number from its low half
  // into its high half
  for (uint64_t boundary : {1ull << 38, 1ull << 50}) {
    auto octets = random_octets(bench, 512, 0);
    int window = index & 1;
    bench.submit(bench.operand(octets, 64, 8191, boundary - 48, bench.claim(window), window));
    index++;
  }
  bench.drain();
  if (bench.axi().page_ends == page_ends) fail("no read burst was cut at a 4 KiB boundary");
}

void group_result_lengths(Bench& bench) {
  busy_config(bench, 40);
  uint64_t page_ends = bench.axi().page_ends;
  for (int length = 0; length <= 513; length++) {
    int words = std::min(64, std::max(3, (length + 7) / 8));
    int window = length & 1;
    int opmem_addr = bench.claim(window) + (length % 7 == 0 ? 1 : 0);
    auto value = random_value(bench, words, length);
    uint64_t host = host_buffer(bench, length, bench.random(0, 3) == 0);
    bench.submit(bench.result(value, length, host, opmem_addr, window));
    if (length % 16 == 0) bench.submit(bench.record(host_buffer(bench, 16, false)));
  }
  int window = 0;
  for (uint64_t boundary : {1ull << 38, 1ull << 50}) {
    auto value = random_value(bench, 64, 512);
    bench.submit(bench.result(value, 512, boundary - 48, bench.claim(window), window));
    window ^= 1;
  }
  bench.drain();
  if (bench.axi().page_ends == page_ends) fail("no write burst was cut at a 4 KiB boundary");
}

void group_length_check(Bench& bench) {
  busy_config(bench, 10);
  int count = 0;
  for (int bits : {0, 1, 7, 8, 9, 63, 64, 65, 127, 128, 129, 1023, 1024, 1025, 2047, 2048, 4095,
                   4096, 4097, 8190, 8191, 8192}) {
    for (int delta : {-1, 0, 1}) {
      int field_bits = bits + delta;
      if (field_bits < 1 || field_bits > 8192) continue;
      int length = std::max(1, (bits + 7) / 8 + bench.random(0, 2));
      if (length > 1024) continue;
      std::vector<uint8_t> octets(length, 0);
      if (bits > 0) {
        int top = bits - 1;
        for (int b = 0; b < top; b++) {
          if (bench.random(0, 1)) octets[length - 1 - b / 8] |= static_cast<uint8_t>(1u << (b % 8));
        }
        octets[length - 1 - top / 8] |= static_cast<uint8_t>(1u << (top % 8));
      }
      int field_words = std::min(128, std::max(1, (field_bits + 63) / 64));
      uint64_t host = host_buffer(bench, length, false);
      Command cmd = bench.operand(octets, field_words, field_bits, host, bench.claim(count % 2),
                                  count % 2);
      if (cmd.bits != bits) abort_test("length-check stimulus has the wrong bit length");
      bench.submit(cmd);
      count++;
    }
  }
  bench.drain();
  std::printf("  length check: %d of %d operands too long for their field\n",
              bench.count(kOperand, kOperandLong), count);
  if (bench.count(kOperand, kOperandLong) == 0) fail("no operand exceeded its field");
}

void group_descriptors(Bench& bench) {
  busy_config(bench, 30);
  uint64_t base = 0x7f000000;
  bench.axi().errors = {{base + 64 * 5 + 16, base + 64 * 5 + 32, kSlverr},
                        {base + 64 * 9, base + 64 * 10, kDecerr}};
  for (int index = 0; index < 16; index++) {
    bench.submit(bench.descriptor(base + 64 * index));
    if (index % 4 == 1) {
      auto octets = random_octets(bench, 64, 0);
      uint64_t host = host_buffer(bench, 64, false);
      bench.submit(bench.operand(octets, 8, 512, host, bench.claim(0), 0));
    }
  }
  bench.drain();
  bench.axi().errors.clear();
}

void group_errors(Bench& bench) {
  busy_config(bench, 30);
  std::vector<ErrorRange> ranges;

  // Operands: an error beat outranks a long value
  for (int i = 0; i < 12; i++) {
    int length = bench.random(17, 512);
    uint64_t host = host_buffer(bench, length, i % 2 == 0);
    uint64_t beat = host + 16ull * bench.random(0, (length - 1) / 16);
    ranges.push_back({beat, beat + 16, i % 3 == 0 ? kDecerr : kSlverr});
    bench.axi().errors = ranges;
    auto octets = random_octets(bench, length, 0);
    int field_bits = (i % 2) ? 8 : 8191;
    Command cmd = bench.operand(octets, std::min(128, (length + 7) / 8), field_bits, host,
                                bench.claim(i % 2), i % 2);
    if (cmd.expect_status != kAxiRead) abort_test("error stimulus missed its range");
    bench.submit(cmd);
  }

  // Results: the zero rewrite covers every accepted burst
  for (int i = 0; i < 16; i++) {
    int length = bench.random(100, 512);
    uint64_t host = host_buffer(bench, length, i % 2 == 0);
    uint64_t beat = host + 16ull * bench.random(0, (length - 1) / 16);
    ranges.push_back({beat, beat + 16, i % 4 == 0 ? kDecerr : kSlverr});
    bench.axi().errors = ranges;
    int words = std::min(64, (length + 7) / 8);
    auto value = random_value(bench, words, length);
    bench.submit(bench.result(value, length, host, bench.claim(i % 2), i % 2));
  }

  // EXOKAY counts as OKAY
  for (int i = 0; i < 4; i++) {
    int length = bench.random(100, 512);
    uint64_t host = host_buffer(bench, length, i % 2 == 0);
    ranges.push_back({host, host + 16ull * ((length + 15) / 16), kExokay});
    bench.axi().errors = ranges;
    if (i % 2) {
      bench.submit(bench.operand(random_octets(bench, length, 0), std::min(128, (length + 7) / 8),
                                 8191, host, bench.claim(i % 2), i % 2));
    } else {
      int words = std::min(64, (length + 7) / 8);
      bench.submit(bench.result(random_value(bench, words, length), length, host,
                                bench.claim(i % 2), i % 2));
    }
  }

  // Records
  for (int i = 0; i < 8; i++) {
    uint64_t host = host_buffer(bench, 16, false);
    if (i % 2) ranges.push_back({host, host + 16, i % 4 == 1 ? kDecerr : kSlverr});
    bench.axi().errors = ranges;
    bench.submit(bench.record(host));
  }
  bench.drain();
  bench.axi().errors.clear();
  std::printf("  errors: %d operand, %d result and %d record error responses, %d bytes zeroed\n",
              bench.count(kOperand, kAxiRead), bench.count(kResult, kAxiWrite),
              bench.count(kRecord, kAxiWrite), bench.zeroed_bytes);
  if (bench.count(kOperand, kAxiRead) != 12) fail("operand read errors missed");
  if (bench.count(kOperand, kOk) < 2 || bench.count(kResult, kOk) < 2) {
    fail("EXOKAY responses were not taken as OKAY");
  }
  if (bench.count(kRecord, kAxiWrite) != 4) fail("record write errors missed");
  if (bench.zeroed_bytes == 0) fail("no result write error exercised the zero rewrite");
}

// Wipes are result commands of no words. Each one runs alone, so the write
// beats it caused can be counted: one zero beat over every 16 bytes, whatever
// the responses, with no rewrite after a refused burst and no burst held back.
void group_wipes(Bench& bench) {
  int refused = 0;
  for (int i = 0; i < 48; i++) {
    busy_config(bench, 40);
    if (i % 3 == 0) bench.axi().config.aw_ready = 0.2;
    int length = (i % 4 == 3) ? 1024 : bench.random(1, 1024);
    uint64_t host = host_buffer(bench, length, i % 3 != 1);
    int beats = (length + 15) / 16;
    int error_beat = -1;
    switch (i % 4) {
      case 0: error_beat = 0; break;
      case 1: error_beat = bench.random(0, beats - 1); break;
      case 2: error_beat = beats - 1; break;
      default: error_beat = (i % 8 == 3) ? -1 : 0; break;
    }
    Resp resp = (i % 2) ? kDecerr : kSlverr;
    std::vector<ErrorRange> ranges;
    if (error_beat >= 0) {
      uint64_t beat = host + 16ull * error_beat;
      ranges.push_back({beat, beat + 16, resp});
    }
    bench.axi().errors = ranges;
    int window = i % 2;
    Command cmd = bench.result({}, length, host, bench.claim(window), window);
    if (cmd.expect_status != (error_beat >= 0 ? kAxiWrite : kOk)) {
      abort_test("wipe stimulus missed its range");
    }
    uint64_t w_beats = bench.axi().w_beats;
    bench.submit(cmd);
    bench.drain();
    uint64_t seen_beats = bench.axi().w_beats - w_beats;
    if (seen_beats != static_cast<uint64_t>(beats)) {
      const char* answer = error_beat < 0 ? "no error" : resp == kDecerr ? "DECERR" : "SLVERR";
      fail("wipe of %d bytes at %#llx, %s on beat %d: %llu write beats, expected %d", length,
           (unsigned long long)host, answer, error_beat, (unsigned long long)seen_beats, beats);
    }
    for (int byte = 0; byte < length; byte++) {
      uint64_t addr = host + byte;
      if (bench.axi().resp_of(addr) == kDecerr) continue;
      if (!bench.memory().written(addr) || bench.memory().read(addr) != 0) {
        fail("wipe of %d bytes at %#llx left byte %d = %02x", length, (unsigned long long)host,
             byte, bench.memory().read(addr));
        break;
      }
    }
    if (error_beat >= 0) refused++;
  }
  bench.axi().errors.clear();
  std::printf("  wipes: %d of %d refused, %d answered AXI_WRITE\n", refused, 48,
              bench.count(kResult, kAxiWrite));
  if (bench.count(kResult, kAxiWrite) != refused) fail("refused wipes were not answered AXI_WRITE");
}

void group_scan_refusal(Bench& bench) {
  busy_config(bench, 20);
  for (int i = 0; i < 24; i++) {
    int words = bench.random(3, 64);
    int length = 8 * words;
    int opmem_addr = bench.claim(i % 2);
    for (int j = 0; j < words; j++) {
      bench.opmem().parity_bad[opmem_addr + j] = false;
      bench.opmem().secret[opmem_addr + j] = false;
    }
    int victim = opmem_addr + bench.random(0, words - 1);
    if (i % 3 == 0) bench.opmem().parity_bad[victim] = true;
    else if (i % 3 == 1) bench.opmem().secret[victim] = true;
    else bench.opmem().parity_bad[victim] = bench.opmem().secret[victim] = true;
    auto value = random_value(bench, words, length);
    uint64_t host = host_buffer(bench, length, false);
    bench.submit(bench.result(value, length, host, opmem_addr, i % 2));
    bench.drain();
    bench.opmem().parity_bad[victim] = false;
    bench.opmem().secret[victim] = false;
  }
  if (bench.count(kResult, kOpmemParity) != 16 || bench.count(kResult, kSecretTag) != 8) {
    fail("scan refusals: %d parity, %d tag", bench.count(kResult, kOpmemParity),
         bench.count(kResult, kSecretTag));
  }
}

void group_cancel(Bench& bench) {
  // Operand reads, cancelled at a random point
  for (int i = 0; i < 40; i++) {
    busy_config(bench, 120);
    int window = i % 2;
    int length = bench.random(200, 1024);
    uint64_t host = host_buffer(bench, length, i % 3 == 0);
    bench.submit(bench.operand(random_octets(bench, length, 0), std::min(128, (length + 7) / 8),
                               8191, host, bench.claim(window), window));
    bench.submit(bench.operand(random_octets(bench, 64, 0), 8, 512, host_buffer(bench, 64, false),
                               bench.claim(window), window));
    bench.submit(bench.operand(random_octets(bench, 128, 0), 16, 1024,
                               host_buffer(bench, 128, false), bench.claim(1 - window), 1 - window));
    int delay = bench.random(5, 250);
    for (int c = 0; c < delay; c++) bench.step();
    bench.cancel(window);
    bench.drain();
  }

  // Result writes, cancelled before, during and after their bursts
  for (int i = 0; i < 120; i++) {
    busy_config(bench, 80);
    int window = i % 2;
    int length = bench.random(64, 1024);
    int words = std::min(64, (length + 7) / 8);
    auto value = random_value(bench, words, std::min(length, 512));
    uint64_t host = host_buffer(bench, length, i % 3 == 0);
    uint64_t bursts = bench.axi().aw_bursts;
    bench.submit(bench.result(value, length, host, bench.claim(window), window));
    bench.submit(bench.record(host_buffer(bench, 16, false)));
    bench.submit(bench.operand(random_octets(bench, 128, 0), 16, 1024,
                               host_buffer(bench, 128, false), bench.claim(1 - window), 1 - window));
    if (i % 4 != 0) {
      uint64_t start = bench.cycle();
      while (bench.axi().aw_bursts == bursts && bench.cycle() - start < 2000) bench.step();
    }
    int delay = bench.random(0, 60);
    for (int c = 0; c < delay; c++) bench.step();
    bench.cancel(window);
    bench.drain();
  }
  std::printf("  cancel: %d operands and %d results aborted, %d of them after writing\n",
              bench.count(kOperand, kAborted), bench.count(kResult, kAborted),
              bench.aborted_after_write);
  if (bench.count(kOperand, kAborted) < 20) fail("too few operand reads were cancelled in flight");
  if (bench.aborted_after_write < 20) fail("too few results were cancelled after writing");
}

void group_outstanding(Bench& bench) {
  free_config(bench, 100);
  for (int i = 0; i < 6; i++) {
    uint64_t host = host_buffer(bench, 1024, i % 2 == 0);
    bench.submit(bench.operand(random_octets(bench, 1024, 0), 128, 8191, host,
                               bench.claim(i % 2), i % 2));
  }
  for (int i = 0; i < 3; i++) {
    auto value = random_value(bench, 64, 512);
    bench.submit(bench.result(value, 1024, host_buffer(bench, 1024, i == 1), bench.claim(i % 2),
                              i % 2));
  }
  bench.drain();
  std::printf("MEASURE pri_dma outstanding: %d reads, %d writes at most (limits %d and %d)\n",
              bench.axi().max_reads_out, bench.axi().max_writes_out, kMaxReadsOut, kMaxWritesOut);
  if (bench.axi().max_reads_out != kMaxReadsOut) fail("read pipeline never reached 8 outstanding");
  if (bench.axi().max_writes_out != kMaxWritesOut) fail("write pipeline never reached 4 outstanding");
}

void group_throughput(Bench& bench) {
  free_config(bench, 0);
  AxiSubordinate& axi = bench.axi();

  uint64_t beats = axi.r_beats;
  axi.r_beats = 0;
  bench.submit(bench.operand(random_octets(bench, 1024, 0), 128, 8191,
                             host_buffer(bench, 1024, false), bench.claim(0), 0));
  bench.drain();
  uint64_t read_span = axi.last_r_cycle - axi.first_r_cycle + 1;
  double read_rate = 64.0 / static_cast<double>(read_span);
  axi.r_beats += beats;

  beats = axi.w_beats;
  axi.w_beats = 0;
  auto value = random_value(bench, 64, 512);
  bench.submit(bench.result(value, 1024, host_buffer(bench, 1024, false), bench.claim(1), 1));
  bench.drain();
  uint64_t write_span = axi.last_w_cycle - axi.first_w_cycle + 1;
  double write_rate = 64.0 / static_cast<double>(write_span);
  axi.w_beats += beats;

  std::printf("MEASURE pri_dma throughput: read 64 beats in %llu cycles (%.2f beats/cycle), "
              "write 64 beats in %llu cycles (%.2f beats/cycle)\n",
              (unsigned long long)read_span, read_rate, (unsigned long long)write_span, write_rate);
  if (read_span != 64) fail("operand read ran below one beat per cycle");
  if (write_span != 64) fail("result write ran below one beat per cycle");
}

// Command-to-response cycles of single commands at a host latency of 100 cycles
void group_latency(Bench& bench) {
  free_config(bench, 100);
  bench.submit(bench.descriptor(host_buffer(bench, 64, false) & ~0x3full));
  bench.drain();
  uint64_t descriptor = bench.last_latency;
  bench.submit(bench.operand(random_octets(bench, 512, 0), 64, 4096,
                             host_buffer(bench, 512, false), bench.claim(0), 0));
  bench.drain();
  uint64_t operand = bench.last_latency;
  bench.submit(bench.result(random_value(bench, 64, 512), 512, host_buffer(bench, 512, false),
                            bench.claim(1), 1));
  bench.drain();
  uint64_t result = bench.last_latency;
  bench.submit(bench.record(host_buffer(bench, 16, false)));
  bench.drain();
  std::printf("MEASURE pri_dma latency at 100 cycles of host latency: descriptor %llu, "
              "512-byte operand %llu, "
              "512-byte result %llu, record %llu cycles\n",
              (unsigned long long)descriptor, (unsigned long long)operand,
              (unsigned long long)result, (unsigned long long)bench.last_latency);
}

void group_random_mix(Bench& bench, int commands, bool starved) {
  busy_config(bench, 60);
  if (starved) {
    AxiConfig& config = bench.axi().config;
    config.ar_ready = config.r_valid = config.aw_ready = config.w_ready = config.b_valid = 0.25;
    bench.opmem().grant = 0.1;
  }
  for (int i = 0; i < commands; i++) {
    int window = bench.random(0, 1);
    int choice = bench.random(0, 9);
    if (choice < 4) {
      int length = bench.random(1, 1024);
      int field_words = std::min(128, (length + 7) / 8 + bench.random(0, 2));
      auto octets = random_octets(bench, length, bench.random(0, 4) == 0 ? bench.random(0, length) : 0);
      int base = bench.claim(window) + bench.random(0, 3);
      bench.submit(bench.operand(octets, field_words, 8191,
                                 host_buffer(bench, length, bench.random(0, 3) == 0), base, window));
    } else if (choice < 7) {
      int length = bench.random(1, 512);
      int words = std::min(64, std::max(3, (length + 7) / 8));
      auto value = random_value(bench, words, length);
      int base = bench.claim(window) + bench.random(0, 3);
      bench.submit(bench.result(value, length, host_buffer(bench, length, bench.random(0, 3) == 0),
                                base, window));
    } else if (choice < 9) {
      bench.submit(bench.record(host_buffer(bench, 16, false)));
    } else {
      bench.submit(bench.descriptor(host_buffer(bench, 64, false) & ~0x3full));
    }
  }
  bench.drain();
}

void group_reset(Bench& bench) {
  for (int i = 0; i < 6; i++) {
    busy_config(bench, 30);
    for (int c = 0; c < 4; c++) {
      bench.submit(bench.operand(random_octets(bench, 300, 0), 40, 8191,
                                 host_buffer(bench, 300, false), bench.claim(c % 2), c % 2));
      auto value = random_value(bench, 32, 256);
      bench.submit(bench.result(value, 256, host_buffer(bench, 256, false), bench.claim(c % 2),
                                c % 2));
    }
    int delay = bench.random(20, 300);
    for (int c = 0; c < delay; c++) bench.step();
    bench.reset(bench.random(1, 4));
    // A command waits in the first cycle after reset
    bench.submit(bench.operand(random_octets(bench, 96, 0), 12, 8191,
                               host_buffer(bench, 96, false), bench.claim(0), 0));
    bench.drain();
  }
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  uint64_t seed = 1;
  int mix = 400;
  std::string coverage_file = "coverage.dat";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+mix=", 5) == 0) mix = std::atoi(argv[i] + 5);
    if (std::strncmp(argv[i], "+coverage=", 10) == 0) coverage_file = argv[i] + 10;
  }
  std::printf("pri_dma testbench, seed %llu\n", (unsigned long long)seed);

  Bench bench(seed);
  bench.reset(5);

  const std::vector<std::pair<const char*, std::function<void()>>> groups = {
      {"operand_lengths", [&] { group_operand_lengths(bench); }},
      {"result_lengths", [&] { group_result_lengths(bench); }},
      {"length_check", [&] { group_length_check(bench); }},
      {"descriptors", [&] { group_descriptors(bench); }},
      {"errors", [&] { group_errors(bench); }},
      {"wipes", [&] { group_wipes(bench); }},
      {"scan_refusal", [&] { group_scan_refusal(bench); }},
      {"cancel", [&] { group_cancel(bench); }},
      {"outstanding", [&] { group_outstanding(bench); }},
      {"throughput", [&] { group_throughput(bench); }},
      {"latency", [&] { group_latency(bench); }},
      {"random_mix", [&] { group_random_mix(bench, mix, false); }},
      {"starved_mix", [&] { group_random_mix(bench, mix / 4, true); }},
      {"reset", [&] { group_reset(bench); }},
  };

  for (const auto& group : groups) {
    g_group = group.first;
    g_group_failures = 0;
    int failures = g_failures;
    int before = bench.completed();
    uint64_t start = bench.cycle();
    bench.start_count();
    group.second();
    std::printf("  %-16s %5d commands %8llu cycles %s\n", group.first, bench.completed() - before,
                (unsigned long long)(bench.cycle() - start),
                g_failures == failures ? "ok" : "FAILED");
  }

#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
#endif

  if (g_failures != 0) {
    std::printf("FAIL %s: %d check(s) failed (seed %llu)\n", g_test.c_str(), g_failures,
                (unsigned long long)seed);
    return 1;
  }
  std::printf("PASS %s\n", g_test.c_str());
  return 0;
}
