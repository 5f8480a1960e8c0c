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
                                 v                 |        |        |
                             pri_mexp ---cmds---> pri_mont  pri_malu  pri_recode (scan)
                                 |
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
number of cores), the longest first, so that the single-threaded top-level run
overlaps the unit builds. Each Verilator build compiles with two jobs and no
simulation threads. The runner prints every target's build and run time in
wall seconds, its CPU seconds, and the totals. `make test-long` runs the long
sweeps outside CI: every defined target named `test-*-sweep`, `test-*-long` or
`test-*-extended`. It fails when no top-level sweep (`test-top-extended` or
`test-top-long`) or no `test-pri_mont-sweep` is defined.

The CPU seconds of each test target, built and run alone (`make <target>`),
are given in the following table, with the wall time they give on two idle
cores. A build is counted at half its CPU time, because its compile runs two
jobs, and a run at its full CPU time. The figures were taken on a shared
machine whose load average stood between 17 and 36 on eight cores, so its
wall times are not given.

| Target | Build CPU (s) | Run CPU (s) | Two idle cores (s) |
|---|---|---|---|
| `test-top` | 680 (a) | 666 | 1,006 |
| `mutants-ci` | about 2,200 with the runs (b) |  | about 1,100 |
| `test-pri_compute` | 279 | 234 | 374 |
| `test-pri_ring` | 686 | 2 | 345 |
| `test-pri_ecc` | 318 | 50 | 209 |
| `test-pri_mont` | 336 | 42 | 210 |
| `test-pri_key` | 126 | 0 | 63 |
| `test-pri_csr` | 61 | 0 | 31 |
| `test-pri_opmem` | 53 | 0 | 27 |
| `test-pri_malu` | 42 | 11 | 32 |
| `test-pri_recode` | 30 | 14 | 29 |
| `test-pri_dma` | 30 | 4 | 19 |
| `test-pri_guard` | 25 | 0 | 13 |
| `test-model` | 18 | 9 | 18 |

(a) Built alone. The same build took 1,158 CPU seconds inside the CI run on
the loaded machine, so the CPU figures carry that spread.

(b) The 3,637 CPU seconds measured with the compiler cache of the mutant
copies, less the two runs cut since (section 7 of the mutant results). `make
lint` takes 26 CPU seconds and `make elab` two.

With one target per core, the top-level test fills one core for about 17
minutes and the other targets the other core. Without the mutants, `make lint
test elab` is expected to take about 31 minutes on two cores, the sum of all
CPU seconds halved. The mutant share, about 18 minutes, is the largest part
after the top level and brings the total to about 50 minutes, above the
45-minute budget of a two-core CI run (see the known issues).

The top-level harness (`dv/top/`) drives `primrose_pka` under Verilator with
bus models of host memory, the register port, the key-load port and a seeded
entropy source. Every completion is predicted by the reference model in
`dv/model/` (OpenSSL BIGNUM), and RSA_PUB results are also checked with
OpenSSL's own RSA code. OpenSSL headers come from Debian's `libssl-dev`,
which `.ci/run` installs.

## Measured results

Each figure names the target that measured it.

| Figure | Measured | Requirement or budget | Target |
|---|---|---|---|
| RSA-2048 public operation, e = 65537, compute cycles | 11,714 | none stated | `make test-top` |
| RSA-2048 public operation, doorbell to completion, 100-cycle host latency | 12,151 | none stated | `make test-top` |
| Montgomery product at s = 4, one operand forwarded (L_m) | 51 | 32 (budget) | `make test-pri_mont` |
| Extra cycles per four-word block (s = 8 minus s = 4) | 31 | 21 (quotient-loop budget) | `make test-pri_mont` |
| PAIR at s = 16 on context 0 then context 1 | 428 | 150 for both (budget) | `make test-pri_mont` |
| Montgomery product at s = 16, 32 and 64 | 150, 318 and 870 | | `make test-pri_mont` |
| ALU command at s = 4 (L_a), fused forms | 7 | 7 (budget) | `make test-pri_malu` |
| ALU command at s = 4, other forms | 5 to 6 | 7 (budget) | `make test-pri_malu` |
| DMA throughput | one 16-byte beat per cycle each way | one beat per cycle | `make test-pri_dma` |
| Slot sweep after reset | 226 cycles | | `make test-pri_key` |
| Window sweep after reset | 512 cycles | | `make test-pri_opmem` |
| Whole-design worst setup slack, slow corner, 2,083 ps | -111 ps | 0 ps | `make synth` |
| Whole design after synthesis | 672,490 cells, 153,778 registers, 48 SRAM macros | | `make synth` |

## Known issues

Each line gives the issue and its reason.

- RSA_CRT, DH, ECDSA_SIGN, ECDSA_VERIFY, ECDH and X25519 are not built. They
  answer ST_BAD_OPCODE. The secret-exponent ladder, exponent and scalar
  blinding, Garner recombination and verify-after-sign are not written yet.
  The rules they must keep are in the specification (section 9) and their
  planned cases in `doc/test_plan.rst`.
- `pri_ecc` (micro-engine, ROM programs for validation, Jacobian doubling and
  addition for a = -3 and general a, affine conversion, curve table and
  constant writer) passes its own testbench but is not connected in
  `primrose_pka`: the ring does not yet request curve constants, the command
  ports of the two sequencers are not merged, and the co-Z ladder, Shamir's
  loop and the X25519 ladder are not written.
- The requirements' targets for RSA-2048 CRT (220,000 cycles), ECDSA P-256
  signing and verification (90,000 and 110,000), zero cycle-count spread and
  fault injection are not measured, because those operations are not built.
- The array misses its cycle budgets (L_m 51 against 32, 31 cycles a block
  against 21, a PAIR step at s = 16 in 428 against 150) because the two
  halves never run two commands at once: one 16-lane engine runs one command
  at a time, and halves and contexts exist only as slot storage. Operands of
  up to eight words are not copied across a half's lanes, and the final step
  takes five cycles, not two.
- Timing is not met: `make synth` reports -111 ps worst setup slack on the
  whole design at the slow corner, on 64-bit add-and-select paths in the
  Montgomery array's column adders; the ALU, key store, ring and DMA units
  have paths with negative slack under ideal clocks. No layout has been run.
- `pri_malu` keeps its candidate buffer and two modulus copies (about
  32 Kbit) in flip-flops, so it is about 140,000 cells; it should move these
  arrays behind the RAM wrapper.
- Mutants: every unit's rows run in CI (`make mutants-ci`). M05 and M19 are
  proved equivalent, and M06 and M18 are waived because their proofs did not
  finish (both are equivalent by argument). M03, M13 and M14 (lines gone)
  and M33 (does not build) leave the table at the next `make mutants-redraw`.
  The mutant share of the CI time, about 18 minutes on two cores, is above
  its aim of ten. Results are in `dv/mutants/results.rst`.
- Formal proofs (`make formal`, outside CI) are incomplete: the ring proof
  is bounded at depth 20 (the first completion after reset), the Montgomery
  core at block size 4 is bounded at depth 105 without reaching the product,
  and the block-size-2 proof is undecided at step 84, which counts as a
  failure.
- Line and branch coverage (`make coverage`) is not yet collected for the
  whole design; `make coverage-pri_dma` exists for one unit.
- The top level simulates at about 2,500 cycles a second, so the regression
  takes about ten minutes and the full test run longer than the ten-minute
  aim.
- The second simulator runs the unit testbenches by hand only; no make target
  in CI uses it.
