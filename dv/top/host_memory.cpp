// =============================================================================
// host_memory.cpp : AXI4 subordinate with sparse host memory
// =============================================================================

#include "host_memory.h"

#include <algorithm>

namespace tb {

// =============================================================================
// Storage
// =============================================================================

uint8_t HostMemory::peek(uint64_t addr) const {
  auto page = pages_.find(addr >> 12);
  return page == pages_.end() ? 0 : page->second[addr & 0xfff];
}

std::vector<uint8_t> HostMemory::peek(uint64_t addr, size_t count) const {
  std::vector<uint8_t> out(count);
  for (size_t i = 0; i < count; ++i) out[i] = peek(addr + i);
  return out;
}

void HostMemory::poke(uint64_t addr, const uint8_t* bytes, size_t count) {
  for (size_t i = 0; i < count; ++i) {
    auto& page = pages_[(addr + i) >> 12];
    page[(addr + i) & 0xfff] = bytes[i];
  }
}

void HostMemory::poke(uint64_t addr, const std::vector<uint8_t>& bytes) {
  poke(addr, bytes.data(), bytes.size());
}

void HostMemory::fill(uint64_t addr, size_t count, uint8_t value) {
  for (size_t i = 0; i < count; ++i) pages_[(addr + i) >> 12][(addr + i) & 0xfff] = value;
}

// =============================================================================
// Error ranges
// =============================================================================

void HostMemory::add_read_error(uint64_t low, uint64_t high, uint8_t resp) {
  read_errors_.push_back({low, high, resp});
}

void HostMemory::add_write_error(uint64_t low, uint64_t high, uint8_t resp) {
  write_errors_.push_back({low, high, resp});
}

void HostMemory::clear_errors() {
  read_errors_.clear();
  write_errors_.clear();
}

uint8_t HostMemory::range_resp(const std::vector<Range>& ranges, uint64_t low,
                               uint64_t high) const {
  for (const auto& range : ranges) {
    if (low < range.high && range.low < high) return range.resp;
  }
  return kRespOkay;
}

bool HostMemory::read_error(uint64_t addr) const {
  uint64_t beat = addr & ~uint64_t(15);
  return range_resp(read_errors_, beat, beat + 16) != kRespOkay;
}

bool HostMemory::write_error(uint64_t addr) const {
  uint64_t beat = addr & ~uint64_t(15);
  return range_resp(write_errors_, beat, beat + 16) != kRespOkay;
}

// =============================================================================
// Write log
// =============================================================================

bool HostMemory::written(uint64_t low, uint64_t high) const {
  for (const auto& burst : write_log_) {
    if (burst.resp != kRespOkay) continue;
    for (size_t i = 0; i < burst.data.size(); ++i) {
      uint64_t addr = burst.addr + i;
      if (burst.strobe[i] && addr >= low && addr < high) return true;
    }
  }
  return false;
}

bool HostMemory::written_nonzero(uint64_t low, uint64_t high) const {
  for (const auto& burst : write_log_) {
    if (burst.resp != kRespOkay) continue;
    for (size_t i = 0; i < burst.data.size(); ++i) {
      uint64_t addr = burst.addr + i;
      if (burst.strobe[i] && addr >= low && addr < high && burst.data[i] != 0) return true;
    }
  }
  return false;
}

// =============================================================================
// Held write responses
// =============================================================================

void HostMemory::hold_b(uint64_t low, uint64_t high) {
  hold_low_ = low;
  hold_high_ = high;
}

void HostMemory::release_b(uint64_t at_cycle) {
  for (auto& entry : b_queue_) {
    if (entry.held) {
      entry.held = false;
      entry.due_cycle = at_cycle;
    }
  }
  hold_low_ = hold_high_ = 0;
}

bool HostMemory::b_held_waiting() const {
  return std::any_of(b_queue_.begin(), b_queue_.end(), [](const PendingB& b) { return b.held; });
}

// =============================================================================
// Cycle interface
// =============================================================================

unsigned HostMemory::latency() {
  return unsigned(rng_.range(config.latency_min, config.latency_max));
}

void HostMemory::violation(const std::string& text) {
  violations_.push_back(format("cycle %llu: %s", (unsigned long long)last_cycle_, text.c_str()));
}

void HostMemory::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  reads_.clear();
  b_active_ = false;
  r_active_ = false;
  r_current_ = -1;
  writes_out_ = 0;
  last_aw_pending_ = last_ar_pending_ = last_w_pending_ = false;
  hold_low_ = hold_high_ = 0;
}

