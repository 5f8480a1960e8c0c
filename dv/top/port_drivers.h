// =============================================================================
// port_drivers.h : register, key-load and entropy port drivers
// =============================================================================

#ifndef PORT_DRIVERS_H
#define PORT_DRIVERS_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "tb_util.h"

namespace tb {

// =============================================================================
// AXI4-Lite manager
// =============================================================================

struct AxilManagerPins {
  bool aw_valid = false;
  uint32_t aw_addr = 0;
  bool w_valid = false;
  uint32_t w_data = 0;
  uint8_t w_strb = 0;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_addr = 0;
  bool r_ready = false;
};

struct AxilSubordinatePins {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint8_t b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_data = 0;
  uint8_t r_resp = 0;
};

class AxilDriver {
 public:
  struct Config {
    unsigned aw_delay_max = 0;  // cycles before AW or W valid, drawn apart
    unsigned w_delay_max = 0;
    unsigned ar_delay_max = 0;
    double b_ready_chance = 1.0;
    double r_ready_chance = 1.0;
  };

  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xf;
    bool done = false;
    uint8_t resp = 0;
    uint64_t start_cycle = 0;  // first cycle with a valid raised
    uint64_t aw_cycle = 0;     // handshakes
    uint64_t w_cycle = 0;
    uint64_t ar_cycle = 0;
    uint64_t end_cycle = 0;  // B or R handshake
  };

  explicit AxilDriver(Rng& rng) : rng_(rng) {}

  Config config;

  size_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xf);
  size_t read(uint32_t addr);
  const Op& op(size_t handle) const { return ops_[handle]; }
  bool idle() const { return writes_.empty() && reads_.empty(); }

  void drive(AxilManagerPins& pins, uint64_t cycle);
  void sample(const AxilSubordinatePins& pins, uint64_t cycle);
  void reset();

  const std::vector<std::string>& violations() const { return violations_; }

 private:
  struct Progress {
    size_t handle = 0;
    bool started = false;
    uint64_t aw_at = 0;
    uint64_t w_at = 0;
    bool aw_done = false;
    bool w_done = false;
  };

  Rng& rng_;
  std::deque<Op> ops_;
  std::deque<Progress> writes_;
  std::deque<Progress> reads_;
  bool b_ready_ = false;
  bool r_ready_ = false;
  AxilManagerPins last_pins_;
  bool b_seen_ = false;
  uint8_t b_resp_seen_ = 0;
  bool r_seen_ = false;
  uint32_t r_data_seen_ = 0;
  uint8_t r_resp_seen_ = 0;
  std::vector<std::string> violations_;
};

// =============================================================================
// Key-load port
// =============================================================================

struct KeyPins {
  bool valid = false;
  uint64_t data = 0;
  uint8_t slot = 0;
  bool last = false;
};

class KeyDriver {
 public:
  explicit KeyDriver(Rng& rng) : rng_(rng) {}

  double gap = 0.0;  // chance of an idle cycle between beats

  // Header beat then data beats, the last one marked
  void load(unsigned slot, const std::vector<uint64_t>& beats);
  bool idle() const { return beats_.empty(); }
  uint64_t accepted_beats() const { return accepted_; }

  void drive(KeyPins& pins);
  void sample(bool ready);
  void reset() {
    beats_.clear();
    presenting_ = false;
  }

 private:
  struct Beat {
    uint64_t data;
    uint8_t slot;
    bool last;
  };
  Rng& rng_;
  std::deque<Beat> beats_;
  bool presenting_ = false;
  uint64_t accepted_ = 0;
};

// =============================================================================
// Entropy source
// =============================================================================

struct EntropyPins {
  bool valid = false;
  uint64_t data = 0;
  bool health_fail = false;
};

class EntropySource {
 public:
  struct Word {
    uint64_t data;
    bool health_fail;
    uint64_t cycle;
  };

  explicit EntropySource(uint64_t seed) : words_(seed) {}

  bool enabled = true;
  double stall = 0.0;             // chance of no word in a cycle
  double fail_chance = 0.0;       // chance that a word carries the health flag
  std::set<uint64_t> fail_words;  // ordinal numbers of flagged words
  std::optional<uint64_t> constant;  // every word this value when set

  const std::vector<Word>& accepted() const { return accepted_; }

  void drive(EntropyPins& pins);
  void sample(bool ready, uint64_t cycle);
  // A word drawn before the reset is dropped, so the next one follows the
  // settings of the time
  void reset() {
    presenting_ = false;
    prepared_ = false;
  }

 private:
  void prepare();

  Rng words_;
  bool presenting_ = false;
  bool prepared_ = false;
  Word current_{};
  std::vector<Word> accepted_;
};

}  // namespace tb

#endif  // PORT_DRIVERS_H
