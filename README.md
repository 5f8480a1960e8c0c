# Primrose-PKA

Primrose-PKA is a public-key offload engine in SystemVerilog. Software places
64-byte descriptors in eight submission rings in host memory; the engine reads
them and their operands through a 128-bit AXI4 manager, computes on a 16-lane
64-bit Montgomery array and writes the result and a 16-byte completion record
back. Private keys enter only through a key-load port into sixteen key slots,
and random words through an entropy port. The target is ASAP7 at one 480 MHz
clock.

The ports, registers, descriptor and completion layouts, status codes and
every ordering rule are specified in `doc/interface.rst`. The review findings
against the architecture and the tests that cover them are in
`doc/design_review.rst`.

## Block diagram

```
 AXI4-Lite --> pri_csr <---> pri_ring ----+----> pri_dma <-----> AXI4 manager, 128 bit
 irq <-----------'               |        |         |
                                 |        |         v
 key port ---> pri_key ----------+--------+---> pri_opmem (4 banks, 2 windows of 1,024 words)
 entropy ----> pri_recode -------+                 ^        ^        ^
               (pool, blinding)  v                 |        |        |
                             pri_mexp ---cmds---> pri_mont  pri_malu  pri_recode (scan)
                  (public, ladder, Garner)        |
                                 |                +-- half 0: 8 lanes, contexts 0 and 1
                                 |                +-- half 1: 8 lanes, contexts 0 and 1
                             pri_guard: release gate, state compare, fault path
```

`pri_ecc`, the point sequencer, is built and tested on its own but is not yet
connected at the top level (see the known issues).

## Features that work

- Eight rings with two prefetched descriptors each, weighted round-robin
  counted in jobs, a pool reservation so that a ring needing many random words
  cannot starve, per-ring abort and a watchdog that counts only the cycles a
  job is being worked on.
- Three-stage job pipeline (load, compute, store) on two operand windows, so
  one job loads while the previous one computes; completions of a ring leave
  in submission order.
- Descriptor validation and input checks with one status code each, and one
  store-stage failure path that rewrites zeros over any result bytes already
  written.
- AXI4 manager with eight reads and four writes outstanding, bursts of up to
  16 beats that never cross 4 KiB, octet strings of any length converted to
  and from little-endian words, leading-zero strip and length checks.
- Operations RSA_PUB, MOD_MUL, MOD_EXP, MOD_INV (Fermat) and MOD_RED from 129
  to 4,096 bits (1,024 to 4,096 for RSA_PUB), with R^2 mod N computed on chip,
  sliding windows over constant-length-nonzero partitions of the exponent and
  a compare of every result below its modulus before release.
- RSA_CRT and DH from 1,024 to 4,096 bits with the key taken from a granted
  slot: exponents blinded by a 64-bit random multiple of p - 1, a Montgomery
  ladder of a fixed length whose every step is one paired product sharing its
  multiplicand (the p and q ladders side by side on the two contexts up to
  16 words), Garner recombination, verify-after-sign with the slot's public
  exponent in a fixed number of products, and the R1 = g R0 release check of
  DH. Compute cycles depend only on the opcode and the size.
- Montgomery array of two halves of eight lanes, each half an engine with two
  contexts, so four products run at once. A pair of products shares one read
  of its multiplicand, every result lands in a tagged buffer from which the
  next command can take it, and the final subtraction is always computed
  (Primrose-PKA Montgomery Array specification).
- Modular ALU that buffers one group of four words, with its modulus copies
  behind the RAM wrapper.
- Key store of sixteen 225-word slots with word parity, clear on command, on
  parity error and on reset, and an atomic transfer into operand memory that
  a clear or reload of the slot cancels.
- Complement-encoded copies of the control state, compared every cycle by
  `pri_guard`, and kept through synthesis.

