# Primrose-PKA

Primrose-PKA is a public-key offload engine in SystemVerilog. Software places
64-byte descriptors in eight submission rings in host memory; the engine reads
them and their operands through a 128-bit AXI4 manager, computes on a 16-lane
64-bit Montgomery array and writes the result and a 16-byte completion record
back. Private keys enter only through a key-load port into sixteen key slots,
and random words through an entropy port. The target is ASAP7 at one 480 MHz
clock.

The ports, registers, descriptor and completion layouts, operations, status
codes and every ordering rule are specified in the Primrose-PKA interface
specification. The array is specified in Primrose-PKA Montgomery Array, and
the review findings against the architecture, the array, the curve
operations and the scheduling, with the tests that cover them, are in
Primrose-PKA Design Review Findings. The three documents are in `doc/`.

## Block diagram

```
 AXI4-Lite --> pri_csr <---> pri_ring ----+----> pri_dma <-----> AXI4 manager, 128 bit
 irq <-----------'               |        |         |
                                 |        |         v
 key port ---> pri_key ----------+--------+---> pri_opmem (4 banks, 2 windows of 1,024 words)
 entropy ----> pri_recode -------+                 ^        ^        ^
               (pool, blinding)  |                 |        |        |
                      +----------+---------+       |        |        |
                      v                    v       |        |        |
                 pri_mexp <-- inversion -- pri_ecc |        |        |
         (public, ladder, Garner)   (points, curve table)   |        |
                      |                    |       |        |        |
                      +---> pri_cmd_arb <--+---> pri_mont  pri_malu  pri_recode (scan)
                                                   |
                                                   +-- half 0: 8 lanes, contexts 0 and 1
                                                   +-- half 1: 8 lanes, contexts 0 and 1
                             pri_guard: release gate, state compare, fault path
```

## Features that work

- Eight rings with two prefetched descriptors each, weighted round-robin
  counted in jobs, the random-word pool held for a ring that lacks only
  random words, in ring order after the last holder, so that such a ring
  waits for at most seven holds of other rings, per-ring abort and a watchdog that counts only the cycles a
  job is being worked on.
- Three-stage job pipeline (load, compute, store) on two operand windows, so
  one job loads while the previous one computes; completions of a ring leave
  in submission order.
- Descriptor validation and input checks with one status code each, and one
  store-stage failure path that rewrites zeros over any result bytes already
  written, after a late watchdog expiry too.
- AXI4 manager with eight reads and four writes outstanding, bursts of up to
  16 beats that never cross 4 KiB, octet strings of any length converted to
  and from little-endian words, leading-zero strip and length checks.
- RSA_PUB, MOD_MUL, MOD_EXP, MOD_INV (Fermat) and MOD_RED from 129 to 4,096
  bits (1,024 to 4,096 for RSA_PUB), with R^2 mod N computed on chip, sliding
  windows over constant-length-nonzero partitions of the exponent, whose
  width is limited by the exponent's length (e = 65537 takes width 2), and a
  compare of every result below its modulus before release.
- RSA_CRT and DH from 1,024 to 4,096 bits with the key taken from a granted
  slot: exponents blinded by a 64-bit random multiple of p - 1, a Montgomery
  ladder of a fixed length whose every step is one paired product sharing its
  multiplicand (the p and q ladders side by side on the two contexts up to
  16 words, q a fixed lag behind p), each step chained on the results of the
  step before it, Garner recombination, verify-after-sign with the slot's
  public exponent as 64 paired ladder steps, and the R1 = g R0 release check of
  DH. Compute cycles depend only on the opcode and the size.
- ECDSA_SIGN, ECDSA_VERIFY and ECDH on P-256, P-384 and P-521, and X25519 on
  Curve25519, on the microcoded point sequencer `pri_ecc`: curve constants
  copied into the window during the load stage, point validation, a regular
  co-Z ladder over t + 65 bits (without Z for signing, with its Z recovered
  after the ladder through one inversion, and with Z for ECDH), the X25519 ladder
  with randomized projective coordinates and its Kummer-line check, Shamir's
  double-scalar loop over canonical signed digits in constant-length-nonzero
  windows, the on-curve recheck and the s k = e + r d check before release,
  and the ST_SIGN_RETRY and ST_SIG_INVALID outcomes. A secret scalar is
  folded to min(a, n - a) and blinded as a + m n with an odd m, so that no
  valid scalar (1 and n - 1 included) meets the point at infinity in the
  ladder, and the blinded scalar is checked by its square before the ladder.
  Fermat inversion runs as a service of `pri_mexp` on its own array slot, so
  the nonce inversion of ECDSA_SIGN runs beside the ladder; each product of
  the service names the one before it by tag. The point sequencer names the
  products of a bit by tag as well, and keeps its ALU commands on
  operand-memory sources.
