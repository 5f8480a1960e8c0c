// =============================================================================
// test_errors.cpp : validation, input checks, bus errors, abort, watchdog
// =============================================================================

#include <algorithm>

#include "bench.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

// Buffers of a good RSA_PUB job, to be spoilt one field at a time
pri::Descriptor good_rsa(Bench& bench, unsigned bits, Bytes* n_out = nullptr) {
  Harness& h = bench.h;
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes m = random_below(h.rng, n);
  pri::Descriptor fields = make_descriptor(pri::OP_RSA_PUB, uint16_t(bits), uint32_t(h.rng.next()));
  fields.in0_addr = bench.sw.place(n);
  fields.in0_len = uint32_t(n.size());
  fields.in1_addr = bench.sw.place(m);
  fields.in1_len = uint32_t(m.size());
  Bytes e = from_u64(65537);
  fields.in2_addr = bench.sw.place(e);
  fields.in2_len = uint32_t(e.size());
  fields.result_len = result_bytes(uint16_t(bits));

  // Slack past the result, so that a case can move the address by a few bytes
  fields.result_addr = bench.sw.alloc(fields.result_len + 16);
  h.mem.poke(fields.result_addr, h.rng.bytes(fields.result_len));
  if (n_out) *n_out = n;
  return fields;
}

// Submits a spoilt descriptor and checks that the model agrees on its code
Job& expect_code(Bench& bench, unsigned ring, const pri::Descriptor& fields, uint8_t code,
                 const std::string& name) {
  if (fields.result_addr && fields.result_len) {
    bench.h.mem.poke(fields.result_addr,
                     bench.h.rng.bytes(std::min<uint32_t>(fields.result_len, 2048)));
  }
  Job& job = bench.sw.submit(ring, fields, name);
  TB_CHECK(job.expected.status == code, "case %s: the model gives %s, the case was built for %s",
           name.c_str(), pri::status_name(job.expected.status), pri::status_name(code));
  return job;
}

// Waits until the ring reports STOPPED and not BUSY
void wait_stopped(Bench& bench, unsigned ring, uint64_t bound) {
  Harness& h = bench.h;
  h.wait([&] { return (h.reg_read(reg::ring(ring, reg::kRingStatus)) & 6) == 2; }, bound,
         format("ring %u stopping after abort", ring));
}

}  // namespace

// =============================================================================
// Descriptor validation codes
// =============================================================================

