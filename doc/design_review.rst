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
or run that covers it, with the commit of each recorded result. The release
RTL is that of commit 4c480a4. A result of an earlier commit whose RTL
differs names that commit.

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
       constants: every curve opcode on P-256 and Curve25519 in
       ``make test-top`` (``ecc_retry``, ``ecc_checks``, ``perf_ecdsa256``
       and ``perf_x25519``), and every opcode on every curve in
       ``ecc_curves`` (``make test-top-ecc_curves-shards SHARDS=10``), which
       passes with units 6 and 7 run on 5a0f748 and the others on 2f4fb55.
       Every curve in ``make test-pri_ecc`` and
       ``make test-pri_ecc_verify``.
   * - DR-02
     - DH with a 4,096-bit prime cannot use pair mode, which holds at most
       32 words per half. RSA-3072 and RSA-4096 CRT cannot put p and q on two
       contexts of one half.
     - high
     - The ladder step depends on the size: a PAIR with p and q side by side up
       to 16 words, and a PAIR on one context with p then q above 16 words.
       Each half takes products of up to 64 words, which replaced the
       full-array mode (section 2, AR-12).
     - RSA_CRT and DH at 1,024 bits in ``make test-pri_compute`` and at 2,048
       bits in ``make test-pri_compute-long``. Top-level sizes in
       ``make test-top`` (1,024 bits) and in ``private_sizes_long`` of
       ``make test-top-long``, which passes at 1,024 to 4,096 bits on
       5a0f748. Array modes: pri_mont unit test.
   * - DR-03
     - An RSA-1024 CRT job computes while a P-521 signing job loads. The
       random-word copy for the loading job shares a compute-priority
       requester with blinding of the computing job, so compute time follows
       entropy arrival.
     - high
     - The random-word fill is a load-side requester of its own. The compute
       side of pri_recode touches only the computing window.
     - Fill port: pri_recode unit test. Zero-spread test with a loading job
       that waits on entropy: ``crt_spread_odd_20`` in ``make
       test-top-long``, one compute cycle count of 79,822 over 20 RSA-1152
       CRT jobs on 5a0f748 (``make test-top-crt_spread_odd_20-shards
       SHARDS=3``). ``crt_spread_odd`` runs six such jobs and is in no make
       list (``make test-top-crt_spread_odd``).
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
     - The same clamp limits P-521 verification to width 5. Corrected by
       CR-02: with the table layout of the specification, section 9.4, the
       limits are 6, 5 and 4 for P-256, P-384 and P-521.
     - ``make test-pri_ecc_verify`` (P-384 with WIDTH 6 clamped to 5, P-521
       in the long target) and the ring's curve test (latched widths). At
       the top level ``ecc_curves`` verifies on P-521 at WIDTH 6, which
       passes on 2f4fb55 (``make test-top-ecc_curves-shards SHARDS=10``).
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
     - ``ecc_checks`` in ``make test-top`` and ``ecc_curves`` in ``make
       test-top-long`` (tampered signatures end with ST_SIG_INVALID, no
       JOB_FAULT, no error interrupt), and ``make test-pri_ecc_verify``.
   * - DR-10
     - The array proof at three 4-bit digits covers one partial block only, so
       the hand-off from block to block is never proved.
     - medium
     - Block size is a parameter. The proof runs at block size 2 with three
       digits, and a bounded proof at block size 4 with five digits states its
       depth. Directed all-ones moduli at 5, 6, 9 and 17 words.
     - All-ones moduli: pri_mont unit test. Proofs: at block size 2 with
       context 1 idle, ``formal-mont_k2_idle_table`` passes to depth 64, the
       product's end (``make formal``, on be9a2a8, 2f4fb55 with the proof
       folder). At block size 4, ``formal-mont_k4_table`` passes to its
       stated depth of 45, short of the product's end (``make formal-long``,
       on 41635c9). With context 1 free, ``formal-mont_k2_table`` is not
       decided at step 57 (on 2d82173). The half engine of these trees is
       that of the release RTL.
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
       signing: 107,535 compute cycles, missing 90,000
       (``make test-top-perf_ecdsa256`` on 4c480a4), listed in Primrose-PKA,
       section Known issues.
   * - DR-12
     - A final subtraction over 64 words with a lane-to-lane carry-select
       chain takes about 9 ns, and a 256-bit sum with three select levels about
       1.8 ns before wires.
     - medium
     - A registered generate and propagate stage with a borrow lookahead (two
       cycles at any size). Two stages for every 256-bit sum.
     - The timing of the array and its half engine in ``make synth``, and
       of the whole design in ``make synth-design``. Their slack and the
       endpoints that miss the clock are given in Primrose-PKA Synthesis,
       section 4, and the misses are listed in Primrose-PKA, section
       Known issues.
   * - DR-13
     - A flipped bit in the final select of the last product modulo N releases
       s + N, which passes verify-after-sign.
     - medium
     - Every modular result is compared below its modulus before release.
     - Result-range gate: pri_guard unit test and top-level tests. Fault
       injection: ``fault_crt_300`` in ``make test-top-long`` ran all 300
       RSA-1024 flips on 5a0f748 (``make
       test-top-fault_crt_300-shards``): 60 detected, 240 harmless and no
       wrong signature released.
   * - DR-14
     - Fault-injection scoring was undefined, and most uniformly drawn flips
       land in dead state.
     - medium
     - Each flip is scored against a fault-free run as detected, harmless or
       missed. Caught means detected or harmless, and every miss is printed.
     - The fault-injection build of the top-level harness
       (``make top-fault-build``) and its runs in ``make test-top-long``.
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
     - By construction in the window layout of the package. Odd prime word
       count: ``crt_spread_odd_20`` in ``make test-top-long``, one count of
       79,822 over 20 RSA-1152 CRT jobs on 5a0f748. P-384 and P-521: one
       count over three jobs of each in the point sequencer's testbench, and
       ``ecc_spread`` (``make test-top-ecc_spread-shards SHARDS=12``), one
       count each over 20 P-384 and 20 P-521 signatures beside 4,096-bit
       RSA_PUB loads, all 38 units passing on 5a0f748.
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
     - ECDH carries Z through the ladder on the slots of the point sequencer
       (1 to 3, CR-11), so no recovery division is needed.
     - ``ecc_points`` in ``make test-top-ecc-long``, which passes on
       5a0f748 with 17 results checked by OpenSSL, and ``make
       test-pri_ecc``.
   * - DR-19
     - A ring whose jobs need many random words is skipped forever while a
       slow entropy source is drained by another ring whose jobs need fewer.
     - medium
     - When the pool is not held and rings lack only random words, it is
       held for the first of them in ring order after the ring that held it
       last, until that ring's job starts or the ring is aborted or
       disabled (interface specification, section 4.3, and row SR-01 of
       section 11). Jobs that need no random words go on.
     - pri_ring unit test (``pool`` cases) and ``pool_hold`` in ``make
       test-top``, which passes on 4c480a4.
   * - DR-20
     - A DH result is checked only for its range, so a flipped bit in a ladder
       product releases a wrong result computed from the secret exponent.
     - medium
     - The ladder ends with R0 = g^x and R1 = g^(x+1). The release gate
       requires R1 = g R0 mod p, which costs one product and a compare.
     - DH release check in the pri_guard unit test. Ladder faults that the
       check catches: ``fault_dh`` in ``make test-top-long`` ran all 60 DH-1024
       flips on 5a0f748 (``make test-top-fault_dh-shards``), 11 detected, 3
       of them with ST_VERIFY_FAIL, 49 harmless and no wrong result
       released.


2. Concurrent Array Review
==========================

The array microarchitecture of the Primrose-PKA Montgomery Array specification has two halves of two contexts each, in place of the single engine and the full-array mode of the architecture. It was reviewed before its RTL by working concrete cases through it, cycle by cycle where it mattered: four slots in flight, a PAIR beside a MUL, CLEAR and halt in mid-product, ownership faults while other slots run, forwarding beside write-back, and sizes from 3 to 64 words. The table below records each failing case found, its fix and the test or run that covers it.

.. list-table:: Concurrent array review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-01
     - Slot 0 runs a MUL at s = 64 and slot 1 is loaded at s = 8. The load
       names only slot 1, which is free, so it is accepted, and its N
       overwrites entries 16 to 19 of the running modulus. Slot 0's result is
       wrong with no fault. A context-0 load at s = 32 beside a running
       context-1 product corrupts both, and the sibling may belong to the other
       sequencer.
     - high
     - A MOD_LOAD that unloads the other context of its half is accepted only
       while that context is free and has the same owner, otherwise it is a
       fault.
     - pri_mont unit test (sibling loads at s = 17, 32 and 64 beside a running
       context, and a sibling of the other owner).
   * - AR-02
     - At s = 64 the A pass writes columns 0 to 67 before the shift, 34 entries
       a group against files of 32, so products of 61 to 64 words have nowhere
       to keep their top columns.
     - high
     - The S files have 36 entries a group, and context 1's sum starts at entry
       18.
     - pri_mont_half and pri_mont unit tests at s = 61 to 64 with all-ones
       moduli and operands N - 1.
   * - AR-03
     - RSA_CRT ladder with p on context 0 and q on context 1. p's next PAIR
       forwards its multiplicand from half 1 while q's write-back into the same
       buffer is under way, so the copy reads q's first words and p's remaining
       words and verify-after-sign fails. A paused write-back that keeps the
       port can deadlock with the copy.
     - high
     - Each buffer carries a valid bit and the destination address of its
       result. A forwarded source is copied only from a valid buffer with a
       matching tag that is not being written, and otherwise read from operand
       memory. A write-back waits for a running copy without holding the port.
     - pri_mont unit test (forwarded copies beside write-backs into the same
       buffer, at swept offsets).
   * - AR-04
     - At s = 3, 6, 9, 17 and 33 the last block has fewer than four digits but
       the M*N pass shifts by four words, so a nonzero column is dropped and
       the product divides by the wrong R.
     - medium
     - The last block shifts by s mod 4 words when s is not a multiple of four.
     - pri_mont_half and pri_mont unit tests at s = 3, 5, 6, 9, 17 and 33.
   * - AR-05
     - The specification did not say where the low columns are resolved for Q
       or how the carry out of the dropped columns reaches the new column 0, so
       A = B = 1 could return T - 1.
     - medium
     - A low-sum unit resolves columns 0 to 3 in two stages for Q and adds the
       carry of the dropped columns into the new column 0.
     - pri_mont_half unit test with A = B = 1 at every s; the narrow-digit
       runs.
   * - AR-06
     - With the A pass of each block waiting for the M*N columns of the
       previous one, the quotient loop is at least 29 cycles at s of 8 or more,
       against a budget of 21.
     - medium
     - None in this version. Issuing the next A pass before M is known would
       give about 20 cycles. The miss is listed in Primrose-PKA, section
       Known issues.
     - Cycles a block measured by make test-pri_mont: 27 at s = 8 on
       5a0f748, against 21.
   * - AR-07
     - L_m at s = 4 with one operand forwarded is at least 33 cycles from the
       stated latencies, against 32, which moves P-256 signing to about 81,300
       to 86,400 cycles against 90,000.
     - medium
     - None in this version. The budget stands and the measured figure is
       listed.
     - L_m measured by make test-pri_mont: 46 on 5a0f748. P-256 signing:
       107,535 compute cycles (``make test-top-perf_ecdsa256`` on
       4c480a4).
   * - AR-08
     - A PAIR step at s = 16 on two contexts issues 144 lane cycles on each
       half, so it needs at least about 167 cycles against 150. RSA-2048 CRT
       comes to about 201,000 to 215,000 cycles, inside 220,000 with less
       margin.
     - medium
     - None in this version. The budget stands and the measured figure is
       listed. Reading the squaring half's second operand once would recover
       cycles.
     - PAIR step measured by make test-pri_mont: 161.9 cycles on 5a0f748.
       RSA-2048 CRT: 202,316 compute cycles (``make
       test-top-perf_crt2048`` on dc1a80a, whose RTL is the release
       RTL).
   * - AR-09
     - A refused bank in the first A read lets a plain word count pass a stale
       entry to a group, and refusals of the array during compute would make
       its timing depend on other traffic.
     - medium
     - One arrival count per port and operand. The array is never refused in
       the full design, which a top-level assertion checks.
     - pri_mont unit test with random bank refusals; the top-level assertion.
   * - AR-10
     - A resolve unit that chains carry and borrow across two words in one
       cycle forms a 256-bit dependent chain, against the 64-bit rule at 2.083
       ns.
     - medium
     - Each two-word group precomputes every carry and borrow outcome from
       registered inputs, and a registered state selects among them.
     - make synth timing of the array at the slow corner.
   * - AR-11
     - MOD_LOAD beside a running context or behind an s = 64 write-back takes
       about 115 cycles against at most 100.
     - low
     - The 100-cycle budget is stated without contention, with up to about 20
       cycles more under contention.
     - MOD_LOAD measured by make test-pri_mont: 83 cycles at s = 4 and
       s = 64 on 5a0f748.
   * - AR-12
     - Without the full-array mode a single 4,096-bit product takes about 1,200
       cycles instead of about 570, so RSA_PUB-4096, RSA-4096 verify and
       MOD_EXP-4096 take about twice as long. No target is broken. The package
       comment and the DR-02 test forms still named the old mode.
     - low
     - Accepted. The package comment and DR-02 describe the one-PAIR step
       at every size.
     - DH and RSA_CRT at 3,072 and 4,096 bits at the top level.
   * - AR-13
     - Three collisions had no stated outcome: both halves starting write-back
       in one cycle, a halt during a CLEAR's wipe, and read data that returns
       after a wipe has started.
     - low
     - Half 0 wins the tie. A halt cancels the CLEAR's done pulses. Read data
       from grants before the wipe is dropped, with an assertion that the wipe
       writes only zeros.
     - pri_mont unit test (each case).
   * - AR-14
     - MC_CLEAR was unchecked and one bit away from MC_MUL and MC_PAIR, so one
       flipped bit from the point sequencer could wipe the products of the
       other sequencer.
     - low
     - MC_CLEAR is accepted only with owner OWN_MEXP, and any other owner is a
       fault.
     - pri_mont unit test (CLEAR with the other owner).
   * - AR-15
     - A case found by the top-level tests rather than by the review: an
       RSA_PUB job with a 64-word modulus leaves it in
       context 0 of half 0. The next job is a curve job, whose map gives
       slot 0 to pri_mexp and slot 1 to pri_ecc. pri_ecc's first MOD_LOAD of
       slot 1 unloads the wide context 0 of the other owner, so a valid job
       ends with ST_SLOT_OWNER.
     - high
     - A change of the ownership map unloads every context (Montgomery Array
       specification, section 2), so no modulus outlives its job. The map
       changes only while no slot is busy, with an assertion.
     - pri_mont unit test (a wide load, a new map, a load of context 1 by
       the new owner, and a product on the unloaded context 0 that faults),
       and the curve jobs after 4,096-bit RSA_PUB jobs of ``ecc_spread``.