- Montgomery array of two halves of eight lanes, each half an engine with two
  contexts, so four products run at once. A pair of products shares one read
  of its multiplicand and the final subtraction is always computed. Each slot
  has a waiting place for one command behind the product it runs, and every
  result is kept with its tag (owner, slot, sequence number) in a result
  store of its slot, so a dependent product names its sources by tag and
  copies them when it starts, with no done pulse, arbiter pass or
  operand-memory read between them. A ladder's secret bit picks between two
  candidate producers named by the program, and the command waits for both,
  so its start and its bank traffic do not depend on the bit. Results reach
  operand memory behind the chain in a fixed order, with parity formed at
  the select, and every check reads operand memory after the write-back.
  A chained command's sources are checked from the cycle after its
  acceptance, and `read_pending_o` holds back an issuer's writers only for
  the slots whose commands still read operand memory.
- Modular ALU on the chain: each source of an ALU command is read from
  operand memory or copied by tag from an array slot's store or the ALU's
  own two-entry store, from which the array copies ALU results the same way.
  Parity is formed at the carry stage, the store is emptied at every job
  start and by CLEAR, and a halt drops the queued write-backs.
  The two sequencers share the array and the ALU through an arbiter, under a
  slot ownership map written at compute start, whose change unloads every
  context.
- Key store of sixteen 225-word slots with word parity, clear on command, on
  parity error and on reset, and an atomic transfer into operand memory that
  a clear or reload of the slot cancels.
- Complement-encoded copies of the control state of the ring manager, the
  DMA, the key store, the recoding unit, the array and its front end, the
  ALU, the exponent sequencer with its private and ladder parts, and the
  point sequencer's engine, slot table, program and job registers,
  double-scalar unit and constant writer, each a value and complement pair
  of its own, compared every cycle by `pri_guard` and kept through
  synthesis. The point sequencer's pairs are folded to 32 bits so that no
  one or two flipped bits cancel. The guard gives every consumer of halt a
  register copy of its own and compares the copies with each other.

## Build and test

The test command is:

```
make lint test coverage formal elab
```

`make lint` runs Verilator `-Wall`, slang and the Verible format check on the
shipped build (`rtl/primrose_pka.f`); the waivers and their reasons are in
`rtl/lint.vlt`. `make test` runs every unit testbench but those of `UNIT_EXTENDED`, the reference-model
self-test, the top-level regression and the mutants of the units listed in
`dv/mutants/ci_units.txt`, and compares the results with
`dv/known_failures.txt`, whose every entry names the failure it is known
for: a listed target that fails in any other way, or passes, fails the
run. Every simulation build of `make test` counts lines
and branches, and `make coverage` merges what the runs wrote and checks 90%
of lines and branches per module and the test plan's cover points
(Primrose-PKA RTL Coverage, in `dv/coverage/`). `make formal` runs the
SymbiYosys proofs, each with a time limit (Formal proofs, in `dv/formal/`). Both read the known-failures list
too. `make elab` reads the whole design under the
synthesis tool's chip rules and refuses latches, loops and undriven or
multiply driven nets. The commands of the synthesis tool, the simulator and
the other vendor tools are kept in `tools/`, whose README lists their
versions and which tool runs each step.

The CI command must finish within 45 minutes on two cores, so each step
runs a share in CI and leaves its long runs to make targets outside it. The
split is given in the following table.