TOP_TEST(validation, 8000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(0, 6);
  Software& sw = bench.sw;

  // Reserved bits, unused fields and slots
  for (uint8_t bits : {1, 4, 7}) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.reserved0 = bits;
    expect_code(bench, 0, fields, pri::ST_RESERVED_BITS, format("reserved0_%u", bits));
  }
  for (unsigned bit : {0u, 33u, 63u}) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.reserved7 = 1ULL << bit;
    expect_code(bench, 0, fields, pri::ST_RESERVED_BITS, format("reserved7_bit%u", bit));
  }
  {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.slot = 3;
    expect_code(bench, 0, fields, pri::ST_RESERVED_BITS, "slot_on_rsa_pub");
    pri::Descriptor inverse = good_rsa(bench, 1024);
    inverse.opcode = pri::OP_MOD_INV;
    expect_code(bench, 0, inverse, pri::ST_RESERVED_BITS, "in2_on_mod_inv");
  }

  // Opcodes
  for (uint8_t opcode : {0x00, 0x04, 0x1f, 0x24, 0x7f, 0xff}) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.opcode = opcode;
    expect_code(bench, 0, fields, pri::ST_BAD_OPCODE, format("opcode_%02x", opcode));
  }

  // A curve on an operation without one is a reserved field. ST_BAD_CURVE
  // needs a curve operation, and none is built in this configuration.
  for (uint8_t curve : {1, 3, 15}) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.curve = curve;
    expect_code(bench, 0, fields, pri::ST_RESERVED_BITS, format("curve_%u_on_rsa_pub", curve));
  }

  // Size range
  for (uint16_t size : {0, 1023, 4097, 8191}) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.size_bits = size;
    fields.result_len = 1024;
    fields.result_addr = bench.sw.alloc(1024);
    expect_code(bench, 0, fields, pri::ST_SIZE_RANGE, format("rsa_size_%u", size));
  }
  {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.opcode = pri::OP_MOD_MUL;
    fields.size_bits = 128;
    expect_code(bench, 0, fields, pri::ST_SIZE_RANGE, "mul_size_128");
  }

  // Alignment of each buffer
  const char* buffer_names[] = {"in0", "in1", "in2", "result"};
  for (unsigned which = 0; which < 4; ++which) {
    pri::Descriptor fields = good_rsa(bench, 1024);
    uint64_t* addr[] = {&fields.in0_addr, &fields.in1_addr, &fields.in2_addr, &fields.result_addr};
    *addr[which] += 8 >> (which & 1);
    expect_code(bench, 0, fields, pri::ST_MISALIGNED, format("misaligned_%s", buffer_names[which]));
  }

  // Input and result lengths
  {
    pri::Descriptor fields = good_rsa(bench, 1024);
    fields.in1_len = 513;
    expect_code(bench, 0, fields, pri::ST_OPERAND_LONG, "in1_len_513");
    pri::Descriptor reduce = good_rsa(bench, 1024);
    reduce.opcode = pri::OP_MOD_RED;
    reduce.in2_addr = 0;
    reduce.in2_len = 0;
    reduce.in1_len = 1025;
    expect_code(bench, 0, reduce, pri::ST_OPERAND_LONG, "red_in1_len_1025");
    pri::Descriptor shorter = good_rsa(bench, 1024);
    shorter.result_len = 127;
    expect_code(bench, 0, shorter, pri::ST_RESULT_LENGTH, "result_len_127");
    pri::Descriptor odd = good_rsa(bench, 1031);
    odd.result_len = 128;
    expect_code(bench, 0, odd, pri::ST_RESULT_LENGTH, "result_len_128_of_1031");
  }

  // The slot codes of RSA_CRT and DH are in the private_checks test, and those
  // of the curve operations in ecc_checks. Reserved bits come before the slot
  // checks.
  RsaKey key = openssl_rsa_key(1024);
  TB_CHECK(h.key_load(4, rsa_crt_beats(key, 1024)), "model refused the RSA-CRT key");
  TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(), "SLOT_STATUS %04x, expected %04x",
           h.reg_read(reg::kSlotStatus), h.model.slot_status());
  auto keyed = [&](unsigned slot, uint16_t size, uint8_t opcode) {
    pri::Descriptor fields = make_descriptor(opcode, size, uint32_t(h.rng.next()));
    Bytes m = random_bits(h.rng, size - 8);
    fields.slot = uint8_t(slot);
    fields.in0_addr = sw.place(m);
    fields.in0_len = uint32_t(m.size());
    fields.result_len = result_bytes(size);
    fields.result_addr = sw.alloc(fields.result_len);
    return fields;
  };
  pri::Descriptor reserved = keyed(4, 1024, pri::OP_RSA_CRT);
  reserved.reserved0 = 2;
  expect_code(bench, 0, reserved, pri::ST_RESERVED_BITS, "crt_reserved_first");
  pri::Descriptor ecc = keyed(1, 1024, pri::OP_ECDSA_SIGN);
  ecc.curve = 1;
  ecc.size_bits = 0;
  ecc.in0_len = 32;
  ecc.result_len = 96;
  expect_code(bench, 0, ecc, pri::ST_SLOT_EMPTY, "ecdsa_sign_empty_slot");

  // The next good job on the ring still completes
  Job& good = sw.submit(0, good_rsa(bench, 1024), "good_after_errors");
  sw.wait_all(kJobBound);
  TB_CHECK(good.status == pri::ST_OK, "good job after validation errors: %s",
           pri::status_name(good.status));

  // Input errors raise no error interrupt, and none of them is a fault
  TB_CHECK((h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault) == 0, "JOB_FAULT set by input errors");
}

