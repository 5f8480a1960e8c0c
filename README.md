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
  co-Z ladder over t + 65 bits of a scalar blinded as a + (r + c) n with Z
  carried through the ladder, the X25519 ladder with randomized projective
  coordinates and its Kummer-line check, Shamir's double-scalar loop over
  canonical signed digits in constant-length-nonzero windows, the on-curve
  recheck and the s k = e + r d check before release, and the ST_SIGN_RETRY
  and ST_SIG_INVALID outcomes. Fermat inversion runs as a service of
  `pri_mexp` on its own array slot, so the nonce inversion of ECDSA_SIGN runs
  beside the ladder.
- Montgomery array of two halves of eight lanes, each half an engine with two
  contexts, so four products run at once. A pair of products shares one read
  of its multiplicand, every result lands in a tagged buffer from which the
  next command can take it, and the final subtraction is always computed.
  The two sequencers share the array and the ALU through a registered
  arbiter, under a slot ownership map written at compute start.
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
multiply driven nets. The commands of the synthesis tool, the simulator and
the other vendor tools are kept in `tools/`, whose README lists their
versions and which tool runs each step.

Outside CI, `make test-long` runs the long sweeps (every defined target named
`test-*-sweep`, `test-*-long` or `test-*-extended`, among them
`test-top-long`, `test-top-ecc-long`, `test-pri_mont-sweep`,
`test-pri_compute-long`, `test-pri_ecc-long` and `test-pri_ecc_verify-long`).
`make coverage` measures line and branch coverage (`dv/coverage/README.rst`),
and `make synth`, `make synth-design`, `make mutants` and `make formal` run
the other sign-off steps.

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
| RSA-2048 CRT signature with blinding and verify-after-sign, compute cycles | 245,854 | 220,000 | `make test-top` (`perf_crt2048`) |
| RSA-2048 CRT, doorbell to completion, 100-cycle host latency | 246,248 | 220,000 | `make test-top` (`perf_crt2048`) |
| RSA-2048 CRT, compute cycles, the same for all 8 keys and inputs, before the command arbiter | 240,219 | 220,000 | `make test-pri_compute-long` |
| ECDSA P-256 signature, compute cycles | 152,828 | 90,000 | `make test-top` (`perf_ecdsa256`) |
| ECDSA P-256 verification, compute cycles, WIDTH 4 (its reset value) | 121,032 | 110,000 | `make test-top` (`perf_ecdsa256`) |
| ECDSA P-256 verification in the point sequencer's testbench, width 6 | 104,530 | 110,000 | `make test-pri_ecc_verify` |
| ECDH P-256 and X25519, compute cycles | 152,139 and 84,594 | none stated (X25519 budget 45,000) | `make test-top` (`ecc_smoke`) |
| Inversion service, P-256 p and n, P-521 p | 17,038, 18,292 and 87,411 | | `make test-pri_compute` |
| RSA-1024 CRT and DH-1024 compute cycles, the same for every key | 75,018 and 180,011 | zero spread | `make test-pri_compute-long` |
| DH-2048, compute cycles, the same for every input | 690,024 | none stated | `make test-pri_compute-long` |
| Montgomery product at s = 4, one operand forwarded (L_m) | 54 | 32 (budget) | `make test-pri_mont` |
| Extra cycles per four-word block | 34 | 21 (quotient-loop budget) | `make test-pri_mont` |
| PAIR at s = 16 on both contexts, both done; per step over a 16-step ladder | 192; 183.6 | 150 (budget) | `make test-pri_mont` |
| Montgomery product alone at s = 16, 32 and 64 | 156, 313 and 1,097 | | `make test-pri_mont` |
| ALU command at s = 4 (L_a), fused forms | 7 | 7 (budget) | `make test-pri_malu` |
| Two-core `.ci/run`, clean clone, empty HOME, `taskset -c 0,1` | 2,917 s | 45 minutes (size) | `.ci/run` |
| Six-core `.ci/run`, same conditions, `taskset -c 2-7` | 1,267 s; its test targets used 5,961 CPU seconds | | `.ci/run` |
| Fault injection, 300 RSA-1024 CRT signatures with one flipped bit each in the array or the operand window | 68 detected (40 operand parity, 28 verify-after-sign), 232 harmless, none released wrong | no failing signature released | `make test-top-fault_crt_300` (run as six shards of 50) |
| Whole design after synthesis, before the point sequencer was connected | 664,651 cells, 136,481 registers, 56 SRAM macros, +48 ps by the layout estimate, -97.1 ps with ideal clocks | 0 ps | `make synth-design` |

Figures measured on the array before its latest timing changes (compute
cycles, the same for every key and input): RSA-4096 CRT 2,061,764 and
DH-4096 5,783,525 (`make test-top-private_sizes_4096_crt` and
`_4096_dh`), and RSA-1152 CRT 113,947 for 20 keys beside a loading job that
waits on entropy (`make test-top-crt_spread_odd_20`).

## Known issues

