// =============================================================================
// host_memory.h : AXI4 subordinate with sparse host memory
// =============================================================================

#ifndef HOST_MEMORY_H
#define HOST_MEMORY_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_util.h"

namespace tb {

// =============================================================================
// Pins
// =============================================================================

struct AxiAddress {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  bool operator==(const AxiAddress& other) const {
    return id == other.id && addr == other.addr && len == other.len && size == other.size &&
           burst == other.burst && cache == other.cache && prot == other.prot;
  }
};

// Manager outputs, sampled after the combinational settle
struct AxiManagerPins {
  bool aw_valid = false;
  AxiAddress aw;
  bool w_valid = false;
  std::array<uint8_t, 16> w_data{};
  uint16_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  AxiAddress ar;
  bool r_ready = false;
};

// Subordinate outputs, driven before the settle
struct AxiSubordinatePins {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint8_t b_id = 0;
  uint8_t b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint8_t r_id = 0;
  std::array<uint8_t, 16> r_data{};
  uint8_t r_resp = 0;
  bool r_last = false;
};

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;

// =============================================================================
// Host memory
// =============================================================================

class HostMemory {
 public:
  struct Config {
    unsigned latency_min = 100;  // AR or last W beat to first R beat or B
    unsigned latency_max = 100;
    double aw_stall = 0.0;  // chance per cycle that a ready is low
    double w_stall = 0.0;
    double ar_stall = 0.0;
    double r_gap = 0.0;  // chance per cycle that a due beat is held back
    double b_gap = 0.0;
    bool per_id_order = false;  // otherwise every response in acceptance order
    unsigned max_reads = 8;     // the manager's limits, checked
    unsigned max_writes = 4;
  };

  struct WriteBurst {
    uint64_t addr = 0;
    unsigned beats = 0;
    uint64_t accept_cycle = 0;  // AW handshake
    uint64_t data_cycle = 0;    // last W beat
    uint8_t resp = kRespOkay;
    std::vector<uint8_t> data;  // beats * 16 bytes
    std::vector<bool> strobe;   // one per byte
  };

  struct ReadBurst {
    AxiAddress ar;
    uint64_t accept_cycle = 0;
    uint64_t due_cycle = 0;
    unsigned next_beat = 0;
    uint64_t last_cycle = 0;  // last R beat, 0 while in flight
    size_t log_index = 0;
  };

  struct Range {
    uint64_t low = 0;
    uint64_t high = 0;  // exclusive
    uint8_t resp = kRespSlverr;
  };

  explicit HostMemory(Rng& rng) : rng_(rng) {}

  Config config;

  // Storage, outside the AXI port
  uint8_t peek(uint64_t addr) const;
  std::vector<uint8_t> peek(uint64_t addr, size_t count) const;
  void poke(uint64_t addr, const std::vector<uint8_t>& bytes);
  void poke(uint64_t addr, const uint8_t* bytes, size_t count);
  void fill(uint64_t addr, size_t count, uint8_t value);

  // Error responses by address range, reads and writes apart
  void add_read_error(uint64_t low, uint64_t high, uint8_t resp = kRespSlverr);
  void add_write_error(uint64_t low, uint64_t high, uint8_t resp = kRespSlverr);
  void clear_errors();
  bool read_error(uint64_t addr) const;  // beat of this byte answers an error
  bool write_error(uint64_t addr) const;

  // Every write burst that reached the port, committed or refused
  const std::vector<WriteBurst>& write_log() const { return write_log_; }
  // Every read burst accepted on AR, in acceptance order
  const std::vector<ReadBurst>& read_log() const { return read_log_; }
  // Committed writes that touched [low, high), and of them those with a nonzero byte
  bool written(uint64_t low, uint64_t high) const;
  bool written_nonzero(uint64_t low, uint64_t high) const;

  // B responses of bursts in [low, high) are held until released
  void hold_b(uint64_t low, uint64_t high);
  void release_b(uint64_t at_cycle);
  bool b_held_waiting() const;

  // Called for each burst when its last W beat has arrived
  std::function<void(const WriteBurst&)> on_write;

  // Cycle interface
  void drive(AxiSubordinatePins& pins, uint64_t cycle);
  void sample(const AxiManagerPins& pins, uint64_t cycle);
  void reset();

  // Protocol violations seen at the port (empty when clean)
  const std::vector<std::string>& violations() const { return violations_; }
  bool idle() const;
  unsigned reads_outstanding() const { return unsigned(reads_.size()); }
  unsigned writes_outstanding() const { return writes_out_; }
  unsigned peak_reads() const { return peak_reads_; }
  unsigned peak_writes() const { return peak_writes_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }

 private:
  struct PendingB {
    uint8_t id = 0;
    uint8_t resp = kRespOkay;
    uint64_t due_cycle = 0;
    bool held = false;
  };

  void check_address(const AxiAddress& ax, const char* channel);
  void pair_writes(uint64_t cycle);
  unsigned latency();
  uint8_t range_resp(const std::vector<Range>& ranges, uint64_t low, uint64_t high) const;
  void violation(const std::string& text);

  Rng& rng_;
  std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;
  std::vector<Range> read_errors_;
  std::vector<Range> write_errors_;
  std::vector<WriteBurst> write_log_;
  std::vector<ReadBurst> read_log_;
  std::vector<std::string> violations_;

  // Write side
  std::deque<std::pair<AxiAddress, uint64_t>> aw_queue_;
  struct WBeat {
    std::array<uint8_t, 16> data;
    uint16_t strb;
    bool last;
  };
  std::deque<WBeat> w_queue_;
  std::deque<PendingB> b_queue_;
  bool b_active_ = false;
  unsigned writes_out_ = 0;
  uint64_t hold_low_ = 0;
  uint64_t hold_high_ = 0;
  uint64_t release_cycle_ = UINT64_MAX;
  bool releasing_ = false;

  // Read side
  std::deque<ReadBurst> reads_;
  int r_current_ = -1;  // index into reads_ being returned
  bool r_active_ = false;

  // Handshake stability
  bool last_aw_pending_ = false;
  AxiAddress last_aw_;
  bool last_ar_pending_ = false;
  AxiAddress last_ar_;
  bool last_w_pending_ = false;
  std::array<uint8_t, 16> last_w_data_{};
  uint16_t last_w_strb_ = 0;
  bool last_w_last_ = false;

  // Ready levels driven this cycle
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  uint64_t last_cycle_ = 0;

  unsigned peak_reads_ = 0;
  unsigned peak_writes_ = 0;
  uint64_t read_bursts_ = 0;
  uint64_t write_bursts_ = 0;
};

}  // namespace tb

#endif  // HOST_MEMORY_H