// =============================================================================
// Input checks of the compute stage and the operand length check
// =============================================================================

TOP_TEST(input_checks, 8000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(1, 6);
  const unsigned bits = 1024;
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes m = random_below(h.rng, n);
  Bytes e = from_u64(65537);
  Bytes zero(bits / 8, 0);
  Bytes even = n;
  even.back() &= 0xfe;
  Bytes short_n = random_bits(h.rng, bits - 24, true, true);
  Bytes long_m = random_bits(h.rng, bits + 1, true, false);

  struct Case {
    uint8_t opcode;
    std::vector<Bytes> inputs;
    uint8_t code;
    const char* name;
  };
  const std::vector<Case> cases = {
      {pri::OP_RSA_PUB, {zero, m, e}, pri::ST_ZERO_MODULUS, "rsa_zero_modulus"},
      {pri::OP_RSA_PUB, {Bytes{}, m, e}, pri::ST_ZERO_MODULUS, "rsa_empty_modulus"},
      {pri::OP_MOD_MUL, {zero, m, m}, pri::ST_ZERO_MODULUS, "mul_zero_modulus"},
      {pri::OP_RSA_PUB, {even, m, e}, pri::ST_EVEN_MODULUS, "rsa_even_modulus"},
      {pri::OP_MOD_RED, {even, m}, pri::ST_EVEN_MODULUS, "red_even_modulus"},
      {pri::OP_RSA_PUB, {even, n, Bytes{}}, pri::ST_EVEN_MODULUS, "even_before_range"},
      {pri::OP_RSA_PUB, {short_n, m, e}, pri::ST_MODULUS_LENGTH, "rsa_short_modulus"},
      {pri::OP_MOD_INV, {short_n, m}, pri::ST_MODULUS_LENGTH, "inv_short_modulus"},
      {pri::OP_RSA_PUB, {n, n, e}, pri::ST_OPERAND_RANGE, "rsa_m_equals_n"},
      {pri::OP_RSA_PUB, {n, all_ones(bits), e}, pri::ST_OPERAND_RANGE, "rsa_m_above_n"},
      {pri::OP_MOD_MUL, {n, m, n}, pri::ST_OPERAND_RANGE, "mul_b_equals_n"},
      {pri::OP_MOD_MUL, {n, n, m}, pri::ST_OPERAND_RANGE, "mul_a_equals_n"},
      {pri::OP_MOD_EXP, {n, all_ones(bits), e}, pri::ST_OPERAND_RANGE, "exp_a_above_n"},
      {pri::OP_MOD_INV, {n, n}, pri::ST_OPERAND_RANGE, "inv_a_equals_n"},
      {pri::OP_RSA_PUB, {n, n, Bytes{}}, pri::ST_OPERAND_RANGE, "range_before_exponent"},
      {pri::OP_RSA_PUB, {n, m, Bytes(8, 0)}, pri::ST_ZERO_EXPONENT, "rsa_zero_exponent"},
      {pri::OP_RSA_PUB, {n, m, Bytes{}}, pri::ST_ZERO_EXPONENT, "rsa_empty_exponent"},
      {pri::OP_MOD_EXP, {n, m, Bytes(3, 0)}, pri::ST_ZERO_EXPONENT, "exp_zero_exponent"},
      {pri::OP_MOD_INV, {n, Bytes(16, 0)}, pri::ST_NOT_INVERTIBLE, "inv_of_zero"},
      {pri::OP_RSA_PUB, {n, long_m, e}, pri::ST_OPERAND_LONG, "rsa_m_too_long"},
      {pri::OP_RSA_PUB,
       {random_bits(h.rng, bits + 8, true, true), m, e},
       pri::ST_OPERAND_LONG,
       "rsa_n_too_long"},
      {pri::OP_MOD_RED,
       {n, random_bits(h.rng, 2 * bits + 1)},
       pri::ST_OPERAND_LONG,
       "red_x_too_long"},
      {pri::OP_MOD_EXP,
       {n, m, random_bits(h.rng, bits + 3)},
       pri::ST_OPERAND_LONG,
       "exp_e_too_long"},
  };
  for (const auto& c : cases) {
    Job& job = submit_op(bench, 1, c.opcode, uint16_t(bits), c.inputs, c.name);
    TB_CHECK(job.expected.status == c.code,
             "case %s: the model gives %s, the case was built for %s", c.name,
             pri::status_name(job.expected.status), pri::status_name(c.code));
  }

  // Zero-length buffers and a value padded to the input limit
  Job& padded = submit_op(bench, 1, pri::OP_RSA_PUB, uint16_t(bits),
                          {with_leading_zeros(n, 512 - n.size()), m, e}, "modulus_padded_512");
  TB_CHECK(padded.expected.status == pri::ST_OK, "padded modulus is not a good job for the model");
  bench.sw.wait_all(kJobBound);
}

