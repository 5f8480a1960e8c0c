# Primrose-PKA

Primrose-PKA is a public-key offload engine in SystemVerilog. Software places
64-byte descriptors in eight submission rings in host memory; the engine reads
them and their operands through a 128-bit AXI4 manager, computes on a 16-lane
64-bit Montgomery array and writes the result and a 16-byte completion record
back. Private keys enter only through a key-load port into sixteen key slots,
and random words through an entropy port. The target is ASAP7 at one 480 MHz
clock.

The ports, registers, descriptor and completion layouts, operations, status
codes and every ordering rule are specified in `doc/interface.rst`. The array
is specified in `doc/montgomery_array.rst`, and the review findings against
the architecture, the array and the curve operations, with the tests that
cover them, are in `doc/design_review.rst`.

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
- RSA_PUB, MOD_MUL, MOD_EXP, MOD_INV (Fermat) and MOD_RED from 129 to 4,096
  bits (1,024 to 4,096 for RSA_PUB), with R^2 mod N computed on chip, sliding
  windows over constant-length-nonzero partitions of the exponent and a
  compare of every result below its modulus before release.
- RSA_CRT and DH from 1,024 to 4,096 bits with the key taken from a granted
  slot: exponents blinded by a 64-bit random multiple of p - 1, a Montgomery
  ladder of a fixed length whose every step is one paired product sharing its
  multiplicand (the p and q ladders side by side on the two contexts up to
  16 words), Garner recombination, verify-after-sign with the slot's public
  exponent in a fixed number of products, and the R1 = g R0 release check of
  DH. Compute cycles depend only on the opcode and the size.
- ECDSA_SIGN, ECDSA_VERIFY and ECDH on P-256, P-384 and P-521, and X25519 on
  Curve25519, on the microcoded point sequencer `pri_ecc`: curve constants
  copied into the window during the load stage, point validation, a regular
  co-Z ladder over t + 65 bits with Z carried through it, the X25519 ladder
  with randomized projective coordinates and its Kummer-line check, Shamir's
  double-scalar loop over canonical signed digits in constant-length-nonzero
  windows, the on-curve recheck and the s k = e + r d check before release,
  and the ST_SIGN_RETRY and ST_SIG_INVALID outcomes. A secret scalar is
  folded to min(a, n - a) and blinded as a + m n with an odd m, so that no
  valid scalar (1 and n - 1 included) meets the point at infinity in the
  ladder, and the blinded scalar is checked by its square before the ladder.
  Fermat inversion runs as a service of `pri_mexp` on its own array slot, so
  the nonce inversion of ECDSA_SIGN runs beside the ladder.
- Montgomery array of two halves of eight lanes, each half an engine with two
  contexts, so four products run at once. A pair of products shares one read
  of its multiplicand, every result lands in a tagged buffer from which the
  next command can take it, and the final subtraction is always computed.
  The two sequencers share the array and the ALU through an arbiter that
  gives its grant to the new job's sequencer at compute start, under a slot
  ownership map written at compute start, whose change unloads every
  context.
- Key store of sixteen 225-word slots with word parity, clear on command, on
  parity error and on reset, and an atomic transfer into operand memory that
  a clear or reload of the slot cancels.
- Complement-encoded copies of the control state, compared every cycle by
  `pri_guard`, and kept through synthesis.

## Build and test

The test command is:

```
make lint test coverage formal elab
```

`make lint` runs Verilator `-Wall`, slang and the Verible format check on the
shipped build (`rtl/primrose_pka.f`); the waivers and their reasons are in
`rtl/lint.vlt`. `make test` runs every unit testbench, the reference-model
self-test, the top-level regression and the mutants of the units listed in
`dv/mutants/ci_units.txt`, and compares the results with
`dv/known_failures.txt`. Every simulation build of `make test` counts lines
and branches, and `make coverage` merges what the runs wrote and checks 90%
of lines and branches per module and the test plan's cover points
(`dv/coverage/README.rst`). `make formal` runs the SymbiYosys proofs, each
with a time limit (`dv/formal/README.rst`). Both read the known-failures list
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
| Unit tests | every unit target of `make test` at its fixed seed | `test-pri_compute-long`, `test-pri_ecc-long`, `test-pri_ecc_verify-long`, `test-pri_mont-sweep`, `test-pri_mont_half-sweep` |
| Top level | `test-top`, the tests of `TOP_REGRESSION` in `dv/top/top.mk` | `test-top-long` (`TOP_LONG` and the fault-injection runs), `test-top-extended`, `test-top-ecc-long` |
| Mutants | `mutants-ci`, the rows of the units in `dv/mutants/ci_units.txt` | `make mutants`, every row, those of the array, the exponent sequencer, the key store and the ring manager included |
| Coverage | `make coverage` on the data of `make test` | none (a test-plan case without a CI test is listed under its long target) |
| Formal | `make formal`: the unbounded ring proof and both core proofs | `make formal-ring_cover` |
| Sign-off | `make elab` | `make synth`, `make synth-design`, `make pnr` |

