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
multiplier of five stages built from sixteen 16x16 tiles behind one operand
register. A word read from a file reaches the column sums seven cycles after
its issue cycle. A factor taken from a register (the low sum, N', the digits
of M) enters the operand register directly, so products whose late factor is
a register reach their sums six cycles after the register is loaded.

Word i of an operand belongs to group i mod 2. Each group has its own files
of 32 entries for A, B and N, so a group reads one entry of each with a
multiplexer whose output is registered before the lanes. Context 0 uses
entries from 0 and context 1 entries from 16 for s of 16 or less. Nothing
reads a 64-word array through one multiplexer. The A and B files of a
context also take the D and T words of its final step (section 4.7),
because the product has read both operands by then.

4.2 Running sum by absolute column
----------------------------------

The running sum of a context is kept by absolute column. Column x holds the
part of the sum of weight 2^(64x) as one word and the carry into it from
column x - 1, so a column never waits for its neighbour. Each context has a
base, the lowest live column, which starts at 0 and advances by one block
(four columns) when the M*N pass of a block has written its four low
columns, and by s mod 4 after the short last block of a size that is not a
multiple of four. Every pass of block b adds into columns from 4b upward, so
a product lands on the same entry whatever the cycle in which it arrives, and
the file never shifts.

The live columns of a context run from the base to the top column of the A
pass issued ahead (section 4.4), s + 9 columns at most. Each group keeps them
in a ring of 40 entries (context 0, s up to 64) or 20 entries (each context,
s up to 16), column x in group x mod 2 at entry (x / 2) modulo the ring
size. A column that no pass has written reads as zero (section 4.4).

A column sum adds the old word and carry, the product halves of the row that
fall on the column and the chain carry of its pass, in a 3:2 tree of at most
three levels per stage, and resolves the word in two stages with no carry
chain longer than 64 bits. A column that takes an A row and an M*N row in
the same cycle (a lane row and a tail row, section 4.3) adds both in one
write. Its carry field has five bits, room for the old carry, two rows of
product halves and two chain carries.

4.3 Passes, rows and tails
--------------------------

Each block of a product takes three kinds of issue cycle:

1. A pass: row c takes A words 2c and 2c + 1 and the four digits of the
   block of B, so it writes columns 4b + 2c and 4b + 2c + 1.
2. Q: two cycles on the same lanes for the ten partial products of
   S * N', where S is the low sum of the block (section 4.5).
3. M*N pass: row c takes N words 2c and 2c + 1 and the four digits of M, and
   writes the same columns as row c of the A pass of the block. The short
   last block keeps only its s mod 4 digits of M.

A pass has ceil(s / 2) operand rows and two or three tail rows above them,
which retire the top columns from the products of the last two operand rows
and the chain carry. Each context has a pair of tail adders that retire the
tail rows in the three cycles after the last operand row arrives, through
ports of their own on the running-sum files, while the lanes serve other
work. This holds for every pass, the M*N pass of the last block included.
The column sums keep the last two rows of products and the chain carry of
one A pass and one M*N pass per context, so the two passes of a context and
the two contexts can alternate row by row.

Two rows of one context that write the same column are a read, a sum and a
write of that entry, three cycles apart. The old word of a row is read in
the cycle before its products arrive, and a column that retires in that
cycle or in the one before goes around the file. A row is therefore issued
only when no row of another pass of its context that writes one of its
columns arrived in the two cycles before its own arrival, with tail rows
counted in the cycle their adders retire them. A tail row and a lane row of
the same columns that arrive together are summed in one write (section
4.2). Assertion ``HalfColumnOnce`` checks that no entry takes two writes in
one cycle and that no row reads an entry whose write is still in the column
pipeline.

4.4 Blocks and the quotient loop
--------------------------------

