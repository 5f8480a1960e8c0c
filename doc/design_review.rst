.. =============================================================================
.. design_review.rst : review findings against the architecture
.. =============================================================================

=====================================
Primrose-PKA Design Review Findings
=====================================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and recomputed budgets. The table below records each
failing case, its severity, the fix taken into the architecture, and the test
or run that covers it. A row marked pending names the test that is planned but
has not yet run on the design.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - An ECDSA_SIGN on P-256 needs p, n, b, G, c and a24, which exist only in
       the curve table of the point sequencer. Neither the array nor the ALU
       can read that table, so every curve job would fail. RSA also needs the
       immediates 1 and 2^b.
     - high
     - The load stage copies curve constants into the window through a
       load-side curve-constant writer. The ALU writes small immediates.
     - Immediates: top-level RSA_PUB tests (``make test-top``). Curve
       constants: the constant writer in ``make test-pri_ecc``; top-level
       curve jobs pending (point sequencer not yet connected).
   * - DR-02
     - DH with a 4,096-bit prime cannot use pair mode, which holds at most
       32 words per half. RSA-3072 and RSA-4096 CRT cannot put p and q on two
       contexts of one half.
     - high
     - The ladder step depends on the size: a PAIR with p and q side by side up
       to 16 words, a PAIR on one context with p then q from 17 to 32 words,
       and two products on the full array above 32 words.
     - Pending (secret ladder not built). Array modes: pri_mont unit test.
   * - DR-03
     - An RSA-1024 CRT job computes while a P-521 signing job loads. The
       random-word copy for the loading job shares a compute-priority
       requester with blinding of the computing job, so compute time follows
       entropy arrival.
     - high
     - The random-word fill is a load-side requester of its own. The compute
       side of pri_recode touches only the computing window.
     - Fill port: pri_recode unit test. Zero-spread test with a loading job
       that waits on entropy: pending.
   * - DR-04
     - Ring 0 queues P-521 signing jobs while the entropy port is idle. Its job
       waits in the single load stage, and ring 1's RSA_PUB jobs stall until
       the watchdog expires.
     - medium
     - A pool of 32 words. A ring whose next job needs random words is
       eligible only when the pool holds them.
     - pri_ring unit test (starved pool, second ring keeps completing).
   * - DR-05
     - MOD_EXP at 2,048 bits with window width 6 needs a 1,024-word table,
       which overruns the window into the other job's key copy.
     - high
     - The effective width is latched per job and clamped by size so that
       every region fits. A compute-side address outside the computing window
       is a fault.
     - Top-level MOD_EXP and RSA_PUB tests at every width; window-bound fault
       in the pri_opmem unit test.
   * - DR-06
     - P-521 verification at width 6 needs 1,134 words for its two point
       tables.
     - medium
     - The same clamp limits P-521 verification to width 5.
     - Pending (point sequencer not built).
   * - DR-07
     - An RSA_PUB-4096 result is written as two bursts, then the watchdog
       expires or a result word has bad parity. The failed job leaves result
       bytes in host memory.
     - medium
     - One store-stage failure path for every cause: drain the write
       responses, rewrite zeros over the accepted bursts, then write the
       completion. The result region is scanned for parity and tags before the
       first write.
     - pri_dma unit test (write error, cancel, parity and tag refusal);
       top-level store-stage error tests.
   * - DR-08
     - During ECDSA_SIGN the nonce inversion leaves its array slot idle between
       products, and the point sequencer issues a product modulo p there that
       is computed modulo n.
     - medium
     - A slot ownership map is written at compute start. Every context carries
       a modulus identifier, and a wrong owner or modulus is a fault with an
       assertion.
     - pri_mont unit test (ownership and modulus faults).
   * - DR-09
     - An ECDSA_VERIFY of a well-formed signature that does not match has no
       status other than an input error or a fault.
     - medium
     - Status SIG_INVALID: no fault, no error interrupt, no result bytes.
     - Pending (point sequencer not built). The code is reserved in the
       package.
   * - DR-10
     - The array proof at three 4-bit digits covers one partial block only, so
       the hand-off from block to block is never proved.
     - medium
     - Block size is a parameter. The proof runs at block size 2 with three
       digits, and a bounded proof at block size 4 with five digits states its
       depth. Directed all-ones moduli at 5, 6, 9 and 17 words.
     - All-ones moduli: pri_mont unit test. Proofs: pending.
   * - DR-11
     - The budgets of 30 cycles per product and 6 per ALU command at four
       words ignore operand reads through one-port banks, the ALU's modulus
       read and 256-bit sums. Recomputed, they are 34 and 8 to 9, which puts
       P-256 signing at 80,000 to 86,500 cycles against 90,000.
     - high
     - Result buffers forward products, operands of up to eight words are
       copied across a half's lanes, the ALU keeps its modulus, and the ALU
       has fused three-operand forms.
     - Product and ALU latencies: pri_mont and pri_malu unit tests. P-256
       signing cycles: pending.
   * - DR-12
     - A final subtraction over 64 words with a lane-to-lane carry-select
       chain takes about 9 ns, and a 256-bit sum with three select levels about
       1.8 ns before wires.
     - medium
     - A registered generate and propagate stage with a borrow lookahead (two
       cycles at any size). Two stages for every 256-bit sum.
     - ``make synth``: the final subtraction meets timing, but the array's
       column adders miss by up to 111 ps (listed as a known issue).
   * - DR-13
     - A flipped bit in the final select of the last product modulo N releases
       s + N, which passes verify-after-sign.
     - medium
     - Every modular result is compared below its modulus before release.
     - Result-range gate: pri_guard unit test and top-level tests. Fault
       injection: pending.
   * - DR-14
     - Fault-injection scoring was undefined, and most uniformly drawn flips
       land in dead state.
     - medium
     - Each flip is scored against a fault-free run as detected, harmless or
       missed. Caught means detected or harmless, and every miss is printed.
     - Pending (fault-injection run).
   * - DR-15
     - A P-256 signing job passes its slot check and the key copy stalls after
       the low word. The slot is then cleared, the remaining words read as
       zero, and the job signs with d mod 2^64. Every check passes because it
       uses the same truncated key. A reload mixes two keys the same way.
     - high
     - Slot check and copy are atomic. A clear of the slot or a header beat
       for it during the copy ends the copy with SLOT_EMPTY before compute.
     - pri_key unit test (clear and reload during a transfer).
   * - DR-16
     - For P-384 and P-521 the field registers are 6 and 9 words long, so the
       last word read of a register chosen by a secret bit falls in a bank that
       depends on that bit. Another requester's bank use then makes the cycle
       count depend on the scalar.
     - high
     - Every region starts on a four-word boundary and is a multiple of four
       words long, so word i of every region is in bank i mod 4.
     - By construction in the window layout of the package. Zero-spread tests
       at P-384, P-521 and an odd prime word count: pending.
   * - DR-17
     - The watchdog counted waiting time. A job queued behind another ring's
       long job (for example a second 4,096-bit DH job) expired although it
       had hardly run.
     - medium
     - The watchdog counts only the cycles in which the job itself is being
       validated, loaded, computed or stored.
     - pri_ring unit test (a job waiting behind a long job does not expire).
   * - DR-18
     - A valid ECDH peer point with x = 0 makes the usual final Z recovery of
       the co-Z ladder divide 0 by 0, so the recheck fails a valid job as a
       fault.
     - medium
     - ECDH carries Z through the ladder on the array slot that has no nonce
       inversion to run, so no recovery division is needed.
     - Pending (point sequencer not built). The rule stands in the
       specification.
   * - DR-19
     - A ring whose jobs need many random words is skipped forever while a
       slow entropy source is drained by another ring whose jobs need fewer.
     - medium
     - When the round-robin pointer reaches a ring that lacks only random
       words, the pool is reserved for it until its job starts or the ring is
       aborted or disabled. Jobs that need no random words go on.
     - pri_ring unit test (``ring_full_pool``), run on a test copy of the
       package that marks RSA_CRT and DH as built, because no built opcode
       needs random words.
   * - DR-20
     - A DH result is checked only for its range, so a flipped bit in a ladder
       product releases a wrong result computed from the secret exponent.
     - medium
     - The ladder ends with R0 = g^x and R1 = g^(x+1). The release gate
       requires R1 = g R0 mod p, which costs one product and a compare.
     - Pending (secret ladder not built). The rule stands in the
       specification.