`make test-long` runs every defined target named `test-*-sweep`,
`test-*-long` or `test-*-extended`. The long curve runs are split into
shards that run as separate processes and are checked as one test (`make
test-top-ecc_spread-shards SHARDS=6`, and likewise for `ecc_curves`,
`fault_ecc_300`, `fault_crt_300`, `fault_dh`, `crt_spread_50` and
`crt_spread_odd_20`).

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

Each figure names the target that measured it. A figure that misses its
requirement or budget is also listed in the known issues.

| Figure | Measured | Requirement or budget | Target |
|---|---|---|---|
| RSA-2048 CRT signature with blinding and verify-after-sign, compute cycles | 240,221 | 220,000 | `make test-top` (`perf_crt2048`) |
| RSA-2048 CRT, doorbell to completion, 100-cycle host latency | 240,615 | 220,000 | `make test-top` (`perf_crt2048`) |
| ECDSA P-256 signature, compute cycles; doorbell to completion | 130,224; 130,700 | 90,000 | `make test-top` (`perf_ecdsa256`) |
| ECDSA P-256 verification, compute cycles, WIDTH 4 (its reset value) | 117,179 | 110,000 | `make test-top` (`perf_ecdsa256`) |
| ECDSA P-256 verification, compute cycles, WIDTH 6, on main 23de9aa before the verify program's last change | 105,609 | 110,000 | `make test-top-ecc_edge_width_p256` |
| ECDH P-256 and X25519, compute cycles | 129,493 and 82,189 | none stated (X25519 budget 45,000) | `make test-top-ecc_smoke` |
| ECDH and ECDSA_SIGN, P-384 and P-521, compute cycles, the same for every edge scalar | P-384 308,229 and 309,196; P-521 557,489 and 559,756 | none stated | `make test-top-ecc_edge_scalars_p384` and `_p521` |
| Point sequencer alone (fixed-latency service model): P-256 ECDH, ECDSA_SIGN and X25519 | 122,816, 123,179 and 73,291 | | `make test-pri_ecc` |
| Inversion service, P-256 p, P-521 p | 16,998 and 84,546 | | `make test-pri_compute` |
| RSA-1024 CRT and DH-1024 compute cycles, the same after a job of either sequencer | 75,018 and 180,011 | zero spread | `make test-pri_compute` |
| Montgomery product at s = 4, one operand forwarded (L_m) | 54 | 32 (budget) | `make test-pri_mont` |
| Extra cycles per four-word block | 34 | 21 (quotient-loop budget) | `make test-pri_mont` |
| PAIR at s = 16 on both contexts, per step over a 16-step ladder | 183.6 | 150 (budget) | `make test-pri_mont` |
| Montgomery product alone at s = 16, 32 and 64 | 156, 313 and 1,097 | | `make test-pri_mont` |
| ALU command at s = 4 (L_a), fused forms | 7 | 7 (budget) | `make test-pri_malu` |
| Line and branch coverage of the CI tests | 96.7% and 98.7% (four modules below 90%) | 90% per module | `make coverage` |
| Fault injection, 300 RSA-1024 CRT signatures with one flipped bit each in the array or the operand window | 68 detected (40 operand parity, 28 verify-after-sign), 232 harmless, none released wrong | no failing signature released | `make test-top-fault_crt_300` (run as six shards of 50, on the array before its latest timing changes) |
| Fault injection, 300 P-256 signatures with one flipped bit each in the array or the operand window | 44 detected (13 curve recheck, 31 operand parity), 256 harmless, none missed: 100% caught | 95% caught | `make test-top-fault_ecc_300-shards SHARDS=4` (main 23de9aa) |
| Whole design after synthesis | 762,522 cells, 154,584 registers, 58 SRAM macros, worst slack -57.3 ps with ideal clocks on 5 endpoints, +98 ps on the worst path of the layout estimate | 0 ps | `make synth-design` |

Figures measured on the array before its latest timing changes (compute
cycles, the same for every key and input): RSA-4096 CRT 2,061,764 and
DH-4096 5,783,525 (`make test-top-private_sizes_4096_crt` and
`_4096_dh`), and RSA-1152 CRT 113,947 for 20 keys beside a loading job that
waits on entropy (`make test-top-crt_spread_odd_20`).

## Known issues

Each line gives the issue and its reason.

- RSA-2048 CRT misses its target of 220,000 cycles (240,221 compute cycles,
  `test-top-perf_crt2048` in the known failures). Each ladder step takes
  about 184 cycles for its pair of 16-word products on both contexts,
  against 150, because the array's product latency and quotient loop miss
  their budgets (L_m 54 against 32, 34 cycles a block against 21).
- ECDSA P-256 signing misses its target (130,224 compute cycles against
  90,000) and verification misses it at the reset value of WIDTH (117,179 at
  WIDTH 4 against 110,000; 105,609 at WIDTH 6 on main 23de9aa met it);
  `test-top-perf_ecdsa256` is in the known failures. This is the second
  attempt: the co-Z step was rescheduled for in-order issue with the next
  step's first products under the previous step's tail, and the command
  arbiters pass a command straight through when idle, which brought signing
  from 152,828. A step still takes about 344 cycles against the budget of
  200, because its 16 products at 54 cycles on three slots alone need 288
  and its dependent chain is about five products and eight ALU commands.
  The budget assumed L_m = 32 and result forwarding, which section 14 of the
  interface specification excludes for secret-addressed operands. X25519
  takes 82,189 cycles against its budget of 45,000 for the same reason, and
  its step program was not rescheduled. Shamir's loop got only small
  changes; at WIDTH 4 verification waits for most of the inversion of s,
  which its loop cannot start without.
