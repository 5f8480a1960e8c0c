.. =============================================================================
.. test_plan.rst : top-level cases of the private-key operations
.. =============================================================================

==================================
Primrose-PKA Private-Key Test Plan
==================================

1. Built Cases
==============

The RSA_CRT and DH cases below run in the top-level testbench. Each one
names its test, which ``make test-top-NAME`` runs alone. The CI share
(``make test-top``) runs private_checks, private_sizes, private_entropy,
private_write_error, crt_spread and perf_crt2048. ``make test-top-long``
runs private_sizes_long, private_corners, private_carry, private_blinding,
private_operand_long, private_keyload, private_abort, corpus_private,
corpus_full, crt_spread_50, crt_spread_odd_20 and ct_trace from the long-run
build, and fault_smoke, fault_crt_300, fault_dh, fault_writeback and
fault_halt_garner from the fault-injection build. crt_spread_odd,
private_sizes_4096_crt, private_sizes_4096_dh and private_sizes_4096_dh_top
are in no make list and run only alone, by ``make test-top-NAME``. Expected
values come from the reference model, which its self-test (``make
test-model``) checks against the RSA private-key operation of OpenSSL and
against BN_mod_exp.

.. list-table:: Built private-key cases
   :header-rows: 1
   :widths: 24 48 28

   * - Case
     - Stimulus and expected outcome
     - Test
   * - Results at every size
     - RSA_CRT and DH at 1,024, 2,048, 3,072 and 4,096 bits with seeded keys,
       inputs of 0, 1, random and N-1 (p-1), and p below q. Results equal
       the model, OpenSSL and BN_mod_exp.
     - private_sizes, private_sizes_long, private_sizes_4096_crt,
       private_sizes_4096_dh, private_sizes_4096_dh_top
   * - All-ones words and odd word counts
     - Primes 2^512 - k for RSA_CRT and 2^1024 - k and 2^1088 - k for DH,
       nine-word primes at 1,152 and 1,100 bits, a 17-word DH prime.
     - private_corners
   * - Blinding carry
     - Every random word all ones, dp within (p-1)/1024 of p-1 and x = p-2,
       then the same jobs with zero and seeded words. The results do not
       change. Seeded words with DH secrets and an RSA e chosen so that the
       blinded exponents carry, and composite moduli whose results depend on
       the words, against the model's blinded prediction.
     - private_carry, private_blinding
   * - Every check code
     - Validation, load, random-word, compute-input, verify and store codes
       of both opcodes in check order, then good jobs.
     - private_checks, private_entropy, private_write_error,
       private_operand_long
   * - Key load, grants, clear and reload during the key copy
     - Keys through the key-load port with idle beats, grants per ring, and a
       clear or new header swept across the copy of a 2,048-bit key. The job
       ends with ST_SLOT_EMPTY and writes nothing, or runs once the copy has
       ended.
     - private_keyload
   * - Abort and write error while another ring aborts
     - RSA_CRT aborted in compute and in store, and a write error in the
       middle of a signature while ring 1's DH job is aborted.
     - private_abort
   * - Malformed inputs
     - 1,000 corpus cases with RSA_CRT and DH on fifteen prepared slots, then
       a good job on every ring. The 12,000-case corpus adds cases that fail
       their verify.
     - corpus_private, corpus_full
   * - Zero cycle-count spread
     - RSA-1024 CRT with its own key and input per job, and RSA-1152 CRT
       (nine-word primes) while the other ring's job loads and waits on
       entropy. One compute cycle count per size.
     - crt_spread, crt_spread_50, crt_spread_odd, crt_spread_odd_20
   * - RSA-2048 CRT target
     - Compute cycles and doorbell to record at 100-cycle host latency,
       against 220,000 cycles.
     - perf_crt2048
   * - Fault injection
     - One bit flipped in an array register, a register of the array's
       write-back path, an operand-memory word of the job's window or a
       data-path register during the ladder. No RSA_CRT run may release a
       wrong signature. DH misses are counted.
     - fault_smoke, fault_crt_300, fault_dh
   * - Write-back flips of the last products
     - RSA-1024 CRT with one bit flipped in a write-back register that holds
       a word of the job's last array product, or of the last product ahead
       of the signature's final write, in the cycle the word is written or in
       the nine before. A flip in the last product ends the job with a fault status
       and no result bytes, and no flip releases another signature.
     - fault_writeback
   * - Parity halt during Garner
     - RSA-1024 CRT with one bit flipped in the stored operand-memory word
       that a read takes at most 24 cycles ahead of an ALU write of Garner's
       recombination. The job ends with ST_OPMEM_PARITY and never writes its
       result buffer, no compute-side write is requested once the window's
       zeroize is requested, and all 2,048 words of operand memory are zero
       after the zeroize.
     - fault_halt_garner
   * - Request trace of the ladders
     - RSA-1024 CRT with blinded exponents whose bits are all zero, all one
       and alternating as far as a valid key and r allow, and keys whose
       blinded exponents are exactly those patterns but fail their verify.
       The compute-side operand-memory requests (array, ALU and recoding:
       banks and write flags in every cycle) are the same for every job, up
       to the verify check for the failing keys.
     - ct_trace