The A pass of a block does not depend on M. The A pass of block b + 1 is
issued as soon as the A pass of block b and the M*N pass of block b - 1 have
issued their last operand rows and the digits of block b + 1 of B have
arrived, so it runs ahead of the
quotient and M*N pass of block b and fills the cycles the lanes would
otherwise leave idle. It does not wait for the M*N columns of block b,
because both passes add into the same absolute entries. At most one A pass
runs ahead of the open M*N pass of a context, which is as far as the column
sums keep their rows.

The low sum of block b is the four columns 4b to 4b + 3. They are complete
when rows 0 and 1 of the A pass of block b and rows 2 and 3 of the M*N pass
of block b - 1 have been added, whichever arrives last. The quotient loop
is the path from one low sum to the next:

1. Q takes the low sum and N' from registers in the cycle the low sum is
   ready.
2. The quotient sum adds the products of the first Q cycle in its first
   stage. The second Q cycle carries two of the four partial products of
   digit weight 3, whose low halves alone are kept, and they join the
   second stage.
3. M enters the operand registers of M*N rows 0 to 3 in the cycle it is
   ready. The N words of those rows are read from the files a cycle ahead.
4. The M*N rows that write columns 4b + 4 to 4b + 7 are rows 0 to 3, because
   N words 0 to 7 all have products that fall there.
5. The low sum unit takes the words of the earlier of those two rows as they
   retire, and the 3:2 tree outputs of the last row's two columns in place of
   their resolved words, and resolves the 256-bit sum in two stages.

Every product that falls on columns 4b to 4b + 3 has been added when rows
0 and 1 of the M*N pass of block b reach them, so their words and carries
then sum to zero or to exactly 2^(64(4b+4)). Those rows write zero into the
four entries, which leave the live range, and row 2 adds one into column
4b + 4 when any of the dropped words or carries is nonzero. The A pass of a
later block that reuses the entries therefore finds them clear.

Among the rows that are ready, the issue arbiter of a half serves the
cycles on a quotient loop first (Q, the M*N rows of the new low columns and
a Newton step), then M*N rows, then A rows issued ahead, alternating between
the contexts within each class. A context that issued its first Q cycle keeps
the lanes for the second.

4.5 Low sum and quotient
------------------------

The low sum and the quotient sum each resolve a 256-bit sum in two stages
of carry-select adders over 64-bit chunks. M is the low 256 bits of the
low sum times N', masked to the digits of the block. The digits are those of
the digit-serial CIOS loop.

4.6 Two contexts
----------------

Each context has its own sequencer, base, running sum ring, M, N' and
files. Every issued row carries its context and pass in a tag beside the
lane pipeline, so the column sums write into the right running sum. The
cycle count of a product depends only on its size, the sizes of the products
beside it and the cycles in which the commands were started, never on
operand values.

4.7 Final step
--------------

The final subtraction is always computed and then selected. The columns of
T (base + s mod 4 and up, s words and the top carry) are written by the M*N
pass of the last block. An M*N row of the last block issues only after row c
of the A pass of that block has retired, so each column of T is complete
when its M*N row or tail row retires. A resolve unit takes them in order
from either adder, two columns a cycle, and turns each into its plain word
T_i and into D_i, the word of T - N. For each group of two words it computes
every outcome of the incoming carry and borrow from registered inputs, and a
registered carry and borrow state selects among them, so no adder spans more
than two words. T is written into the B file and D into the A file of the
context.

The top column of T holds only the carry out of column s - 1, which the
resolve unit takes from the chain carry of the last operand row instead of
waiting for the last tail row. The final borrow is known two cycles after
the last word of T is resolved. The selected words leave the files four a
cycle, the first in the cycle after the borrow is known.

Parity of every result word is generated at the final select, from the word
that the select has chosen, and is given with it on the result port. It is
even parity over the 64 bits (the XOR of the word), the same parity that
operand memory keeps beside every word, so the word and its parity travel
together into operand memory and into the result store.

The result port serves one context at a time. A context whose result is
ready while the other's words are leaving waits.

4.8 N' at MOD_LOAD
------------------