- The fault-injection runs were made on main 23de9aa, whose later changes
  touch only the verify program, test code and documents. All 300 P-256
  signing flips ran (`make test-top-fault_ecc_300-shards SHARDS=4`: 44
  detected, 256 harmless, none missed); 195 of the harmless runs were scored
  at a checkpoint where the whole model and bench state matched the
  fault-free run, not by running to the record. Of the 60 DH-1024 flips only
  20 ran (`fault_dh`, 2 detected, 18 harmless).
- The zero-spread run `ecc_spread` (50 P-256 signatures, 50 X25519 jobs,
  20 P-384 and 20 P-521 signatures beside 4,096-bit RSA_PUB jobs loading in
  the other window) was not completed on the final design: 16 of its P-521
  signatures ran on main 23de9aa (one count, 553,574 compute cycles), the
  rest did not finish before the session ended. One count per opcode was
  seen over every shorter run (`ecc_retry`, the 60 edge-scalar jobs).
- `ecc_curves`, `ecc_pool`, `ecc_points`, `corpus_curve` and
  `crt_spread_50` were not run on the final design. In this session
  `ecc_curves` passed unit by unit before the scalar fold, `ecc_pool` passed
  before the arbiter pass-through and the array's context unload, and
  `ecc_points` and `corpus_curve` passed before the fold.
- A reload of a curve key slot during its key copy is not tested at the top
  level (a slot clear is, in `ecc_edge_clear_ecdh` and
  `ecc_edge_clear_sign`). The abort points of `ecc_edge_abort` inside the
  nonce and Z inversions are placed from the service's cycle counts, since
  the ports do not show the inversions.
- Timing: with ideal clocks the whole design has 5 endpoints below zero
  (`make synth-design`): four in the point sequencer's instruction register
  (-57.3 ps, `u_ecc.u_engine.ir_q` from its own fields) and one in the
  scalar blinding's accumulate (-17.0 ps). The synthesis estimate of the
  layout meets 2,083 ps. The worst endpoint moves by some tens of
  picoseconds between runs of near-identical RTL (`syn/README.rst`). No
  layout has been run. 4,704 register bits of the multipliers'
  partial-product rows are constant and are left to synthesis.
- CI is not shown to fit its 45-minute size on two cores. The last timed
  two-core `.ci/run` (clean clone, empty HOME, `taskset -c 0,1`, the other
  six cores loaded) passed in 4,995 s, with test targets of 7,154 CPU
  seconds. Since then the mutant rows of the array, the exponent sequencer,
  the key store and the ring manager run only in `make mutants`. From the
  CPU seconds of `make test` targets measured on main c7c895e (`test-top`
  1,496, `mutants-ci` of every unit 3,507), `make test` of the final commit
  is estimated at 5,000 to 5,400 CPU seconds and `.ci/run` at 3,300 to
  3,500 s, above the 2,700 s size. Moving `corpus_1`, `ecc_retry` and parts
  of the point sequencer and compute benches to their long targets was
  proposed and not made.
- Coverage (`make coverage`, in the known failures): the test-plan case
  of the P-256 targets is missed because `perf_ecdsa256` fails, and 14
  cases whose tests lie outside the CI share are listed under
  `test-top-long` or `test-top-extended`. The four modules that were below
  90% (`pri_ecc_curves`, `pri_mul_tile`, `pri_mul64`, `pri_mont_column`)
  now reach every counted point in their own testbenches
  (`dv/coverage/README.rst`). The line and branch figures of the final
  commit, with its new array front end, were not measured before the CI
  run.
- Formal (`make formal`): the ring proof is unbounded (k-induction of
  length 3, `make formal-ring`) under the assumptions listed in
  `dv/formal/README.rst`, and its concurrent form runs in `make
  test-fv_ring`. Both
  bounded runs of the array's half engine time out before the product
  completes (step 67 of 162 and step 76 of 122 within 240 s), so the array
  is not proved at 4-bit digits; `formal-mont_k2` and `formal-mont_k4` are in
  the known failures. The array harness's properties are also written as
  SVA, but no simulator run of that harness is made.
- A single product above 32 words runs on one half, so a 4,096-bit product
  takes 1,097 cycles (accepted in the review, row AR-12).
- `primrose_pka.sv` (668 lines of logic, mostly instance connections) and
  `pri_pkg.sv` (744, types and functions) are past the 600-line split point.
- Two of the mutant rows are waived, not killed or proved (M18 and M42,
  reasons in `dv/mutants/waived.txt`). The proofs of M04, M05 and M19 were
  run again on main c7c895e and pass (`make mutants-prove`).
- The second simulator runs the unit testbenches by hand only; no make target
  in CI uses it.
