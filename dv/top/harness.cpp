// =============================================================================
// harness.cpp : top-level clock, reset, ports and watchdog
// =============================================================================

#include "harness.h"

#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <cstdarg>
#include <cstdio>
#include <cstring>

#include "Vprimrose_pka.h"
#include "verilated.h"

namespace tb {

// =============================================================================
// Helpers
// =============================================================================

std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

void fail(const std::string& reason) { throw TestFailure(reason); }

std::string hex(const std::vector<uint8_t>& bytes, size_t limit) {
  std::string out;
  for (size_t i = 0; i < bytes.size() && i < limit; ++i) out += format("%02x", bytes[i]);
  if (bytes.size() > limit) out += format("..(%zu bytes)", bytes.size());
  return out;
}

// =============================================================================
// Construction
// =============================================================================

Harness::Harness(int argc, char** argv, uint64_t seed)
    : rng(seed), mem(rng), axil(rng), key(rng), ent(seed ^ 0x5eed0e47ULL) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
#ifdef TOP_FAULT
  // A flipped bit may break an RTL invariant on purpose
  context_->assertOn(false);
#endif
  dut_ = std::make_unique<Vprimrose_pka>(context_.get(), "primrose_pka");
  // Port trace for the comparison of two RTL versions, +trace=FILE
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+trace=", 7)) {
      trace_ = std::make_unique<PortTrace>(argv[i] + 7, *dut_);
    }
  }
  // Start with reset released so that the first assertion is a falling edge,
  // which the asynchronous reset of every register needs to act
  reset_n_ = true;
  dut_->clk_i = 0;
  drive_inputs();
  dut_->eval();
  reset_n_ = false;
}

Harness::~Harness() {
  if (trace_) trace_->finish(cycle_);
  dut_->final();
}

// =============================================================================
// Ports
// =============================================================================

void Harness::drive_inputs() {
  AxiSubordinatePins axi;
  AxilManagerPins axil_pins;
  KeyPins key_pins;
  EntropyPins ent_pins;
  // Managers keep every valid low while the block is in reset
  if (reset_n_) {
    mem.drive(axi, cycle_);
    axil.drive(axil_pins, cycle_);
    key.drive(key_pins);
    ent.drive(ent_pins);
  }

  dut_->m_axi_awready = axi.aw_ready;
  dut_->m_axi_wready = axi.w_ready;
  dut_->m_axi_bvalid = axi.b_valid;
  dut_->m_axi_bid = axi.b_id;
  dut_->m_axi_bresp = axi.b_resp;
  dut_->m_axi_arready = axi.ar_ready;
  dut_->m_axi_rvalid = axi.r_valid;
  dut_->m_axi_rid = axi.r_id;
  dut_->m_axi_rresp = axi.r_resp;
  dut_->m_axi_rlast = axi.r_last;
  for (unsigned word = 0; word < 4; ++word) {
    dut_->m_axi_rdata[word] = uint32_t(load_le(&axi.r_data[4 * word], 4));
  }

  dut_->s_axil_awvalid = axil_pins.aw_valid;
  dut_->s_axil_awaddr = axil_pins.aw_addr;
  dut_->s_axil_awprot = 0;
  dut_->s_axil_wvalid = axil_pins.w_valid;
  dut_->s_axil_wdata = axil_pins.w_data;
  dut_->s_axil_wstrb = axil_pins.w_strb;
  dut_->s_axil_bready = axil_pins.b_ready;
  dut_->s_axil_arvalid = axil_pins.ar_valid;
  dut_->s_axil_araddr = axil_pins.ar_addr;
  dut_->s_axil_arprot = 0;
  dut_->s_axil_rready = axil_pins.r_ready;

  dut_->key_valid_i = key_pins.valid;
  dut_->key_data_i = key_pins.data;
  dut_->key_slot_i = key_pins.slot;
  dut_->key_last_i = key_pins.last;

  dut_->ent_valid_i = ent_pins.valid;
  dut_->ent_data_i = ent_pins.data;
  dut_->ent_health_fail_i = ent_pins.health_fail;

  dut_->rst_ni = reset_n_;
}