## Build and test

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall`, slang and the Verible format check on the
shipped build (`rtl/primrose_pka.f`); the waivers and their reasons are in
`rtl/lint.vlt`. `make test` runs every unit testbench, the reference-model
self-test, the top-level regression and the mutants of the units listed in
`dv/mutants/ci_units.txt`, and compares the results with
`dv/known_failures.txt`. `make elab` reads the whole design under the
synthesis tool's chip rules and refuses latches, loops and undriven or
multiply driven nets. `make synth`, `make mutants` and `make formal` run
outside CI. The commands of the synthesis tool, the simulator and the other
vendor tools are kept in `tools/`, whose README lists their versions and
which tool runs each step.

`make test` runs one target per core (`JOBS`, which `.ci/run` sets to the
number of cores), the longest first, and prints every target's build and run
time and the totals. `make test-long` runs the long sweeps outside CI: every
defined target named `test-*-sweep`, `test-*-long` or `test-*-extended`
(among them `test-top-long`, `test-pri_mont-sweep` and
`test-pri_compute-long`), and fails when the top-level or array sweep is
missing. A whole `.ci/run` on six cores took 1,127 seconds, in which the
test targets used 5,578 CPU seconds, so two cores need at least 47 minutes
(known issues).

The top-level harness (`dv/top/`) drives `primrose_pka` under Verilator with
bus models of host memory, the register port, the key-load port and a seeded
entropy source. Every completion is predicted by the reference model in
`dv/model/` (OpenSSL BIGNUM), and RSA_PUB and RSA_CRT results are also
checked with OpenSSL's own RSA code. A second build of the harness
(`make top-fault-build`) flips single bits in the array and the operand
window for the fault-injection runs. OpenSSL headers come from Debian's `libssl-dev`,
which `.ci/run` installs.

## Measured results

Each figure names the target that measured it. A figure that misses its
requirement or budget is also listed in the known issues.

| Figure | Measured | Requirement or budget | Target |
|---|---|---|---|
| RSA-2048 CRT signature with blinding and verify-after-sign, compute cycles | 296,498, the same for all 8 keys and inputs | 220,000 | `make test-pri_compute-long` |
| RSA-2048 CRT, doorbell to completion, 100-cycle host latency | 296,894 | 220,000 | `make test-top` |
| RSA-1024 CRT, compute cycles over 50 random keys and inputs | 80,455 for all 50 | zero spread | `make test-top-crt_spread_50`, part of `make test-top-long` |
| DH-2048, compute cycles, the same for both inputs | 955,399 | none stated | `make test-pri_compute-long` |
| RSA-2048 public operation, e = 65537, compute cycles | 16,141 (11,714 on the former array and ALU) | none stated | `make test-top` |
| Montgomery product at s = 4, one operand forwarded (L_m) | 54 | 32 (budget) | `make test-pri_mont` |
| Extra cycles per four-word block (s = 8 minus s = 4) | 36 | 21 (quotient-loop budget) | `make test-pri_mont` |
| PAIR at s = 16 on context 0 and on context 1, both done | 227 | 150 (budget) | `make test-pri_mont` |
| MOD_LOAD at s = 4 and s = 64 | 95 and 95 | 100 (budget) | `make test-pri_mont` |
| Montgomery product alone at s = 16, 32 and 64 | 174, 438 and 1,366 | | `make test-pri_mont` |
| Lane issue share with four s = 16 products in flight, computed from the products' issue cycles | 0.61 | | `make test-pri_mont` |
| ALU command at s = 4 (L_a), fused forms | 7 | 7 (budget) | `make test-pri_malu` |
| DMA throughput | one 16-byte beat per cycle each way | one beat per cycle | `make test-pri_dma` |
| Top-level simulation speed | about 9,400 to 13,000 cycles a second per process | | `make test-top` |
| Whole-design setup slack at the slow corner, 2,083 ps, by the synthesis estimate of the layout | +48 ps | 0 ps | `make synth-design` |
| Whole-design setup slack with ideal clocks and unbuffered nets | -97.1 ps, 28 endpoints below zero | 0 ps | `make synth-design` |
| Whole design after synthesis | 664,651 cells, 136,481 registers, 56 SRAM macros | | `make synth-design` |

## Known issues

Each line gives the issue and its reason.

- ECDSA_SIGN, ECDSA_VERIFY, ECDH and X25519 are not built and answer
  ST_BAD_OPCODE. `pri_ecc` (micro-engine, ROM programs for validation,
  Jacobian doubling and addition for a = -3 and general a, affine conversion,
  curve table and constant writer) passes its own testbench but is not
  connected in `primrose_pka`: the ring does not yet request curve constants,
  the command ports of the two sequencers are not merged, and the co-Z
  ladder, Shamir's loop and the X25519 ladder are not written. The
  requirements' targets for P-256 signing and verification and the ECC fault
  injection are therefore not measured.
- RSA-2048 CRT misses its target: 296,498 compute cycles against 220,000
  (`make test-pri_compute-long`, `test-top-perf_crt2048` in the known
  failures). Each ladder step waits for a PAIR of two 16-word products on
  each half, which takes about 227 cycles against a budget of 150.
- The array misses its cycle budgets: L_m 54 against 32, 36 cycles a block
  against 21 and the PAIR step 227 against 150. The review of the array
  specification had recomputed at least 33, 29 and 167 from its latencies.
  The engine issues the next block's A pass only after the M*N columns it
  needs are written, and about three cycles a pass retire only the top
  columns.
- A single product above 32 words runs on one half, so a 4,096-bit product
  takes 1,366 cycles and RSA_PUB-2048 and MOD_EXP take longer than on the
  former full-array mode (accepted in the review, row AR-12).
- `test-top-private_checks` fails: an RSA_CRT job that ends with
  ST_OPERAND_LONG (input 0 longer than size_bits) sets IRQ_STATUS.JOB_FAULT,
  which only faults may set. The same case on DH does not. The cause is not
  yet found.
- Timing: the synthesis estimate of the layout meets 2,083 ps on the whole
  design (+48 ps), but with ideal clocks 28 endpoints are below zero, the
  worst -97.1 ps from `u_guard.state_q` to the key-copy queue and -86.7 ps in
  the quotient column adders of the array. `pri_dma` alone misses by
  -102.3 ps with ideal clocks. No layout has been run.
- The secret-exponent sequencer added about 290,000 cells to the whole
  design (376,509 cells before it was merged, 664,651 after), and 15,432
  register bits of the array are found constant by synthesis. Neither has
  been examined.
- `pri_malu.sv` (about 750 lines of logic) and `pri_mexp_priv.sv` (649)
  are past the 600-line split point, and
  `pri_mont_half.sv` and `pri_mont_half_seq.sv` are at about 650 lines.
- The ALU now rereads the operands of a modular command longer than four
  words, so RSA_PUB-2048 and MOD_MUL-4096 take more compute cycles than
  before (12,145 against 11,712 and 12,655 against 10,758 in
  `make test-pri_compute`).
- Mutants (`make mutants-ci`, in the known failures): rows M04, M05 and M19
  are proved equivalent and M18 is waived, but M35, M37, M40 and M42 survive
  with no test or proof yet, M31's old text now stands on four lines so it is
  not applied, and M34 was not run because the mutant runner's copy of
  `test-pri_csr` did not pass unmodified although `make test-pri_csr` passes.
  Of the rows drawn last, M45 is killed and M43 and M44 do not build, so they
  leave the table at the next `make mutants-redraw`. Results are in
  `dv/mutants/results.rst`.
- Zero cycle-count spread is shown for 4 RSA-1024 CRT keys in CI, for 50
  (`make test-top-crt_spread_50`, 80,455 cycles for all) and for
  8 RSA-2048 CRT keys in `make test-pri_compute-long`. The odd-word-count run
  beside a loading job that waits on entropy and the 300-flip RSA-1024
  fault-injection run are in `make test-top-long` and were not run on the
  final design. P-256 signing and X25519 spread and fault injection are not
  built.
- `make test-top-private_sizes_long` (RSA_CRT and DH at 1,024 to 4,096
  bits) fails on its harness bound: no job completed within 3,000,000
  cycles while the 4,096-bit RSA_CRT and DH jobs were pending, after 16.3
  million cycles of smaller jobs. A DH-4096 job needs about 4,161 ladder
  steps of about 1,400 cycles each on one half per product, so it likely
  holds the compute stage past the bound, but a hang has not been ruled out.
- The reference model ignores blinding, so its predictions hold only for
  prime p and q, which every test key has.
- CI does not fit its 45-minute size on two cores: the test targets take
  5,578 CPU seconds, at least 47 minutes on two cores, the largest being the
  mutants (2,110), the top level (1,115) and the builds of the ring and
  compute-cluster testbenches. A two-core `.ci/run` under `taskset -c 0,1`
  had finished lint, the mutants and `test-pri_compute` after 34 minutes.
- Formal proofs (`make formal`, outside CI) are incomplete: the ring proof
  is bounded at depth 20 (the first completion after reset), and both bounded
  runs of the array's half engine (block sizes 2 and 4) time out before the
  product completes, which counts as a failure.
- Line and branch coverage (`make coverage`) is not yet collected for the
  whole design; `make coverage-pri_dma` exists for one unit.
- The second simulator runs the unit testbenches by hand only; no make target
  in CI uses it.