// =============================================================================
// AXI errors on descriptors, operands and results
// =============================================================================

TOP_TEST(axi_errors, 10000000) {
  Harness& h = bench.h;
  bring_up(bench);
  Software& sw = bench.sw;
  sw.setup_ring(0, 5);
  h.reg_write(reg::kIrqEnable, reg::kIrqJobFault);

  // Descriptor read error on entry 1, both response codes
  for (uint8_t resp : {kRespSlverr, kRespDecerr}) {
    uint32_t entry = sw.rings[0].sq_tail & 31;
    uint64_t desc_addr = sw.rings[0].sq_base + 64ULL * entry;
    h.mem.add_read_error(desc_addr + 32, desc_addr + 48, resp);
    Job& job = sw.submit(0, good_rsa(bench, 1024), format("desc_read_%u", resp));
    job.expected = pri::Model::predict_desc_read_error(0, job.index);
    sw.wait_all(kJobBound);
    h.mem.clear_errors();
    h.wait([&] { return h.irq_error(); }, 1000, "irq_error_o after a descriptor read error");
    h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  }

  // Operand read errors: each input, first, middle and last beat
  for (unsigned input = 0; input < 3; ++input) {
    for (unsigned where = 0; where < 3; ++where) {
      pri::Descriptor fields = good_rsa(bench, 2048);
      uint64_t addr[] = {fields.in0_addr, fields.in1_addr, fields.in2_addr};
      uint32_t len[] = {fields.in0_len, fields.in1_len, fields.in2_len};
      uint32_t beats = (len[input] + 15) / 16;
      uint32_t beat = where == 0 ? 0 : where == 1 ? beats / 2 : beats - 1;
      h.mem.add_read_error(addr[input] + 16ULL * beat, addr[input] + 16ULL * beat + 1,
                           where == 1 ? kRespDecerr : kRespSlverr);
      Job& job = sw.submit(0, fields, format("read_in%u_beat%u", input, beat));
      TB_CHECK(job.expected.status == pri::ST_AXI_READ, "model gives %s for %s",
               pri::status_name(job.expected.status), job.name.c_str());
      sw.wait_all(kJobBound);
      h.mem.clear_errors();
    }
  }

  // Result write errors in the first, a middle and the last burst
  for (unsigned bits : {1024u, 4096u}) {
    for (unsigned where = 0; where < 3; ++where) {
      pri::Descriptor fields = good_rsa(bench, bits);
      uint32_t bytes = result_bytes(uint16_t(bits));
      uint64_t offset = where == 0 ? 0 : where == 1 ? (bytes / 2) & ~15u : (bytes - 1) & ~15u;
      h.mem.add_write_error(fields.result_addr + offset, fields.result_addr + offset + 16,
                            where == 2 ? kRespDecerr : kRespSlverr);
      Job& job = sw.submit(0, fields, format("write_%u_at_%llu", bits, (unsigned long long)offset));
      TB_CHECK(job.expected.status == pri::ST_AXI_WRITE, "model gives %s for %s",
               pri::status_name(job.expected.status), job.name.c_str());
      sw.wait_all(kJobBound);
      h.mem.clear_errors();
      uint64_t base = fields.result_addr;
      if (bits == 4096 && where == 2) {
        TB_CHECK(
            h.mem.written(base, base + offset),
            "no burst before the failing one was written, so the zero rewrite was not exercised");
      }
    }
  }

  // The ring goes on after every error
  Job& good = sw.submit(0, good_rsa(bench, 1024), "good_after_errors");
  sw.wait_all(kJobBound);
  TB_CHECK(good.status == pri::ST_OK, "good job after bus errors: %s",
           pri::status_name(good.status));
  uint32_t count = h.reg_read(reg::kErrCount);
  TB_CHECK(count >= 17, "ERR_COUNT %u after 17 failed jobs", count);
}