Each line gives the issue and its reason.

- RSA-2048 CRT misses its target of 220,000 cycles (245,854 compute
  cycles, `test-top-perf_crt2048` in the known failures). Each ladder step
  takes about 184 cycles for its pair of 16-word products on both contexts,
  against 150, because the array's product latency and quotient loop miss
  their budgets (L_m 54 against 32, 34 cycles a block against 21).
- ECDSA P-256 misses both targets (152,828 cycles to sign against 90,000,
  121,032 to verify against 110,000; `test-top-perf_ecdsa256` in the known
  failures). A co-Z ladder step takes about 400 cycles against a budget of
  200: each of its six dependent products takes 54 cycles, and the point
  sequencer neither forwards results nor pairs products. X25519 takes 84,594
  cycles against its budget of 45,000 for the same reason. Verification
  meets 110,000 at width 6 in the unit testbench (104,530) only; the
  top-level figure was taken at the reset value of WIDTH (4), and width 6 was
  not measured at the top level.
- P-256 ECDSA_SIGN compute cycles vary by one cycle between jobs (152,827
  or 152,828 in `ecc_retry`, retries included; `test-top-ecc_retry` in the
  known failures),
  so the zero-spread requirement is not met for signing. The point
  sequencer's testbench, whose inversion service is a fixed-latency model,
  found one count, so the variation arises with the real service running
  beside the ladder. The cause is not found.
- The co-Z ladder fails a valid ECDH or ECDSA_SIGN with ST_CURVE_RECHECK when
  a ladder prefix of the blinded scalar is a multiple of n: always for
  d = n - 1, and for a small d with a probability of about 2^-bitlen(d)
  over the blinding word (d = 1 half of the time). No wrong result is
  released. Random keys and nonces never meet it in practice.
- The ECC fault injection is not run: the 300 P-256 signing flips
  (`fault_ecc_300` in `make test-top-ecc-long`) were not run, so the 95%
  requirement is not measured. Of the 60 DH-1024 flips only 14 ran (2
  detected, 12 harmless), on the array before its latest timing changes. Zero spread of 50 P-256 signing and X25519 jobs and of 20 P-384 and
  P-521 signing jobs (`ecc_spread`), every curve at the top level
  (`ecc_curves`) and the pool reservation with curve jobs (`ecc_pool`) are in
  `make test-top-ecc-long` and were not run. The point sequencer's testbench
  found one count each over 4 P-256 ECDH, 4 signing and 11 X25519 jobs.
- A slot clear during the key copy of a curve job has no top-level test, and
  aborts at swept cycles of an ECDSA_SIGN, a watchdog expiry during the
  second write of a signature and a halt during a running inversion at the
  top level are not tested.
- Timing: the whole design has not been synthesized since the point
  sequencer, the command arbiter and the array's tail column adders and
  running-sum bypass were added. Before them, the synthesis estimate of the
  layout met 2,083 ps (+48 ps), but with ideal clocks 28 endpoints were below
  zero, the worst -97.1 ps from `u_guard.state_q` to the key-copy queue and
  -86.7 ps in the quotient column adders of the array. No layout has been
  run. The cell count had grown by about 290,000 with the secret-exponent
  sequencer, and 15,432 register bits of the array are found constant; neither
  has been examined.
- CI does not fit its 45-minute size on two cores: the six-core run's test
  targets used 5,961 CPU seconds, so two cores need at least 50 minutes.
  A two-core `.ci/run` (clean clone, empty HOME, `taskset -c 0,1`) of the
  same commit passed in 2,917 seconds (48.6 minutes), inside the 120-minute
  limit but over the 45-minute size, while the six-core run and a build
  shared the other cores.
- Coverage is not yet in CI and its figures are incomplete: the first
  `make coverage` run did not finish on the shared machine. The compute
  cluster's tests alone reach 94.6% of lines and 92.9% of branches, and the
  ALU's 100% of both (`dv/coverage/README.rst`).
- A single product above 32 words runs on one half, so a 4,096-bit product
  takes 1,097 cycles (accepted in the review, row AR-12).
- `pri_malu.sv` (about 750 lines of logic), `pri_mexp_priv.sv` (649),
  `pri_mont_half_seq.sv` (about 730), `pri_ecc_engine.sv` (643) and
  `pri_mont_half.sv` are at or past the 600-line split point.
- Two of the 30 mutant rows are waived, not killed or proved (M18 and M42,
  reasons in `dv/mutants/waived.txt`); the proofs of M04, M05 and M19 come
  from earlier RTL and were not run again.
- The unit testbenches of `pri_compute`, `pri_ecc` and `pri_ecc_verify` take
  longer than four minutes of build and run on two cores.
- Formal proofs (`make formal`, outside CI) are incomplete: the ring proof is
  bounded at depth 20, and both bounded runs of the array's half engine time
  out before the product completes, which counts as a failure.
- The second simulator runs the unit testbenches by hand only; no make target
  in CI uses it.