bool HostMemory::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && b_queue_.empty() && reads_.empty();
}

void HostMemory::check_address(const AxiAddress& ax, const char* channel) {
  if (ax.burst != 1) violation(format("%s burst type %u, INCR expected", channel, ax.burst));
  if (ax.size != 4) violation(format("%s size %u, 16-byte beats expected", channel, ax.size));
  if (ax.len > 15) violation(format("%s length %u beats above 16", channel, ax.len + 1));
  if (ax.addr & 15) {
    violation(format("%s address %llx not 16-byte aligned", channel, (unsigned long long)ax.addr));
  }
  if ((ax.addr & 0xfff) + (uint64_t(ax.len) + 1) * 16 > 4096) {
    violation(format("%s burst at %llx of %u beats crosses 4 KiB", channel,
                     (unsigned long long)ax.addr, ax.len + 1));
  }
  if (ax.cache != 3) violation(format("%s cache %x, 0011 expected", channel, ax.cache));
  if (ax.prot != 0) violation(format("%s prot %x, 000 expected", channel, ax.prot));
  if (ax.id != 0) violation(format("%s id %u, 0 expected", channel, ax.id));
}

void HostMemory::drive(AxiSubordinatePins& pins, uint64_t cycle) {
  // Address and data ready
  aw_ready_ = !rng_.chance(config.aw_stall);
  w_ready_ = !rng_.chance(config.w_stall);
  ar_ready_ = !rng_.chance(config.ar_stall);
  pins.aw_ready = aw_ready_;
  pins.w_ready = w_ready_;
  pins.ar_ready = ar_ready_;

  // Read data
  if (!r_active_ && !reads_.empty() && !rng_.chance(config.r_gap)) {
    std::vector<int> candidates;
    std::vector<uint8_t> ids_seen;
    for (size_t i = 0; i < reads_.size(); ++i) {
      uint8_t id = reads_[i].ar.id;
      bool first_of_id = std::find(ids_seen.begin(), ids_seen.end(), id) == ids_seen.end();
      ids_seen.push_back(id);
      if (!config.per_id_order && i > 0) break;
      if (first_of_id && reads_[i].due_cycle <= cycle) candidates.push_back(int(i));
    }
    if (!candidates.empty()) {
      r_current_ = candidates[rng_.range(0, candidates.size() - 1)];
      r_active_ = true;
    }
  }
  pins.r_valid = r_active_;
  if (r_active_) {
    const ReadBurst& burst = reads_[size_t(r_current_)];
    uint64_t beat_addr = burst.ar.addr + 16 * uint64_t(burst.next_beat);
    pins.r_id = burst.ar.id;
    pins.r_last = burst.next_beat == burst.ar.len;
    pins.r_resp = range_resp(read_errors_, beat_addr, beat_addr + 16);
    for (unsigned i = 0; i < 16; ++i) pins.r_data[i] = peek(beat_addr + i);
  }

  // Write response
  if (!b_active_ && !b_queue_.empty() && !b_queue_.front().held &&
      b_queue_.front().due_cycle <= cycle && !rng_.chance(config.b_gap)) {
    b_active_ = true;
  }
  pins.b_valid = b_active_;
  if (b_active_) {
    pins.b_id = b_queue_.front().id;
    pins.b_resp = b_queue_.front().resp;
  }
}

