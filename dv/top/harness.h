// =============================================================================
// harness.h : top-level clock, reset, ports and watchdog
// =============================================================================

#ifndef HARNESS_H
#define HARNESS_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "host_memory.h"
#include "port_drivers.h"
#include "port_trace.h"
#include "pri_model.h"
#include "tb_util.h"

class VerilatedContext;
class Vprimrose_pka;

namespace tb {

// =============================================================================
// Register map
// =============================================================================

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kWatchdog = 0x018;
constexpr uint32_t kWidth = 0x01c;
constexpr uint32_t kSlotStatus = 0x020;
constexpr uint32_t kSlotClear = 0x024;
constexpr uint32_t kErrInfo = 0x028;
constexpr uint32_t kErrCount = 0x02c;
constexpr uint32_t kKeyStatus = 0x030;
constexpr uint32_t kSlotGrant = 0x040;
constexpr uint32_t kRingBase = 0x100;
constexpr uint32_t kRingStride = 0x40;

constexpr uint32_t kSqBaseLo = 0x00;
constexpr uint32_t kSqBaseHi = 0x04;
constexpr uint32_t kCqBaseLo = 0x08;
constexpr uint32_t kCqBaseHi = 0x0c;
constexpr uint32_t kSize = 0x10;
constexpr uint32_t kCtrl = 0x14;
constexpr uint32_t kWeight = 0x18;
constexpr uint32_t kSqTail = 0x1c;
constexpr uint32_t kSqHead = 0x20;
constexpr uint32_t kCqTail = 0x24;
constexpr uint32_t kCqHead = 0x28;
constexpr uint32_t kRingStatus = 0x2c;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlResetIndex = 1u << 2;

constexpr uint32_t kIrqJobFault = 1u << 8;
constexpr uint32_t kIrqKeyLoadError = 1u << 9;
constexpr uint32_t kIrqAlarm = 1u << 10;

constexpr uint32_t kIdValue = 0x50524b41;
constexpr uint32_t kVersionValue = 0x00010000;

inline uint32_t ring(unsigned ring, uint32_t offset) {
  return kRingBase + kRingStride * ring + offset;
}
}  // namespace reg

// =============================================================================
// Harness
// =============================================================================

class Harness : public pri::HostView {
 public:
  Harness(int argc, char** argv, uint64_t seed);
  ~Harness() override;

  // Host memory as the model reads it
  uint8_t read(uint64_t addr) const override { return mem.peek(addr); }
  bool read_error(uint64_t addr) const override { return mem.read_error(addr); }
  bool write_error(uint64_t addr) const override { return mem.write_error(addr); }

  VerilatedContext* context() const { return context_.get(); }

  // Clock
  void step(uint64_t count = 1);
  uint64_t cycle() const { return cycle_; }
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }
  void wait(const std::function<bool()>& done, uint64_t bound, const std::string& what);

  // Reset: assert drops every transfer in the models, release starts the
  // first cycle after reset
  void assert_reset();
  void release_reset();
  void reset(unsigned cycles = 8);
  void wait_ready(uint64_t bound = 20000);

  // Registers, blocking
  uint32_t reg_read(uint32_t addr, uint8_t* resp = nullptr);
  uint8_t reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xf);
  void mirror_write(uint32_t addr, uint32_t data) { model.write_reg(addr, data); }

  // Key load through the port, mirrored into the model
  bool key_load(unsigned slot, const std::vector<uint64_t>& beats, uint64_t bound = 20000);

  // Interrupt outputs
  uint8_t irq_ring() const;
  bool irq_error() const;
  bool key_ready() const;
  bool ent_ready() const;

  // Failures that do not stop the test at once; the test fails at its end
  void defer_failure(const std::string& key, const std::string& text);
  const std::vector<std::string>& deferred() const { return deferred_; }

  // Called once a cycle after the outputs settle, before the clock edge
  std::vector<std::function<void(uint64_t)>> monitors;

  Rng rng;
  HostMemory mem;
  AxilDriver axil;
  KeyDriver key;
  EntropySource ent;
  pri::Model model;

 private:
  void drive_inputs();
  void sample_outputs();
  void check_reset_outputs();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vprimrose_pka> dut_;
  std::unique_ptr<PortTrace> trace_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 20000000;
  bool reset_n_ = false;
  unsigned resets_ = 0;
  std::vector<std::string> deferred_;
  std::vector<std::string> deferred_keys_;
};

// =============================================================================
// Child processes
// =============================================================================

// Forks, runs `body` in the child and hands its bytes to the parent through a
// pipe. The child leaves with _exit, so nothing of the parent's is flushed or
// destroyed twice, and an exception that escapes `body` ends it as a failure.
// The parent goes on from the state of the fork. Returns false when the child
// ended without delivering its bytes.
bool run_child_bytes(const std::function<std::string()>& body, std::string& bytes);

}  // namespace tb

#endif  // HARNESS_H