N' starts from the inverse of the low byte of N and doubles its precision by
y' = y * (2 + N * y) until it has 256 bits. The steps run on the lanes of the
half being loaded, through the quotient sum, and take their issue cycles
from the arbiter as cycles on a quotient loop. With 64-bit digits the first
16 bits come from dedicated logic in three cycles, the inverse of the low
byte and one 16-bit step. Two steps then run on lane 0 alone up to 64 bits,
and two block steps through the quotient sum give 256 bits. Each step issues
in the cycle the previous result arrives. Without contention MOD_LOAD takes
at most 100 cycles from acceptance to done at any s. A running product on
the other context of the half, or a write-back that holds the port, can add
up to about 20 cycles.

4.9 Result port
---------------

The half offers four selected words a cycle. Its result signals are listed
below, seen from the half.

======================  =====  ================================================
Signal                  Dir    Meaning
======================  =====  ================================================
result_valid_o          out    four selected words offered
result_context_o        out    context of the words
result_index_o          out    index of the first of the four words
result_data_o[3:0]      out    words, zero beyond s
result_parity_o[3:0]    out    XOR of each word, generated at the final select
result_ready_i          in     the four words were taken
======================  =====  ================================================

The words and their parity hold while ``result_valid_o`` is high and
``result_ready_i`` low. Assertion ``HalfResultParity`` checks in every cycle
that each parity bit is the XOR of its word.

4.10 Cycle account
------------------

The accounts below count cycles with the operands in the files and no grant
refused. They are design figures, and the measured figures with the make
target that measures them are in section 9.

The quotient loop of one block at s = 8 (budget 21) is listed below. It is
the same at s = 16 when the other context leaves the lanes free.

======================================================  ========
Step                                                    Cycles
======================================================  ========
Low sum ready to the products of the first Q cycle      6
Quotient sum, the second Q cycle joining stage two      3
M ready to the issue of M*N row 3                       3
M*N row 3 products at the column sums                   6
Last row's columns and the low sum resolved             3
Loop                                                    21
======================================================  ========

At s of 9 or more (budget 24) the loop has the same 21 cycles when its
rows find the lanes free. A cycle on the loop waits only for the second Q
cycle or a loop row of the other context, which are served first as well,
so the loop stays within 24 when the other context's loop falls in the same
cycles. A single product at s = 32 issues 34 lane cycles a block (16 A rows,
two Q cycles, 16 M*N rows), so its block rate is set by the lanes and the
loop is hidden.

For the chained product, counted from ``start_i`` of the half with the
words of B block 0 on the load port in that cycle and A words 0 to 3 in the
next, the steps are these:

======================================================  ========
Step, s = 4                                             Cycle
======================================================  ========
``start_i``, B block 0 written                          0
First A row issued                                      4
Low sum ready (A row 1 at the column sums after 7)      15
M ready                                                 24
M*N row 1 issued, products at the column sums           25, 31
Last column of T resolved                               36
Final borrow                                            38
First and last selected word (one row at s = 4)         39
======================================================  ========

For s up to 16 with no other work on the half, the first selected word
follows ``start_i`` after 37 + 21 * (ceil(s / 4) - 1) + ceil(s / 2) cycles
at most, and the last ceil(s / 4) - 1 cycles after the first (108 and 111
at s = 16). A consumer
started in the cycle after its producer's last select therefore has an L_m
of 40 at s = 4 (budget 40).

The PAIR step at s = 16 with the q ladder a fixed half step behind p
(budget 150 for both) is set by the lanes. Each half issues 72 lane cycles a
step for each context (four blocks of eight A rows, two Q cycles and eight
M*N rows), 144 in all. A product alone takes 107 cycles from its first A row
to its last selected word. Between its last M*N row and the first A row of
its next step a context leaves the lanes for about 22 cycles, in which the
other context, half a step away, has its A rows issued ahead and its M*N
rows ready. About three of those cycles find no row ready, so the step is
144 + 2 * 3 = 150 cycles.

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