2. Curve Cases
==============

The ECDSA_SIGN, ECDSA_VERIFY, ECDH and X25519 cases below run in the same
testbench. The CI share runs ecc_retry, ecc_checks, perf_ecdsa256,
ecc_edge_clear_ecdh and perf_x25519, ``make test-top-long`` runs the others,
and ``make test-top-ecc`` and ``make test-top-ecc-long`` run the curve tests
alone.
Expected completions come from the curve part of the reference model, which
takes the nonce of ECDSA_SIGN from the random words the job is given. Its
self-test (part of ``make test-model``) checks every model signature with
ECDSA_do_verify and re-signs it with ECDSA_do_sign_ex on the same nonce, and
compares ECDH with ECDH_compute_key and X25519 with the EVP X25519 code of
OpenSSL. The testbench repeats these OpenSSL checks on every completed curve
job.

.. list-table:: Curve cases
   :header-rows: 1
   :widths: 24 48 28

   * - Case
     - Stimulus and expected outcome
     - Test
   * - Every opcode on every curve
     - Random keys on P-256, P-384 and P-521, digests of 0, 20, L and 64
       octets (truncated to L), OpenSSL signatures good and with one digest
       bit flipped at widths 2, 4 and 6, ECDH with random peers, X25519 with
       bit 255 of u set and a 17-octet u.
     - ecc_smoke, ecc_curves
   * - Every input check in order
     - Each validation, load and compute-check code of section 8.2 on P-256
       and Curve25519, pairs of checks that meet in one job, flagged random
       words, then good jobs on two rings. Only ST_ENTROPY raises JOB_FAULT,
       and ERR_COUNT counts the codes from 0x10 up.
     - ecc_checks
   * - Tampered signature
     - ST_SIG_INVALID with no JOB_FAULT, no error interrupt and no error
       event.
     - ecc_checks, ecc_curves
   * - Nonce retry
     - Random words with v = n (k = 0), a digest with e = -r d mod n for the
       next nonce (s = 0), then v = n + 1 (r = Gx mod n). ST_SIGN_RETRY twice
       with no fault, then ST_OK.
     - ecc_retry
   * - Special points
     - ECDH with (0, sqrt(b)) and (0, p - sqrt(b)) on P-256, verify with
       Q = G and e = r, X25519 with u of 0, 1, p - 1, p, p + 1, an order-8
       point and these with bit 255 set (ST_X25519_ZERO), P-521 pairs wider
       than 521 bits, the compute checks on P-384 and P-521, and a write
       error in the result of ECDH and of ECDSA_SIGN (ST_AXI_WRITE with the
       zero rewrite).
     - ecc_points
   * - Malformed inputs
     - 600 curve cases (480 aimed at one code each, 120 combinations) on
       eight rings over nine prepared slots, then ECDH, X25519 or
       ECDSA_VERIFY on every ring.
     - corpus_curve
   * - Zero cycle-count spread
     - 50 P-256 signatures, 50 X25519 jobs and 20 signatures each on P-384
       and P-521, each with its own key and input, while 4,096-bit RSA_PUB
       jobs load on ring 1 at host latency of 20 to 600 cycles. One compute
       cycle count per curve.
     - ecc_spread
   * - Pool reservation
     - Ring 0 always holds P-256 signing jobs, ring 1 one P-521 signing job,
       and a word arrives about once in 20,000 cycles. Ring 1's job
       completes.
     - ecc_pool
   * - P-256 targets
     - At 100-cycle host latency and the WIDTH reset value, one signature
       and verifications one at a time of a random signature and of
       signatures built for dense u1 and u2 patterns, each judged from
       doorbell to record. The signature must take at most 90,000 cycles
       and the slowest verification at most 110,000.
     - perf_ecdsa256
   * - Curve fault injection
     - 300 P-256 signatures with one bit flipped in the array, its write-back
       path, the window or the operand-memory data path during the ladder.
       At least 95% are detected or harmless, and every miss is printed.
     - fault_ecc_smoke, fault_ecc_300
   * - Slot clear and reload during the key copy
     - ECDSA_SIGN on P-256 and ECDH. A SLOT_CLEAR, and in a second sweep the
       header beat of a reload of the same key, lands in single cycles across
       the copy of the key into the window. A job whose copy is hit ends with
       ST_SLOT_EMPTY and writes no result bytes, a reload that ends before
       validation lets the job run, and the next job on the slot completes.
     - ecc_edge_clear_ecdh, ecc_edge_clear_sign, ecc_edge_reload_sign
   * - Request trace of the curve ladders
     - P-256 ECDSA_SIGN with nonces and blinding words chosen so that the
       ladder scalar a + m n has all-zero, all-one and alternating bits as
       far as the fold and an odd m allow, and X25519 with clamped keys of
       those patterns. The compute-side operand-memory requests are the same
       in every cycle for every job of one opcode.
     - ct_trace