// =============================================================================
// Completion record write error
// =============================================================================

TOP_TEST(record_error, 4000000) {
  Harness& h = bench.h;
  bring_up(bench);
  Software& sw = bench.sw;
  sw.setup_ring(2, 3);
  h.reg_write(reg::kIrqEnable, reg::kIrqJobFault);

  Job& first = sw.submit(2, good_rsa(bench, 1024), "before");
  sw.wait_all(kJobBound);
  TB_CHECK(first.status == pri::ST_OK, "first job %s", pri::status_name(first.status));

  // Record of the second job is refused
  uint32_t entry = sw.rings[2].cq_head & 7;
  uint64_t record_addr = sw.rings[2].cq_base + 16ULL * entry;
  h.mem.add_write_error(record_addr, record_addr + 16, kRespSlverr);
  pri::Descriptor fields = good_rsa(bench, 1024);
  Job& lost = sw.submit(2, fields, "record_refused");
  h.wait([&] { return (h.reg_read(reg::kErrInfo) >> 31) != 0; }, kJobBound,
         "ERR_INFO after a refused record");
  h.mem.clear_errors();
  uint32_t info = h.reg_read(reg::kErrInfo);
  std::printf("ERR_INFO %08x after the refused record\n", info);
  TB_CHECK(((info >> 8) & 7) == 2, "ERR_INFO ring %u, expected 2", (info >> 8) & 7);
  TB_CHECK(((info >> 16) & 0xfff) == lost.index, "ERR_INFO index %u, expected %u",
           (info >> 16) & 0xfff, lost.index);
  TB_CHECK((info >> 11) & 1, "ERR_INFO record_failed not set");
  TB_CHECK((info & 0xff) == lost.expected.status, "ERR_INFO status %02x, the job's status is %02x",
           info & 0xff, lost.expected.status);
  TB_CHECK(h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault, "JOB_FAULT not set");
  TB_CHECK(h.irq_error(), "irq_error_o low with JOB_FAULT enabled");

  // The result itself was stored before the record
  Bytes seen = h.mem.peek(fields.result_addr, lost.expected.result.size());
  TB_CHECK(lost.expected.result_written && seen == lost.expected.result,
           "result of the job whose record was refused: %s, expected %s", hex(seen).c_str(),
           hex(lost.expected.result).c_str());
  TB_CHECK(h.mem.peek(record_addr + 7, 1)[0] == 0, "refused record reached memory");

  // Software skips the lost entry and the ring goes on
  Software::Ring& ring = sw.rings[2];
  ring.in_flight.pop_front();
  lost.done = true;
  ++ring.cq_head;
  Job& after = sw.submit(2, good_rsa(bench, 1024), "after");
  sw.wait_all(kJobBound);
  TB_CHECK(after.status == pri::ST_OK, "job after the refused record: %s",
           pri::status_name(after.status));
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  TB_CHECK(!h.irq_error(), "irq_error_o stays high after JOB_FAULT is cleared");
}

// =============================================================================
// Abort in each stage, with another ring running
// =============================================================================

