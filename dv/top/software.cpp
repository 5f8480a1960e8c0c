// =============================================================================
// software.cpp : ring driver and completion scoreboard
// =============================================================================

#include "software.h"

#include <algorithm>

#include "operands.h"

namespace tb {

pri::Descriptor make_descriptor(uint8_t opcode, uint16_t size_bits, uint32_t tag) {
  pri::Descriptor fields;
  fields.opcode = opcode;
  fields.size_bits = size_bits;
  fields.tag = tag;
  return fields;
}

Software::Software(Harness& harness) : h_(harness) {
  h_.mem.on_write = [this](const HostMemory::WriteBurst& burst) {
    for (unsigned r = 0; r < rings.size(); ++r) {
      Ring& ring = rings[r];
      if (!ring.configured) continue;
      uint64_t bytes = 16ULL << ring.size_log2;
      if (burst.addr >= ring.cq_base && burst.addr < ring.cq_base + bytes) {
        ring.record_cycle[uint32_t((burst.addr - ring.cq_base) / 16)] = burst.data_cycle;
        arrival_rings.push_back(r);
      }
    }
  };
}

void Software::forget() {
  for (auto& ring : rings) {
    for (Job* job : ring.in_flight) job->done = job->abandoned = true;
    ring = Ring{};
  }
}

// =============================================================================
// Host buffers
// =============================================================================

uint64_t Software::alloc(size_t bytes, size_t align, bool straddle) {
  next_addr_ += 16 * h_.rng.range(0, 3);
  next_addr_ = (next_addr_ + align - 1) & ~uint64_t(align - 1);
  if (straddle && bytes > 16) {
    uint64_t page_end = (next_addr_ | 0xfff) + 1;
    uint64_t before = 16 * h_.rng.range(1, (bytes - 1) / 16);
    next_addr_ = page_end - before;
    next_addr_ &= ~uint64_t(align - 1);
  }
  uint64_t addr = next_addr_;
  next_addr_ += bytes;
  return addr;
}

uint64_t Software::place(const std::vector<uint8_t>& bytes, bool straddle) {
  uint64_t addr = alloc(std::max<size_t>(bytes.size(), 16), 16, straddle);
  h_.mem.poke(addr, bytes);
  return addr;
}

// =============================================================================
// Ring set-up
// =============================================================================

void Software::setup_ring(unsigned index, unsigned size_log2, unsigned weight) {
  Ring& ring = rings[index];
  if (ring.configured || (h_.reg_read(reg::ring(index, reg::kRingStatus)) & 1)) {
    h_.reg_write(reg::ring(index, reg::kCtrl), 0);
    h_.wait([&] { return ring_idle(index); }, 200000, format("ring %u going idle", index));
    h_.reg_write(reg::ring(index, reg::kCtrl), reg::kCtrlResetIndex);
  }
  ring = Ring{};
  ring.size_log2 = size_log2;
  ring.sq_base = alloc(64ULL << size_log2, 64);
  ring.cq_base = alloc(16ULL << size_log2, 64);
  h_.mem.fill(ring.sq_base, 64ULL << size_log2, 0);
  h_.mem.fill(ring.cq_base, 16ULL << size_log2, 0);

  h_.reg_write(reg::ring(index, reg::kSize), size_log2);
  h_.reg_write(reg::ring(index, reg::kSqBaseLo), uint32_t(ring.sq_base));
  h_.reg_write(reg::ring(index, reg::kSqBaseHi), uint32_t(ring.sq_base >> 32));
  h_.reg_write(reg::ring(index, reg::kCqBaseLo), uint32_t(ring.cq_base));
  h_.reg_write(reg::ring(index, reg::kCqBaseHi), uint32_t(ring.cq_base >> 32));
  h_.reg_write(reg::ring(index, reg::kWeight), weight);
  ring.configured = true;
  enable(index);
}

void Software::enable(unsigned index) {
  h_.reg_write(reg::ring(index, reg::kCtrl), reg::kCtrlEnable);
}

void Software::abort(unsigned index) {
  h_.reg_write(reg::ring(index, reg::kCtrl), reg::kCtrlEnable | reg::kCtrlAbort);
}

bool Software::ring_idle(unsigned index) {
  return (h_.reg_read(reg::ring(index, reg::kRingStatus)) & 4) == 0;
}

// =============================================================================
// Submission
// =============================================================================

unsigned Software::free_entries(unsigned index) const {
  const Ring& ring = rings[index];
  return (1u << ring.size_log2) - 1 - unsigned(ring.in_flight.size());
}

Job& Software::submit(unsigned index, const pri::Descriptor& fields, const std::string& name,
                      bool ring_doorbell) {
  return submit_desc(index, pri::Model::encode(fields), name, ring_doorbell);
}

Job& Software::submit_desc(unsigned index, const std::array<uint8_t, 64>& desc,
                           const std::string& name, bool ring_doorbell) {
  Ring& ring = rings[index];
  TB_CHECK(ring.configured, "ring %u used before set-up", index);
  TB_CHECK(free_entries(index) > 0, "ring %u full at job %s", index, name.c_str());
  uint32_t mask = (1u << ring.size_log2) - 1;

  auto job = std::make_unique<Job>();
  job->name = name;
  job->ring = index;
  job->index = uint16_t(ring.sq_tail & mask);
  job->desc = desc;
  job->fields = pri::Model::decode(desc.data());
  job->submit_cycle = h_.cycle();
  if (job->fields.result_addr != 0 && job->fields.result_len != 0) {
    job->result_buffer = std::min<uint32_t>(job->fields.result_len, 2048);
    job->canary = h_.mem.peek(job->fields.result_addr, job->result_buffer);
  }
  h_.mem.poke(ring.sq_base + 64ULL * job->index, job->desc.data(), 64);
  job->expected = h_.model.predict(index, job->index, job->desc.data(), h_);

  ++ring.sq_tail;
  ring.in_flight.push_back(job.get());
  jobs.push_back(std::move(job));
  if (ring_doorbell) doorbell(index);
  return *jobs.back();
}

void Software::doorbell(unsigned index) {
  Ring& ring = rings[index];
  uint32_t mask = (1u << ring.size_log2) - 1;
  size_t handle = h_.axil.write(reg::ring(index, reg::kSqTail), ring.sq_tail & mask);
  h_.wait([&] { return h_.axil.op(handle).done; }, 2000, "doorbell write");
  TB_CHECK(h_.axil.op(handle).resp == kRespOkay, "doorbell of ring %u answered %u", index,
           h_.axil.op(handle).resp);
  h_.mirror_write(reg::ring(index, reg::kSqTail), ring.sq_tail & mask);
  for (Job* job : ring.in_flight) {
    if (job->doorbell_cycle == 0) job->doorbell_cycle = h_.axil.op(handle).end_cycle;
  }
}

// =============================================================================
// Completion
// =============================================================================

unsigned Software::poll(unsigned index) {
  Ring& ring = rings[index];
  if (!ring.configured) return 0;
  uint32_t mask = (1u << ring.size_log2) - 1;
  unsigned consumed = 0;
  for (;;) {
    uint32_t entry = ring.cq_head & mask;
    std::vector<uint8_t> record = h_.mem.peek(ring.cq_base + 16ULL * entry, 16);
    if (bool(record[7] & 1) != ring.phase) break;
    TB_CHECK(!ring.in_flight.empty(), "ring %u: completion at entry %u with no job in flight",
             index, entry);
    Job* job = ring.in_flight.front();
    ring.in_flight.pop_front();
    check_completion(*job, record.data(), entry);
    ++ring.cq_head;
    if ((ring.cq_head & mask) == 0) ring.phase = !ring.phase;
    ++consumed;
    if (ring.cq_head - ring.unwritten_head >= cq_head_batch) {
      h_.reg_write(reg::ring(index, reg::kCqHead), ring.cq_head & mask);
      ring.unwritten_head = ring.cq_head;
    }
  }
  return consumed;
}

unsigned Software::poll_all() {
  unsigned consumed = 0;
  for (unsigned r = 0; r < rings.size(); ++r) consumed += poll(r);
  return consumed;
}

unsigned Software::outstanding() const {
  unsigned count = 0;
  for (const auto& ring : rings) count += unsigned(ring.in_flight.size());
  return count;
}

void Software::wait_jobs(const std::vector<Job*>& wanted, uint64_t progress_bound) {
  uint64_t last_progress = h_.cycle();
  auto all_done = [&] {
    return std::all_of(wanted.begin(), wanted.end(), [](const Job* job) { return job->done; });
  };
  while (!all_done()) {
    unsigned consumed = 0;
    if (use_irq) {
      uint8_t lines = h_.irq_ring();
      for (unsigned r = 0; r < rings.size(); ++r) {
        if (!(lines & (1u << r))) continue;
        h_.reg_write(reg::kIrqStatus, 1u << r);
        consumed += poll(r);
      }
      if (!lines) h_.step(4);
    } else {
      h_.step(8);
      consumed = poll_all();
    }
    if (consumed) last_progress = h_.cycle();
    if (h_.cycle() - last_progress > progress_bound) {
      std::string pending;
      for (const Job* job : wanted) {
        if (!job->done)
          pending += format(" %s(ring %u index %u)", job->name.c_str(), job->ring, job->index);
      }
      fail(format("watchdog: no completion within %llu cycles, waiting for%s",
                  (unsigned long long)progress_bound, pending.c_str()));
    }
  }
  for (unsigned r = 0; r < rings.size(); ++r) {
    Ring& ring = rings[r];
    if (ring.configured && ring.unwritten_head != ring.cq_head) {
      h_.reg_write(reg::ring(r, reg::kCqHead), ring.cq_head & ((1u << ring.size_log2) - 1));
      ring.unwritten_head = ring.cq_head;
    }
  }
}

// Steps as wait_jobs does, to `target` or the job's record
void Software::advance(const Job& job, uint64_t target) {
  while (h_.cycle() < target && !job.done) {
    h_.step(std::min<uint64_t>(8, target - h_.cycle()));
    poll_all();
  }
}

void Software::wait_all(uint64_t progress_bound) {
  std::vector<Job*> wanted;
  for (auto& job : jobs) {
    if (!job->done) wanted.push_back(job.get());
  }
  wait_jobs(wanted, progress_bound);
}

void Software::check_completion(Job& job, const uint8_t record[16], unsigned entry) {
  Ring& ring = rings[job.ring];
  uint32_t tag = uint32_t(load_le(record, 4));
  uint16_t index = uint16_t(load_le(record + 4, 2));
  uint8_t status = record[6];
  uint32_t cycles = uint32_t(load_le(record + 8, 4));
  uint8_t ring_id = record[12];

  pri::Expected expected = job.expected;
  bool alternative = std::find(job.also.begin(), job.also.end(), status) != job.also.end();
  if ((status == pri::ST_ABORTED && job.may_abort) || alternative ||
      (job.scored && status != pri::ST_OK)) {
    expected = pri::Model::predict_cancelled(job.ring, job.index, job.desc.data(), status);
  }
  const char* name = job.name.c_str();
  std::string problem;
  auto expect = [&](bool ok, const std::string& text) {
    if (!ok && problem.empty()) problem = text;
  };

  // Record fields
  expect(status == expected.status,
         format("job %s (ring %u index %u): status %s (0x%02x), expected %s (0x%02x) from %s", name,
                job.ring, job.index, pri::status_name(status), status,
                pri::status_name(expected.status), expected.status, expected.note.c_str()));
  expect(tag == expected.tag, format("job %s: tag %08x, expected %08x", name, tag, expected.tag));
  expect(index == expected.index,
         format("job %s: index %u, expected %u", name, index, expected.index));
  expect(ring_id == expected.ring,
         format("job %s: ring %u, expected %u", name, ring_id, expected.ring));
  expect((record[7] & 0xfe) == 0 && record[13] == 0 && record[14] == 0 && record[15] == 0,
         format("job %s: reserved record bytes set (%s)", name,
                hex(std::vector<uint8_t>(record, record + 16)).c_str()));

  // Result buffer
  uint64_t base = job.fields.result_addr;
  std::vector<uint8_t> seen = h_.mem.peek(base, job.result_buffer);
  if (!problem.empty()) {
  } else if (expected.result_written && job.scored) {
  } else if (expected.result_written) {
    std::vector<uint8_t> head(seen.begin(),
                              seen.begin() + std::min(seen.size(), expected.result.size()));
    expect(head == expected.result, format("job %s: result %s, expected %s", name,
                                           hex(head).c_str(), hex(expected.result).c_str()));
    for (size_t i = expected.result.size(); i < seen.size(); ++i) {
      expect(seen[i] == job.canary[i],
             format("job %s: byte %zu past the result was written", name, i));
    }
  } else if (job.result_buffer) {
    bool store_failure = expected.result_zeroed || status == pri::ST_AXI_WRITE ||
                         status == pri::ST_WATCHDOG || status == pri::ST_OPMEM_PARITY ||
                         status == pri::ST_SECRET_TAG;
    for (size_t i = 0; i < seen.size(); ++i) {
      expect(seen[i] == job.canary[i] || (store_failure && seen[i] == 0),
             format("job %s: failed with %s but result byte %zu is %02x (was %02x)", name,
                    pri::status_name(status), i, seen[i], job.canary[i]));
    }
    if (!store_failure) {
      expect(!h_.mem.written(base, base + job.result_buffer),
             format("job %s: failed with %s before its store stage but wrote its result buffer",
                    name, pri::status_name(status)));
    }
  }

  // A mismatch is reported at the end so that the rest of the test still runs
  if (!problem.empty()) h_.defer_failure("job " + job.name, problem);
  job.mismatch = !problem.empty();

  job.done = true;
  job.status = status;
  job.cycles = cycles;
  auto found = ring.record_cycle.find(entry);
  job.record_cycle = found == ring.record_cycle.end() ? 0 : found->second;
  if (job.mismatch) return;
  if (job.fields.opcode == pri::OP_RSA_PUB && status == pri::ST_OK) check_rsa(job);
  if (job.fields.opcode == pri::OP_RSA_CRT && status == pri::ST_OK) check_crt(job);
  if (job.check) job.check(job);
}

// Every RSA_PUB result is also recomputed by the RSA code of OpenSSL
void Software::check_rsa(const Job& job) {
  const pri::Descriptor& f = job.fields;
  Bytes n = h_.mem.peek(f.in0_addr, f.in0_len);
  Bytes m = h_.mem.peek(f.in1_addr, f.in1_len);
  Bytes e = h_.mem.peek(f.in2_addr, f.in2_len);
  while (!n.empty() && n.front() == 0) n.erase(n.begin());
  Bytes want = openssl_rsa_public(n, e, m);
  size_t length = (f.size_bits + 7u) / 8u;
  while (want.size() < length) want.insert(want.begin(), 0);
  Bytes seen = h_.mem.peek(f.result_addr, length);
  if (seen != want) {
    h_.defer_failure("rsa " + job.name,
                     format("job %s: result %s, OpenSSL RSA gives %s", job.name.c_str(),
                            hex(seen).c_str(), hex(want).c_str()));
  }
  ++rsa_checked;
}

// Every RSA_CRT result opens to its message with the slot's e and N, checked
// by the RSA public-key code of OpenSSL
void Software::check_crt(const Job& job) {
  const pri::Descriptor& f = job.fields;
  const pri::Model::Slot& slot = h_.model.slot(f.slot);
  unsigned sn = (f.size_bits + 63u) / 64u;
  unsigned sp = ((f.size_bits + 1u) / 2u + 63u) / 64u;
  if (slot.data.size() < 5 * sp + sn + 1) return;
  auto value = [&](unsigned offset, unsigned words) {
    Bytes out;
    for (unsigned i = words; i-- > 0;)
      for (int byte = 7; byte >= 0; --byte) out.push_back(uint8_t(slot.data[offset + i] >> (8 * byte)));
    while (!out.empty() && out.front() == 0) out.erase(out.begin());
    return out;
  };
  Bytes n = value(5 * sp, sn);
  Bytes e = value(5 * sp + sn, 1);
  size_t length = (f.size_bits + 7u) / 8u;
  Bytes s = h_.mem.peek(f.result_addr, length);
  Bytes m = h_.mem.peek(f.in0_addr, f.in0_len);
  Bytes opened = openssl_rsa_public(n, e, s);
  while (opened.size() < length) opened.insert(opened.begin(), 0);
  while (m.size() < length) m.insert(m.begin(), 0);
  while (m.size() > length && m.front() == 0) m.erase(m.begin());
  if (opened != m) {
    h_.defer_failure("crt " + job.name, format("job %s: signature %s does not open to m %s",
                                              job.name.c_str(), hex(s).c_str(), hex(m).c_str()));
  }
  ++crt_checked;
}

}  // namespace tb
