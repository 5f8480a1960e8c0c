.. =============================================================================
.. test_plan.rst : planned tests for operations not yet built
.. =============================================================================

================================
Primrose-PKA Planned Test Cases
================================

1. Planned Cases
================

The tests below belong to operations that are specified but not built in
this configuration. Each one enters the top-level regression when its
operation is built. The cases of the built operations are in the testbenches
under ``dv/`` and in the review table.

.. list-table:: Planned top-level cases
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Stimulus and expected outcome
     - Rule
   * - Slot clear during the key copy
     - ECDSA_SIGN on P-256. The slot is cleared, and in a second run reloaded,
       while its key is being copied into the window. The job ends with
       ST_SLOT_EMPTY and writes no result bytes. The pri_key testbench already
       covers both collisions at the unit.
     - Interface specification, section 9
   * - Zero cycle-count spread on unaligned sizes
     - 50 random keys and inputs each for P-384 and P-521 signing and for an
       RSA-CRT size whose prime word count is not a multiple of four, with
       another job loading in the other window. Every job of one size takes
       the same number of compute cycles.
     - Interface specification, sections 9 and 14
   * - ECDH peer point with x = 0
     - ECDH on P-256 with the peer point (0, sqrt(b)). The job ends with
       ST_OK and the shared secret that OpenSSL computes.
     - Interface specification, section 9
   * - DH result check under fault
     - DH-2048 with one bit flipped in an array pipeline register during a
       ladder step. The job fails with ST_VERIFY_FAIL and writes no result
       bytes. DH joins the fault-injection run.
     - Interface specification, section 9
   * - Pool reservation at the top level
     - Ring 0 always holds P-256 signing jobs, ring 1 holds one P-521 signing
       job, and the entropy source delivers fewer than ten words per job
       time. Ring 1's job starts. The pri_ring testbench covers the case on
       a test copy of the package.
     - Interface specification, section 4.3