3. Exponent Window Width Cases
==============================

RSA_PUB, MOD_EXP and MOD_INV take the window width of section 7.4 of the
interface specification. The width is judged from the compute cycles of the
completion record: runs of one job at WIDTH values that the rule maps to one
width must take equal counts, and runs that it maps to different widths
must differ. Inputs are chosen so that the widths compared cost different
numbers of products. Results are compared with the reference model and
OpenSSL as in every other job. The CI share runs width_leading_zeros,
width_mod_inv_edge and width_stage_race, and ``make test-top-extended`` runs
widths. The cases are listed below.

.. list-table:: Window width cases
   :header-rows: 1
   :widths: 24 48 28

   * - Case
     - Stimulus and expected outcome
     - Test
   * - Length by value
     - RSA_PUB-1024 with e = 65537 in 3, 8 and 128 bytes at WIDTH 2 to 6.
       All fifteen runs take w = 2 and equal counts. The 24-bit exponent
       2^23 + 1 takes more cycles at WIDTH 3 than at WIDTH 2, and as many at
       WIDTH 6 as at WIDTH 3.
     - width_leading_zeros
   * - MOD_INV at the row edge
     - MOD_INV-240 with N = 2^239 + 1, whose N - 2 has 239 bits: WIDTH 6, 5
       and 4 equal and different from WIDTH 3. With a 240-bit prime, WIDTH 6
       equal to WIDTH 5 and different from WIDTH 4. MOD_INV-200 with a prime,
       WIDTH 6 and 5 equal to WIDTH 4 and different from WIDTH 3.
     - width_mod_inv_edge
   * - WIDTH write before the compute stage
     - MOD_EXP-1024 with a 672-bit exponent loads at WIDTH 6 while a
       MOD_EXP-1024 job computes, and WIDTH 2 is written after its last
       input beat and before the other job can leave compute. Its count
       equals the count of the same job alone at WIDTH 6.
     - width_stage_race
   * - Every WIDTH value and the size limits
     - MOD_EXP-1024 with a 672-bit exponent at WIDTH 0 to 7, MOD_EXP-2048
       with a 672-bit exponent at WIDTH 4 to 7 and MOD_EXP-4096 with a
       240-bit exponent at WIDTH 3 to 6, so that the size limits of 5 and 4
       are reached.
     - widths