TOP_TEST(abort, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  Software& sw = bench.sw;
  sw.setup_ring(0, 4);
  sw.setup_ring(1, 5);

  // Ring 1 keeps working throughout
  auto background = [&](unsigned count) {
    std::vector<Job*> jobs;
    for (unsigned i = 0; i < count; ++i) {
      Bytes n = random_bits(h.rng, 512, true, true);
      jobs.push_back(&submit_op(bench, 1, pri::OP_MOD_MUL, 512,
                                {n, random_below(h.rng, n), random_below(h.rng, n)},
                                format("ring1_%u", i)));
    }
    return jobs;
  };

  // Load: operand reads held back by a long host latency
  {
    auto others = background(3);
    h.mem.config.latency_min = h.mem.config.latency_max = 4000;
    Job& job = sw.submit(0, good_rsa(bench, 2048), "abort_in_load");
    job.may_abort = true;
    h.wait([&] { return h.reg_read(reg::ring(0, reg::kSqHead)) == 1; }, 40000,
           "descriptor into load");
    h.step(500);
    sw.abort(0);
    wait_stopped(bench, 0, 200000);
    h.mem.config.latency_min = h.mem.config.latency_max = 100;
    sw.wait_jobs({&job}, kJobBound);
    TB_CHECK(job.status == pri::ST_ABORTED, "job aborted in load ended with %s",
             pri::status_name(job.status));
    sw.wait_jobs(others, kJobBound);
  }

  // A stopped ring starts nothing until it is enabled again
  Job& waiting = sw.submit(0, good_rsa(bench, 1024), "after_stop");
  h.step(3000);
  TB_CHECK(h.reg_read(reg::ring(0, reg::kSqHead)) == 1, "stopped ring took a descriptor");
  sw.enable(0);
  sw.wait_jobs({&waiting}, kJobBound);
  TB_CHECK(waiting.status == pri::ST_OK, "job after restart: %s", pri::status_name(waiting.status));

  // Compute: a long exponentiation, aborted once its operands are in
  {
    Bytes n = random_bits(h.rng, 1024, true, true);
    uint64_t reads_before = h.mem.read_bursts();
    Job& job = submit_op(bench, 0, pri::OP_MOD_EXP, 1024,
                         {n, random_below(h.rng, n), random_bits(h.rng, 1024)}, "abort_in_compute");
    job.may_abort = true;
    h.wait(
        [&] { return h.mem.read_bursts() >= reads_before + 4 && h.mem.reads_outstanding() == 0; },
        100000, "operand reads of the long job");
    h.step(2000);
    auto others = background(2);
    TB_CHECK(!h.mem.written(job.fields.result_addr, job.fields.result_addr + 128),
             "long exponentiation stored before the abort");
    sw.abort(0);
    wait_stopped(bench, 0, 200000);
    sw.wait_jobs({&job}, kJobBound);
    TB_CHECK(job.status == pri::ST_ABORTED, "job aborted in compute ended with %s",
             pri::status_name(job.status));
    sw.wait_jobs(others, kJobBound);
    sw.enable(0);
  }

  // Store: write responses held, so the job is certainly in its store stage
  {
    pri::Descriptor fields = good_rsa(bench, 1024);
    h.mem.hold_b(fields.result_addr, fields.result_addr + 128);
    Job& job = sw.submit(0, fields, "abort_in_store");
    h.wait([&] { return h.mem.b_held_waiting(); }, kJobBound, "result write of the store case");
    sw.abort(0);
    h.step(500);
    h.mem.release_b(h.cycle() + 1);
    sw.wait_jobs({&job}, kJobBound);
    TB_CHECK(job.status == pri::ST_OK, "job in store when aborted ended with %s",
             pri::status_name(job.status));
    wait_stopped(bench, 0, 200000);
    sw.enable(0);
  }

  // A result write error while another ring aborts
  {
    sw.enable(1);
    pri::Descriptor fields = good_rsa(bench, 4096);
    uint32_t bytes = result_bytes(4096);
    h.mem.add_write_error(fields.result_addr + bytes / 2, fields.result_addr + bytes / 2 + 16);
    Job& failing = sw.submit(0, fields, "write_error_during_abort");
    Bytes n = random_bits(h.rng, 1024, true, true);
    Job& victim = submit_op(bench, 1, pri::OP_MOD_EXP, 1024,
                            {n, random_below(h.rng, n), random_bits(h.rng, 1024)}, "aborted_ring1");
    victim.may_abort = true;
    h.wait([&] { return h.mem.written(fields.result_addr, fields.result_addr + bytes); }, kJobBound,
           "first result burst of the failing job");
    sw.abort(1);
    sw.wait_jobs({&failing, &victim}, kJobBound);
    h.mem.clear_errors();
    TB_CHECK(failing.status == pri::ST_AXI_WRITE, "failing write ended with %s",
             pri::status_name(failing.status));
    TB_CHECK(victim.status == pri::ST_ABORTED, "aborted ring's job ended with %s",
             pri::status_name(victim.status));
    sw.enable(1);
    auto others = background(2);
    Job& after = sw.submit(0, good_rsa(bench, 1024), "ring0_after");
    others.push_back(&after);
    sw.wait_jobs(others, kJobBound);
  }
}

