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
private_write_error, crt_spread, perf_crt2048 and fault_smoke, and ``make
test-top-long`` runs the others. Expected values come from the reference model, which its
self-test (``make test-model``) checks against the RSA private-key operation
of OpenSSL and against BN_mod_exp.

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
     - One bit flipped in an array register, an operand-memory word of the
       job's window or a data-path register during the ladder. No RSA_CRT
       run may release a wrong signature. DH misses are counted.
     - fault_smoke, fault_crt_300, fault_dh

2. Planned Cases
================

The tests below belong to operations that are specified but not built in
this configuration. Each one enters the top-level regression when its
operation is built.

.. list-table:: Planned top-level cases
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Stimulus and expected outcome
     - Rule
   * - Slot clear during the key copy of a curve key
     - ECDSA_SIGN on P-256. The slot is cleared, and in a second run reloaded,
       while its key is being copied into the window. The job ends with
       ST_SLOT_EMPTY and writes no result bytes.
     - Interface specification, section 9
   * - Zero cycle-count spread on curve sizes
     - 50 random keys and inputs each for P-256, P-384 and P-521 signing and
       for X25519, with another job loading in the other window. Every job
       of one curve takes the same number of compute cycles.
     - Interface specification, section 14
   * - ECDH peer point with x = 0
     - ECDH on P-256 with the peer point (0, sqrt(b)). The job ends with
       ST_OK and the shared secret that OpenSSL computes.
     - Interface specification, section 9
   * - Curve fault injection
     - 300 P-256 signatures with one flipped bit each. At least 95% of the
       flips are detected or harmless.
     - Interface specification, section 8
   * - Pool reservation at the top level
     - Ring 0 always holds P-256 signing jobs, ring 1 holds one P-521 signing
       job, and the entropy source delivers fewer than ten words per job
       time. Ring 1's job starts. The pri_ring testbench covers the case on
       a test copy of the package.
     - Interface specification, section 4.3