void Harness::sample_outputs() {
  AxiManagerPins axi;
  axi.aw_valid = dut_->m_axi_awvalid;
  axi.aw = {uint8_t(dut_->m_axi_awid),   uint64_t(dut_->m_axi_awaddr), uint8_t(dut_->m_axi_awlen),
            uint8_t(dut_->m_axi_awsize), uint8_t(dut_->m_axi_awburst), uint8_t(dut_->m_axi_awcache),
            uint8_t(dut_->m_axi_awprot)};
  axi.w_valid = dut_->m_axi_wvalid;
  for (unsigned word = 0; word < 4; ++word) {
    store_le(&axi.w_data[4 * word], dut_->m_axi_wdata[word], 4);
  }
  axi.w_strb = uint16_t(dut_->m_axi_wstrb);
  axi.w_last = dut_->m_axi_wlast;
  axi.b_ready = dut_->m_axi_bready;
  axi.ar_valid = dut_->m_axi_arvalid;
  axi.ar = {uint8_t(dut_->m_axi_arid),   uint64_t(dut_->m_axi_araddr), uint8_t(dut_->m_axi_arlen),
            uint8_t(dut_->m_axi_arsize), uint8_t(dut_->m_axi_arburst), uint8_t(dut_->m_axi_arcache),
            uint8_t(dut_->m_axi_arprot)};
  axi.r_ready = dut_->m_axi_rready;

  AxilSubordinatePins axil_pins;
  axil_pins.aw_ready = dut_->s_axil_awready;
  axil_pins.w_ready = dut_->s_axil_wready;
  axil_pins.b_valid = dut_->s_axil_bvalid;
  axil_pins.b_resp = dut_->s_axil_bresp;
  axil_pins.ar_ready = dut_->s_axil_arready;
  axil_pins.r_valid = dut_->s_axil_rvalid;
  axil_pins.r_data = dut_->s_axil_rdata;
  axil_pins.r_resp = dut_->s_axil_rresp;

  if (!reset_n_) {
    check_reset_outputs();
    return;
  }
  mem.sample(axi, cycle_);
  axil.sample(axil_pins, cycle_);
  key.sample(dut_->key_ready_o);
  ent.sample(dut_->ent_ready_o, cycle_);
}

// No port may accept a transfer and no AXI transaction may start in reset.
// A breach is reported at the end of the test so that the rest still runs.
void Harness::check_reset_outputs() {
  auto check = [&](bool ok, const char* what) {
    if (!ok) {
      defer_failure(
          std::string(what) + (resets_ > 1 ? " later" : " first"),
          format("cycle %llu: %s in reset %u", (unsigned long long)cycle_, what, resets_));
    }
  };
  check(!dut_->s_axil_awready, "s_axil_awready high");
  check(!dut_->s_axil_wready, "s_axil_wready high");
  check(!dut_->s_axil_arready, "s_axil_arready high");
  check(!dut_->key_ready_o, "key_ready_o high");
  check(!dut_->ent_ready_o, "ent_ready_o high");
  check(!dut_->m_axi_awvalid && !dut_->m_axi_wvalid && !dut_->m_axi_arvalid,
        "AXI manager valid high");
  check(!dut_->s_axil_bvalid && !dut_->s_axil_rvalid, "register response valid high");
  check(!dut_->irq_ring_o && !dut_->irq_error_o, "interrupt output high");
}

void Harness::defer_failure(const std::string& key, const std::string& text) {
  for (const auto& seen : deferred_keys_) {
    if (seen == key) return;
  }
  deferred_keys_.push_back(key);
  deferred_.push_back(text);
  if (deferred_.size() <= 20) std::printf("deferred failure: %s\n", text.c_str());
}

uint8_t Harness::irq_ring() const { return uint8_t(dut_->irq_ring_o); }
bool Harness::irq_error() const { return dut_->irq_error_o; }
bool Harness::key_ready() const { return dut_->key_ready_o; }
bool Harness::ent_ready() const { return dut_->ent_ready_o; }

// =============================================================================
// Clock
// =============================================================================