3. Curve Operations Review
==========================

The curve operations of the Primrose-PKA interface specification, section 9,
and the rules that divide their work between the point sequencer, the
exponentiation sequencer with its inversion service, the recoder and the top
level were reviewed before their RTL. Each curve opcode was worked from
descriptor to completion record on each curve, together with the nonce
inversion beside the ladder, the shared ALU and recoder ports, halts in
mid-operation, the outcomes of zero values and small-order points, and the
budgets. The claims that the blinded scalar's top bit lies at t + 65, that
the digest truncation gives the leftmost bitlen(n) bits, that the random
words fit the pool and that the Kummer-line relation holds for small-order
points were recomputed and hold. The table below records each failing case,
its fix and the test or run that covers it.

.. list-table:: Curve operations review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-01
     - The package held nine curve constants and 24 five-bit register
       numbers. The nonce inversion reads n - 2 from a register that the
       constant writer never fills, so every signature fails its s k check,
       and the verify tables from register 32 cannot be named.
     - high
     - Thirteen constants (R^2 mod n, R mod n, p - 2 and n - 2 added), a
       wider register number, a scalar-bit select source and a random-word
       count that takes the curve.
     - Every curve opcode at the top level (``ecc_smoke``), every curve in
       ``make test-pri_ecc`` and ``make test-pri_ecc_verify``.
   * - CR-02
     - P-384 verification at width 5 with three coordinates per entry and
       2^(w-1) entries crosses word 992, and the package's clamp gives width 6
       for every curve job because size_bits is zero.
     - medium
     - The specification states the entry count (odd multiples up to the
       largest window value of w canonical digits) and the rule, which gives
       6, 5 and 4. The ring latches the width with a curve width function.
     - ``make test-pri_ecc_verify`` (P-384 at WIDTH 6 runs at 5) and the
       ring's curve test.
   * - CR-03
     - A ladder selects operand addresses by a secret bit. A forwarded source
       is copied from a result buffer only when its tag matches, so whether
       the banks are read, and the cycles left to other requesters, follow
       the bit.
     - high
     - An operand whose address depends on a secret bit is always read from
       operand memory (specification, section 14).
     - The assertion ``no_forwarding`` in pri_ecc, ``ecc_retry`` (one count
       per opcode, with RSA_CRT jobs before and after the signatures), the
       edge-scalar tests and ``ecc_spread``, whose 38 units pass on 5a0f748
       with one count for each opcode and curve (``make
       test-top-ecc_spread-shards SHARDS=12``).
   * - CR-04
     - The blind port was given to the exponentiation sequencer whenever its
       service ran. A scalar-word read of the point sequencer issued beside
       the nonce inversion request is answered to the wrong unit, and the
       job waits until the watchdog.
     - medium
     - The blind port is routed by opcode. Every answer of the ALU, scan and
       blind ports returns to its issuer, with an assertion.
     - Return-to-issuer assertions in ``primrose_pka``; ECDSA_SIGN at the
       top level (``ecc_smoke``, ``perf_ecdsa256``).
   * - CR-05
     - An abort during the nonce inversion leaves the service running, and
       its done pulse later completes another ring's request. A halt that
       leaves the ALU issuer queue full routes the next RSA_PUB's ALU done
       to the point sequencer, and every later job expires.
     - high
     - A halt reaches both sequencers, the service, the array, the ALU and
       the issuer queue in one cycle. The queue and any outstanding service
       request are flushed, no done pulse is delivered after the halt, and
       compute ends only when both sequencers are idle.
     - Halts of the service at three points in ``make test-pri_compute``,
       the halt run of ``make test-pri_ecc``, and the done-after-halt
       assertions, and ``ecc_edge_abort`` at the top level: 17 aborts of a
       P-256 signature across load, nonce inversion, ladder, Z inversion and
       store, each followed by good jobs on two rings.
   * - CR-06
     - One scan stream cannot feed Shamir's loop. Run one after the other,
       u1 G and u2 Q cost about 256 more doublings, about 137,000 cycles for
       P-256 verification against 110,000.
     - medium
     - The tokens of u1 and u2 are delivered together by bit position.
     - ``perf_ecdsa256`` in ``make test-top``: the worst of its
       verifications takes 100,788 compute cycles at WIDTH 6 on 4c480a4,
       within 110,000. ``make test-pri_ecc_verify`` checks the joint loop
       against OpenSSL.
   * - CR-07
     - A valid signature made with Q = G and e = r gives u1 = u2, so a loop
       addition meets two equal points, returns Z = 0 and the job ends with
       ST_SIG_INVALID.
     - medium
     - The loop's additions handle equal points, opposite points and an
       operand at infinity (specification, section 9.4).
     - ``ecc_points`` (top level) and ``make test-pri_ecc_verify``.
   * - CR-08
     - Random words that make the X25519 factor lambda equal to p start the
       ladder from (0 : 0), and a valid input ends with ST_X25519_ZERO.
     - low
     - Bit 254 of lambda is also cleared.
     - By construction in the X25519 program. No directed test with those
       random words.
   * - CR-09
     - The Kummer-line check holds for any scalar, and the ECDSA release
       checks hold for a point from a changed nonce, so a flipped scalar bit
       releases a wrong result.
     - medium
     - The scalar word, bit counter and swap bit are in the complement state
       copy, and the blinded scalar is checked as (a' mod n)^2 = a^2 mod n
       (section 4, SF-01). The specification states what the Kummer-line
       check covers.
     - ``fault_ecc_300`` (300 P-256 signing flips in the array and the
       window, ``make test-top-fault_ecc_300-shards``): 41 detected, 259
       harmless and none missed, on 2f4fb55 and on dc1a80a, whose RTL is
       the release RTL. The sequencer's own scalar word and bit counter are
       not among the flip targets.
   * - CR-10
     - The inversion service given the job's width of 6 builds a table of 32
       entries from its scratch register and overwrites the ladder's
       registers.
     - medium
     - The service uses width 3 in its four scratch registers, and dest, src
       and scratch must not overlap, with an assertion.
     - The service's overlap and write assertions, and its tests in
       ``make test-pri_compute``, which check that src, the constants and a
       guard region are left untouched.
   * - CR-11
     - DR-18's fix carries ECDH's Z on slot 0, which belongs to the inversion
       service, so the products fault on ownership.
     - low
     - Z is carried on the point sequencer's slots 1 to 3 (DR-18 reworded).
     - ``ecc_points`` (top level, passes on 5a0f748) and ``make
       test-pri_ecc``.

4. Scalar Fold Review
=====================

This review covers the fold of a secret scalar in the interface
specification, section 9.3: a is folded to a_s = min(a, n - a) and m = r_a +
c is made odd. Without the fold a ladder value of the co-Z ladder meets the
point at infinity for a = n - 1, and for a = 1 whenever r_a + c is even, and
a valid job ends with ST_CURVE_RECHECK. The fold was reviewed before its
RTL.

The argument for the fold is as follows. After the step for bit j the
ladder holds R0 = p_j Q and R1 = (p_j + 1) Q, where p_j is a' shifted right
by j bits, and p_j 2^j = a' - (a' mod 2^j), which is a_s - (a' mod 2^j)
modulo n. For j of t or more, p_j is at least 1 and p_j + 1 is below 2^67,
so neither is a multiple of n. For j from 1 to t - 1, R0 is the point at
infinity only when a_s = a' mod 2^j, which needs 2^j to divide m, and m is
odd. For j = 0, R0 = a_s Q, and a_s is not zero. R1 is the point at infinity
only when a_s = n - 2^j + (a' mod 2^j), which needs a_s >= n - 2^j and 2^j
to divide m + 1. With a_s at most (n - 1) / 2 this needs 2^j above n / 2, so
j is t - 1 or more, and m + 1 is below 2^(t - 1). The sum computed inside a
step is (2 p_j + 1) Q, which is R0 or R1 of the next step, so it is covered
by the same argument.

The claim was recomputed. For P-256, P-384 and P-521, 38,316 prefix cases (a
= 1, 2, 3, n - 1, n - 2, n - 3, (n - 1) / 2, (n + 1) / 2, 2^k and n - 2^k,
and random a, with r_a = 0, 1, 2^63, 2^64 - 1 and random values) had no p_j,
p_j + 1 or 2 p_j + 1 divisible by n, and 78 full co-Z ladders with Z carried
gave OpenSSL's x. Every a and r_a for every prime n of 8 to 11 bits, with a
2-bit to 4-bit word in place of r_a, gave no failing case in 4,411,400. The
same check finds the scheme without the fold failing a = n - 1 for every r_a
tried and a = 1 for every even r_a + c, so it can fail. The top bit of a'
stays at t + 65, and 42 signatures and 90 ECDH jobs (60 with Q = (0,
sqrt(b))) computed with the fold matched OpenSSL. The table below records
the findings.

.. list-table:: Scalar fold review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF-01
     - CR-09 checks the blinded nonce against k modulo n. After the fold,
       a' mod n is n - k whenever k is above (n - 1) / 2 (P-256, v = n - 1,
       r_k = 0 gives a' mod n = 1), so about half of all valid signatures
       would fail.
     - high
     - The check is (a' mod n)^2 = a^2 mod n, which holds for both values
       the fold can select, with a' read back from the ladder's scalar
       register, before the ladder starts (section 9.3).
     - ``ecc_edge_scalars_p256``, ``_p384`` and ``_p521`` at the top level
       (k and n - k both released correctly) and ``make test-pri_ecc``.
   * - SF-02
     - Section 14 did not cover the fold. A compare that stops at the first
       differing word would pass a random-key spread run, because k and
       n - k almost always differ in the top word.
     - medium
     - Section 14 states that n - a is computed, the compare runs over every
       word and the ALU's select copies into a fixed register.
     - ``ecc_edge_scalars_p256``, ``_p384`` and ``_p521``: a = (n - 1) / 2,
       (n + 1) / 2, 1, n - 1 and others give one compute cycle count per
       opcode and curve.
   * - SF-03
     - The rule that n - 1 and 1 complete had no test. Cases that fail
       without the fold: d = n - 1, d = 1 with r_d = 0 on P-256, any d below
       2^33 with r_d = 0 on P-256 (d = 12345).
     - medium
     - Directed tests of ECDH and ECDSA_SIGN with these scalars.
     - ``ecc_edge_scalars_p256``, ``_p384`` and ``_p521`` (ECDH with d = 1,
       2, 3, n - 1, n - 2, (n - 1) / 2, (n + 1) / 2 and ECDSA_SIGN with
       k = 1, n - 1, (n - 1) / 2, each with r + c = 0 and -1 modulo 2^40),
       all ST_OK. Nine of the 20 P-256 cases fail without the fold.
   * - SF-04
     - The window did not say where a_s is kept. Written over k, the
       released s becomes n - s for k above (n - 1) / 2, which verifies and
       passes the s k check, so only a comparison with a model finds it.
     - low
     - a_s goes to a working register and k keeps its own (section 9.3).
     - The edge-scalar signatures, each equal to the model's and to
       OpenSSL's for the same nonce.
   * - SF-05
     - The argument for the fold in the datasheet had gaps (j = 0, j of
       t - 1 or more, the sums inside a step).
     - low
     - The rule stays in section 9.3 and the argument is given in full
       above.
     - This section.
   * - SF-06
     - The top-bit statement was limited to a from 1 to n - 1, leaving out
       k = 0, which runs the full ladder before ST_SIGN_RETRY.
     - low
     - The statement covers every a below n.
     - Section 9.3.
   * - SF-07
     - "Only x1 is used" ignored the on-curve recheck of y1, ECDH's point
       is d Q or -d Q under the fold, and the random-word table described a
       fully random r_a.
     - low
     - Reworded in sections 9.3 and 9.4, and the random-word table gives
       the replaced bit 0.
     - Section 9.

5. Dependent Products Review
============================

This review covers dependent products (Primrose-PKA Architecture, section 5,
Dependent products, and the budgets of section 11): a dependent command
never waits for a done pulse, a pass through the command arbiter and an
operand read. A product issued on its producer's done pulse has a latency of
54 cycles at s = 4 and 34 a block, which puts RSA-2048 CRT at about 240,000
compute cycles and P-256 signing at about 130,000. The architecture was
reviewed by working concrete cases through it before its specification was
written. The table below records the findings and the fixes taken into the
architecture, with the tests and runs that cover them.

.. list-table:: Dependent products review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - RSA_CRT at s = 16: PAIR k + 1 waits behind PAIR k, but the slot
       stays busy until its words have left the final select, so the
       waiting command finds no result in flight, or the producer holds its
       words for the consumer and never finishes. Two crossed chains of the
       point sequencer on slots 0 and 2 deadlock the same way, and a busy
       ALU misses an array result.
     - high
     - The consumer pulls. Every result is written with its tag (owner,
       slot or ALU, sequence number) into a result store of its slot and
       kept until that slot's next result. A command on the producer's own
       slot starts the cycle after its last select. An assertion checks
       that no stored result is overwritten before its last consumer
       copied it. Waiting commands read memory sources only when they
       start, and the issuer's scoreboard holds back later writers. Halt,
       CLEAR and an ownership change empty the waiting places and stores.
     - ``make test-pri_mont`` (runs chain, chain-faults and chain-life):
       crossed chains on every slot pair, halt and CLEAR with commands
       waiting, a broken store lifetime that faults. The progress bound of
       two chained products is proved with the other context idle
       (``make formal-mont_k2_chain``). No sequencer issues chained ALU
       commands. The ALU's side of the chain runs with the real pri_malu in
       the joined runs alu-chain, alu-handoff and alu-faults of
       ``make test-pri_mont``.
   * - DR-22
     - One product at s = 32: block 1's A rows, issued ahead, arrive before
       or after the M*N pass of block 0 has shifted the running sum by four
       columns, so they fall into dropped columns or are counted twice,
       depending on arbitration, and a wrong DH or raw result below N is
       released.
     - high
     - The running sum is addressed by absolute column with a base that
       advances by one block, so a product adds into the same entry
       whenever it arrives. A-pass rows run ahead only as far as the column
       sums keep their rows, and a column's carry has room for an A row and
       an M*N row in one write.
     - The absolute-column running sum is not built (Primrose-PKA
       Montgomery Array, section 4.10). The product proof with the other
       context's issue left free is not decided at step 57
       (``formal-mont_k2_table`` in ``make formal-long``, on 2d82173).
       Random chained products at s = 3 to 64 beside products on the other
       slots: ``make test-pri_mont`` (chain-random).
   * - DR-23
     - In a ladder the secret bit decides whether a chained operand comes
       from the own half, the other half or the ALU. At every bit change
       half 1 starts a cycle later, so RSA-2048 CRT cycles grow with the
       bit changes of the blinded exponent, and the other window's load
       timing follows the key through the bank cycles left free.
     - high
     - A chained source names candidate producers fixed by the program,
       and the bit selects among them in one multiplexer stage. Every path
       into a consumer has the same registered latency, a consumer starts a
       fixed number of cycles after the latest candidate's last word, both
       halves of a pair start together and write-backs leave in a fixed
       order. Address-compare forwarding keeps the rule of CR-03 for
       secret-dependent addresses.
     - ``make test-top-ct_trace-shards`` (equal request traces for RSA-1024
       CRT, P-256 ECDSA_SIGN and X25519 with all-equal and alternating
       ladder bits), the chain-ladder run of ``make test-pri_mont`` (both
       bit values, with and without refused grants) and the zero-spread
       runs given in Primrose-PKA, section Measured results.
   * - DR-24
     - RSA-1024 CRT: a bit flips in the write-back data register while
       Garner's last product is written. Verify-after-sign and the range
       compare read the chained copy and pass, parity is computed after the
       flip, and the flipped signature is released. Curve outputs and the
       X25519 zero test have the same gap.
     - high
     - Every output enters its checks from operand memory after its
       write-back. Parity is generated at the final select and carried into
       operand memory.
     - ``make test-top-fault_writeback`` (directed flips in the result
       stores reach operand memory and end in ST_OPMEM_PARITY with no
       result bytes) and the fault campaigns given in Primrose-PKA, section
       Measured results, which draw a tenth of their flips on the
       write-back path.
   * - DR-25
     - A chained L_m of 32 at s = 4 is out of reach (about 39 cycles from
       the producer's last selected word), and the co-Z program held about
       five products and eight ALU commands on a bit's critical path: 321
       bits at 256 cycles plus the Z inversion is about 97,000 against
       90,000. The PAIR step of 150 equals the lane bound with p and q in
       phase, and verify-after-sign as 128 single products at s = 32 misses
       the RSA-2048 CRT target.
     - high
     - Budgets of L_m 40 and of 24 cycles a block at s of 9 or more. The
       co-Z program keeps at most four products and six ALU commands on a
       bit's critical path (fused forms, cancelling terms taken from the
       products), about 79,500 cycles. The q ladder runs a fixed half step
       behind p, the last block's top M*N cycles move to the tail adders
       and verify-after-sign runs as paired steps, about 207,000 cycles.
     - ``make test-pri_mont`` on 5a0f748: L_m 46, 27 cycles a block, 161.9
       a PAIR step, each above its budget. ``make test-top``: RSA-2048 CRT
       202,316 compute cycles, target met (``perf_crt2048`` on dc1a80a,
       whose RTL is the release RTL), the worst P-256 verification 100,788,
       met, and P-256 signing 107,535, missed (``perf_ecdsa256`` on
       4c480a4). The signing ladder misses because the point sequencer's
       ALU commands read their sources from operand memory (interface
       specification, section 9.7).

6. Chained Issue Specification Review
=====================================

The chained issue of section 5 was written into the Primrose-PKA Montgomery
Array specification (sections 1 to 11) and the interface specification
(sections 7.6, 7.7, 9 and 14) before its RTL, and the specification was
then reviewed by working concrete cases through it: crossed chains on two
slots, a chain beside a pair, sizes of 3, 9, 16, 17, 32 and 64 words, halt
and CLEAR with commands waiting, sequence-number wrap and both values of a
ladder bit, with every cycle account recomputed. The accounts of L_m at
s = 4, of the quotient loop, of the 144 lane cycles of a pair step and of
the RSA-2048 CRT table held, as did crossed chains (no deadlock) and the
ladder candidates for both bit values. The table below records the faults
found, the fix taken into the specification before the RTL and the test or
run that covers each.

.. list-table:: Chained issue specification review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CH-01
     - Co-Z bit of Interface Specification, section 9.6.1, issued in the
       order of its table with one waiting place per slot and one in
       pri_malu. A9 can be accepted only after A8 starts (107), so P8 and
       P9, listed after it, are accepted at 108 and launched at 109 at the
       earliest, instead of 95 and 102. P9 is on the critical path: G is
       selected at 149, h at 156, D2 at 196 and q at 204, so the bit misses
       its budget of 202. The X25519 step of section 9.6.2 slips the same
       way: P5, listed after A7, launches at about 53 instead of 40, z2
       arrives 3 cycles after the next step needs it, and the step grows.
       The table is called the issue order, and "ready at once issue in
       table order" does not say whether a later command may pass a
       waiting one.
     - high
     - List the commands of both tables in the order of their start
       cycles (P8 before A5, P9 before A7, P10 before A8, P11 before A9,
       P1 before A3 and P5 before A5 in X25519), or state that the point
       sequencer accepts a later command for a free unit while an earlier
       one waits for pri_malu. Then recheck every start against its unit's
       place.
     - pri_ecc unit test that prints the accept and launch cycle of every
       command of one co-Z bit and one X25519 step and compares them with
       the tables; the P-256 sign figure of the top-level perf run.
   * - CH-02
     - ECDSA_SIGN on P-256. Interface Specification, section 9.6.1, gives
       slot 0 to pri_ecc at the first product of XYCZ-IDBL and back to
       pri_mexp after the ladder, and section 9.6.3 hands slot 0 over
       after w. Montgomery Array, section 2, lets the map change only at
       compute start with no slot busy, and every change unloads all four
       contexts and empties every store and place. Either the change
       unloads pri_ecc's moduli and stored results on slots 1 to 3 in mid
       job (a command naming one faults), or the map stays as written at
       start (three slots to pri_ecc, Architecture, section 5) and the
       ladder takes at least 214 cycles a bit, about 82,000 cycles against
       the sign budget of 80,000.
     - high
     - The map stays as written at compute start for the whole job, as
       Architecture, section 5, has it: slots 1 to 3 to pri_ecc and slot 0
       to pri_mexp. The co-Z program runs on three slots, and the sign
       budget is recomputed from it (about 82,000 cycles against the
       requirement of 90,000).
     - P-256 sign and verify perf runs (``perf_ecdsa256`` in
       ``make test-top``); the slot ownership assertion of the array.
   * - CH-03
     - Montgomery Array, section 10.1, says a wrapping four-bit counter
       never names a live result again. A stored result stays until its
       slot's next result, however many commands go to other slots. An
       owner issues MC_MUL on slot 1 (seq 0), then 15 chained MC_MUL on
       slot 0 (seq 1 to 15, a squaring chain), then MC_MUL on slot 1: its
       seq 0 equals the stored tag of slot 1, so by section 3.4 it is
       dropped with ST_SLOT_OWNER and a good job fails.
     - high
     - The owner advances its counter past every value that
       ``chain_o`` shows as a stored, running or waiting tag of its own
       slots (at most 12 of 16 values). Correct the claim in section 10.1.
     - pri_mont unit test with the sequence above, and a random test of
       long single-slot chains beside an idle slot that holds a result.
   * - CH-04
     - s = 9 (P-521), last block 2 keeps one digit of M. Montgomery Array,
       section 4.4, says M*N rows 0 and 1 write zero into the four entries
       4b to 4b + 3 (8 to 11) and add the carry into column 4b + 4 (12).
       Section 4.7 puts T at base + s mod 4, column 9 upward, so a design
       following 4.4 zeroes T_0 to T_2 and adds the carry into T_3. The
       same holds at s = 3, 5, 6, 7 and 17.
     - medium
     - State the short block in 4.4: its M*N pass zeroes only the s mod 4
       low entries and adds the carry into column 4b + s mod 4.
     - Directed all-ones tests at s = 3, 5, 9 and 17 in ``make
       test-pri_mont``; the array proof at block size 2 with one partial
       block.
   * - CH-05
     - Row ports of the chain. Montgomery Array, sections 5.2 and 10.4:
       the store answers in the cycle of the request and the requester
       registers the row at its end. Section 7 says ``malu_row_i`` and
       ``alu_row_o`` carry the row in the cycle after the request. The two
       readings differ by one cycle on every chained copy between the array
       and pri_malu, which moves the start of P7 after A2 in the co-Z bit
       and the L_m and L_a that a test checks.
     - medium
     - Keep the same-cycle answer and correct section 7, or change both
       sections to a registered answer and add the cycle to the accounts of
       sections 10.6 and 11.4.
     - pri_mont and pri_malu unit tests that drive the row ports from a
       model and check the answer cycle; the chained L_m and L_a runs.
   * - CH-06
     - MC_MUL at s = 14 whose A names CP_ALU. Montgomery Array, section
       10.2, says the ALU keeps results of up to 16 words and rejects
       CP_ALU only above 16. Section 11.3 gives entries of 12 words. The
       array accepts the command and reads row 3 of a 12-word entry, which
       belongs to the next entry or does not exist. Section 11.5 has no
       check that drops an ALU command with a CP_ALU candidate above s = 12.
     - medium
     - Make the limit 12 in 10.2, and add to 3.4 and 11.5 a fault for a
       CP_ALU candidate of a command above 12 words.
     - pri_mont and pri_malu unit tests with a CP_ALU candidate at s = 12
       (accepted) and s = 13 and 16 (dropped with ST_SLOT_OWNER).
   * - CH-07
     - Sequence counters. Montgomery Array, section 10.1: one counter per
       owner for its array commands, advanced by every MC_MUL and MC_PAIR,
       and nothing for ALU commands. Section 11.1: one counter per
       producer, which gives the two halves of a PAIR different counts
       although both must carry one seq. Section 11.3 places an ALU result
       by bit 0 of its seq and needs consecutive ALU results to alternate.
       If the owner shares one counter, ALU seq 4, MC_MUL seq 5 and ALU seq
       6 put two consecutive ALU results in one entry, so the second
       overwrites the first at once instead of one ALU result later, while
       a consumer still names it.
     - medium
     - State in 10.1 that each owner keeps one counter for its array
       commands and one for its ALU commands, each advanced by one per
       command, and correct 11.1.
     - pri_malu unit test with ALU commands interleaved with array
       commands, checking the entry of every result.
   * - CH-08
     - MC_CLEAR accepted while pri_malu holds a waiting command whose
       candidate is the product running on slot 0. The array drops the
       product and empties its stores. By section 10.2 the ALU command now
       names no result and faults with ST_SLOT_OWNER; by section 11.5 a
       CLEAR empties the ALU's waiting command without a fault. pri_mont
       has no output that tells pri_malu of a CLEAR.
     - medium
     - Give pri_mont a clear output to pri_malu (or say that pri_mexp
       clears pri_malu itself), and state that a CLEAR empties the ALU's
       place without a fault.
     - Unit test of pri_mont and pri_malu together: CLEAR with an ALU
       command waiting on a running product and on a stored result.
   * - CH-09
     - Halt during an RSA-1024 CRT (s_p = 8) while pri_malu's write queue
       holds h of Garner. Montgomery Array, section 6, drops the array's
       queued write-backs on halt. Section 11.5 says only that the end of
       compute and CLEAR wait for every ALU write-back, and nothing for a
       halt. If the ALU still writes after the window sweep passed that
       address, h stays in operand memory of a failed job.
     - medium
     - State that a halt drops pri_malu's queued write-backs and its
       write requests stop before the window is zeroized.
     - Top-level test that halts by a parity fault during Garner and
       reads the whole window after the job.
   * - CH-10
     - Slot 1 holds q at s = 16 and is idle. MC_MOD_LOAD of slot 0 at
       s = 32 is accepted (slot 1 free) and waits behind slot 0's product.
       The next cycle an MC_MUL on slot 1 is accepted and launched, since
       only slot 0's place is taken. The load then waits for slot 1 and
       unloads it, emptying a result that a chained consumer or the
       write-back may still read. Sections 2, 3.2 and 3.3 do not say
       whether such a MUL is refused, dropped or let run, nor whether
       "idle" includes the write-back.
     - medium
     - Let such a MOD_LOAD take the place of the context it unloads as
       well, so no command for that context is accepted until the load
       has launched, and define idle as no product and no write-back.
     - pri_mont unit test with the sequence above, with and without a
       consumer of slot 1's result.
   * - CH-11
     - Nonce inversion of ECDSA_SIGN. Architecture, section 7, and
       Interface Specification, section 7.6, run it in pri_mexp, beside
       the ladder. Section 9.6.5 runs it in pri_ecc beside the Z inversion
       after the ladder, because the ladder needs all four slots. Run
       after the Z inversion instead of beside it, about 256 steps of 41
       cycles add about 10,500 cycles and take P-256 signing to about
       87,000 against the budget of 80,000.
     - medium
     - The nonce inversion runs in pri_mexp on slot 0 beside the ladder,
       as Architecture, section 7, has it, and the Z inversion follows on
       the same slot after the ladder. Section 9.6.5 is corrected.
     - P-256 sign perf run whose trace marks both inversions.
   * - CH-12
     - P-521, ALU command of three groups. Montgomery Array, section 11.3,
       uses "last group" for the top group, selected in the first pass,
       and also says the entry's tag is set "when the last group is
       selected". Read as the top group, the tag is set two cycles before
       groups 0 and 1 are written, and a chained consumer copies stale
       words.
     - medium
     - Say "top group" for the group of the candidate pick, and state
       that the tag is set and ``last`` announced with the final group in
       time (group 0 of the second pass).
     - pri_malu unit test at s = 9 with a consumer chained on a result of
       three groups.
   * - CH-13
     - RSA-2048 CRT ladder. Montgomery Array, sections 4.10 and 10.6, give
       150 cycles a step for both ladders. Interface Specification,
       section 7.6, counts 1,089 steps at 165 (179,685) and leaves out the
       D = 80 cycles by which the q ladder ends after p. At 150 the ladder
       is 163,430 cycles. A test of the step period cannot pass against
       both figures.
     - low
     - Give one step figure, count the ladder as 1,089 steps plus D, and
       say which run measures the step.
     - ``make test-pri_mont`` PAIR-step figure and the stage trace of
       ``make test-pri_compute-long``.
   * - CH-14
     - A testbench for pri_mont cannot be written from the specification:
       ``chain_read_t``, ``chain_row_t``, ``chain_ref_t``,
       ``mont_chain_status_t`` and ``malu_chain_status_t`` have no field
       table or widths, and ``chain_read_t`` carries a slot in
       ``alu_read_i`` but an entry in ``malu_read_o``.
     - low
     - Add a field table for each type to Montgomery Array, section 10.4,
       with the row width (4 x 65 bits) and the slot, entry and row widths.
     - Review of the testbench's package against the tables.
   * - CH-15
     - Interface Specification, section 9.6, has pri_malu accept a command
       every four cycles at s = 4, and the co-Z account charges it (A13
       waits for A12, 1 cycle; A6 to A8 are four apart). Montgomery Array,
       section 11, gives no issue interval, and by section 11.2 a chained
       command of one group holds the read stage for one cycle. A test of
       back-to-back ALU commands has no figure to check.
     - low
     - Give the issue interval of pri_malu in section 11.2 (chained and
       memory sources, by number of groups), once, and derive the point
       accounts from it.
     - pri_malu unit test of back-to-back chained commands at s = 4 and
       s = 9 that checks the start cycles.

Rows CH-03, CH-05, CH-06 and CH-10 are covered by the
runs chain, chain-alu, chain-faults and load-beside of ``make
test-pri_mont``, and the ALU side of CH-05 and CH-06 by its joined runs
alu-chain and alu-faults, which connect the real pri_malu to the array.
CH-04 is covered by its all-ones group, and CH-13 by its PAIR-step figure
and the stage report of ``make test-pri_compute-long``. CH-02 and CH-11 are
covered by ``perf_ecdsa256`` in ``make test-top``, and CH-14 by the field
tables of the specification, from which the testbenches' packing was
written. CH-01 is covered by ``make test-pri_ecc``, which prints the
acceptance, launch and last select of every product of one ladder bit and
compares every bit with the same bit of a second job, and by ``make
test-pri_ecc-schedule``, which prints the acceptance and start of every
command of the middle bit of a P-256 signature and of ECDH and of the middle
X25519 step, and compares them with the cycle account of the interface
specification, section 9.7. CH-06, CH-07, CH-08,
CH-12 and CH-15 are covered by the chain runs of ``make test-pri_malu`` and
by ``make test-pri_malu-chain``. CH-09 is covered on the unit side by the
chain halt run of ``make test-pri_malu``, and at the top level by
``fault_halt_garner`` of the fault build (``make test-top-long``), which
halts RSA-1024 CRT jobs by parity errors during Garner and reads all of
operand memory after each.


7. Late Candidate Check Review
==============================

The candidates of a chained command's sources do not fit into the
acceptance cycle of the array's command port at 480 MHz, so the
Primrose-PKA Montgomery Array specification (sections 3.2 and 3.4) was
changed to check them from the cycle after acceptance, by the check that
already runs on every waiting command, with one new check for a candidate
that names the command's own result. The change was reviewed before its RTL
by working cases cycle by cycle through sections 2, 3.2 to 3.4, 6, 10.2,
10.4 and 11.5: a bad candidate in the cycle of its launch, a CLEAR in the
cycle after acceptance, two faults in one cycle, the hand-off between the
array and the ALU, and a command naming its own tag. The table below
records the findings, the fix taken into the specification and the test
that covers each.

.. list-table:: Late candidate check review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC-01
     - A held candidate that fails its check is launched in t + 1. Owner
       map 0b1000, slot 3 holds the stored result {OWN_ECC, 3, 5} at
       s = 8. pri_mexp's MC_MUL on slot 1 (s = 8, idle) names
       {OWN_ECC, 3, 5} in src_a and is accepted in t. In t + 1 the
       candidate is held (stored tag equal), slot 1 is idle and the reader
       is free, so rules 1 to 5 of section 3.3 hold and D = t + 1, while
       the check of the same cycle fails (owner differs) and drops the
       command. Section 3.3 does not say which wins. If the launch stands,
       the command copies another owner's result and its write-back lands
       at dest_a about 45 cycles later, against "a dropped command changes
       no slot, no context, no store and no operand-memory word" (3.4)
       unless the halt comes first. The same holds for a held CP_ALU
       candidate on an MC_MUL above 16 words (row 4 of a 16-word entry is
       read) and for a held result of another s. Under the old text these
       commands never entered a place.
     - medium
     - Section 3.3, rule 3: "every candidate of every chained source is
       held in D and no check of the command fails in D", so a command is
       never launched in the cycle in which its check drops it (the check
       cancels the launch, as a halt in D does).
     - make test-pri_mont: chain-fault (held result of the other owner,
       held result of another s) and chain-alu (held ALU result named at
       s = 17 and 32). A launch shows as a write outside every destination
       and a done_o with no command.
   * - LC-02
     - A check that fails in the cycle a CLEAR is accepted. pri_ecc's
       MC_MUL with a corrupted candidate (one tag bit flipped) is accepted
       in t, and pri_mexp's MC_CLEAR in t + 1. Section 6 empties every
       place in the acceptance cycle of the CLEAR, and 3.4 drops the
       command at the end of t + 1 with fault_o in t + 2. Neither section
       says whether the fault is still reported. If the CLEAR empties the
       place silently, the flipped bit is never reported and the job
       completes. Under the old text the fault pulsed in t + 1 from the
       acceptance check whatever followed.
     - low
     - State in 3.4 that a candidate check that fails in the cycle of a
       CLEAR or an ownership change still pulses fault_o in the next cycle
       (a halt needs nothing, it is already failing the job).
     - make test-pri_mont: chain-wipe, a command with a candidate of the
       other owner accepted in t and MC_CLEAR in t + 1, fault_o expected
       in t + 2.
   * - LC-03
     - Two faults in one cycle. MC_MUL on slot 0 with a candidate that
       names no result is accepted in t, and MC_MUL on slot 1 with a wrong
       mod_id in t + 1. The first is checked in t + 1 and the second at
       acceptance in t + 1, so both pulse fault_o in t + 2, which carries
       one status. A copy with bad parity in the same cycle adds
       ST_OPMEM_PARITY. With the check one cycle later than the acceptance
       checks this coincidence follows from any two faulty commands
       offered back to back, and a testbench that expects one pulse a
       dropped command counts one too few.
     - low
     - State in 3.4 that the faults of one cycle give one pulse, and which
       status it carries (ST_OPMEM_PARITY before ST_SLOT_OWNER, or the
       reverse). The job fails on the first either way.
     - make test-pri_mont: chain-fault, two dropped commands offered in
       consecutive cycles; the testbench counts pulses by cycle.
   * - LC-04
     - Cross-unit hand-off at the least distance of section 10.2. pri_malu
       accepts X in t - 1 and shows its tag from registers in t. pri_mont
       registers malu_chain_i, so its own view has X from t + 1. An
       MC_MUL naming X accepted in t (an earlier cycle, as 10.2 asks) is
       checked from t + 1 under the new text and finds X coming. Under the
       old text it was checked in t against the view of t - 1 and was
       dropped, so the change also makes the rule of 10.2 hold for the ALU
       as producer. The ALU as consumer checks from its own t + 1 against
       chain_o registered, with the same result. A dropped ALU producer
       shows as waiting for one cycle, so an array consumer accepted in
       t + 1 faults in t + 4, after the producer's fault in t + 2.
     - none
     - None needed. A sentence in 10.2 saying that the candidates of both
       units are checked from the cycle after acceptance would make the
       reason for the one-cycle rule visible.
     - The joined testbench of pri_mont and pri_malu (make test-pri_mont,
       run alu-chain, group alu-handoff): producer and consumer on the two
       units offered in consecutive cycles, in both directions.
   * - LC-05
     - A candidate naming the command's own result. MC_MUL on slot 0 with
       seq q names {owner, 0, q}, and MC_PAIR on context c names
       {owner, 2 + c, q}. In t + 1 its own waiting tag matches the
       candidate, and without the new check it would wait for itself. The
       new check of 3.4 drops both. A chained command behind a place that
       is emptied at the end of t + 1 is accepted in t + 2, and one that
       names the dropped result is checked in t + 3 and faults in t + 4.
       The seq counter skips the doomed tag while it shows as waiting,
       which is harmless.
     - none
     - None.
     - make test-pri_mont: chain-fault, own tag on an MC_MUL and on the
       other half of an MC_PAIR.

The same specification then narrowed ``read_pending_o``: each output is held
only for the slots that the launched or waiting command names, no longer by
any command in the operand reader, so that an issuer's writers wait only on
the reads of its own registers. The review worked an issuer writing a
register that the other issuer's slot reads, the acceptance cycle, refused
banks, pairs, wide loads, forwarding and dropped commands. The table below
records its findings.

.. list-table:: Pending-read output review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC-06
     - A register of one issuer read by the other issuer's slot. During
       ECDSA_SIGN pri_mexp's inversion service runs on slot 0 and reads
       pri_ecc's Z (the Z inversion after the ladder) or the nonce from
       operand memory, while slots 1 to 3 belong to pri_ecc. At s = 4 an
       MC_MUL of the service on slot 0 is launched in D and requests its
       rows in D + 1 and D + 2, later if a bank is refused. Under the old
       text every read_pending_o output was high while the reader worked,
       so a scoreboard of pri_ecc that watches only its own slots 1 to 3
       also held back its next write of Z. Under the new text only
       read_pending_o[0] is high, and such a scoreboard lets an ALU
       command of pri_ecc write Z in D + 1, before the service's row of Z
       is granted. The product then takes a mix of old and new words. The
       job fails at the s k = e + r d check or the curve recheck, so no
       wrong result leaves, but a good job fails.
     - medium
     - State in section 10.3, rule 3, that the writer waits on
       read_pending_o of the slot of the reading command, whichever
       issuer owns that slot, so an issuer that writes a register another
       issuer's command reads watches that slot too.
     - The pri_mont testbench checks in every cycle that read_pending_o[k]
       is high while a command naming k waits or its launched command on
       k has a memory row not yet granted. The issuers are covered by the
       top-level ECDSA_SIGN runs only, in which the array is never refused
       a bank.
   * - LC-07
     - The cycle of acceptance. A command without chained sources accepted
       in t on idle slots with the reader free is launched in t without a
       place. read_pending_o[k] is low in t, because no command waits in
       the place and the launched part counts from the cycle after the
       launch decision, and high from t + 1. A chained command accepted in
       t occupies its place from t + 1, so the output is low in t as well.
       A writer offered by the same issuer in t to the other unit (an ALU
       command writing the register the product reads) sees the output
       low. Whether an issuer may offer a command to each unit in one
       cycle is not stated. The old text had the same gap for the place
       part, and was ambiguous for the launched part.
     - low
     - Say in 3.2 that read_pending_o rises in the cycle after the
       acceptance, and in 10.3 that an issuer counts a command as pending
       from the cycle it offers it, so a writer offered in the same cycle
       to either unit is held back by the issuer itself.
     - Top-level tests of the point programs. No unit test can see an
       issuer's same-cycle offers.
   * - LC-08
     - The launch edge and the end. A waiting command launched in D holds
       read_pending_o[k] through its place in D, and the launched part
       holds it from D + 1, so the output does not drop between them. A
       refused bank keeps it high until the repeated request is granted,
       and the read data of a granted row cannot be changed by a later
       write because the bank is one port and the grant is the read. A
       PAIR and a MOD_LOAD with both_halves hold both slots, and a wide
       MOD_LOAD also the context it unloads (3.2 counts it as named). A
       forwarded source that takes the memory path counts as a memory row.
       Chained rows read stores, not operand memory, and rule 2 of 10.3
       protects them instead. A command dropped while it waits releases
       the output with its place, and under LC-01 a command whose check
       fails in D is not launched, so no dropped command holds it.
     - none
     - None.
     - The same per-cycle check of read_pending_o in the pri_mont
       testbench, with refused grants in every chain group.


8. Chained ALU Review
=====================

Section 11 of the Primrose-PKA Montgomery Array specification was rewritten
to the ALU on the chain as built: launch from the registered status of the
array, chained rows read from the tag register, store entries emptied by
commands without a stored result, a write queue of four rows, and L_a of 2
cycles from an ALU result and 3 from an array result at s = 4. Before its RTL
landed the text was reviewed by working cases through sections 10.2, 10.3
and 11.1 to 11.5: jobs back to back with the same owner, a read at the last
cycle of a lifetime, the write queue full behind the array's write-back, a
CLEAR with another owner's commands held and the index of the stored tags.
The table below records the findings.

.. list-table:: Chained ALU review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CA-01
     - A stale ALU entry is held for a new job. RSA_CRT job 1 ends with its
       last even-numbered ALU command at seq 0 (17 ALU commands, or any
       count whose last even seq wraps to 0), so entry 0 keeps the valid
       tag {OWN_MEXP, CP_ALU, 0}. Job 2 has the same ownership map, so no
       map change empties the store, and pri_mexp's ALU counter starts at
       0. Its first ALU command A (seq 0) is accepted in t, and a consumer
       C naming {OWN_MEXP, CP_ALU, 0} in t + 1. In t + 2 A has not yet
       selected its first row, so entry 0 is still valid with an equal
       tag, and section 10.2 classifies the candidate as held (the stored
       rule is listed before the coming rule). C starts and copies job 1's
       words. Section 11 says which events empty the store (CLEAR, halt,
       a command without a stored result) but not the end of compute, and
       the ALU counter has no skip rule like that of section 10.1.
     - medium
     - State that the end of compute (idle after the last write-back)
       empties both ALU entries and their tags, as the release of a job's
       window does for its words, or that a candidate equal to the tag of
       the ALU's running or waiting command is coming even when an equal
       tag is stored. Say which in 10.2 and 11.3.
     - pri_malu chain unit test: two jobs back to back with the same owner,
       the first ending with seq 0 stored, the second naming seq 0 one
       cycle after its producer; top level: two RSA_CRT jobs in a row
       (``crt_spread``), each verified.
   * - CA-02
     - Write-through at the last cycle of a lifetime. Result A (seq 4,
       entry 0). Section 11.3: A can be copied until the first row of the
       owner's second ALU command after it (seq 6, entry 0) is selected.
       An ALU consumer C reads row r of A from entry 0 in cycle X, in which
       the carry stage selects row 0 of seq 6 into entry 0. For an array
       consumer the read in X comes from the flops and returns A's row,
       but section 11.2 writes the row selected in that cycle through to
       the ALU's own reads, so C gets seq 6's row instead of A's. "Until
       ... is selected" does not say whether X is inside the lifetime, and
       the answer differs by consumer kind. At s = 9 the same holds for
       every second-pass reread of C.
     - medium
     - Give the last cycle of the lifetime in 11.3 per consumer: an ALU
       consumer's last read is in the cycle before the next result's first
       select into the entry (or the write-through applies only when the
       selected tag equals the tag read). Extend the ST_SLOT_OWNER check of
       11.5 and ``MaluStoreLive`` to that cycle.
     - pri_malu chain unit test with an ALU consumer whose read lands in
       the cycle of the next result's first select, at s = 4 and s = 9.
   * - CA-03
     - The four-row write queue full. Chained ALU commands of one group
       start in consecutive cycles (section 11.2), so at s = 4 the carry
       stage selects a row in every cycle, and a row needs all four banks.
       pri_mont has priority on the banks, and the write-backs of products
       that end together (both halves, or a pair and the other context)
       can hold them for more than four cycles. Section 11.3 gives the
       queue four rows and does not say what the carry stage does when it
       is full. If it stalls, the final select of the producer moves from
       P to P + k, but its ALU consumer already started in P - 1 ("held
       from the cycle before its final select", section 11.2) and reads
       row 0 written through in P, which is not selected yet. If it does
       not stall, a row is lost. Either way the L_a tables of 11.4 assume
       a select every cycle.
     - medium
     - State in 11.3 that the queue cannot fill (give the bound: the
       longest run of refused ALU write cycles against four rows) or that
       the carry stage stalls, and then that a consumer is held only from
       the cycle the final row is sure to be selected. An assertion on the
       queue never overflowing.
     - pri_malu unit test with the array's write-back holding the banks for
       the longest run the array can make, behind back-to-back chained
       commands at s = 4 and s = 9, each with a chained ALU consumer.
   * - CA-04
     - MC_CLEAR with another owner's ALU commands held. Section 11.5: a
       CLEAR empties the ALU's waiting commands and both entries without a
       fault or done, and no running command is cut because pri_mexp
       issues MC_CLEAR only when its own ALU commands are done. In
       ECDSA_SIGN pri_ecc issues the ALU commands and pri_mexp runs the
       nonce inversion beside the ladder. An MC_CLEAR from pri_mexp there
       (for example after the inversion) would drop pri_ecc's waiting ALU
       commands with no done, so the point sequencer waits for the
       watchdog, or its chained consumer faults.
     - low
     - State that MC_CLEAR is issued only when no ALU command of any owner
       is held (or that pri_mexp issues none in a curve job), and let
       ``MaluClearQuiet`` check every held command, not only pri_mexp's.
     - pri_ecc / compute test of ECDSA_SIGN with the inversion ending while
       pri_ecc has two ALU commands held; the assertion.
   * - CA-05
     - Index of the ALU's stored tags. Section 11.3 gives the store two
       entries, chosen by seq[0], but reports the stored tags to the array
       "under the index {owner, seq[0]}" and reads the entry {owner,
       seq[0]} through ``malu_read_o``, which implies four entries. With
       two owners in one job (ECDSA_SIGN) a consumer naming {OWN_MEXP,
       CP_ALU, 3} must not match {OWN_ECC, CP_ALU, 3} in entry 1.
     - low
     - Say in 11.3 and in the field table of ``malu_chain_status_t`` how
       many entries there are, that the owner is part of every tag
       compare, and what the index {owner, seq[0]} selects when only one
       owner issues ALU commands.
     - Review of the unit test's package against the field table.

9. Timing Closure Review
========================

This review covers the change of the Primrose-PKA Montgomery Array
specification between commits 5878269 and 5a0f748 (sections 4.9, 5.2, 5.3,
8, 11.1 and 11.5) and the RTL of 5a0f748 for the array's result-port hold
and split launch decision (pri_mont_half, pri_mont_front_cmd,
pri_mont_front_write), the point sequencer's slot-table copy (pri_ecc_slots,
pri_ecc_board, pri_ecc_copy), the guard's halt copies (pri_guard), and the
timing restructurings of pri_key_xfer, pri_recode_blind, pri_ring_job,
pri_ring_load, pri_fifo, pri_ecc_writer and pri_malu_read. Cases were worked
by reading the text and the RTL. No test was run for this review, and a test
or assertion named below was read, not run. Where a run is cited, it is the
run of the unit's own target recorded on the commit given. Section 10 covers
the RTL changes after 5a0f748.

.. list-table:: Timing closure review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-01
     - A grant refused in the cycle a slot's last row is selected. Slot 2
       at s = 12 selects rows 0 to 2 of R1 in t to t + 2 and pushes R1 in
       t. The push loads ``complete_q`` with the row's last flag (0), so in
       t + 2 the hold term ``pending_q & complete_q`` of slot 2 is still
       low, ``last_now`` is set and a waiting command launches on the
       context as with every grant given. ``complete_q`` rises in t + 3, and
       from then on only R2's first row can be held, which arrives a
       product latency later. At s = 4 the single row is first and last
       row at once, so the held row is the last row, and ``last_now`` and
       every launch that needs it wait with the row. The hold ends in the
       cycle after the write-back's last row is granted. The case holds.
     - none
     - None.
     - ``MontLastSlot``, ``MontLastRow``, ``MontStoreWritten`` and the
       ``make test-pri_mont`` group column-refused (30 % of grants
       refused), which passed on 5a0f748.
   * - RC-02
     - Two slots of one half held, and a chained consumer of a held
       producer. A half's port stays with one context from a result's
       first row to its last (``out_start`` needs an inactive port), so
       while slot 2's R2 row is held, slot 3's finished result waits in
       the half, and with it its tag and every consumer of it. A slot is
       pending in the write queue only after its first row was selected,
       so the head of the queue either waits for rows that are on an
       unheld port or for grants alone, and no cycle of waits through the
       held port exists. At the top level the array is operand memory's
       first requester and is refused only until the reset sweep ends, so
       the grant it waits for never depends on another unit. The delays
       appear only with refused grants. The case holds.
     - none
     - None.
     - Bench cycle watchdog in ``make test-pri_mont`` column-refused, which
       uses slots 2 and 3 of one half. Whether both were held at once was
       not checked.
   * - RC-03
     - A hold that spans a CLEAR, a halt or an ownership-map change. A
       CLEAR keeps the queued complete results, so the held slot's
       write-back goes on during the drain, the row is then taken by the
       half but not stored (the unit is not running), and the wipe follows
       when the queue is empty. A halt drops the queue in its own cycle,
       the hold falls in the next, and the released row meets the wipe
       state. A map change needs every slot idle, and a held slot runs.
       By reading the case holds, but no test holds a row across a CLEAR
       or a halt, because column-refused issues neither while it refuses
       grants and the top level never refuses the array.
     - none
     - Add a bench group that issues MC_CLEAR and a halt while a row is
       held.
     - ``MontMapChangeIdle`` for the map change. The CLEAR and the halt are
       not covered.
   * - RC-04
     - Section 5.3 says that the hold never acts while every grant is
       given, and that ``MontStoreWritten`` checks the store order. The
       row select now excludes a slot whose result is complete and queued,
       so the assertion's antecedent (a take with
       ``pending_q & complete_q``) can no longer be true, and it checks the
       hold, not the bound. The claim that the hold never acts without a
       refusal rests on the bound of section 5.3 and on one temporary
       count over the unit runs, and no permanent check would see a hold
       that changed a figure.
     - low
     - Assert in the top-level testbench, where the array is never
       refused after the reset sweep, that ``result_ready_i`` of both
       halves stays high, and say in 5.3 that ``MontStoreWritten`` now
       checks the hold.
     - From 2f4fb55, ``MontHoldRefused`` in pri_mont (RC-21).
   * - RC-05
     - Two statements of the text do not match the RTL. Section 4.9 says
       that ``last_context_o`` drives nothing but the front end's launch
       decision, but through ``last_now`` it also enables
       ``run_valid_q``, ``stored_valid_q`` and the stored tag and size,
       drives ``chain_o.last`` to the ALU and ``last_i`` of the
       write unit, and selects the next compare. Section 5.3 says that the
       hold stays off the launch decision, but ``unwritten`` gates
       ``last_now``, which enters the decision at its end. Both terms come
       from registers, so the timing intent is kept.
     - low
     - Say in 4.9 that the flag has no other load in the half, and in 5.3
       that the hold enters the launch decision at its end from registers.
     - RTL read.
   * - RC-06
     - A command accepted in the cycle its place empties. A place that
       launches in t is still valid in t, and acceptance needs
       ``cmd_places & place_valid_q`` to be zero, so the command is
       accepted in t + 1 at the earliest, when the empty place loads the
       port. A launch at acceptance needs idle slots, whose running fields
       follow the port in every cycle, so they hold the command's fields
       after the launch. ``followed_q`` then selects the waiting compare.
       The case holds.
     - none
     - None.
     - ``MontAcceptPlace``, ``MontReadySplit``, ``MontTagMatch`` and the
       bench check of an acceptance into a held place in ``make
       test-pri_mont``, which passed on 5a0f748.
   * - RC-07
     - A halt in the cycle the halt copies would differ. Every copy resets
       to 0 and loads the same next state. After reset ``active_q`` is low
       for at least one cycle, so the guard cannot enter GD_HALT in the
       first cycle, and a copy that leaves reset one cycle late holds the
       value that the others load. The copies cannot differ without a
       fault. The case holds.
     - none
     - None.
     - ``halt_is_state`` in the top-level tests (the guard's own bench has
       one copy), and the synthesis keep check, halt_copy_q 8/8 in
       ``make synth-design`` on 5a0f748.
   * - RC-08
     - A fault on one halt copy. A flip of ``halt_copy_q[HC_MONT]`` to 1
       for one cycle drops the array's write queue and starts its wipe
       while the guard stays in GD_RUN and every other unit runs on. No
       state pair compares the copies, so the job ends by the watchdog or
       with a wrong result for the release checks to find. The single
       register of the release could be flipped as well, but it then
       halted every unit together.
     - low
     - Compare the copies with the guard state in every cycle and set the
       alarm on a difference, as ``halt_is_state`` does in simulation.
     - From 2f4fb55, the guard compares the copies with each other
       (RC-22).
   * - RC-09
     - A flip in the slot table in the cycle the fold register loads. A
       bit flipped from t is folded in t and loaded into the staged fold
       at t + 1, and the guard registers the mismatch at t + 2. The copy
       loads the complement of the next state formed from the flipped
       value, so the pair differs in that one compare only, which is
       enough. The case holds.
     - none
     - None.
     - ``make test-pri_guard`` test_slot_table (each of the 32 folded bits,
       alone and with the engine's pair). The per-cycle pair check of the
       pri_ecc bench and ``copy_matches`` cover the absence of false
       mismatches. No fault is injected into pri_ecc_slots itself.
   * - RC-10
     - A slot-table flip in the sequencer's done cycle. pri_ecc gives done
       in ES_DONE in cycle t, and the guard takes it in t + 1. A flip
       visible from t reaches the guard's mismatch register only in t + 2,
       when the guard is already in GD_DONE, so the job is reported with
       its own status and only ``alarm_o`` is set. A flip of the engine's
       pair in t is caught in t + 1 and wins over the done. Nothing is
       issued in ES_DONE, and the engine empties the table (live bits,
       heads, counts, loaded moduli, sequence counter and launch state) in
       every ES_IDLE cycle that follows, so the flip cannot change a
       result. The case holds.
     - none
     - None. The unit's description could say that a flip in the done
       cycle is reported by the alarm alone.
     - Not covered by a test. RTL read.
   * - RC-11
     - An ALU command A reading r, and a later writer W of r. Both
       sequencers hold W until A's done pulse (pri_ecc_board empties an
       ALU entry on the done, pri_mexp counts commands until their done),
       and the done follows A's write-back, which follows its last read.
       No other unit writes the window during compute. The case holds,
       but no assertion ties the done to the reads, so the rule that
       replaced ``read_pending_o`` has no check of its own.
     - low
     - Assert in pri_malu that the entry giving a done has
       ``read_done_q`` set.
     - Results of the top-level corpus tests against the reference model,
       and from 2f4fb55 ``MaluDoneAfterReads`` and ``MaluDoneOwed`` in
       pri_malu (RC-20).
   * - RC-12
     - Operand memory stores the ALU's ``wparity`` as given. Every ALU
       write leaves through the write queue, whose parity is formed at the
       carry stage, so no request carries a parity formed elsewhere, and a
       wrong parity would fault the next read of the word. The case holds.
     - none
     - None.
     - ``make test-pri_malu`` and the top-level tests (a stored bad parity
       ends the job with ST_OPMEM_PARITY). A word flipped between the carry
       stage and the bank is not injected by any test.
   * - RC-13
     - The FIFO's registered empty flag when push and pop meet on a
       one-entry FIFO. With one entry the push is refused while the entry
       is full and the pop while it is empty, so the two never act
       together. Count 1 with both requested pops alone, and the flag
       loads ``count_d == 0``, which is 1. A clear loads 1. The case holds.
     - none
     - None.
     - ``empty_is_count`` in every unit bench that instantiates pri_fifo.
   * - RC-14
     - A descriptor aborted between its two validation cycles. The abort
       in the first cycle leaves the low word of the pair address loaded
       and the high word and the operand-memory offset stale. The job then
       ends with ST_ABORTED, and JS_RESULT is entered only with ST_OK,
       which needs both validation cycles and the load, so the stale
       fields are never sent. The next descriptor starts again at the
       first cycle. pri_ring_load's pair adds behave in the same way. The
       case holds.
     - none
     - None.
     - ``result_opmem_current``, ``result_high_opmem_current``,
       ``result_high_current``, ``in0_high_current`` and
       ``in2_high_current`` in ``make test-pri_ring``.
   * - RC-15
     - A key word that reaches the transfer queue in the cycle the copy
       ends. It is pushed, but the requests need XF_COPY, and the queue's
       pointers and words are cleared in XF_DONE, so it is neither written
       nor kept. The status now loads in every copy cycle and is read only
       with the done pulse, which follows the finishing cycle. The case
       holds.
     - none
     - None.
     - ``make test-pri_key``, whose cycle figures were the same before and
       after the change.
   * - RC-16
     - The blinding unit's range compare ahead of the grant. The next
       range is formed for a start, a granted write and a hold, and the
       grant selects among them. The case holds.
     - none
     - None.
     - ``next_range_selected`` (the new flag against the former compare in
       every cycle) in ``make test-pri_recode``.
   * - RC-17
     - The curve writer's double row buffer. The back buffer loads the
       table in every cycle and a finished row flips the select, so the
       row on the port is the table output of the cycle the previous row
       finished, as before. In WS_IDLE both buffers load, so the first row
       is the table output of the acceptance cycle. The case holds.
     - none
     - None.
     - pri_ecc unit and top-level curve tests, whose results depend on
       every constant written.
   * - RC-18
     - pri_malu_read forms a running command's requests and addresses from
       fields taken at its start. This is equivalent only if those fields
       of ``r_cmd`` do not change while the command reads. No assertion
       compares the new request and address with the former formula. The
       equivalence rests on one temporary check over the unit runs.
     - low
     - Keep the former request and address as an assertion of equality
       while ``r_valid_q`` is set.
     - From 2f4fb55, ``MaluRunRequest`` and ``MaluRunAddress`` in
       pri_malu_read (RC-20).

10. State Pair Review
=====================

This review covers every RTL change between commits 5a0f748 and 2f4fb55, and
the equivalence proofs of ``dv/equiv`` that claim them. The changes are the
single-return form of the ALU chain check's ``classify`` function
(pri_malu_check), new assertions in pri_malu, pri_malu_read and pri_mont,
the compare of the guard's halt copies (pri_guard), and the point
sequencer's new state pairs and fold (pri_ecc_copy, pri_ecc_engine,
pri_ecc_scalar, pri_ecc_board, pri_ecc_writer and pri_ecc, with the pair
list of pri_pkg and three connections in primrose_pka). Of these units only
pri_malu differs in the release RTL of 4c480a4, by the halt cycle left out
of its assertion ``MaluHeldSelects``. The half engine with registered lane
operands of commit 289aa76 is not part of the release RTL and is not
reviewed.

Most cases were worked by reading the RTL. The following were run on
2f4fb55 for this review: ``make equiv-malu_check``, ``make
equiv-guard_halt`` and ``make test-pri_guard``, each again with a deliberate
test bug planted in a copy of the revised module, and a cone query on the
flattened point sequencer. Any other run cited is a recorded run of the
unit on 2f4fb55 or on the commit that led to it.

.. list-table:: State pair review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-19
     - The single-return ``classify``. A tag whose producer code lies above
       ``CP_ALU`` returned CL_NONE before any compare. Now ``named`` is 0,
       so every array hit is 0, the held test and the case on the hits are
       both skipped, and ``result`` keeps CL_NONE. An ALU tag that is both
       stored and running gives CL_NONE in the ALU block, and the array
       block, with ``named`` at 0, keeps it. An array tag with only its run
       hit and ``last`` set gives CL_HELD in both forms. The case holds.
     - none
     - None.
     - ``make equiv-malu_check`` on 2f4fb55 (68 of 68 cells), which fails
       with planted bug RB-1 (6 cells unproven), and the chain bench's case
       of an ALU tag both stored and running.
   * - RC-20
     - Whether the ALU's new assertions can fire, or fire falsely. A CLEAR
       keeps every launched entry, so each counted read finish still ends
       in a done pulse and ``done_owed_q`` does not drift. A halt clears the
       count, and the done register loads zero in the same cycle, so no
       done follows a halt with a zero count. A done register set in the
       cycle before a halt leaves in the halt cycle, while the count still
       holds it. The case holds.
     - none
     - None.
     - ``MaluDoneAfterReads``, ``MaluDoneOwed``, ``MaluRunRequest`` and
       ``MaluRunAddress`` each fired on a deliberate test bug of the ALU
       bench, and none fires in ``make test-pri_malu`` and
       ``make test-pri_malu-chain``.
   * - RC-21
     - ``MontHoldRefused`` takes a refused bank since reset. The flag never
       clears, so after the first refused bank of a run the assertion
       checks nothing. In the array bench's column-refused group the first
       refusal comes with the first commands, and the hold is unchecked for
       the rest of the group. At the top level the array is refused only in
       the reset sweep, before any command, so every top-level run checks
       the claim of section 5.3 of the array specification, which RC-04
       asked for.
     - low
     - Clear the flag when the write queue is empty, or bound the hold by
       the bound of section 5.3 counted from the last refusal.
     - Planted bug M9 of the array bench, and every top-level run.
   * - RC-22
     - A flip of one halt copy. ``halt_copy_q[HC_MONT]`` flips to 1 in
       cycle t of a job. In t the array alone sees halt and ``halt_split``
       is 1, in t + 1 ``halt_split_q`` makes a state fault and the guard
       enters GD_HALT, and from t + 2 every copy is set. The job ends with
       ST_STATE_MISMATCH and the alarm is set. The array leaves its halt in
       t + 1 for one cycle, but the job ends in a fault and its window is
       zeroized. A copy that falls to 0 during GD_HALT returns at the next
       load and sets the alarm, as section 8.4 of the interface
       specification says. The case holds.
     - none
     - None.
     - ``make test-pri_guard`` on 2f4fb55 (each of the eight copies
       flipped in a job, in a halt and outside a job), which fails with
       planted bug RB-4, and mutant G13.
   * - RC-23
     - What ``equiv-guard_halt`` shows. Its induction proves that the two
       guards never diverge once their matched signals have agreed for
       three cycles, which is the weak equivalence of ``equiv_induct``.
       Both leave reset agreeing, because the compare register resets to
       0 and the copies reset equal, so the two are equal from reset. It
       passes with the compare removed (RB-3), so it shows that fault-free
       runs are unchanged and nothing of the compare itself. It ties the
       three new pairs to one consistent value, which holds only if the
       point sequencer keeps its new pairs consistent, the claim of
       ``equiv-ecc_state``.
     - low
     - None for the proof. The compare rests on the guard bench (RC-22),
       and the tie on ``copy_matches`` in the simulation runs, because
       ``equiv-ecc_state`` was not decided (RC-30).
     - ``make equiv-guard_halt`` on 2f4fb55 (340 of 340 cells), which
       fails with planted bug RB-2 (3 cells unproven).
   * - RC-24
     - pri_guard's ``NumHalt`` keeps its default of 1. With one copy,
       ``(|halt_copy_q) && !(&halt_copy_q)`` is constant 0. The top sets
       eight copies, and the bench, the synthesis and the layout of the
       guard now use eight, but an instance on the default has no compare
       and no check says so.
     - low
     - Give ``NumHalt`` a default of 8, or stop elaboration when it is
       below 2.
     - Not covered.
   * - RC-25
     - ECDSA_VERIFY rests on single unpaired bits. The engine's
       ``status_q`` is loaded at UO_END and read only by ``done_o.status``
       in ES_DONE, and it is in no pair. For OP_ECDSA_VERIFY the guard
       needs neither check and releases the sequencer's status as it is.
       With a tampered s, UO_END loads ST_SIG_INVALID (8'h01), a flip of
       bit 0 in the ES_DONE cycle gives ST_OK, and no pair differs. The
       accept branch itself (``u_cmp`` of T2 with T3 or T6, then
       ``u_test`` on CD_EQUAL) reads the board's ``equal_q``, which is
       paired, but it loads pri_malu's ``done_q.equal``, and pri_malu's
       pair holds ``done_q.valid`` alone, so one flip of the flag in the
       compare's done cycle also reports the forged signature valid. The
       guard's ``seq_done_q`` and ``done_q`` are not paired either. The
       compare operands cannot alias by one flip (T2, T3 and T6 lie at
       words 56, 0 and 72 at P-256).
     - medium
     - After the release, accept ECDSA_VERIFY only when two independent
       compares agree, one of them into the paired sticky check flags,
       let the guard require ``verify_checked`` and ``verify_ok`` for
       OP_ECDSA_VERIFY, and put ``status_q`` into SC_ECC. The case is
       listed in Primrose-PKA, section Known issues.
     - Not covered. The forward cone of ``u_engine.status_q`` in the
       flattened pri_ecc of 2f4fb55 reaches ``done_o`` and no state check
       output, while that of ``u_engine.state_q`` reaches all four.
   * - RC-26
     - SC_ECC_SHAMIR holds 25 bits of the double-scalar unit: its state,
       request, position, done flags and count. Its token, address, base,
       window, width, stride, build and read registers are in no pair,
       while the pair table of section 8.4 of the interface specification
       names the whole unit. A flip of ``u1_next_q``'s negative flag adds
       the negative of its table entry, the sum is a wrong point and a
       valid signature ends with ST_SIG_INVALID. Such flips fail safe,
       apart from the cases of RC-25.
     - low
     - Name in section 8.4 the registers that each pair holds.
     - Not covered.
   * - RC-27
     - Section 8.4 of the interface specification says that any one or two
       flips in a pair change the folded pair. The slot table's register
       masks enter their copy through an 8-bit fold of their own
       (``mask_fold``), so two flips 8 bits apart in one mask register
       cancel before the 32-bit fold.
     - low
     - Add the exception to section 8.4.
     - Not covered.
   * - RC-28
     - A flip of the instruction register in a registered pair, at
       ``u_end(ST_SIG_INVALID)``. ``ir_q`` loads a flipped status field at
       edge t. The copy loads the true next state, the fold register
       shows the difference in t + 1 and the guard's ``mismatch_q`` in
       t + 2. The engine loads ST_OK and enters ES_DONE in t + 1, and the
       guard's ``seq_done_q`` holds the done in t + 2. In GD_RUN a fault
       takes priority over a done in the same cycle, so the job ends with
       ST_STATE_MISMATCH. The case holds with no cycle to spare, and a flip
       one cycle later, in the done cycle, sets the alarm alone, as
       section 8.4 says.
     - none
     - None. A further register on the fault path of a registered pair
       would turn this case into an alarm alone.
     - Reading only.
   * - RC-29
     - The copies' reset values. ``ResetValue`` gives each copy the reset
       of its state: UO_READ in the engine's blind command, ``u_nop()``,
       ``MinWords`` and CURVE_P256 in the program pair, zero elsewhere
       (ST_OK, WS_IDLE and CURVE_P256 encode as 0). A copy whose reset
       differed would disagree in the first cycle after reset, and
       ``copy_matches`` would fire in every run. The case holds.
     - none
     - None.
     - ``copy_matches`` in the point sequencer's bench and the top-level
       runs on 2f4fb55.
   * - RC-30
     - ``equiv-ecc_state`` compares the point sequencer with its release
       form register by register from a common zero state, and checks each
       copy register against its state after a reset. It does not check
       the folded ``state_chk`` outputs, so a fault in the fold itself is
       outside it, and the fold rests on the fold bench, which flips every
       single and double bit of a 200-bit and a 512-bit state.
     - low
     - Assert in the proof that each folded pair is a value and its
       complement.
     - Not proved. ``make equiv-ecc_state`` on 2f4fb55 passed its base
       case at depth 2 and timed out in the induction step at its 3,000 s
       limit. The point sequencer's change therefore rests on its unit runs
       and the top-level runs repeated on 2f4fb55, and the consistency of
       the new pairs on ``copy_matches`` in those runs.

The deliberate test bugs of this review were each applied to a copy of the
RTL of 2f4fb55, never to ``rtl/``, and are given in the following table.

.. list-table:: Deliberate test bugs of the state pair review
   :header-rows: 1
   :widths: 8 22 40 30

   * - ID
     - File
     - Bug
     - Result
   * - RB-1
     - pri_malu_check.sv
     - The arm ``3'b010, 3'b001`` of ``classify`` reduced to ``3'b010``
     - ``make equiv-malu_check`` fails, 6 cells unproven
   * - RB-2
     - pri_guard.sv
     - Halt copy 0 loaded with 0 instead of the shared next state
     - ``make equiv-guard_halt`` fails, 3 cells unproven
   * - RB-3
     - pri_guard.sv
     - ``halt_split`` tied to 0
     - ``make equiv-guard_halt`` passes, as RC-23 expects
   * - RB-4
     - pri_guard.sv
     - Halt copies compared over copies 0 to 6 only
     - ``make test-pri_guard`` fails on copy 7, whose flip leaves the
       other consumers running

10.1 Verification Checks
------------------------

The scripts that judge the runs were probed in the same way, for checks
that cannot fail and results counted as passes. The findings are given in
the following table, in the form of the table above. Where a fix was made
in the scripts, the last column says how it was checked.

.. list-table:: Verification check findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VC-01
     - A target in the known-failures list passed whatever its failure.
       With ``coverage-report`` listed, ``make coverage`` with no data at
       all printed 0.0% of lines and 134 problems and exited 0, so the 90%
       rule, the test-plan cases and the check that every run passed were
       never enforced in CI.
     - high
     - Each entry names the failure it is known for as an extended regular
       expression, and a listed target is a known failure only when every
       FAIL and problem line of its log matches. The runners of the top
       level, the array bench and the chain bench read the same form.
     - ``make coverage`` without data fails with the problems listed.
       The CI-share data of 793158e give exactly the two listed
       problems. ``make test-top``, ``make test-pri_mont`` and
       ``make test-pri_malu-chain`` pass with the new form.
   * - VC-02
     - A proof listed as undecided passed when it found a counterexample.
       With RB-5 planted, ``formal-mont_k2_table`` ended ``DONE (FAIL``
       with ``MontLowSum`` failed at step 17, and the run counted a known
       failure.
     - high
     - The entries of the undecided proofs accept a time-out only.
     - The recorded time-out line matches and the step-17 failure does
       not.
   * - VC-03
     - ``perf_ecdsa256`` always stops at its cycle check, and a stopped
       top-level test printed only that reason. A wrong signature or
       verification status of the test, deferred to its end, never
       reached its FAIL line, so the listed cycle miss hid it.
     - high
     - A stopped test adds its deferred failures to its FAIL line, and the
       entry matches only the cycle message with verification within
       110,000 cycles.
     - ``make test-top``, in which the recorded line of ``perf_ecdsa256``
       is the known failure.
   * - VC-04
     - An equivalence script ending in a plain ``equiv_status`` passed on
       exit 0. With RB-6 planted, 96 of 160 cells were unproven and the
       run printed PASS. A bounded miter would also have passed.
     - medium
     - A script must end in ``equiv_status -assert`` and its log show
       proven cells, and a miter must run in mode prove.
     - RB-6 fails. ``equiv-malu_check`` and ``equiv-guard_halt`` pass.
   * - VC-05
     - The layout summary never reads the flow's exit code or looks for
       the GDS, and ``make pnr`` reads every unit folder whether or not its
       run ended. Reports of a unit whose flow failed after them, with
       exit code 2 and no GDS, gave ``PASS pnr``.
     - medium
     - Fail a unit whose exit code is missing or not 0, or whose
       ``6_final.gds`` is missing.
     - The layout summary of ``make pnr`` fails such a unit. The check was
       read, and no run with a failed flow is recorded.
   * - VC-06
     - The synthesis summary passed every run that met the layout estimate,
       so ``make synth-design`` printed PASS on a netlist 131.5 ps short of
       the clock with ideal clocks, which the requirement sets.
     - medium
     - A run short of the clock with ideal clocks is listed as a miss and
       fails the target.
     - The whole-design run of 2f4fb55 fails on its ideal-clock slack
       (``make synth-design``).
   * - VC-07
     - With ``TOP_RESUME=1`` a shard log that passed with the same binary
       was kept even when the seed had changed.
     - low
     - A shard is kept only when its log ran the same seed.
     - Reading only.
   * - VC-08
     - A missed cover property is listed and never fails the coverage
       check, as the coverage document says.
     - low
     - None.
     - Not covered.
   * - VC-09
     - The runner of the unit benches' own planted bugs runs no unmodified
       copy first, so a copy that fails for a reason of its own would count
       every bug killed.
     - low
     - Run the unmodified copy first, as the mutant campaign does, and
       stop when it fails.
     - ``make mutants-pri_guard`` passes its base copy and kills 14 of 14.
       A source whose own bench fails stops at the base copy.

RB-5 and RB-6 were applied to copies only. RB-5 reads digit ``(l+1)%K``
instead of ``l%K`` in pri_mont_half_issue.sv, and RB-6 loads the point
sequencer's complement register with the next state instead of its
complement in pri_ecc_copy.sv.

11. Scheduling and Store Stage Review
=====================================

This review covers two rules of the interface specification: the hold of the
entropy pool for a ring that lacks only random words (section 4.3) and the
store stage's failure path, with its zero rewrite after a late watchdog
expiry (sections 8.3 and 12). It was made from the requirements and the
specification alone, by working cases step by step and with a small
scheduler model outside the project. Each row gives the case, its severity
as found, the fix taken into the specification and the design, and the test
or run that covers it.

.. list-table:: Scheduling and store stage review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-01
     - The pool held for the first ring from the pointer that lacks only
       random words. Rings 1 and 2 each have a backlog of P-521
       ECDSA_SIGN, ring 3 of RSA_PUB, WEIGHT[1] is 2. After ring 1's job
       starts, the pointer stays on ring 1 for its row, ring 3 starts next
       and passes over rings 1 and 2, and ring 1 holds the pool again.
       Ring 2 is never first from the pointer and never starts (the model
       gave ring 1 90 jobs and ring 2 none in 2,000,000 cycles).
     - high
     - The hold does not follow the pointer. When the pool is not held
       and rings lack only random words, it is held for the first of them
       in ring order after the ring that held it last. A ring then holds
       the pool after at most seven holds of other rings.
     - pri_ring unit test (``pool`` cases with WEIGHT 1, 2 and 255), and
       ``pool_hold`` in ``make test-top`` (a P-521 signature beside a ring
       of one-word DH jobs), which passes on 4c480a4.
   * - SR-02
     - A ring whose descriptor fails only its slot check waits for the
       words of its opcode and holds the pool. With the entropy source
       delivering nothing, another ring's DH jobs wait although the pool
       holds words they could take.
     - high
     - None. The hold ends once the words of the held job have arrived,
       as for any hold, so the delay of the other ring is bounded by the
       entropy rate. With no words arriving, every job that takes words
       waits in any case. The case is listed in Primrose-PKA, section
       Known issues.
     - Not covered.
   * - SR-03
     - Abort and watchdog expiry of one job in the same cycle of the store
       stage. Section 15 gave ST_ABORTED, section 4.4 completed the job,
       and section 12 gave ST_WATCHDOG with a zero rewrite.
     - high
     - Section 12 applies the abort's path to validation, load and compute
       only, and section 15 gives ST_ABORTED there and the expiry's
       outcome in the store stage, where the abort does not apply.
     - Not covered by a test of its own. The expiry's outcomes are
       covered by the store-stage watchdog sweeps of the pri_ring unit
       test and the top level.
   * - SR-04
     - The requirements list a ring abort among the failures that fail a
       job in the same way, but a job that has left the compute stage,
       waiting for the store stage or in it, completes with its status
       (ST_OK for a good job) when its ring is aborted.
     - high
     - None. Such a job has passed every check of its opcode, and the
       architecture completes it and stops the ring after it (interface
       specification, section 4.4). The deviation is listed in
       Primrose-PKA, section Known issues.
     - Top-level abort tests (``make test-top``).
   * - SR-05
     - A result word that flips after the parity scan of the store stage
       and is read with bad parity for the second burst would fail the job
       after the first burst, which section 8.3 did not cover.
     - high
     - No fault in the design. The result is written from the copy that
       the scan read, so no word is read again after the scan. Section 8.2
       says in which stage each fault status can end a job.
     - Reading only.
   * - SR-06
     - An expiry while ``m_axi_awvalid`` of the first result burst is high
       and not yet accepted. "Issued" was not defined.
     - medium
     - A burst is issued in the cycle in which its ``m_axi_awvalid``
       rises (section 8.3).
     - Store-stage watchdog sweeps, one cycle at a time, in the pri_ring
       unit test and at the top level.
   * - SR-07
     - Expiry in the cycle of a SLVERR write response, an expiry during
       the zero rewrite of a job that failed with ST_AXI_WRITE, and an
       expiry of a job whose status was already decided.
     - medium
     - Section 12: the count stops once the responses of the result write
       are in, a decided status is kept, and a SLVERR or DECERR response
       of a result burst no later than the cycle after the expiry gives
       ST_AXI_WRITE (also a row of section 15).
     - Not covered by a test of its own.
   * - SR-08
     - A zero-rewrite burst that answers SLVERR. Whether it is repeated
       and which status the record carries was not stated.
     - medium
     - Section 8.3: the burst is not repeated and leaves the status as it
       was, and the buffer can still hold result bytes, because host memory
       refused the zeros. No record field reports it. Listed in
       Primrose-PKA, section Known issues.
     - Not covered.
   * - SR-09
     - RSA_PUB at 4,096 bits, expiry after the first of two bursts. It was
       not clear whether the zero rewrite covers the issued burst or the
       whole result.
     - medium
     - Section 8.3: the rewrite uses the addresses, lengths and strobes of
       the issued bursts and writes no other byte.
     - The store-stage watchdog sweeps check the zero writes against the
       bytes of the result they replace.
   * - SR-10
     - Section 4.4 stops an aborted ring at once, while section 15 stops
       it after its store-stage job.
     - medium
     - Section 15: STOPPED is set when the abort takes effect, and BUSY
       stays set until the store-stage job has written its record.
     - Not covered by a test of its own.
   * - SR-11
     - A start that passes over a ring and so creates a hold could not
       take its own words in the same cycle. "The words of its opcode"
       left out the curve.
     - low
     - The first case does not arise under the rule of SR-01. Section 4.3
       says the words of the opcode and curve.
     - As SR-01.
   * - SR-12
     - Missing rows for a disable or abort of the holding ring, and no rule
       for a reset during a zero rewrite.
     - low
     - A row of section 15 for the holding ring, and section 13 says that
       a reset abandons the store stage's writes, so a buffer of a job
       with no record can hold result bytes.
     - Not covered.

12. Window Width Review
=======================

This review covers the reset value of 6 of the WIDTH register, at which the
verification of valid P-256 signatures built for u1 and u2 with nonzero bits
four apart stays within its requirement. At width 4 such a verification
takes 119,280 cycles from doorbell to record (``make
test-top-perf_ecdsa256_width`` on 2f4fb55). The review was made from the
requirements and the interface specification alone (sections 3.2, 7.4, 9.4,
9.6.5, 9.7 and 15), by recomputing the window counts and the cycle accounts.
Each row gives the case, its severity as found, the fix and the test or run
that covers it.

.. list-table:: Window width review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR-01
     - WIDTH is one register for every opcode. Software that runs mostly
       RSA_PUB with e = 65537 gains from a smaller width, but width 4
       puts a P-256 verification of a dense digit pattern above 110,000
       cycles, and width 5 leaves it less than 2% below. RSA_PUB at 1,024 bits takes 5,093 cycles from doorbell to
       record at width 4 and 8,141 at width 6 (``make
       test-top-perf_ecdsa256_width`` on 2f4fb55).
     - medium
     - Section 9.6.5 states that width 4 puts the worst P-256
       verification above its requirement. A separate width for
       ECDSA_VERIFY would be a new register and was not taken. Section
       7.4 limits the width of RSA_PUB, MOD_EXP and MOD_INV by the
       exponent's length (section 14), so e = 65537 takes width 2 at any
       WIDTH.
     - ``make test-top-perf_ecdsa256``: worst verification 101,617
       cycles from doorbell to record at the reset width. ``make
       test-top-perf_rsa2048`` and ``perf_rsa1024``: 9,749 and 3,925
       compute cycles at the reset width, each bounded by the figure of
       width 4.
   * - WR-02
     - The specification gave 256 / w windows for the worst scalar. A
       scalar below 2^256 recodes to at most 257 signed digits, so the
       bound is ceil(257 / w), which is 65, 52 and 43 for w = 4, 5 and 6.
       The measured patterns have positive digits only.
     - low
     - Section 9.6.5 gives the bound. Patterns with negative digits at
       the densest spacing are added to the P-256 target test.
     - ``make test-top-perf_ecdsa256`` (carry6, with a nonzero digit 256,
       at the reset width), ``make test-top-perf_ecdsa256_width`` (every
       negative-digit pattern at widths 4, 5 and 6).
   * - WR-03
     - The ECDSA_VERIFY row of the cycle account in section 9.6.5 was not
       recomputed for the new width and gives about 65,000 cycles, while
       the worst measured verification exceeds the budget of 85,000.
     - low
     - Section 9.6.5 says that the account holds for a random signature
       and that the worst patterns miss the budget, and section 9.7 gives
       the measured worst case.
     - ``make test-top-perf_ecdsa256``.
   * - WR-04
     - Section 7.4 said that the verify-after-sign of RSA_CRT uses sliding
       windows with w = 2, while section 7.6 runs it as a ladder of 64
       paired steps.
     - low
     - Section 7.4 says that the verify-after-sign does not use WIDTH and
       refers to section 7.6.
     - Reading only.
   * - WR-05
     - A WIDTH, SLOT_GRANT or WATCHDOG write that takes effect in the cycle
       in which a job enters its load stage. Section 15 did not say which
       value the job takes. The measured rows of section 9.7 named no
       commit.
     - low
     - Section 15 gives the cycle in which the job takes each register,
       relative to its entry to the load stage. Section 9.7 and
       Primrose-PKA, section Measured results, name the commit of each
       measured figure.
     - Not covered.

13. Store Stage and Pool Hold Design Review
===========================================

This review covers the design of the rules of section 11 as built: the job
control's wipe after a late watchdog expiry, the write unit's zero rewrite and
the scheduler's hold order. It was made from the interface specification and
the RTL, by working each cycle of the store stage and of a hold through the
design and by top-level and scheduler runs built for each case. Each row
gives the case, its severity, the fix or the reason for none, and the test
or run that covers it.

.. list-table:: Store stage and pool hold design review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SD-01
     - MOD_MUL of 454 bits, host latency 5. The expiry falls while the
       result burst's write response is held, and the response arrives
       about 2,900 cycles later as SLVERR, while the zero rewrite answers
       OKAY. The record carries ST_WATCHDOG.
     - low
     - No fault. Section 12 gives ST_AXI_WRITE only for a SLVERR or
       DECERR response no later than the cycle after the expiry, and
       ST_WATCHDOG otherwise.
     - Store-stage watchdog sweeps of the pri_ring unit test and the top
       level (``store_watchdog``).
   * - SD-02
     - MOD_MUL of 454 bits. The result burst answers OKAY, the expiry
       falls in the three cycles before the job takes the write unit's
       answer, and the job's own zero burst answers SLVERR. The write unit
       treats it as a failed result write and writes the zeros a second
       time, against section 8.3. The wipe of r after the s half of
       ECDSA_SIGN fails repeats its zeros in the same way.
     - low
     - The write unit marks a result command of no words, which is how
       the job sends its own wipe, when it takes the command. A marked
       command is neither rewritten nor halted by a refused burst, so each
       of its bursts is written once and the bursts after a refusal are
       still written. A refused real result still gets its one zero
       rewrite.
     - ``store_zero_refused`` and ``sign_zero_refused`` in ``make
       test-top``, the ``wipes`` group of ``make test-pri_dma``, and the
       assertions ``wipe_not_rewritten`` and ``wipe_is_zero``.
   * - SD-03
     - The expiry falls up to three cycles after the last write response
       of the result, before the job takes the write unit's answer. The
       job wipes the acknowledged result and records ST_WATCHDOG, while
       section 12 said that the count stops once the responses are in.
     - low
     - Section 12 says that the count stops in the cycle in which the
       store stage takes the write unit's answer, at most three cycles
       after the last write response. The outcome fails safe.
     - ``store_watchdog`` and ``store_watchdog_sign`` sweeps, one cycle
       at a time.
   * - SD-04
     - Ring 0 held the pool last. Ring 2 lacks only random words and is
       aborted in the same cycle, while ring 5 also lacks them. The pool
       is held for ring 2 in the next cycle and released the cycle after,
       so ring 5 waits behind one more hold.
     - low
     - The scheduler leaves halted rings, the abort pulse's cycle
       included, out of its search for the next holder, so the hold goes
       to the next lacking ring in ring order. The disable path does not
       share the cause, because ready and halted both follow the
       registered enable.
     - ``ring_sched_pool_abort`` and ``ring_sched_holder_halted`` (abort
       and disable of the holder) in ``make test-pri_ring_sched``, the
       assertion ``no_hold_for_halted`` and ``make formal-ring``.

14. Exponent Width Limit Review
===============================

This review covers the limit by exponent length of section 7.4 of the
interface specification, written so that RSA_PUB with e = 65537 builds no
table that its two windows cannot use at the reset value of WIDTH. It was
made from the requirements and the interface specification alone, before the
RTL, by working the cost account and the cases of b named below. Each row
gives the case, its severity, the fix and the test or run that covers it.

.. list-table:: Exponent width limit review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - EW-01
     - The table was said to cost no more products than it saves. That
       holds on average only: a MOD_EXP exponent of 600 one bits takes
       w = 5 (16 table and 120 window products), where width 6 would
       take 132.
     - low
     - Section 7.4 says that each row minimizes the products on average
       for a random exponent of b bits and gives the row start
       b = w (w + 1) 2^(w-2).
     - Reading only.
   * - EW-02
     - MOD_INV takes b from N - 2, which is one bit shorter than N when
       N = 2^(size_bits - 1) + 1. At 240 and 672 bits this moves w, and
       a model written from size_bits disagrees.
     - low
     - Section 7.4 takes b from the exponent scanned, N - 2, as for the
       other opcodes, and names the one N for which it differs from
       size_bits.
     - ``width_mod_inv_edge`` in ``make test-top`` (N = 2^239 + 1 and a
       240-bit prime), and the window width step of ``make
       test-pri_compute``, which checks the table entries built.
   * - EW-03
     - b could be counted at byte or word granularity, so that 65537
       counts as 24 or 64 bits and takes w = 3. Both cycle figures would
       still be met, so they alone do not catch it.
     - low
     - Section 7.4 defines b = floor(log2 E) + 1 of the exponent's value,
       with neither the input length nor leading zero bits counted.
     - ``width_leading_zeros`` and ``width_limit`` in ``make test-top``
       (e = 65537 in 3, 8 and 128 bytes, and each bound of the table),
       ``perf_rsa2048`` and ``perf_rsa1024``.
   * - EW-04
     - The scope was implicit. Applied to u1 and u2 of ECDSA_VERIFY
       (b of about 256) the rule would give w = 5 and a worst P-256
       verification within 2% of 110,000 cycles.
     - low
     - Section 7.4 limits RSA_PUB, MOD_EXP and MOD_INV only, and names
       section 9.4 for ECDSA_VERIFY and width 3 for the inversion
       service.
     - ``make test-top-perf_ecdsa256``, whose worst verification is
       unchanged, and ``make test-top-perf_ecdsa256_width``.
   * - EW-05
     - Section 7.4 said that the job takes its width in its load stage,
       and the limit acts in the compute stage. A WIDTH write between the
       two stages, while the other window computes, could be read either
       way.
     - low
     - Section 7.4 gives w as one formula, takes WIDTH once in the load
       stage and says that the compute stage never reads it. The section
       15 row on WIDTH writes covers a job waiting for its compute stage.
     - ``width_stage_race`` in ``make test-top``.
   * - EW-06
     - Tests written for the width go stale: the size clamp of the
       ``widths`` test is no longer reached with its 160-bit exponents,
       and the RSA-2048 comparison of WIDTH 6 with WIDTH 5 passes with or
       without the limit.
     - low
     - No change to the specification. The tests reach each width with
       exponents whose length allows it.
     - ``widths`` and ``width_limit_sweep`` in ``make
       test-top-extended``.

15. Timing Restructuring Review
===============================

This review covers the timing restructurings merged on main between commits
5e158ef and 5f16885 (merges 71e6760, 90d0075, 875bdf4 and 5f16885) and the
point sequencer's changes on its branch up to cd3c93f, which is not yet
merged. It covers the change of the Primrose-PKA Montgomery Array
specification (sections 4.1, 4.2, 4.4, 4.5, 8 and 9), the state pair table
of section 8.4 of the interface specification, and the RTL of pri_mont,
pri_mont_half, pri_mont_half_issue, pri_mont_half_operands,
pri_mont_half_seq, pri_mont_half_written, pri_mont_half_accum,
pri_mont_front_cmd, pri_mont_front_read, pri_mont_front_write, pri_cmd_arb,
pri_malu_read, pri_ring, pri_ring_sched, pri_ring_job, pri_ring_load,
pri_dma_write, pri_recode, pri_recode_scan, pri_recode_blind, pri_mexp,
pri_mexp_seq, pri_mexp_priv, pri_mexp_ladder, pri_ecc_engine, pri_ecc_rom,
pri_ecc_slots, pri_ecc_board and pri_ecc_writer. Cases were worked by reading
the text and the RTL against their form on 5e158ef. No test, proof or
synthesis was run for this review, and a test, assertion or proof named
below was read, not run. A port trace named below is the result that ``make
trace-compare TRACE_BASE=5e158ef`` recorded for that branch head. The rows of
the mutant tables in changed files were located with the mutant runner's own
line following on the heads of main and of the point sequencer's branch,
which builds and runs nothing, and every row was found on its line.

The findings are listed in the following table. None of them is a
functional fault of the RTL.

.. list-table:: Timing restructuring review findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-01
     - The check named for the reader's first request cannot fail.
       ``launch_step_q`` and ``launch_view_q`` load from the same view in
       every cycle, so with a one-hot pick (``MontLaunchPick``)
       ``launch_first`` equals ``launch_step(launch_cmd)`` by construction,
       and ``MontLaunchAhead`` holds for any body of ``launch_step``.
       ``MontRequestAhead`` checks ``request_q`` only, which the launch
       cycle does not use. The row address, bank mask and memory flag of
       the launch cycle are therefore checked only when a bank refuses them
       and they pass into ``request_q``. At the top level the array is not
       refused after the reset sweep, so there they are checked by no
       assertion. By reading the request is right. The first step after a
       launch is row 0 in every case but an N step whose source is not
       memory, so the row 1 address formed from ``following`` never
       reaches a valid request.
     - low
     - ``MontRequestAhead`` in pri_mont_front_read now asserts
       ``request == request_at(cmd, next)`` in every cycle, the launch
       cycle included, and ``MontLaunchAhead`` is removed.
     - ``make test-pri_mont``, whose runs carry the assertion.
   * - TR-02
     - ``zero_q`` in pri_mont_front_cmd is a registered decode of the wipe
       state that drives ``port_drop_o`` alone, and no state pair holds
       it. A single flip of ``zero_q`` to 1 outside the wipe clears
       ``request_now`` in the reader while ``drop_i`` stays low, so
       ``request_done`` is set and the reader advances past a memory step
       that was never requested. That row never reaches the half, and a
       chained row landing in the same cycle is dropped from the load
       port. The job then ends by the watchdog or with a wrong product for
       the release checks to find, and ``front_state_chk_o`` never
       differs. The copies added in pri_mexp_seq (``addr_idle_q``) and
       pri_mexp_priv (``malu_claim_q``) were put into their state pairs,
       and section 6 of the array specification and section 8.4 of the
       interface specification say that the front end's control state is
       held twice.
     - low
     - Open. Put ``zero_q`` into the front end's pair with a complement
       register that loads ``state_d != WS_ZERO``, as the exponent
       sequencer does for its copies.
     - ``MontPortDrop`` in simulation only. No fault is injected into the
       front end.
   * - TR-03
     - The figures of section 9 of the array specification do not describe
       the RTL or the flow on main. The half engine table was measured on
       6bd6b15 and the whole array figures on b241b66. Neither commit holds
       the other's changes, and both lack aa4ccb7, which makes synthesis
       build for 95 % of the period. The text says that ``synth-mont`` met
       the clock on b241b66 with its worst endpoint in a half engine, which
       there is the half engine before its restructuring, while the table
       gives -162.8 ps for ``synth-mont`` on 6bd6b15. No figure of
       ``synth-mont_half``, ``synth-mont_front``, ``synth-mont`` or
       ``synth-design`` on the merged RTL is given, so the specification
       does not tell whether the array closes on main.
     - low
     - Section 9 of the specification gives the figures of
       ``synth-mont_front``, ``synth-mont_half`` and ``synth-mont`` on the
       RTL of 57e830f, and Primrose-PKA Synthesis, section 4, those of every
       run.
     - ``make synth`` on the RTL of 57e830f.
   * - TR-04
     - Some RTL commits of this round have no port trace result. The array
       front end's b241b66, which forms the reader's first request ahead of
       the launch register, came after the last front-end trace (04ec8a2).
       The point sequencer's 237ef79, 05c94fb and 10cc91c, which register
       the next-address decode and add the flow table, came after its only
       trace (7652d42). The merged head 5f16885, where the half engine's
       and the front end's changes first meet in pri_mont, has no trace
       either. Each change was shown cycle-identical at its own branch
       head only.
     - low
     - The port trace of main on the RTL of 57e830f, which holds every
       change of the round, against 5e158ef passes in all 19 tests.
     - ``make trace-compare TRACE_BASE=5e158ef`` on commit e01fa0c, whose
       RTL is that of 57e830f.
   * - TR-05
     - The half engine's copies of the cycle counts after a wipe, a start
       and the end of an M*N pass with A rows issued ahead. ``row_q`` and
       ``ahead_row_q`` take every value of ``cycle_q`` and ``ahead_q``
       under the same conditions, including the hand-over of the ahead
       count at the pass end, and reset to the same values. Since 57e830f
       their next values are formed from registers and selected by the
       grant last; the grant conditions split the same way, because
       ``ahead_grant`` and ``mn_grant`` are never set together. The
       A rows issued ahead are requested only in HS_MN, where
       ``ahead_ok`` also selects the request's tag, and the written unit
       bounds ``ahead_q`` to (K - 1) / Groups, so the ahead port reads
       rows 0 and 1 of the context as section 4.4 says. The written
       count is compared with both limits side by side, which equals the
       compare with the lesser of them. The case holds.
     - none
     - None.
     - ``SeqRowCopy``, ``IssueAheadRow`` and ``IssueAheadRowOther``, the
       half engine's trace at 62214ea and the trace of main at 57e830f's
       RTL.
   * - TR-06
     - The choice picked behind the lane registers after a wipe and in idle
       cycles. Both contexts' lane and word-valid registers clear on the
       wipe, so the choice copies, which the wipe does not clear, select
       between zeros. In a cycle with no request the copies take the same
       ``chosen`` that the select ahead of the registers used before, and
       the tag pipe carries an invalid tag. The wipe clears the whole tag
       pipe at once and ``first_gate_d`` is low in the wipe cycle, so the
       quotient sum's gates fall with ``arrive_o``. The case holds.
     - none
     - None.
     - ``IssueFirstGates`` and ``IssueLateGates`` (equality in every
       cycle), and the half engine's trace at 62214ea.
   * - TR-07
     - The old-word terms of a column decided from the tag a cycle ahead.
       A context's size changes only at its start, which needs the context
       idle, or at a wipe, which clears the tag pipe and the tail rows, so
       the size read with ``read_tag_i`` is the size when the row arrives.
       The tail rows take ``read_q`` one cycle before ``arrive_q`` in the
       same way. The case holds.
     - none
     - None.
     - ``AccumOldAhead`` and ``AccumTailOldAhead``.
   * - TR-08
     - The front end's registered candidate terms across a wipe, a MOD_LOAD
       accepted in the cycle of a last row, a launch and a map change. The
       next terms use the place or the port as the place will hold it, the
       map as ``owner_seen_q`` will, the running size for a slot whose last
       row is selected (which is what ``stored_words_q`` loads), and the
       accepted MOD_LOAD size for its targets. A wipe clears the places and
       sizes, and the terms then describe the zero command with no size
       difference. A command is checked from the cycle after its
       acceptance, as section 3.4 says. The case holds.
     - none
     - None.
     - ``MontTermsNow``, ``MontTagMatch``, and ``MontReadySplit`` and
       ``MontFaultSplit``, which compare with the whole check of 5e158ef,
       and the front end's trace at 04ec8a2.
   * - TR-09
     - The slot valid bits formed apart for a launch from a place and a
       launch at acceptance. A launch keeps the places of
       ``place_valid_q`` less the dropped and launched ones even when
       ``empty_all`` is set, a launch at acceptance adds no place, and the
       wipe clears ``run_load_q`` last, all as in the ordered assignments
       of 5e158ef. The case holds.
     - none
     - None.
     - The front end's trace at 04ec8a2.
   * - TR-10
     - The command arbiter's two-entry queue. With one entry, a pop with a
       push loads the head from the port, and a pop alone leaves a head
       that is never read. A full queue refuses both issuers and pops into
       the head from the tail. A flush empties the count, and the head and
       tail, which have no reset, are read only with a count above zero.
       The case holds.
     - none
     - None.
     - ``copies_agree`` and ``count_in_range``, and ``equiv-cmd_arb``
       recorded as passed on 3170108, whose arbiter is the one on main.
   * - TR-11
     - The merges by claim in pri_mexp and pri_recode. A claim differs from
       its valid only in a halted cycle. The merged fields then follow the
       claim, and they differ from the former merge only if another unit
       raises a valid in that cycle. Every command issuer's valid is low
       in a halted cycle, but the blinding unit's request valid does not
       wait for the halt. The scanner and the blinding unit are never run
       at once, which their shared grant already needs, so the case holds.
       No assertion in pri_recode says that they are exclusive. The ALU
       read stage's run fields now load in every idle cycle and are read
       only while ``r_valid_q`` is set.
     - low
     - The assertion ``claim_blind_exclusive`` in pri_recode says that
       ``scan_claim`` and the blinding unit's request valids are never high
       together.
     - ``one_mont_issuer``, ``one_malu_issuer``, ``priv_claim_copy``,
       ``addr_idle_matches``, ``MaluRunRequest`` and ``equiv-malu_read``;
       ``claim_blind_exclusive`` in ``make test-pri_recode``.
   * - TR-12
     - The blinding unit's column sums now load in the last cycle of the
       multiply wait. The operand register and the five register stages of
       pri_mul64 (the tile, two reduction stages, the chunk sums and the
       result) put the product of the first wait cycle's operands on
       ``product`` in exactly that cycle, with no cycle to spare. The
       accumulator shift in the cycle after a granted write reads
       ``scalar_q`` and ``modulus_q`` before a new request or the next
       BD_MODULUS changes them. The case holds.
     - none
     - None.
     - ``constant_low_sum_ready``, ``accumulator_no_overflow`` and the
       blinding results of ``make test-pri_recode``.
   * - TR-13
     - The DMA write unit's copies of the address valid. Every copy loads
       the next value of ``aw_valid_q``, so in a slot with the address
       refused every register group holds, and in a burst that ends a page
       both halves of the page move in the same cycle. The address fields
       load in three groups under one condition. The case holds.
     - none
     - None.
     - ``slot_copies_equal``, and the ring branch's trace at f35f416.
   * - TR-14
     - The ring manager's one-hot picks. The scheduler's pick is the first
       eligible ring at or after the pointer, and the ring at the pointer
       when it is eligible, as the rotated search gave. An abort cancels
       only the pick of its own ring. The opcode's table entry and the key
       window address are registered from the descriptor, which is fixed
       from the start, and are read only after the start and the
       validation. The case holds.
     - none
     - None.
     - ``pick_only_with_start``, ``pick_is_start_ring``,
       ``ring_pick_matches``, ``info_matches_entry``, ``equiv-ring_sched``
       (which leaves the pick out) and the ring branch's trace at f35f416.
   * - TR-15
     - The point sequencer's next address. ES_FETCH is entered only from
       ES_IDLE with a start, whose cycle clears the flow decode, so the
       entry address is fetched. A CALL followed at once by a RET finds the
       pushed address in ``top_q``, two RETs in a row find the entry
       below, and a halt clears the stack pointer and with it the top copy.
       The renamed pair sources are compared as ``swapped`` gave them,
       because the exchanged index and mask swap 6 with 7 and 8 with 9, and
       the pair and scratch masks take the exchanged index only when the
       base register is a pair register. The case holds.
     - none
     - None.
     - ``seq_addr_copy``, ``flow_copy``, ``top_copy`` and
       ``flow_cleared``. The later commits have no trace (TR-04).