| Step | In CI | Outside CI |
|---|---|---|
| Unit tests | every unit target of `make test` at its fixed seed (the point sequencer through `test-pri_ecc-schedule` and `test-pri_ecc_verify`) | `test-units-extended` (`test-pri_ecc`, `test-pri_mont_half` and the array proof harness's simulation `test-fv_mont`, listed in `UNIT_EXTENDED` of the Makefile), `test-pri_compute-long` (which also runs the RSA_PUB step with full-length random exponents that `test-pri_compute` leaves out), `test-pri_ecc-long`, `test-pri_ecc_verify-long`, `test-pri_mont-sweep`, `test-pri_mont_half-sweep` |
| Top level | `test-top`, the tests of `TOP_REGRESSION` in `dv/top/top.mk` | `test-top-long` (`TOP_LONG` with `corpus_1`, and the fault-injection runs), `test-top-extended`, `test-top-ecc-long`, `make trace-compare TRACE_BASE=<commit>` (every top-level port event, cycle by cycle, against the RTL of another commit, over 19 top-level tests) |
| Mutants | `mutants-ci`, the rows of the units in `dv/mutants/ci_units.txt` | `make mutants`, every row, those of the array, the exponent sequencer, the key store and the ring manager included |
| Coverage | `make coverage` on the data of `make test` | none (a test-plan case without a CI test is listed under its long target) |
| Formal | `make formal`: the unbounded ring proof, the half engine's product proof at block size 2 with the lane multiply cut to a table and context 1 idle, the unbounded proof of the lane multiply, the reference identity at block size 2, and the half engine's N' and chained-progress proofs | `make formal-long` (the cover run of the table proof, the table proofs with context 1 free, at four digits and at block size 4, the split reference identity at block size 4 with its exhaustive first-block check `formal-mont_quotient_k4`, the multiply tile and 64-bit lane multiplier proofs `formal-mul_tile` and `formal-mul64`, the planted faults of `formal-faults`, and the earlier proofs that multiply in the lanes), `make formal-ring_cover` |
| Sign-off | `make elab` | `make synth`, `make synth-design`, `make pnr` (the array as `pnr-mont_half` and `pnr-mont_front`, the top's own logic as `pnr-glue`), `make eq`, `make gate-reset-x`, `make gate-top` (the top-level test `gate_set`), `make synth-glue`, `make eq-glue-synth`, `make gate-reset-x-routed` and `make gate-top-routed` (the routed units joined by the routed top-level glue), `make equiv` (RTL changes against an earlier RTL, described in `dv/equiv/`); commands in `tools/`, layout settings in `pnr/` |

`make test-long` runs every defined target named `test-*-sweep`,
`test-*-long` or `test-*-extended`. The long curve runs are split into
shards that run as separate processes and are checked as one test (`make
test-top-ecc_spread-shards SHARDS=6`, and likewise for `ecc_curves`,
`fault_ecc_300`, `fault_crt_300`, `fault_dh`, `crt_spread_50` and
`crt_spread_odd_20`). `make test-top-release` runs the release set of long
top-level runs in priority order, three processes at a time, and prints each
test's result as its last shard ends; the whole set is about ten CPU hours.

`make test` runs one target per core (`JOBS`, which `.ci/run` sets to the
number of cores), the longest first, and prints every target's build and run
time and the totals. Every Verilator build compiles through ccache, with its
cache in `build/ccache`, and model files are kept apart
(`--output-groups 0`) so that a mutant copy recompiles only the files its
fault changes.

The top-level harness (`dv/top/`) drives `primrose_pka` under Verilator with
bus models of host memory, the register port, the key-load port and a seeded
entropy source. Every completion is predicted by the reference model in
`dv/model/` (OpenSSL BIGNUM and EC arithmetic), and RSA, ECDSA, ECDH and
X25519 results are also checked with OpenSSL's own code. A second build of
the harness (`make top-fault-build`) flips single bits in the array and the
operand window for the fault-injection runs. OpenSSL headers come from
Debian's `libssl-dev`, which `.ci/run` installs.

## Measured results

Each figure names the target that measured it and the commit it was
measured on. The release RTL was that of main d963494. The RTL of 57e830f
changes it for timing and adds assertions: the key store's transfer grant (5e158ef), and
restructured paths in the array, the command arbiters, the ALU's read
stage, the point sequencer, the ring manager, the recoding unit, the DMA
write unit and the exponent sequencer (Primrose-PKA Synthesis, section 5).
Over the 19 tests of `make trace-compare`, every top-level port of the
RTL of 57e830f changes in the same cycles to the same values as on 5e158ef, and
the CI share passes on 57e830f with the same compute cycle counts. The long
runs were not repeated on it, so a row that names an earlier commit gives
the figure measured there. The release RTL differs from the RTL of 4c480a4
and dc1a80a in three places: the write unit never rewrites the job's own wipe, the scheduler
leaves halted rings out of its pool hold search, and the exponent's length
limits the window width of RSA_PUB, MOD_EXP and MOD_INV. Only the last
changes a compute cycle count, and only for those three opcodes. A row of
another operation that names dc1a80a or 4c480a4 gives the figure measured
there. Of those rows, the tests in the CI share passed again on b405de1,
the release RTL, and the others were not repeated on it. A row that names
2f4fb55 or 5a0f748 was not repeated on it either.
2f4fb55 also differs in the ring manager's store stage and pool hold, the
reset value of WIDTH (4) and three assertions, and 5a0f748 also in the point
sequencer's state copies and the guard's halt copy compare; none of these
changes a compute cycle count at the same WIDTH. A figure that misses its
requirement or budget is also listed in the known issues.

| Figure | Measured | Requirement or budget | Target |
|---|---|---|---|
| RSA-2048 CRT signature with blinding and verify-after-sign, compute cycles; doorbell to completion at 100-cycle host latency | 202,316; 202,711 (dc1a80a) | 220,000 | `make test-top` (`perf_crt2048`) |
| ECDSA P-256 signature, compute cycles; doorbell to completion | 107,535; 108,013 (2582bd7) | 90,000 | `make test-top` (`perf_ecdsa256`) |
| ECDSA P-256 verification at WIDTH 6 (its reset value), worst of a random signature and signatures built for u1 and u2 whose recodings have nonzero digits four, five or six apart (all positive, all negative below a positive top digit, alternating in sign, or carrying into digit 256) and the alternating-bits pair, compute cycles; doorbell to completion | 101,253; 101,617 (carry6, 2582bd7); the random signature 95,233; 95,597 | 110,000 | `make test-top` (`perf_ecdsa256`), `make test-top-perf_ecdsa256_width` (every pattern at WIDTH 4, 5 and 6, fac948e) |
| X25519, compute cycles; doorbell to completion | 69,220; 69,580 (dc1a80a) | 45,000 (budget) | `make test-top` (`perf_x25519`) |
| RSA_PUB (e = 65537) at WIDTH 6, which the exponent's length limits to 2, compute cycles; doorbell to completion, 2,048 and 1,024 bits | 9,749; 10,187 and 3,925; 4,331 (1baac03), the same at WIDTH 4 and 5 | no slower than at width 4 before the limit: 11,579; 12,017 and 4,687 | `make test-top` (`perf_rsa2048`, `perf_rsa1024`), `make test-top-perf_ecdsa256_width` |
| RSA-1024 CRT, compute cycles, the same after a P-256 signature | 54,255 (dc1a80a) | | `make test-top` (`ecc_retry`) |
| Compute-side operand-memory request trace, cycle by cycle, over keys and scalars with all-equal and alternating ladder bits | equal within each opcode: RSA-1024 CRT (8 jobs, 54,240 cycles), P-256 ECDSA_SIGN (4 jobs, 107,521), X25519 (4 jobs, 69,206) (dc1a80a, with trace hashes equal to those of 2f4fb55 and 5a0f748) | equal | `make test-top-ct_trace-shards SHARDS=3` |
| Zero spread, 50 RSA-1024 CRT jobs with random keys and inputs | one compute cycle count, 54,255 (dc1a80a) | zero spread | `make test-top-crt_spread_50-shards` |
| Zero spread on the curves, random keys and inputs, beside 4,096-bit RSA_PUB jobs loading in the other window | one count each: P-256 ECDSA_SIGN 107,535 (53 jobs), X25519 69,220 (50), P-384 ECDSA_SIGN 242,518 (20), P-521 ECDSA_SIGN 456,550 (20) (dc1a80a) | zero spread | `make test-top-ecc_spread-shards SHARDS=12` |
| Fault injection, 300 RSA-1024 CRT signatures with one flipped bit each in the array pipeline, its write-back path or the operand window | 56 detected (37 operand parity, 19 verify-after-sign), 244 harmless, none released wrong; 44 flips on the write-back path (dc1a80a, the same on 2f4fb55) | no failing signature released | `make test-top-fault_crt_300-shards` |
| Fault injection, 300 P-256 signatures, flips drawn the same way | 41 detected, 259 harmless, none missed: 100% caught (dc1a80a); on 2f4fb55 the same counts, 31 operand parity and 10 curve recheck, with 44 flips on the write-back path | 95% caught | `make test-top-fault_ecc_300-shards` |
| Directed flips in the result stores of the last products of RSA-1024 CRT; parity errors during Garner | 8 of 8 reach operand memory flipped and end in ST_OPMEM_PARITY with no result bytes; 14 of 14 halts leave operand memory zero (dc1a80a) | caught | `make test-top-fault_writeback`, `make test-top-fault_halt_garner` |
| Fault injection, 60 DH-1024 jobs with one flipped bit each | 14 detected (8 operand parity, 6 release check), 46 harmless, none released wrong; 8 flips on the write-back path (dc1a80a) | all 60 run | `make test-top-fault_dh-shards SHARDS=3` |
| Long curve and corpus runs | on 30f6bb3, the release RTL: `corpus_1` (1,500 cases, all 14 aimed codes), `ecc_pool` (700,088 cycles of waiting), `store_watchdog_sign`, `ecc_edge_abort`, and the extended set `rsa_pub_sweep` (on 600065d), `raw_sweep`, `widths`, `width_limit_sweep`, `backpressure_long` and `corpus`, with `test-pri_compute-long`, pass; on dc1a80a: `ecc_points`, `corpus_curve` (600 cases, every aimed code), the slot clear and reload sweeps during the key copy `ecc_edge_clear_sign` and `ecc_edge_reload_sign`, `crt_spread_odd_20` (20 RSA-1152 CRT jobs, one count 79,822) and `ecc_curves` (every opcode, curve and width, with the counts of the earlier runs) pass; `corpus_full` (12,000 malformed cases in 24 units, 35,676,888 cycles) passes on 07f512f with every one of its 15 aimed codes returned | pass | `make test-top-release`, `make test-top-ecc_curves-shards SHARDS=10`, `make test-top-long`, `make test-top-corpus_full-shards SHARDS=12` |
| RSA_CRT and DH at 1,024 to 4,096 bits, every result checked by OpenSSL | passes on dc1a80a, 20 jobs, one compute count a size: RSA_CRT 54,255, 202,316, 661,957 and 1,376,069 at 1,024, 2,048, 3,072 and 4,096 bits; DH 139,375, 647,584, 2,002,468 and 4,573,939 | pass | `make test-top-private_sizes_long-shards SHARDS=10` |
| Chained product at s = 4 (L_m), from the producer's last selected word to its own (dc1a80a) | 46 | 40 (budget) | `make test-pri_mont` (chain-measure) |
| Cycles a block, s = 8, 16 and 32 (dc1a80a) | 27, 27 and 37 | 21, 24, 24 (budgets) | `make test-pri_mont` (chain-measure) |
| PAIR step at s = 16, p and q half a step apart (dc1a80a) | 161.9 | 150 (budget) | `make test-pri_mont` (chain-measure) |
| MOD_LOAD at any s (dc1a80a) | 83 | 100 | `make test-pri_mont` |
| ALU command at s = 4 (L_a): plain and fused forms from memory; chained after an ALU and after an array result (dc1a80a) | 6 and 7; 2 and 3 | 7 (budget, inside a chain) | `make test-pri_malu`, `make test-pri_malu-chain` |
| Co-Z ladder bit (signing and ECDH) and X25519 step | 285 and 288; 167 (5a0f748; `make test-pri_ecc-schedule`, which fails on any other bit period, passes on dc1a80a) | 202 (budget for the co-Z bit) | `make test-pri_ecc`, `make test-pri_ecc-schedule` |
| Line and branch coverage of the CI tests (b405de1) | 98.5% and 98.5%, every module at 90% or more (lowest `pri_mont_half_seq` 90.8% of lines, `pri_key` 91.4%); every test-plan case reached but the P-256 targets, 17 of them by targets outside CI | 90% per module | `make test coverage` (two jobs) |
| Ring proof: no job lost or duplicated (f8b5c39) | unbounded, k-induction of length 3, passes; its cover run reaches a completion at step 20 of 24 (a7a7b85, not repeated on f8b5c39) | | `make formal-ring`, `make formal-ring_cover` |
| Half engine at 4-bit digits, block size 2, three digits, context 1 idle: every product equals A B R^-1 mod N and is below N, with the lane multiply cut to a table of digit products, the lane multiply proved equal to x y and the reference identity proved | passes to depth 64, the product's end; lane multiply unbounded; identity passes (f8b5c39); cover reaches a done at step 61 (be9a2a8, with the half engine of the release, not repeated on f8b5c39) | proved | `make formal`, `make formal-mont_k2_table_cover` |
| The same product proof with context 1 free, every interleaving at a block boundary | not decided: steps 0 to 56 pass, step 57 open when stopped at 6,504 s | proved | `make formal-long` (`formal-mont_k2_table`) |
| Table proof at block size 4, five digits; reference identity at block size 4 | table proof bounded, passes to depth 45 (block 0's low sum, quotient and M*N pass; step 45 open after 13.5 minutes in a run to depth 76); the identity passes with the first block's quotient assumed exact, which an exhaustive check of all 2^31 cases shows | bounded, depth stated | `make formal-long` (`formal-mont_k4_table`, `formal-mont_identity_k4`, `formal-mont_quotient_k4`) |
| N' and the progress of two chained products | pass to depth 80 and 150 (f8b5c39) | | `make formal-mont_k2_nprime`, `make formal-mont_k2_chain` |
| Multiply tile and 64-bit lane multiplier | each tree level keeps the sum of its rows, the tile rows pack at their weights and the last stages add modulo 2^128: 7 and 8 tasks pass | proved | `make formal-mul_tile`, `make formal-mul64` |
| Deliberate test bugs planted in copies of the half engine and the multiplier (f8b5c39, and again on the RTL of 57e830f) | 7 of 7 caught by the table and multiplier proofs | caught | `make formal-faults` |
| Deliberate test bugs (mutants), f8b5c39, the rows of the recoding unit again on 4028643 | 47 rows: 41 killed, 6 equivalent, none waived (M19 and M69 proved again on 4028643, the other four proved on f8dc9f6); the units' own test bugs: guard 14 of 14 and array 8 of 9 on f8b5c39 (M1 survives, Primrose-PKA RTL mutant results, section 3.8), recoding unit 20 of 20 on 4028643 | at most two waived | `make mutants`, `make mutants-prove`, `make mutants-pri_guard`, `make test-pri_mont-mutants`, `make mutants-pri_recode` |
| RTL changes after 5a0f748 against their release form | the ALU chain check (68 of 68 equivalences) and the guard with its halt copy compare, the new state pairs held consistent (340 of 340), proved equal; the point sequencer's new state copies proved equal to the complement of their states at full width; the point sequencer's function not proved equal (the induction step was not decided within 3,000 s); the command arbiter and the ALU read stage of 4028643 proved equal to their release form, and its ring scheduler to that of 5e158ef (86 of 86) | equal | `make equiv-malu_check`, `make equiv-guard_halt`, `make equiv-ecc_pairs`, `make equiv-ecc_state`, `make equiv-cmd_arb`, `make equiv-malu_read`, `make equiv-ring_sched` |
| Whole design after synthesis (57e830f) | 822,687 cells, 58 macros, +169 ps by the layout estimate; with ideal clocks worst +55.1 ps, no endpoint below zero | 0 ps with ideal clocks | `make synth-design` |
| Unit synthesis runs with ideal clocks (57e830f) | all 14 pass with ideal clocks and by the layout estimate; worst `dma` +55.1 ps, `mont_front` +73.8 ps (the store read from port to port), `ring` +84.6 ps, `mont_half` +97.2 ps, every other run +100 ps or more; `PASS synth` | 0 ps with ideal clocks | `make synth` |
| Layout of every unit, the array as its two parts (the half engines placed beside the front end) and the top-level glue (its units cut out and their pins made its ports), one config and SDC, WC and BC corners, read by the checks of the layout document (unrounded slack, open nets by the router's wiring check with clock nets, the constraints as timed) (RTL of 57e830f, settings of 3361217) | 13 of 14 layouts met; the array's front end misses setup at WC by 0.9 ps on two endpoints of its store read (`alu_read_i` to `alu_row_o`), so the target fails; worst hold +7.1 ps (`malu`, BC); no routing violation or open net; the array 802,139 cells, 312,272.4 um2, 87.80 mW at WC. Every layout is a full run from the unit's synthesized netlist; the project has no ECO or metal-change script | met | `make pnr` |
| Routed netlists of the 14 layouts against their RTL, the glue under the top that puts its unit instances back, and the synthesized top-level glue (RTL of 57e830f, layouts above) | all equivalent (every `eq-<block>` prints `PASS`) | equivalent | `make eq`, `make eq-glue-synth` |
| Gate level from unknown state through reset, and the gate-level short set (RTL of 57e830f) | every control output known through 1,214 cycles, on the synthesized whole design and on the routed units joined by the routed glue (made only of layouts, the front end's among them); `gate_set` passes in 242,525 cycles on both netlists (RSA_PUB at 2,048 bits 9,749, RSA-1024 CRT 54,255, P-256 ECDSA_SIGN 107,535, X25519 69,220 compute cycles, and the malformed descriptor), the same cycles as the RTL | | `make gate-reset-x`, `make gate-reset-x-routed`, `make gate-top`, `make gate-top-routed` |
| `.ci/run` on two cores (`taskset -c 0,1`, clean clone, empty HOME) | passes in 2,491 s on 11450e2, the RTL of 57e830f (`make test` 2,255 s, `make formal` 197 s, lint 29 s, packages 4 s, coverage 4 s, elaboration 2 s), with two layouts on the other cores for its first ten minutes; 3,215 s on 57e830f beside layout, trace and gate-level runs | 2,700 s | `.ci/run` |

The stage account of RSA-2048 CRT and the point programs' cycle accounts
are given in the interface specification (sections 7.6 and 9.7), and the
array's in the array specification (sections 4.10 and 10.6).

## Known issues

Each line gives the issue and its reason.

- ECDSA P-256 signing misses its target: 107,535 compute cycles against
  90,000 and 108,013 from doorbell to record (`test-top-perf_ecdsa256`,
  in the known failures, which bound both figures; the worst verification
  in the same test meets its target). Four attempts were made. The stage that
  holds it is the co-Z ladder bit, 285 cycles against its budget of 202
  (`make test-pri_ecc`, interface specification section 9.7): the point
  sequencer names its products by tag, but its ALU commands read their
  sources from operand memory, so each waits for the write-back of the
  product it reads. A version that chained the ALU sources in the point
  sequencer took 300 to 314 cycles a bit and was not kept.
- X25519 takes 69,220 cycles against its budget of 45,000 for the same
  reason. The X25519 step (167 cycles) and Shamir's loop were not
  rescheduled on chained sources.
- WIDTH resets to 6 and sets the window of ECDSA_VERIFY, so software that
  writes 4 puts the worst P-256 verification above 110,000 cycles (120,202
  from doorbell to record, carry4, `make test-top-perf_ecdsa256_width`,
  fac948e; interface specification, section 9.6.5).
- A descriptor that fails only its slot check waits for the random words
  of its opcode and holds the pool, so with a slow entropy source it delays
  other rings' word-taking jobs until the words arrive (design review, row
  SR-02).
- A job waiting for the store stage or in it completes normally when its
  ring is aborted (interface specification, section 4.4), although the requirements list a
  ring abort among the failures (design review, row SR-04).
- A zero rewrite that host memory answers with SLVERR or DECERR is not
  repeated, so the buffer can keep result bytes, and a reset during the
  store stage abandons its writes (design review, rows SR-08 and SR-12).
- A ring aborted in the cycle in which the scheduler picks it for a start
  loses that start, which the ring manager cancels, and the other rings
  lose that one cycle of the start grant, which keeps the abort off the
  pointer rotation for timing.
- The write unit's mark of the job's own wipe is not among the state
  registers that its complement copy checks for faults.
- The chained ALU is built and tested in the array and ALU benches, but no
  sequencer issues a chained ALU command.
- The array misses its latency budgets (`make test-pri_mont`): chained L_m 46
  against 40, 27, 27 and 37 cycles a block at s = 8, 16 and 32 against 21
  and 24, and 161.9 cycles a PAIR step against 150. The running sum
  addressed by absolute column with the next block's A pass issued ahead,
  and the last M*N pass on the tail adders (array specification, section
  4), are not built.
- Timing closes with ideal clocks in every run of `make synth`
  (57e830f), but with 55 ps to spare at worst: the DMA's read address
  register and, in the whole design, the path from the exponent
  sequencer's command valid through the ALU's command arbiter into the
  ALU's launch state. Whole-design figures move by more than 100 ps between
  netlists of nearly the same RTL (the RTL one commit before 57e830f gave
  -20.5 ps on two endpoints), so a later change anywhere in the design can
  bring an endpoint below zero again. Synthesis builds for 95% of the period
  to keep a margin for this (Primrose-PKA Synthesis, sections 2 and 5).
- Of this round's timing changes, the command arbiter, the ALU's read stage
  and the ring scheduler are proved equal to their earlier form (`make
  equiv-cmd_arb`, `make equiv-malu_read`, `make equiv-ring_sched`). The
  half engine, the front end, the point sequencer, the recoding unit, the
  DMA write unit, the exponent sequencer and the rest of the ring manager
  rest on their unit tests, the top-level tests and the port trace
  comparison; attempts to prove the half engine and the point sequencer
  equal did not finish.
- Registers added for timing that are in no complement state pair: the
  front end's copy of its wipe state, which drops the memory requests (a
  flip can make the reader skip a memory step, which ends in a wrong
  product or the watchdog; design review, row TR-02), and the ring
  manager's one-hot copy of each job's ring, its registered key
  destination and opcode table entry, whose sources are in no pair either.
  Assertions check each against its source in simulation only.
- The array's unit test bug M1 (a MOD_LOAD beside a running context not
  dropped) survives `make test-pri_mont-mutants`: since chained issue the
  command port waits for busy slots before it takes any command without a
  chained source, so the check matters only for a MOD_LOAD that carries a
  chain flag on its second or third source, which no test sends (mutant
  results, section 3.8).
- `make pnr` fails on one layout: the array's front end misses setup at WC
  by 0.9 ps on two endpoints (RTL of 57e830f, settings of 3361217). The
  path is the store read from `alu_read_i` to `alu_row_o`, which the
  ALU's chained sources need within the cycle and which runs from one port
  budget to the other, leaving 659 ps for the read. The read inputs were
  placed beside the row outputs and setup repair was given a margin of
  40 ps, which took the path from -14.9 ps to -0.9 ps; the margin alone
  gave -5.6 ps, and margins of 20 and 80 ps gave -30.7 and -25.2 ps with the
  pins placed (Primrose-PKA Layout, section 6). Registering the
  read would move `alu_row_o` a cycle and change the chained ALU's cycle
  counts, so it is not built. Every other layout meets its checks
  (Primrose-PKA Layout, section 5).
- The layout counts each unit's port delays from the clock at one of its
  flip-flops, which assumes a chip clock tree balanced to each unit's
  latency (about 230 ps for the ring to 638 ps for the array's front end);
  no whole-design layout checks it. The gate-level set runs on the routed
  units joined by the routed glue in function only (zero delay), so
  the timing between units is not analysed, and the joined netlist is
  proved part by part (13 unit proofs and the glue), not as one design. It
  starts from random two-state values; only the reset check starts from
  unknown values. The ALU's worst hold slack is +7.1 ps at BC (`make
  pnr`, RTL of 57e830f). The
  half engine's result words are not registered at its port.
- The array's result stores, tags and loaded moduli outlive a job when the
  next job keeps the same slot ownership map. Every issuer names only tags
  of its own job, so no wrong result is taken in any test, but the exponent
  sequencer's sequence counter does not skip a tag that is still stored, as
  the array specification's rule for the array's counters does, and a job's
  last results stay readable in the stores until they are overwritten.
- The refused-grant hold of the array's result port (array specification,
  section 5.3) never acts while every grant is given. This rests on the
  section's bound, the array bench and the assertion `MontHoldRefused`,
  not on a proof, and the assertion checks nothing after the first refused
  bank of a run.
- The ALU's `read_pending_o` is left unconnected: both sequencers hold
  later writers until an ALU command's done pulse, which follows its last
  read. An issuer that released them earlier would need it joined.
- The ALU's parity is checked at the operand-memory unit only; no bench
  joins pri_malu to pri_opmem with a bit flipped between them.
- The array is proved correct at 4-bit digits, block size 2 and three
  digits with the other context idle only (`formal-mont_k2_idle_table`).
  With context 1 free the proof passes its first 57 steps, through both low
  sums and quotients for every interleaving, and is undecided at step 57,
  so the interleavings of the final step are not proved
  (`formal-mont_k2_table`, in the known failures); other engines did no
  better. At block size 4 the table proof is bounded at depth 45, short of
  the product's end. The reference identity at block size 4 passes only
  with its first block's quotient assumed exact, which an exhaustive
  simulation of the 2^31 cases checks rather than a proof. The proofs cut
  the lane multiply to a table of digit products (Formal proofs, section 1),
  and the 64-bit multiplier and its tile are proved on their own, level by
  level, with the schoolbook expansion and one reordering of sums left to
  arithmetic; no proof places them in a 64-bit lane. The dropped-column
  carry is never set at three digits in blocks of two, so it is proved only
  by the four-digit table proof with context 1 idle
  (`formal-mont_k2_s4_table`, in `make formal-long`). The earlier proofs that multiply in the lanes stay
  listed as undecided and were not rerun on the release RTL.
- Coverage (`make coverage`, in the known failures): the test-plan case of
  the P-256 targets is missed because `perf_ecdsa256` fails. The full
  design never exercises a chained ALU source. The CI share does not run
  the point sequencer's job runs (`test-pri_ecc`, in
  `make test-units-extended`); in CI the sequencer is checked by its
  schedule run, the ECDSA_VERIFY bench and the top-level curve tests, and
  `pri_ecc_engine` (92.6% of lines) and `pri_key` (90.7%) sit close to the
  limit.
- The point sequencer's folded pairs catch any one or two flipped bits, but
  three or more can cancel, and a state bit flipped with its own copy bit
  cannot be seen. The slot table's register masks enter its copy through
  an 8-bit fold of their own, so two flips 8 bits apart in one mask cancel.
  A flip of the slot-table, program or writer pair in the sequencer's done
  cycle sets the alarm only. The double-scalar unit's pair holds its 25
  control bits, not its whole state.
- The point sequencer with its new state copies is not proved equal to its
  release form (`make equiv-ecc_state`: the induction step was not decided
  within 3,000 s). Its function rests on the repeated unit and top-level
  runs, in which every compute cycle count and trace is unchanged. The
  guard's proof (`make equiv-guard_halt`) holds the new pairs consistent,
  which `make equiv-ecc_pairs` proves, and shows fault-free equality only; the halt copy compare
  itself rests on the guard bench. The guard's `NumHalt` defaults to 1,
  at which the compare never fires; the top sets 8.
- ECDSA_VERIFY has no second check of its outcome (design review, row
  RC-25). The guard releases the point sequencer's status for this opcode
  as it is, and the engine's status register, the ALU's equal flag of the
  final compare and the guard's done registers are in no complement pair,
  so one flipped bit there can report a forged signature as valid.
- No top-level run
  flips the point sequencer's or the guard's state pairs; they are flipped
  only in the guard bench. The fault-injection build counts every array
  register, so the simulation-only flag of the assertion `MontHoldRefused`
  is one more flip target (137,876 bits), and its flips can only be
  harmless.
- The ring proof runs without the design's assertions, so the ring
  assertions (`failed_job_leaves_no_result`, `hold_goes_to_next_lacking`,
  `no_hold_for_halted` and others) are checked in simulation only.
- `make mutants-prove` accepts a pass of its first prover, which from any
  matched state cannot tell a changed reset value and was seen to pass two
  such rows without checking anything. Those rows (M37, M69) are proved by
  the miter from reset as well, but M04 rests on the first prover alone,
  because its miter did not finish in 1,200 s (Primrose-PKA RTL Mutant
  Results, section 4.3).
- The ring proof assumes that ENABLE holds each value for two cycles. A
  one-cycle drop of ENABLE as a job starts would fetch its index again; the
  register port cannot make such a pulse.
- The request-trace test compares banks and write flags, not addresses, and
  runs each job with nothing loading in the other window. For a valid RSA
  key only the 65 top ladder bits can be chosen; the fully patterned
  exponents come from keys that fail verify-after-sign, whose traces are
  compared up to their end.
- A single product above 32 words runs on one half, so a 4,096-bit product
  takes about 1,100 cycles (accepted in the review, row AR-12).
- `primrose_pka.sv` and `pri_pkg.sv` are past the 600-line split point
  (mostly instance connections, and types and functions).
- The second simulator runs the unit testbenches by hand only; no make target
  in CI uses it.
- The CI command uses 1,724 s of its 2,700 s on two cores (f58ed3e,
  `.ci/run`), and `make test` keeps both cores busy (about 3,100 CPU s), so
  a target added to the CI share costs about half its CPU time in wall
  time. The array's unit runs (`test-pri_mont`, about 340 CPU s) are the
  first to move to `make test-units-extended` if the share grows; every
  module keeps 90% of lines and branches without them (`make
  coverage-report` on the data of a `make test` run of dc1a80a, with
  `test-pri_mont` left out of `COVERAGE_TESTS`).