void Harness::step(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) {
    if (cycle_ >= cycle_limit_) {
      fail(format("cycle watchdog: test ran past %llu cycles", (unsigned long long)cycle_limit_));
    }

    drive_inputs();
    dut_->clk_i = 0;
    dut_->eval();
    context_->timeInc(1);
    if (trace_) trace_->sample(cycle_);
    sample_outputs();
    for (auto& monitor : monitors) monitor(cycle_);

    if (!mem.violations().empty()) fail("AXI manager rule: " + mem.violations().front());
    if (!axil.violations().empty()) fail("register port rule: " + axil.violations().front());

    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->gotError()) {
      fail(format("RTL assertion failed at cycle %llu", (unsigned long long)cycle_));
    }
    if (context_->gotFinish()) fail("RTL called $finish or $stop");
    ++cycle_;
  }
}

void Harness::wait(const std::function<bool()>& done, uint64_t bound, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= bound) {
      fail(format("watchdog: %s did not finish within %llu cycles", what.c_str(),
                  (unsigned long long)bound));
    }
    step();
  }
}

// =============================================================================
// Reset
// =============================================================================

void Harness::assert_reset() {
  reset_n_ = false;
  ++resets_;
  mem.reset();
  axil.reset();
  key.reset();
  ent.reset();
  model.reset();
  dut_->rst_ni = 0;
  dut_->eval();
}

void Harness::release_reset() { reset_n_ = true; }

void Harness::reset(unsigned cycles) {
  assert_reset();
  step(cycles);
  release_reset();
}

void Harness::wait_ready(uint64_t bound) {
  uint64_t start = cycle_;
  while ((reg_read(reg::kStatus) & 1) == 0) {
    if (cycle_ - start >= bound) {
      fail(format("watchdog: STATUS.READY not set within %llu cycles of reset",
                  (unsigned long long)bound));
    }
    step(16);
  }
}

// =============================================================================
// Registers and keys
// =============================================================================

uint32_t Harness::reg_read(uint32_t addr, uint8_t* resp) {
  size_t handle = axil.read(addr);
  wait([&] { return axil.op(handle).done; }, 2000, format("register read of %03x", addr));
  if (resp) *resp = axil.op(handle).resp;
  return axil.op(handle).data;
}

uint8_t Harness::reg_write(uint32_t addr, uint32_t data, uint8_t strb) {
  size_t handle = axil.write(addr, data, strb);
  wait([&] { return axil.op(handle).done; }, 2000, format("register write of %03x", addr));
  uint8_t resp = axil.op(handle).resp;
  if (resp == kRespOkay) model.write_reg(addr, data);
  return resp;
}

bool Harness::key_load(unsigned slot, const std::vector<uint64_t>& beats, uint64_t bound) {
  key.load(slot, beats);
  wait([&] { return key.idle(); }, bound, format("key load into slot %u", slot));
  step(8);
  return model.key_load(slot, beats);
}

// =============================================================================
// Child processes
// =============================================================================

bool run_child_bytes(const std::function<std::string()>& body, std::string& bytes) {
  std::fflush(stdout);
  int ends[2];
  TB_CHECK(pipe(ends) == 0, "no pipe for a child process");
  pid_t child = fork();
  TB_CHECK(child >= 0, "fork of a child process failed");

  if (child == 0) {
    close(ends[0]);
    std::string out;
    try {
      out = body();
    } catch (...) {
      std::fflush(stdout);
      _exit(1);
    }
    std::fflush(stdout);
    const char* at = out.data();
    size_t left = out.size();
    while (left) {
      ssize_t written = write(ends[1], at, left);
      if (written < 0 && errno == EINTR) continue;
      if (written <= 0) _exit(1);
      at += written;
      left -= size_t(written);
    }
    _exit(0);
  }

  close(ends[1]);
  bytes.clear();
  char buffer[4096];
  for (;;) {
    ssize_t got = read(ends[0], buffer, sizeof buffer);
    if (got < 0 && errno == EINTR) continue;
    if (got <= 0) break;
    bytes.append(buffer, size_t(got));
  }
  close(ends[0]);
  int status = 0;
  while (waitpid(child, &status, 0) < 0 && errno == EINTR) continue;
  return WIFEXITED(status) && WEXITSTATUS(status) == 0;
}

}  // namespace tb