// =============================================================================
// Job watchdog in load, compute and store
// =============================================================================

TOP_TEST(watchdog, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  Software& sw = bench.sw;
  sw.setup_ring(0, 4);
  auto cancelled = [](Job& job) {
    job.expected =
        pri::Model::predict_cancelled(job.ring, job.index, job.desc.data(), pri::ST_WATCHDOG);
  };

  // Load: host latency far above the limit
  h.reg_write(reg::kWatchdog, 1500);
  h.mem.config.latency_min = h.mem.config.latency_max = 5000;
  Job& load = sw.submit(0, good_rsa(bench, 1024), "watchdog_in_load");
  cancelled(load);
  sw.wait_jobs({&load}, kJobBound);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;

  // Compute: a 1,024-bit exponent
  h.reg_write(reg::kWatchdog, 20000);
  Bytes n = random_bits(h.rng, 1024, true, true);
  Job& compute =
      submit_op(bench, 0, pri::OP_MOD_EXP, 1024,
                {n, random_below(h.rng, n), random_bits(h.rng, 1024)}, "watchdog_in_compute");
  cancelled(compute);
  sw.wait_jobs({&compute}, kJobBound);

  // Store: measure an unlimited run, then hold its write responses past the limit
  h.reg_write(reg::kWatchdog, 0);
  pri::Descriptor timing = good_rsa(bench, 4096);
  Job& reference = sw.submit(0, timing, "store_reference");
  sw.wait_jobs({&reference}, kJobBound);
  uint64_t first_write = 0;
  for (const auto& burst : h.mem.write_log()) {
    if (burst.addr >= timing.result_addr && burst.addr < timing.result_addr + 512) {
      first_write = burst.accept_cycle;
      break;
    }
  }
  TB_CHECK(first_write > reference.doorbell_cycle, "no result write seen for the reference job");
  uint64_t limit = first_write - reference.doorbell_cycle + 300;
  h.reg_write(reg::kWatchdog, uint32_t(limit));
  pri::Descriptor fields = good_rsa(bench, 4096);
  h.mem.hold_b(fields.result_addr, fields.result_addr + 512);
  Job& store = sw.submit(0, fields, "watchdog_in_store");
  cancelled(store);
  h.wait([&] { return h.mem.b_held_waiting(); }, kJobBound, "result write of the store case");
  h.step(limit + 1000);
  h.mem.release_b(h.cycle() + 1);
  sw.wait_jobs({&store}, kJobBound);
  TB_CHECK(h.mem.written(fields.result_addr, fields.result_addr + 512),
           "store case wrote nothing, so the zero rewrite was not exercised");

  // Limit 0 disables the watchdog
  h.reg_write(reg::kWatchdog, 0);
  Job& unlimited = submit_op(bench, 0, pri::OP_MOD_EXP, 1024,
                             {n, random_below(h.rng, n), random_bits(h.rng, 256)}, "unlimited");
  sw.wait_jobs({&unlimited}, kJobBound);
  TB_CHECK(unlimited.status == pri::ST_OK, "job without a limit ended with %s",
           pri::status_name(unlimited.status));
}

}  // namespace tb