void HostMemory::sample(const AxiManagerPins& pins, uint64_t cycle) {
  last_cycle_ = cycle;

  // Write address
  if (last_aw_pending_ && (!pins.aw_valid || !(pins.aw == last_aw_))) {
    violation("AW valid dropped or payload changed before ready");
  }
  if (pins.aw_valid && aw_ready_) {
    check_address(pins.aw, "AW");
    aw_queue_.emplace_back(pins.aw, cycle);
    ++writes_out_;
    ++write_bursts_;
    peak_writes_ = std::max(peak_writes_, writes_out_);
    if (writes_out_ > config.max_writes) {
      violation(format("%u write bursts outstanding, limit %u", writes_out_, config.max_writes));
    }
    last_aw_pending_ = false;
  } else {
    last_aw_pending_ = pins.aw_valid;
    last_aw_ = pins.aw;
  }

  // Write data
  if (last_w_pending_ && (!pins.w_valid || pins.w_data != last_w_data_ ||
                          pins.w_strb != last_w_strb_ || pins.w_last != last_w_last_)) {
    violation("W valid dropped or payload changed before ready");
  }
  if (pins.w_valid && w_ready_) {
    w_queue_.push_back({pins.w_data, pins.w_strb, pins.w_last});
    last_w_pending_ = false;
  } else {
    last_w_pending_ = pins.w_valid;
    last_w_data_ = pins.w_data;
    last_w_strb_ = pins.w_strb;
    last_w_last_ = pins.w_last;
  }

  // Read address
  if (last_ar_pending_ && (!pins.ar_valid || !(pins.ar == last_ar_))) {
    violation("AR valid dropped or payload changed before ready");
  }
  if (pins.ar_valid && ar_ready_) {
    check_address(pins.ar, "AR");
    ReadBurst burst;
    burst.ar = pins.ar;
    burst.accept_cycle = cycle;
    burst.due_cycle = cycle + latency();
    if (!config.per_id_order && !reads_.empty()) {
      burst.due_cycle = std::max(burst.due_cycle, reads_.back().due_cycle);
    }
    burst.log_index = read_log_.size();
    read_log_.push_back(burst);
    reads_.push_back(burst);
    ++read_bursts_;
    peak_reads_ = std::max(peak_reads_, unsigned(reads_.size()));
    if (reads_.size() > config.max_reads) {
      violation(format("%zu read bursts outstanding, limit %u", reads_.size(), config.max_reads));
    }
    last_ar_pending_ = false;
  } else {
    last_ar_pending_ = pins.ar_valid;
    last_ar_ = pins.ar;
  }

  // Read data handshake
  if (r_active_ && pins.r_ready) {
    ReadBurst& burst = reads_[size_t(r_current_)];
    if (burst.next_beat == burst.ar.len) {
      read_log_[burst.log_index].last_cycle = cycle;
      reads_.erase(reads_.begin() + r_current_);
    } else {
      ++burst.next_beat;
    }
    r_active_ = false;
    r_current_ = -1;
  }

  // Write response handshake
  if (b_active_ && pins.b_ready) {
    b_queue_.pop_front();
    --writes_out_;
    b_active_ = false;
  }

  pair_writes(cycle);
}

void HostMemory::pair_writes(uint64_t cycle) {
  while (!aw_queue_.empty() && w_queue_.size() >= size_t(aw_queue_.front().first.len) + 1) {
    AxiAddress aw = aw_queue_.front().first;
    unsigned beats = unsigned(aw.len) + 1;
    WriteBurst burst;
    burst.addr = aw.addr;
    burst.beats = beats;
    burst.accept_cycle = aw_queue_.front().second;
    burst.data_cycle = cycle;
    burst.data.resize(16 * beats);
    burst.strobe.resize(16 * beats);
    for (unsigned beat = 0; beat < beats; ++beat) {
      const WBeat& w = w_queue_.front();
      if (w.last != (beat == beats - 1)) {
        violation(format("WLAST %u on beat %u of a %u-beat burst at %llx", w.last, beat, beats,
                         (unsigned long long)aw.addr));
      }
      for (unsigned i = 0; i < 16; ++i) {
        burst.data[16 * beat + i] = w.data[i];
        burst.strobe[16 * beat + i] = (w.strb >> i) & 1;
      }
      w_queue_.pop_front();
    }
    aw_queue_.pop_front();

    // Refused bursts leave memory untouched
    burst.resp = range_resp(write_errors_, burst.addr, burst.addr + 16 * uint64_t(beats));
    if (burst.resp == kRespOkay) {
      for (size_t i = 0; i < burst.data.size(); ++i) {
        if (burst.strobe[i]) poke(burst.addr + i, &burst.data[i], 1);
      }
    }
    write_log_.push_back(burst);
    if (on_write) on_write(burst);

    PendingB response;
    response.id = aw.id;
    response.resp = burst.resp;
    response.due_cycle = cycle + latency();
    if (!config.per_id_order && !b_queue_.empty()) {
      response.due_cycle = std::max(response.due_cycle, b_queue_.back().due_cycle);
    }
    response.held = burst.addr >= hold_low_ && burst.addr < hold_high_;
    b_queue_.push_back(response);
  }
}

}  // namespace tb
