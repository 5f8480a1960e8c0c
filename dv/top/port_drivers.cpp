// =============================================================================
// port_drivers.cpp : register, key-load and entropy port drivers
// =============================================================================

#include "port_drivers.h"

namespace tb {

// =============================================================================
// AXI4-Lite manager
// =============================================================================

size_t AxilDriver::write(uint32_t addr, uint32_t data, uint8_t strb) {
  Op op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  ops_.push_back(op);
  Progress progress;
  progress.handle = ops_.size() - 1;
  writes_.push_back(progress);
  return progress.handle;
}

size_t AxilDriver::read(uint32_t addr) {
  Op op;
  op.addr = addr;
  ops_.push_back(op);
  Progress progress;
  progress.handle = ops_.size() - 1;
  reads_.push_back(progress);
  return progress.handle;
}

void AxilDriver::reset() {
  for (auto& progress : writes_) ops_[progress.handle].done = true;
  for (auto& progress : reads_) ops_[progress.handle].done = true;
  writes_.clear();
  reads_.clear();
  b_seen_ = r_seen_ = false;
}

void AxilDriver::drive(AxilManagerPins& pins, uint64_t cycle) {
  pins = AxilManagerPins{};

  // Write address and data, each after its own delay
  if (!writes_.empty()) {
    Progress& progress = writes_.front();
    Op& op = ops_[progress.handle];
    if (!progress.started) {
      progress.started = true;
      progress.aw_at = cycle + rng_.range(0, config.aw_delay_max);
      progress.w_at = cycle + rng_.range(0, config.w_delay_max);
      op.start_cycle = std::min(progress.aw_at, progress.w_at);
    }
    pins.aw_valid = !progress.aw_done && cycle >= progress.aw_at;
    pins.aw_addr = op.addr;
    pins.w_valid = !progress.w_done && cycle >= progress.w_at;
    pins.w_data = op.data;
    pins.w_strb = op.strb;
  }

  // Read address
  if (!reads_.empty()) {
    Progress& progress = reads_.front();
    Op& op = ops_[progress.handle];
    if (!progress.started) {
      progress.started = true;
      progress.aw_at = cycle + rng_.range(0, config.ar_delay_max);
      op.start_cycle = progress.aw_at;
    }
    pins.ar_valid = !progress.aw_done && cycle >= progress.aw_at;
    pins.ar_addr = op.addr;
  }

  b_ready_ = rng_.chance(config.b_ready_chance);
  r_ready_ = rng_.chance(config.r_ready_chance);
  pins.b_ready = b_ready_;
  pins.r_ready = r_ready_;
  last_pins_ = pins;
}

void AxilDriver::sample(const AxilSubordinatePins& pins, uint64_t cycle) {
  // Address and data handshakes
  if (!writes_.empty()) {
    Progress& progress = writes_.front();
    Op& op = ops_[progress.handle];
    if (last_pins_.aw_valid && pins.aw_ready) {
      progress.aw_done = true;
      op.aw_cycle = cycle;
    }
    if (last_pins_.w_valid && pins.w_ready) {
      progress.w_done = true;
      op.w_cycle = cycle;
    }
  }
  if (!reads_.empty() && last_pins_.ar_valid && pins.ar_ready) {
    reads_.front().aw_done = true;
    ops_[reads_.front().handle].ar_cycle = cycle;
  }

  // Write response
  if (b_seen_ && (!pins.b_valid || pins.b_resp != b_resp_seen_)) {
    violations_.push_back(format("cycle %llu: register B dropped or changed before ready",
                                 (unsigned long long)cycle));
  }
  b_seen_ = false;
  if (pins.b_valid) {
    bool expected = !writes_.empty() && writes_.front().aw_done && writes_.front().w_done;
    if (!expected) {
      violations_.push_back(
          format("cycle %llu: register B without a write", (unsigned long long)cycle));
    } else if (b_ready_) {
      Op& op = ops_[writes_.front().handle];
      op.resp = pins.b_resp;
      op.end_cycle = cycle;
      op.done = true;
      writes_.pop_front();
    } else {
      b_seen_ = true;
      b_resp_seen_ = pins.b_resp;
    }
  }

  // Read data
  if (r_seen_ && (!pins.r_valid || pins.r_data != r_data_seen_ || pins.r_resp != r_resp_seen_)) {
    violations_.push_back(format("cycle %llu: register R dropped or changed before ready",
                                 (unsigned long long)cycle));
  }
  r_seen_ = false;
  if (pins.r_valid) {
    bool expected = !reads_.empty() && reads_.front().aw_done;
    if (!expected) {
      violations_.push_back(
          format("cycle %llu: register R without a read", (unsigned long long)cycle));
    } else if (r_ready_) {
      Op& op = ops_[reads_.front().handle];
      op.data = pins.r_data;
      op.resp = pins.r_resp;
      op.end_cycle = cycle;
      op.done = true;
      reads_.pop_front();
    } else {
      r_seen_ = true;
      r_data_seen_ = pins.r_data;
      r_resp_seen_ = pins.r_resp;
    }
  }
}

// =============================================================================
// Key-load port
// =============================================================================

void KeyDriver::load(unsigned slot, const std::vector<uint64_t>& beats) {
  for (size_t i = 0; i < beats.size(); ++i) {
    beats_.push_back({beats[i], uint8_t(slot & 15), i + 1 == beats.size()});
  }
}

void KeyDriver::drive(KeyPins& pins) {
  if (!presenting_ && !beats_.empty() && !rng_.chance(gap)) presenting_ = true;
  pins.valid = presenting_;
  if (presenting_) {
    pins.data = beats_.front().data;
    pins.slot = beats_.front().slot;
    pins.last = beats_.front().last;
  } else {
    // Idle payload is random so that nothing is read from it
    pins.data = rng_.next();
    pins.slot = uint8_t(rng_.next() & 15);
    pins.last = rng_.next() & 1;
  }
}

void KeyDriver::sample(bool ready) {
  if (presenting_ && ready) {
    ++accepted_;
    beats_.pop_front();
    presenting_ = false;
  }
}

// =============================================================================
// Entropy source
// =============================================================================

void EntropySource::prepare() {
  if (prepared_) return;
  uint64_t ordinal = accepted_.size();
  current_.data = words_.next();
  if (constant) current_.data = *constant;
  current_.health_fail = fail_words.count(ordinal) != 0 || words_.chance(fail_chance);
  prepared_ = true;
}

void EntropySource::drive(EntropyPins& pins) {
  if (!presenting_ && enabled && !words_.chance(stall)) presenting_ = true;
  prepare();
  pins.valid = presenting_;
  pins.data = current_.data;
  pins.health_fail = presenting_ && current_.health_fail;
}

void EntropySource::sample(bool ready, uint64_t cycle) {
  if (presenting_ && ready) {
    current_.cycle = cycle;
    accepted_.push_back(current_);
    prepared_ = false;
    presenting_ = false;
  }
}

}  // namespace tb
