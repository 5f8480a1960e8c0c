.. =============================================================================
.. montgomery_array.rst : Montgomery array microarchitecture
.. =============================================================================

=====================================
Primrose-PKA Montgomery Array
=====================================

1 Design
========

pri_mont returns A*B*R^-1 mod N with R = 2^(64s), for s from 3 to 64 words,
always below N. It is built from two halves of eight lanes. Each half is an
engine of its own with two contexts, so up to four products are in flight at
once. A slot is a half and a context, numbered 2 * half + context, and
holds one modulus, its N' and one product.

Each half runs word-serial CIOS with 64-bit digits and takes the quotient one
block of four digits at a time, M = lo256(S * N') with N' = -N^-1 mod 2^256
and S the low four words of the running sum after A times the block of B was
added. The digits of M are those of the digit-serial loop, and a last block
of fewer than four digits keeps only its own digits.

The structure of one half is shown below. Both halves are identical.

::

   operand words (4 a cycle)      issue arbiter (one context a cycle)
          |                                 |
          v                                 v
   group 0 files: A N B S  ---> lanes (0,0..3) --+
   group 1 files: A N B S  ---> lanes (1,0..3) --+--> column sums --> S files
          ^                                      |        |
          |                       quotient sum <-+        v
          |                            |            resolve and subtract
          +---------- M, N' -----------+                  |
                                                          v
                                                 result words (4 a cycle)

A half does not use the other half's lanes, files or adders. The only paths
between the halves are the shared multiplicand of a pair, delivered to both
from one read, and result forwarding from either half's buffer.

2 Slots and Sizes
=================

The sizes each slot takes are listed below. A context holds its modulus
until a later MOD_LOAD overwrites it or a CLEAR or halt wipes the array.

==========  =============  ==================================================
Slot        Sizes s        Condition
==========  =============  ==================================================
0, 2        3 to 64        context 0 of half 0 or 1
1, 3        3 to 16        context 1, only while context 0 of the same half
                           holds s of 16 or less, or nothing
==========  =============  ==================================================

Loading context 0 of a half with s above 16 unloads context 1 of that half,
and loading context 1 while context 0 of the half holds s above 16 unloads
context 0. Such a MOD_LOAD is accepted only while the context it unloads is
free and has the same owner in ``owner_map_i``. Otherwise it is a fault
(section 3.3), so one issuer can never take away a context that another
issuer, or a running product, still uses. This holds for context 0 above 16
words whether or not context 1 holds a modulus.

A change of ``owner_map_i`` unloads every context in the cycle it is seen,
and a command accepted in that cycle already finds every context empty. The
map changes only at compute start, when no slot is busy, so no modulus
outlives the job that loaded it. Without this, a modulus above 16 words left
in context 0 by a job of pri_mexp would make the first MOD_LOAD of context 1
by pri_ecc in the next job a fault, because that load unloads a context that
the new map gives to another owner.

With this table a half takes one product of up to 64 words on its eight
lanes. This replaces the full-array mode of Primrose-PKA Architecture,
section 5, in which all sixteen lanes ran one product above 32 words. Two
products above 32 words now run side by side, one on each half, in the time
the full array took for the two one after the other, and the issuers need no
third mode. The ladder step of Primrose-PKA Architecture, section 7, becomes
one PAIR at every size: on contexts 0 and 1 side by side (p and q of RSA_CRT)
up to 16 words, and on context 0 from 17 to 64 words.

3 Commands
==========

3.1 Command port
----------------

pri_mont has one valid/ready command port carrying ``mont_cmd_t``. The
commands are listed below.

=============  ===============================================================
Command        Effect
=============  ===============================================================
MC_MOD_LOAD    Read N (s words at ``src_a``) into the context of ``slot``, or
               of both halves when ``both_halves`` is set, compute N', record
               ``mod_id`` and s. Done pulses on each loaded slot.
MC_MUL         ``dest_a`` = ``src_a`` * ``src_b`` * R^-1 mod N on ``slot``.
MC_PAIR        On context ``slot[0]`` of both halves: half 0 computes
               ``src_a`` * ``src_b`` into ``dest_a`` and half 1 computes
               ``src_a`` * ``src_c`` into ``dest_b``. ``src_a`` is read once
               and written to both halves.
MC_CLEAR       Drop every product in flight and wipe both halves, the slot
               table and both result buffers. Done pulses on all four slots
               when the wipe ends.
=============  ===============================================================

Every product requires A * B < R * N, which holds when both operands are
below N. A source, ``dest_a`` and ``dest_b`` are operand-memory word
addresses whose two low bits are zero, so word i of an operand is in bank
i mod 4.

3.2 Acceptance
--------------

A command is accepted in a cycle in which all of the following hold: no wipe
is running, the operand reader has finished the previous command's reads, and
every slot the command names is free. A slot is busy from the acceptance of a
command on it until the cycle after its done pulse. MC_CLEAR is accepted
whenever no wipe is running, whatever the slots are doing. The output
``slot_busy_o`` gives the busy state of each slot, so an issuer can hold back
a command that would wait and block the port.

A slot that finishes takes its next command without waiting for any other
slot. With operands read in turn, four products of s = 16 can be accepted
within 40 cycles of each other and then run together.

3.3 Faults
----------

A command is checked when it is accepted. It is dropped, and ``fault_o``
pulses with ST_SLOT_OWNER, when any of the following holds:

* the owner differs from ``owner_map_i`` for a slot the command names (for
  MC_PAIR both slots of the context, for MOD_LOAD with ``both_halves`` both
  loaded slots),
* s is outside the table of section 2 for that slot,
* a MOD_LOAD would unload the other context of its half while that context
  is busy or has another owner (section 2),
* a product names a slot that holds no modulus, holds another ``mod_id`` or
  another s,
* an MC_CLEAR carries an owner other than OWN_MEXP.

A dropped command changes no slot, no context and no operand-memory word,
and products already running on other slots go on unaffected. Assertion
``MontSlotOwner`` fires on every fault. MC_CLEAR is issued only by
pri_mexp, which ends every job, and its owner is checked so that a single
flipped command bit from the point sequencer cannot wipe the array.

3.4 Done
--------

``done_o[slot]`` pulses for one cycle when a product's last result word has
been written to operand memory and to the half's result buffer, when N' of a
MOD_LOAD is stored, and on all four slots when a CLEAR's wipe ends. The two
slots of a PAIR pulse separately, each when its own result is written.

4 Half Engine
=============

4.1 Lanes and files
-------------------

The eight lanes of a half form two groups of four. Lane (g, t) multiplies a
word of group g by digit t of the current block. Each lane has a 64x64
multiplier of five stages built from sixteen 16x16 tiles, behind one operand
register, so a product leaves the lane six cycles after issue.

Word i of an operand belongs to group i mod 2. Each group has its own files
of 32 entries for A, B and N, and of 36 entries for the running sum S, so a
group reads one entry of each with a multiplexer whose output is registered
before the lanes. Context 0 uses entries from 0, and context 1 uses entries
from 16 (A, B and N) and from 18 (S) for s of 16 or less. The A pass writes
columns up to s + 3 before the shift, which at s = 64 needs 34 entries a
group, so the S files are deeper than the others. Nothing reads a 64-word
array through one multiplexer.

An S entry holds the word of a column and the carry into it. A lane takes its
operand from the registered file read, so the products of an issue cycle
reach the column sums seven cycles after it. The A and B files of a context
also take the D and T words of its last block (section 4.5), because the
product has read both operands by then.

4.2 Passes and blocks
---------------------

Each block of a product takes three kinds of issue cycle:

1. A pass: one cycle for every two words of A, lane (g, t) taking A word
   2c + g and digit t of B for group cycle c. The products are added into S.
2. Q: two cycles on the same lanes for the ten partial products of S * N'.
   The quotient sum adds them in two stages of at most 64-bit carry chains
   and gives M.
3. M*N pass: one cycle for every two words of N with the digits of M. The
   columns are written four words lower, so S is divided by 2^256. The last
   block of a product has s mod 4 digits when s is not a multiple of four,
   keeps only those digits of M and shifts by that many words, so the
   product divides by R = 2^(64s) exactly.

After the A pass, a low-sum unit resolves columns 0 to 3 of S into four
plain words in two stages with 64-bit carry chains, and Q takes them. The
columns that the M*N pass drops sum to 0 or to exactly the weight of the
block, so their carry into the new column 0 is one when any of their words
or carries is nonzero. The low-sum unit adds that carry into the new column
0.

A block starts its A pass as soon as the columns it reads have been written
by the M*N pass of the previous block. A block therefore depends on the
previous one through the quotient and the M*N columns (the quotient loop).
The A cycles of the next block do not wait for the end of the M*N pass. Each
one issues between the M*N cycles of its context once the columns it reads
are written, and it goes ahead of the M*N cycles of its own context, so the
next low sum and quotient start while the M*N pass is still issuing. Each
pass keeps its own rows of products and its own carry for this. The two Q
cycles of a block issue as soon as its low sum is ready, between A cycles of
the same block that still wait for their columns.

A pass covers ceil((s + 5) / 2) column cycles, of which only the first
ceil(s / 2) carry lane operands. Only those are issued. The last two or three
cycles retire the top columns, which take products of the two previous
cycles of the same pass. They run on a pair of tail column adders that each
context has of its own, in the cycles right after the last operand cycle,
while the lanes serve other work. The M*N pass of the last block is the
exception. It issues its top cycles on the lanes, because its columns feed
the final subtraction (section 4.5) in order. The column sums keep the last
two rows of products of each pass of each context, so the contexts can
alternate cycle by cycle.

Cycle c of an M*N pass waits until the columns of cycle c of the A pass are
written, and cycle c of the next A pass waits for the columns of cycle c + 2
of the M*N pass. Column words that retire in the cycle in which a pass cycle
takes its old sum, or in the cycle before, go around the running-sum files,
so a pass cycle may issue three cycles after the issue cycle whose columns
it reads. The running-sum files of a group have three read and three write
ports, one for the issued cycles and one for the tail adders of each
context.

4.3 Two contexts
----------------

Each context has its own sequencer, running sum, M, N' and files. In every
cycle the issue arbiter of the half gives the lanes to one context that has a
cycle ready to issue, alternating when both have one. A context that issued
its first Q cycle keeps the lanes for the second, so the ten partial products
reach the quotient sum together. A first Q cycle or a Newton step goes ahead
of a pass cycle of the other context, because it lies on a quotient loop. A context waiting for
its low sum or its quotient therefore leaves the lanes to the other, which
hides the quotient loop when both contexts run products of up to 16 words.
Every issued cycle carries its context in a tag beside the lane pipeline, so
the column sums write into the right running sum.

The cycle count of a product depends only on its size, the sizes of the
products beside it and the cycles in which the commands were accepted, never
on operand values. Issue order between the contexts follows from the same
inputs.

4.4 Running sum and columns
---------------------------

The running sum is kept redundant, one word and a carry of up to four bits
per column, so a column never waits for its neighbour. A column sum adds
the old word and carry and the product halves that fall on it, in a 3:2
tree of at most three levels per stage, and resolves in two stages with no
carry chain longer than 64 bits.

4.5 Final step
--------------

The final subtraction is always computed and then selected. While the M*N
pass of the last block retires its columns, two words a cycle, a resolve
unit turns each column into its plain word T_i and into D_i, the word of
T - N. For each group of two words it computes every outcome of the incoming
carry and borrow from registered inputs, and a registered carry and borrow
state selects among them, so the loop from one group to the next is a small
select and no adder spans more than one word. Both T and D are kept.
When the top column is resolved the final borrow selects T or D, and the
selected words leave four a cycle. No adder spans more than two words.

T is written into the B file and D into the A file of the context, two words
a cycle, in the cycle after their column retires. The final borrow is known
two cycles after the top column retires, and the first result words are
offered two cycles later, at any size. The result port serves one context
at a time, and a context whose result is ready while the other's words are
leaving waits.

4.6 N' at MOD_LOAD
------------------

N' starts from the inverse of the low byte of N and doubles its precision by
y' = y * (2 + N * y) until it has 256 bits. The steps run on the lanes of the
half being loaded, through the quotient sum, and take their issue cycles
from the arbiter like any other work. With 64-bit digits the first 16 bits
come from dedicated logic in three cycles, the inverse of the low byte and
one 16-bit step. Two steps then run on lane 0 alone up to 64 bits, and two
block steps through the quotient sum give 256 bits. Each step issues in the
cycle the previous result arrives. Without contention MOD_LOAD takes at
most 100 cycles from acceptance to done at any s. A running product on the
other context of the half, or a write-back that holds the port, can add up
to about 20 cycles.

5 Operands and Results
======================

5.1 Operand reads
-----------------

The operand reader serves one command at a time. It reads four words a
cycle through the array's operand-memory port, or copies four words a cycle
from a result buffer when the source has ``forward`` set. For a product it
reads the first block of B (and of C for a pair), then A, then the rest of B
and C. A half starts a product when the first block of its B and the first
four words of A are in its files, and a group waits while its words have not
arrived, so a product begins while its operands are still being read.
MOD_LOAD reads N the same way.

Words of index p mod 4 travel on port p and arrive in index order on that
port, and the half keeps one arrival count per port and operand. A refused
bank delays only the words of its port, so a group never issues on a stale
entry. Within the full design the array is never refused, because it has the
highest priority on operand memory, and an assertion at the top level checks
this. Only the unit testbench refuses the array's requests.

The operand reader is free once the last word is requested, so the next
command can be accepted while the last read data is still returning.

5.2 Write-back and result buffers
---------------------------------

A finished product writes its s words to ``dest_a`` (half 0 of a pair and any
MUL) or ``dest_b`` (half 1 of a pair), four words a cycle, and at the same
time into the result buffer of its half. Each half has a 64-word buffer that
holds the last result written back on that half, from either context.

Writes and reads share the array's operand-memory port. Write-back goes
first, and when both halves have words ready, the half that started its
write-back first keeps the port until it is done. When both start in the same
cycle, half 0 goes first. The port may refuse a bank in any cycle, and the
array then repeats the request.

Each buffer carries a tag: valid, and the destination address of the result
it holds. A source with ``forward`` set names a half (``src.half``). It is
copied from that half's buffer when the buffer is valid, is not being
written and its tag equals ``src.addr``. Otherwise the source is read from
operand memory at ``src.addr``, which holds the same words, because every
result is written to both. A write-back into a buffer clears its valid bit
when it starts and sets it with the new tag when it ends. A write-back into
a buffer that a copy is reading waits until the copy ends, and it does not
hold the port while it waits. Forwarding therefore never mixes two results,
and which path a source takes depends only on the command schedule.

6 Clear, Halt and State Copies
==============================

MC_CLEAR and ``halt_i`` stop both halves at once. Every product and load in
flight is dropped and writes no further word. The slot table, both contexts
of both halves, the files, running sums, M and N' registers, result buffers
and the lane, column and quotient pipelines are zeroed within 32 cycles. A
CLEAR then pulses ``done_o`` on all four slots. A halt pulses none, and
``idle_o`` is high once the wipe has ended and stays high while ``halt_i``
is held. A command offered during a halt is not accepted, and ``done_o`` is
low in every cycle in which ``halt_i`` is high. A halt during a CLEAR's wipe
cancels that CLEAR's done pulses, and the wipe runs to its end.
Read data of grants given before the wipe started is dropped when it
returns, and an assertion checks that no file is written during the wipe
with anything but zero.

Every sequencer state of both halves and the command and write-back states
have complement-encoded copies, which leave through ``state_chk_o`` and are
compared by pri_guard every cycle. The two halves' 16-bit states fill the
32 bits of the copy, and the seven front-end state bits are folded onto its
low bits. A folded bit of ``value`` is the XOR of the two states and the
same bit of ``value_n`` is the XNOR of their complements, so the two words
stay complementary and a flipped bit in either state shows.

7 Ports
=======

The ports of pri_mont are listed below. Operand-memory types are those of
the array's compute-side port in the package.

=================  =====  =====================================================
Port               Dir    Description
=================  =====  =====================================================
cmd_valid_i        in     command offered
cmd_ready_o        out    command accepted in this cycle (section 3.2)
cmd_i              in     ``mont_cmd_t``
slot_busy_o[3:0]   out    slot busy (section 3.2)
done_o[3:0]        out    done pulse per slot (section 3.4)
owner_map_i[3:0]   in     owner of each slot, written at compute start
halt_i             in     stop and wipe (section 6)
idle_o             out    no command, product, write-back or wipe in progress
opmem_req_o        out    one request per bank and cycle, bank b at addresses
                          with low bits b
opmem_gnt_i        in     grant per bank in the cycle of the request
opmem_rsp_i        in     read data two cycles after the grant
fault_o            out    ST_SLOT_OWNER pulse (section 3.3)
state_chk_o        out    complement-encoded state copies
=================  =====  =====================================================

8 Internal Split
================

pri_mont holds the front end (command check, slot table, operand reader,
write-back arbiter, result buffers, done and wipe sequencing) and two
instances of the half engine ``pri_mont_half``. The signals between them are
listed below, per half. Word ports are four wide, port p carrying words
whose index is p mod 4.

=======================  =====  ==============================================
Signal                   Dir    Meaning (seen from the half)
=======================  =====  ==============================================
wipe_i                   in     zero everything in this half (section 6)
load_valid_i[3:0]        in     word valid on port p
load_context_i           in     context written
load_operand_i           in     A, B or N
load_index_i[3:0]        in     word index of port p
load_data_i[3:0]         in     words
start_i                  in     start the context's operation
start_context_i          in     context started
start_op_i               in     N' or product
start_words_i            in     s
result_valid_o           out    four result words ready
result_context_o         out    context of the words
result_index_o           out    index of the first of the four words
result_data_o[3:0]       out    words, beyond s zero
result_ready_i           in     the four words were taken
done_o[1:0]              out    N' stored, or the last result words taken
busy_o[1:0]              out    context running
idle_o                   out    nothing running and no wipe in progress
state_o, state_n_o       out    sequencer states and complements
=======================  =====  ==============================================

The front end writes a context only when the context is not running, except
for the words of the product it has just started (section 5.1). The half
counts the A and B words written to a context since its last start, in index
order, and issues a group only when its words have arrived. Words written in
the cycle of ``start_i`` or later count. The half registers ``start_i`` and
the words once, and ``busy_o`` of the context is high from the cycle after
``start_i``. The front end raises ``start_i`` in the cycle after acceptance,
before the first word of the command reaches the half, for MOD_LOAD as for
products.

For N' the half waits for the low four words of N, and ``done_o`` pulses
once N' is stored and every word of N has arrived. For a product
``done_o`` pulses in the cycle after the last result words were taken. The
state output holds the sequencer state of context 0 in bits 3:0 and of
context 1 in bits 7:4, the result port in bits 14:8 and the wipe in bit 15.
A wipe runs for 16 cycles after ``wipe_i``. Words offered during it are
dropped, and the lanes take zero operands so that the multiplier and column
pipelines are zero when it ends.

9 Budgets
=========

The budgets below are those of Primrose-PKA Architecture, section 11, with
the figures measured by ``make test-pri_mont``. Cycles count from the
accepting clock edge to the done pulse, with no grant refused.

=========================================================  ========  ========
Item                                                       Budget    Measured
=========================================================  ========  ========
L_m, s = 4, one half, one operand forwarded                32        54
Quotient loop per block (product at s = 8 less s = 4)      21        34
PAIR at s = 16 on context 0 and on context 1, both done    150       192
PAIR at s = 16, sixteen steps on both contexts, per step             183.6
MOD_LOAD at any s (s = 4 and s = 64)                       100       95
=========================================================  ========  ========

A single product on one context takes 156 cycles at s = 16, 313 at s = 32
and 1,097 at s = 64 in the same run.

The review of this specification (Primrose-PKA Design Review Findings,
section 2) recomputed the first three items from the latencies above: at
least 33 cycles for L_m, 29 for the quotient loop at s of 8 or more, and
about 167 for the PAIR step, because each half issues 144 lane cycles for
it. The budgets stand. A measured miss is listed in the known issues with
its figure. An RSA-2048 CRT job, which runs 1,089 ladder steps of one PAIR on
each context, takes 240,219 compute cycles in
``make test-pri_compute-long`` against its target of 220,000.

11 ALU on the Chain
===================

11.1 Design
-----------

pri_malu takes part in chains of dependent commands in the same way as an
array slot (section 10). A source of an ALU command is either read from
operand memory or chained, in which case it names a result still in flight by
its tag. The ALU copies a chained source from the store of its producer, one
of the four array slots or the ALU itself, and keeps its own results in a
store from which the array and the ALU take them the same way. Every result,
chained or not, is also written to operand memory behind the chain.

An ALU command carries the tag (``owner``, CP_ALU, ``seq``) of its result.
The owner keeps one four-bit counter for its ALU commands and increments it
with every ALU command it issues. Its sources have the type of an array
source, ``mont_src_t``: a chained source names two candidate producers and a
pick, and the pick (the secret bit in a ladder) selects between them in one
multiplexer stage on the candidate tags registered with the command. Which
sources are chained is fixed by the step program and never found by
comparing addresses.

The ALU holds one command waiting behind the one it runs. A waiting command
reads its operand-memory sources only when it starts, so the issuer's
scoreboard holds back later writers of those registers until
``read_pending`` of the ALU falls, as for an array slot.

11.2 Launch, start and row ports
--------------------------------

A command whose sources are all in operand memory starts in the cycle it is
accepted, as before. A command with chained sources classifies its
candidates every cycle as held, coming or naming no result, by the rules of
section 10.2, from the array's ``chain_o`` and its own status. It is launched
in the cycle in which every candidate of every chained source is held, and
not before its read stage has finished the rows of the command before it.
The launch waits for both candidates of a source, whichever is picked, so
the launch cycle does not depend on the pick.

In the launch cycle the ALU reads row 0 of each chained source through its
row port ``alu_read_i[j]`` of the array (source j = a, b, c), or from its own
store, and registers the row at the end of the cycle. A row selected in that
cycle is written through from the result port. This is the array's row path
of section 10.4, one register for every store, so a chained row takes the
same time whichever store it comes from. The three sources of a fused form
have a port each and are read in the same cycle. Rows of operand memory are
requested in the launch cycle and arrive two cycles later, as before, so a
command whose row 0 comes from memory enters the sum stage one cycle later
than one whose rows are all chained, for every value of the pick.

Every row copied from a store is checked against its parity bit, and a
mismatch fails the job with ST_OPMEM_PARITY, as in the array. The ALU reads
its modulus from its own copy, loaded by MA_LOAD_MOD once per context, one
cycle ahead of the row, so a chained command reads nothing but its operands.

11.3 Result store
-----------------

The ALU store has two entries of 16 words, each with a tag and a valid bit.
The entry of a result is bit 0 of its ``seq``, so results alternate between
the entries and a consumer knows the entry from the tag. The carry stage
writes each selected row into the entry and into the write queue in the same
cycle, with the parity bit of each word formed from the selected word. The
entry's valid bit clears when the first row of a result is selected into it,
and the tag becomes valid when the last row is selected. A result can be
copied from the cycle after its last select until the first row of the
owner's second ALU result after it is selected, and the issuer must start
every consumer of a result before then (rule 2 of section 10.3, assertion
``MaluStoreLive``). The done pulse of an ALU command follows the write of its
last row to operand memory.

Only one owner issues ALU commands in a job, because the inversion service
of pri_mexp uses no ALU command while pri_ecc runs, so the alternation holds
for every program. A chained ALU result is limited to s of 16 or less. The
ALU commands of RSA_CRT and DH above 16 words take their ALU sources from
operand memory after the producer's done. The array stores hold 64 words, so
the ALU chains array results at every s.

The ALU reports ``malu_chain_i`` to the array from registers: the stored tag
of each entry, the tags of its running and waiting commands, and ``last``
with the tag of the result whose last row is selected in the cycle.

A modular command of more than one row selects its last row in the first
pass and the lower rows in the second, because its candidate is known only
at the last row. It rereads every chained source in the second pass from the
producer's store, so its copy ends with its last second-pass read, and the
producer's next result must not be selected before then.

11.4 L_a inside a chain
-----------------------

L_a is counted like L_m in section 10.6, from the producer's last selected
row (cycle P) to the ALU's own last selected row. The account below is for
s = 4, one row, with every source chained. It holds for MA_ADD, MA_SUB and
the fused forms MA_ADD_SUB and MA_SUB_SUB, whose three rows arrive in the
same cycle, and for an array producer as for the ALU itself.

=========  ===================================================================
Cycle      Event
=========  ===================================================================
P          last row of the producer selected, the ALU command launched, row 0
           of every chained source read through its port and registered,
           modulus row read from the ALU's copy
P + 1      sum stage: carry-save levels and chunk sums for both carry-ins
P + 2      carry stage: chunk prefix, candidate pick, row selected into the
           ALU store and the write queue
=========  ===================================================================

L_a is therefore 2 cycles at s = 4, against the budget of 7 of
Primrose-PKA Architecture, section 11. A source in operand memory adds two
cycles. With G = ceil(s / 4) rows and G of two or more, the first pass
copies one row a cycle and selects the last row at P + G + 1, and the second
pass rereads the lower rows from P + G and selects the last of them at
P + 2 G, so L_a is 2 G: 4 at s = 6 (P-384) and 6 at s = 9 (P-521).

11.5 Checks, faults and clearing
--------------------------------

A chained candidate that names no result (section 10.2) drops the command,
which writes nothing, and ``fault_o`` pulses with ST_SLOT_OWNER in the cycle
after the check, as in the array. A producer dropped by a fault fails the job
in the same way, and the halt that follows empties every waiting command, so
no command waits for a result that will not come. A candidate CP_ALU on an
ALU command above 16 words names no result.

The ALU's check commands never take chained sources. Every result that
leaves the engine enters its checks (the verify-after-sign of RSA_CRT, the
below-modulus compares, the DH release check, the curve rechecks and the
all-zero X25519 test) from operand memory after its write-back, so a flip
between the chain and the write-back is caught. The parity formed at the
carry stage travels with the word into operand memory.

Halt, CLEAR and a change of ``owner_map_i`` empty the waiting command and
both store entries, and the end of compute and CLEAR wait until every ALU
write-back is done.
