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

Dependent products are chained inside the array. Every slot has a waiting
place for one command behind the product it runs, and every result is kept
with a tag in a result store of its slot. A waiting command names its chained
sources by tag and copies them from the stores when it starts, two cycles
after the last result word of the latest of them was selected. Results are
written to operand memory behind the chain, in a fixed order. Section 10
gives the rules of chained issue.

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
from one read, and the copies of chained sources from either half's result
store.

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
idle (``slot_busy_o`` low: no command in its place, no product or MOD_LOAD
and no write-back) and has the same owner in ``owner_map_i``. Otherwise it is
a fault (section 3.4), so one issuer can never take away a context that
another issuer, or a running product, still uses. This holds for context 0
above 16 words whether or not context 1 holds a modulus. The MOD_LOAD also
takes the waiting place of the context it unloads, so no command for that
context is accepted until the load has launched. Unloading a context empties
its result store (section 5.2).

The ownership map is written at compute start and stays as written for the
whole job (for ECDSA_SIGN, slots 1 to 3 to pri_ecc and slot 0 to pri_mexp).
It changes only while no slot is busy, which assertion ``MontMapChangeIdle``
checks. A change unloads every context and empties every store in the cycle
it is seen, and a command accepted in that cycle is kept and finds every
context empty. No modulus therefore outlives the job that loaded it when the
next job has another map. Two jobs in a row with the same map (two jobs of
pri_mexp, or two curve jobs) see no change, and the second finds the first
job's moduli loaded and its last results stored under their tags, because no
MC_CLEAR ends a job. Without
this, a modulus above 16 words left
in context 0 by a job of pri_mexp would make the first MOD_LOAD of context 1
by pri_ecc in the next job a fault, because that load unloads a context that
the new map gives to another owner.

With this table a half takes one product of up to 64 words on its eight
lanes. The array has no full-array mode, in which all sixteen lanes would
run one product above 32 words (Primrose-PKA Architecture, section 5). Two
products above 32 words run side by side, one on each half, in the time the
full array would take for the two one after the other, and the issuers need
no third mode. The ladder step of Primrose-PKA Architecture, section 7,
becomes one PAIR at every size: on contexts 0 and 1 side by side (p and q of
RSA_CRT) up to 16 words, and on context 0 from 17 to 64 words.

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
               ``src_a`` * ``src_c`` into ``dest_b``. ``src_a`` is delivered
               once to both halves.
MC_CLEAR       Empty every waiting place, stop every product, finish the
               write-backs of results already selected, then wipe both
               halves, the slot table and the result stores. Done pulses on
               all four slots when the wipe ends.
=============  ===============================================================

The fields of ``mont_cmd_t`` are listed below.

===============  ======  ======================================================
Field            Bits    Meaning
===============  ======  ======================================================
op               2       ``mont_op_e``
owner            1       issuer, set by the command arbiter (``owner_e``)
slot             2       slot of MC_MUL and MC_MOD_LOAD, context (bit 0) of
                         MC_PAIR
mod_id           2       modulus identifier
both_halves      1       MC_MOD_LOAD into context ``slot[0]`` of both halves
words            7       s
seq              4       sequence number of the result, the same on both
                         halves of a pair, unused by MC_MOD_LOAD and
                         MC_CLEAR (section 10.1)
src_a, b, c      31      ``mont_src_t`` each
dest_a, dest_b   11      operand-memory word addresses of the results
===============  ======  ======================================================

A source is either an operand-memory address or a chained result. The fields
of ``mont_src_t`` are listed below.

===============  ======  ======================================================
Field            Bits    Meaning
===============  ======  ======================================================
chain            1       the source is a stored result named by a tag
pick             1       candidate taken when ``chain`` is set
candidate[1:0]   2 x 8   ``chain_tag_t`` of the two candidate producers
forward          1       address-compare forwarding (section 5.4), zero when
                         ``chain`` is set
half             1       half whose buffer ``forward`` looks at
addr             11      operand-memory word address, ignored when ``chain``
                         is set
===============  ======  ======================================================

Every product requires A * B < R * N, which holds when both operands are
below N. A source, ``dest_a`` and ``dest_b`` are operand-memory word
addresses whose two low bits are zero, so word i of an operand is in bank
i mod 4. A MOD_LOAD modulus is never chained, and ``src_a.chain`` of a
MOD_LOAD is a fault.

3.2 Acceptance and waiting places
---------------------------------

Each slot has one waiting place, which holds one accepted command that has
not been launched. The slots a command names are the slot of an MC_MUL or
MC_MOD_LOAD, both slots of the context of an MC_PAIR or of an MC_MOD_LOAD
with ``both_halves``, and for an MC_MOD_LOAD also every context it unloads
(section 2). A command is accepted in a cycle in which ``cmd_valid_i`` is
high, ``halt_i`` is low, no CLEAR or wipe is in progress, and

* the waiting place of every slot it names is empty, when the command has a
  chained source (``chain`` set in ``src_a``, ``src_b`` or ``src_c``),
* every slot it names is idle (``slot_busy_o`` low), when it has none.

The second rule serves issuers that do not chain. The command then occupies
the places of the slots it names, before its candidates are checked (section
3.4). A place is empty from the cycle after its command is launched (section
3.3) or dropped, so a command accepted in cycle t can be launched in cycle t
+ 1 at the earliest. MC_CLEAR uses no place and is accepted whenever no wipe
is in progress. ``cmd_ready_o`` depends only on registered state and on the
``op``, ``slot``, ``both_halves`` and ``chain`` fields of ``cmd_i``. A
sequencer offers a command once its places are empty (``place_busy_o``), so
a command never blocks the port behind a full place.

The command arbiter that merges the two sequencers onto the port serves the
issuer that holds the grant when it offers a command, and the other issuer
when the holder offers none. A command served while the arbiter's queue is
empty goes straight to the array and is queued only when the array refuses
it. A command that finds its places empty therefore reaches the array in the
cycle its issuer offers it.

The status outputs of the slots are listed below.

===================  ==========================================================
Output               High for slot k while
===================  ==========================================================
place_busy_o[k]      a command waits in the place of slot k
slot_busy_o[k]       a command waits in the place, a product or MOD_LOAD runs
                     on slot k, or the write-back of its last result has not
                     ended (until the cycle after its done pulse)
read_pending_o[k]    a command naming slot k waits in its place, or the
                     launched command names slot k and the operand reader
                     has not yet requested and been granted every row of
                     it, from the cycle after the launch decision
===================  ==========================================================

3.3 Launch and start
--------------------

A waiting command is launched in the first cycle D in which all of the
following hold:

1. no CLEAR or wipe is in progress,
2. every slot the command names has selected the last result row of its
   product in D or earlier, and its half is not busy on that context in D
   or pulses its done for it in D (section 8), and no MOD_LOAD runs on it,
3. every candidate of every chained source is held in D (section 10.2),
   and no check of the command fails in D (section 3.4),
4. the operand reader has no launch to take in D, requested no memory row
   in D - 1, and has read or requested every row of the previously launched
   command,
5. no waiting command accepted earlier meets 1 to 4 in D.

The launch is registered. In D + 1 the operand reader reads the first
chained row or requests the first memory row of the command's order (section
5.1), and in D + 2 the front end raises ``start_i`` of the half, or of both
halves of an MC_PAIR. The first row is on the load port in D + 2 when it is
chained and in D + 3 when it comes from operand memory. A command on its
producer's own slot, with a chained first row, therefore starts two cycles
after the producer's last select. The place of the command is empty from
D + 1. A halt in D cancels the launch.

A command without chained sources that is accepted in a cycle in which its
slots are idle, the reader meets rule 4 and no waiting command is launched
is launched in the cycle of its acceptance without taking a place. Its first
memory row then lands three cycles after the acceptance.

The launch is registered because the candidate compares, the choice of the
oldest command and the store multiplexers do not fit in one cycle at
480 MHz together with the operand-memory request that follows them.

3.4 Faults
----------

A command is checked when it is accepted. The candidates of its chained
sources are checked in every cycle it waits, from the cycle after its
acceptance on, because their compares do not fit in the acceptance cycle at
480 MHz. A command that fails a check is dropped (its places are emptied and
it never starts), and ``fault_o`` pulses with ST_SLOT_OWNER in the cycle
after the check that failed. The checks at acceptance are the following:

* the owner differs from ``owner_map_i`` for a slot the command names (for
  MC_PAIR both slots of the context, for MOD_LOAD with ``both_halves`` both
  loaded slots),
* s is outside the table of section 2 for that slot,
* a MOD_LOAD would unload the other context of its half while that context
  has another owner (section 2),
* a product names a slot that holds no modulus, holds another ``mod_id`` or
  another s,
* an MC_CLEAR carries an owner other than OWN_MEXP,
* a source has both ``chain`` and ``forward`` set, or a MOD_LOAD has
  ``src_a.chain`` set.

The checks of the candidates, from the cycle after acceptance, are the
following:

* a candidate's owner differs from the command's owner, its producer is an
  array slot with another owner in ``owner_map_i``, or its producer code is
  above CP_ALU,
* a candidate names no result of its producer, or matches more than one of
  its producer's stored, running and waiting tags (section 10.2),
* a held candidate of an array slot holds a result of another s than the
  command,
* a candidate CP_ALU is named by a command above 16 words, the size of an
  entry of the ALU store (section 11.3),
* a candidate names the command's own result, the tag of its owner, its
  ``seq`` and one of its target slots (section 10.1).

A command accepted in cycle t whose candidates fail their check therefore
holds its places in cycle t + 1, shows its tags as waiting tags of its slots
in ``chain_o`` in that cycle and is dropped at the end of it, and
``fault_o`` pulses in cycle t + 2. A command that fails a check at
acceptance is never taken into a place, and ``fault_o`` pulses in t + 1.
A check that fails in the cycle in which a CLEAR is accepted or the
ownership map changes still pulses ``fault_o`` in the next cycle. The
faults found in one cycle give one pulse, which carries ST_SLOT_OWNER when
a store copy finds bad parity in the same cycle.

A copy from a result store that finds bad parity in a word fails the job in
the same way with ST_OPMEM_PARITY, and the copy goes on. A dropped command
changes no slot, no context, no store and no operand-memory word, and
products already running on other slots go on unaffected. A waiting command
that names a dropped command's result faults in turn in the next cycle,
because that result can no longer arrive. Assertion ``MontSlotOwner`` fires
on every fault. MC_CLEAR is issued only by pri_mexp, which ends every job,
and its owner is checked so that a single flipped command bit from the point
sequencer cannot wipe the array.

3.5 Done
--------

``done_o[slot]`` pulses for one cycle in the cycle after the last row of a
product's result was granted by operand memory, when N' of a MOD_LOAD is
stored, and on all four slots when a CLEAR's wipe ends. The two slots of a
PAIR pulse separately, each when its own write-back ends. A chained consumer
never waits for a done pulse.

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
of 32 entries for A, B and N. Every context reads one entry of each file
through a read port of its own, with a multiplexer whose output is
registered, and the A file has one more port per context for the rows that
the next block's A cycles read ahead of their pass (section 4.4). Context 0
uses entries from 0 and context 1 entries from 16 for s of 16 or less.
Nothing reads a 64-word array through one multiplexer. The A and B files of
a context also take the D and T words of its final step (section 4.7),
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

Whether a row adds the old word and carry of a column depends on the size
and on the row's pass and cycle. It is decided from the row's tag in the
cycle before its products arrive, when the old word is read, and held in a
register for each group.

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

The short last block of a size that is not a multiple of four keeps
d = s mod 4 digits of M, and its M*N pass drops only columns 4b to
4b + d - 1. Those d columns sum to zero or to exactly 2^(64(4b+d)). Only
their d entries are written with zero, and the row that holds column 4b + d
adds one into that column when any of the dropped words or carries is
nonzero. Column 4b + d is T_0 (section 4.7). At s = 9, for example, block 2
drops column 8 alone and T starts at column 9.

Among the rows that are ready, the issue arbiter of a half serves the
cycles on a quotient loop first (Q, the M*N rows of the new low columns and
a Newton step), then M*N rows, then A rows issued ahead, alternating between
the contexts within each class. A context that issued its first Q cycle keeps
the lanes for the second.

Each context forms the lane operands of the row it requests, and both sets
are registered beside the file reads of both contexts. The arbiter's choice
is registered as well, in one copy for each lane and one for each group's
read words, and picks the chosen context's registers in the next cycle. The
lanes' operand registers therefore take the same values in the same cycle
as a pick ahead of the registers would give, and the choice, which settles
late because it waits on the counts of both contexts, drives no wide select.
The A cycles issued ahead read only the first rows of their context (rows 0
and 1), so their read port is a small multiplexer.

4.5 Low sum and quotient
------------------------

The low sum and the quotient sum each resolve a 256-bit sum in two stages
of carry-select adders over 64-bit chunks. M is the low 256 bits of the
low sum times N', masked to the digits of the block. The digits are those of
the digit-serial CIOS loop.

The quotient sum reduces the products of the first Q cycle and the
addend to two vectors in four carry-save levels before its register. The
two late products of the second Q cycle join those vectors in two more
levels ahead of the result adder. Each product digit enters through a gate
whose enable is decoded from the lane tag a cycle before the products
arrive and registered once per digit.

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

Parity of every result word is generated from the word that the final
select has chosen, in the cycle in which the half offers it. The half's
result words come straight from the select, and the front end forms the
parity beside each word as it takes the row. It is even parity over the 64
bits (the XOR of the word), the same parity that operand memory keeps beside
every word, so the word and its parity travel together into operand memory
and into the result store.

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
result_last_o           out    the words are the last row of the result
last_context_o[1:0]     out    the words are the last row of the result of
                               context c
result_data_o[3:0]      out    words, zero beyond s
result_ready_i          in     the four words were taken
======================  =====  ================================================

The words hold while ``result_valid_o`` is high and ``result_ready_i`` low
(assertions ``HalfResultHold`` and ``HalfResultStable``). Both last-row
flags come from registers. The front end takes the last row of each slot
from ``last_context_o``, for its launch decision, its run and store
registers, the last flag of its chain output and its write unit (assertion
``HalfResultLastContext``).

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

The half engine as built implements the quotient pass, the low sum from the
column tree and the first Q cycle and first M*N row granted ahead of their
factor (section 4.4). It does not address the running sum by absolute
column (section 4.2), issue the next A pass ahead of the M*N columns, retire
the top rows of the last M*N pass on the tail adders (section 4.3) or take
the shortcuts of the final step (section 4.7). Its figures, measured by
``make test-pri_mont_half`` on 5d81e54, are listed below. The half engine of
that commit differs from the release RTL in its timing paths, and the
figures were not measured on the release RTL.

======================================================  ========  ========
Item                                                    Account   Measured
======================================================  ========  ========
Quotient loop, s = 8 (block period)                     21        24.0
Quotient loop, s = 16, one context                      21        24.3
``start_i`` to the last selected word, s = 4            39        42
``start_i`` to the last selected word, s = 16           111       123
Chained steps, s = 16, second context 75 cycles behind  150       162.1
======================================================  ========  ========

5 Operands and Results
======================

5.1 Operand delivery
--------------------

The operand reader serves one launched command at a time. It delivers one
row of four words a cycle, word i of an operand on port i mod 4, in a fixed
order:

* MC_MUL: row 0 of B, every row of A, then rows 1 and up of B,
* MC_PAIR: row 0 of B to half 0 and of C to half 1, every row of A to both
  halves, then rows 1 and up of B and C,
* MC_MOD_LOAD: every row of N, to one half or to both.

When A is chained and B comes from operand memory, row 0 of A goes first and
row 0 of B second. A row of B and the same row of C take one cycle when both
sources are chained and not both of them name a CP_ALU candidate, and two
cycles, B first, otherwise. These choices follow from the ``chain`` bits and
candidates of the command, never from ``pick``.

Rows land on the load ports one after the other, one a cycle when no bank is
refused. A chained row is read one cycle before it lands, from the store of
the candidate that ``pick`` selects, through the store's row port (section
5.2), and held for one cycle in the reader's row register. A memory row is
requested two cycles before it lands and its read data goes to the load port
as it returns.
Which path a row takes therefore never changes when it arrives. Memory rows
have the array's operand-memory port ahead of the write-back (section 5.3),
so a starting command never waits for a write-back. A refused bank is
requested again in the next cycle, and only the words of its port arrive
later. Store rows never wait.

A half starts a product when the first block of its B and the first four
words of A are in its files, and a group waits while its words have not
arrived, so a product begins while its operands are still arriving. Words of
index p mod 4 travel on port p and arrive in index order on that port, and
the half keeps one arrival count per port and operand. A refused bank delays
only the words of its port. Within the full design the array is never
refused, because it has the highest priority on operand memory, and an
assertion at the top level checks this. Only the unit testbench refuses the
array's requests.

A command reads its memory sources only when it starts. An issuer must
therefore not let a later command, on the array or on pri_malu, write an
operand-memory word that a command on slot k reads while
``read_pending_o[k]`` is high (section 3.2). Its scoreboard holds such a
writer back until that output falls.

5.2 Result stores
-----------------

Each half has a result store of 64 words in flops, each word with its parity
bit, in 16 rows of four words. At s of 16 or less context c of the half uses
rows 8c to 8c + 3, and at s above 16 context 0 uses all 16 rows. The store of
slot k holds one result and a tag register (valid and ``chain_tag_t``).

Every row on a half's result port is written into the store of its slot in
the cycle it is selected. The front end takes every row on offer, except
that it holds the rows of a slot whose previous result is selected in full
and still waits in the write-back queue (section 5.3). The first row
of a result clears the slot's valid bit, and the last row writes the new tag
and sets valid. A result therefore stays in the store, readable, from the
cycle after its last select until the first row of the slot's next result is
selected. The store of a slot is also emptied by a wipe, a halt, a CLEAR, a
change of ``owner_map_i``, a MOD_LOAD on the slot and a MOD_LOAD that
unloads its context.

Each word's parity bit is generated by the half at the final select, from
the word it selects (section 8). The store keeps it, every copy out of the
store checks it, and the write-back carries it into operand memory unchanged,
so a flipped bit between the select and operand memory is caught by the read
that next takes the word.

A store is read through row ports. The requester drives the slot and row
from its registers, the store answers in the same cycle from its flops and
the requester registers the row at the end of that cycle. A row can be read
from the cycle after it was selected. The ports do not write through from
the result port, because the half's result multiplexer, the store
multiplexer and the requester's logic do not fit in one cycle together. The
array's operand reader has two such
ports (the second for the C rows of a pair) and one port into the ALU store,
and pri_malu has three ports into the array's stores (section 10.4). Every
multiplexer on the read path ends in the requester's register.

5.3 Write-back
--------------

Every result is written from its store to operand memory behind the chain.
Results are written in the order of their first selected rows, and of
results whose first rows are selected in the same cycle the lower slot goes
first. A row is written from the cycle after it was selected, after the
write-backs ahead of it. The write-back writes one row a cycle, word
i with its parity to ``dest_a + i`` (half 0 of a pair and any MUL) or
``dest_b + i`` (half 1 of a pair). The write-back takes the array's
operand-memory port in every cycle in which the operand reader requests no
memory row. The port may refuse a bank in any cycle, and the array then
repeats the request. ``done_o`` of the slot pulses in the cycle after its
last row was granted.

Operand memory writes the parity bit of an array write as given, instead of
generating it. Assertion ``MontStoreWritten`` checks that no store row is
overwritten before its write-back has read it. The queue holds at most one
result a slot and drains in the cycles the reader leaves free. A command
reads at most 48 rows, far fewer than the cycles between two results of one
slot, so with every grant given a result is written long before its slot
selects the next one.

Refused grants can hold a write-back back for longer than that. The half's
result port therefore holds the first row of a slot's next result while the
slot's previous result is selected in full and still queued, and the row is
selected in the cycle after the write-back ends. The hold is formed from
registers of the write unit, and ``MontStoreWritten`` checks the hold
rather than the bound above. The hold never acts while every grant is given,
and assertion ``MontHoldRefused`` checks this in simulation: a half may
offer a row that is not taken only after some bank of the array's port was
refused since reset. The order of the write-backs and every cycle figure
with no grant refused are unchanged by the hold.

5.4 Address-compare forwarding
------------------------------

A source with ``forward`` set and ``chain`` clear serves issuers that do not
name results by tag. Each half remembers the slot and the destination
address of the last result it wrote back. A forwarded source naming that
half is copied from the slot's store when its destination equals
``src.addr``, its write-back has ended and the slot runs no product at the
launch, so the copy ends long before the slot selects its next result.
Otherwise it is read from operand memory at ``src.addr``, which holds the
same words. Which path such a source takes depends on addresses, so an
address that depends on a secret is never forwarded (Primrose-PKA Interface
Specification, section 14).

6 Clear, Halt and State Copies
==============================

MC_CLEAR empties every waiting place in the cycle it is accepted and stops
both halves. Products and loads in flight are dropped and select no further
row. Results whose last row was selected before the CLEAR keep their place in
the write-back queue, and the wipe starts in the cycle after the queue is
empty. ``clear_o`` pulses in the cycle a CLEAR is accepted. pri_malu takes
it as a CLEAR of its own: it empties its waiting place and its store without
a fault, so an ALU command that names an array result never faults because
of a CLEAR. The end of compute waits on ``idle_o``, which stays low while a
write-back is queued, so a job's results are in operand memory before its
store stage reads them.

``halt_i`` stops everything at once. Waiting places are emptied, products,
loads and queued write-backs are dropped and write no further word, and the
wipe starts. The ownership map does not change within a job (section 2).

The wipe zeroes the slot table, both contexts of both halves, the files,
running sums, M and N' registers, the result stores and their tags, and the
lane, column and quotient pipelines within 32 cycles. A CLEAR then pulses
``done_o`` on all four slots. A halt pulses none, and ``idle_o`` is high once
the wipe has ended and stays high while ``halt_i`` is held. A command offered
during a halt is not accepted, and ``done_o`` is low in every cycle in which
``halt_i`` is high. A halt during a CLEAR cancels that CLEAR's done pulses,
and the wipe runs to its end. Read data of grants given before the wipe
started is dropped when it returns, and an assertion checks that no file is
written during the wipe with anything but zero.

Every sequencer state of both halves and the command and write-back states
have complement-encoded copies, which pri_guard compares every cycle. The
two halves' 16-bit states fill the 32 bits of ``state_chk_o``. The
front-end state bits leave in a pair of their own, ``front_state_chk_o``,
whose unused high bits are zero in ``value`` and one in ``value_n``. No bit
carries two states, so flips in two states can never cancel.

7 Ports
=======

The ports of pri_mont are listed below. Operand-memory types are those of
the array's compute-side port in the package.

=====================  =====  =================================================
Port                   Dir    Description
=====================  =====  =================================================
cmd_valid_i            in     command offered
cmd_ready_o            out    command accepted in this cycle (section 3.2)
cmd_i                  in     ``mont_cmd_t``
place_busy_o[3:0]      out    waiting place occupied (section 3.2)
slot_busy_o[3:0]       out    slot busy (section 3.2)
read_pending_o[3:0]    out    memory sources not yet read (section 3.2)
done_o[3:0]            out    done pulse per slot (section 3.5)
chain_o                out    ``mont_chain_status_t``: stored, running and
                              waiting tag of every slot (section 10.2)
malu_chain_i           in     ``malu_chain_status_t``: the same for pri_malu
malu_read_o            out    ``chain_read_t``, row request into the ALU's
                              store, driven from registers
malu_row_i             in     ``chain_row_t``, the requested row, in the
                              cycle of the request
alu_read_i[2:0]        in     ``chain_read_t``, pri_malu's row requests into
                              the array's stores, driven from registers
alu_row_o[2:0]         out    ``chain_row_t``, the requested rows, in the
                              cycle of the request
clear_o                out    a CLEAR was accepted (section 6)
owner_map_i[3:0]       in     owner of each slot, written at compute start
halt_i                 in     stop and wipe (section 6)
idle_o                 out    no command, product, write-back or wipe in
                              progress
opmem_req_o            out    one request per bank and cycle, bank b at
                              addresses with low bits b, write parity given
opmem_gnt_i            in     grant per bank in the cycle of the request
opmem_rsp_i            in     read data two cycles after the grant
fault_o                out    ST_SLOT_OWNER or ST_OPMEM_PARITY pulse
                              (section 3.4)
state_chk_o            out    complement-encoded copy of the halves' states
front_state_chk_o      out    complement-encoded copy of the front-end states
=====================  =====  =================================================

8 Internal Split
================

pri_mont holds the front end and two instances of the half engine
``pri_mont_half``. The front end is split into the command unit (checks, slot
table, waiting places, tags and start), the operand reader (rows from operand
memory and from the stores) and the write unit (result stores, write-back
queue, forwarding). The signals between the front end and a half are listed
below. Every half has its own load port. Word ports are four wide, port p
carrying words whose index is p mod 4.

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
result_valid_o           out    four result words selected
result_context_o         out    context of the words
result_index_o           out    index of the first of the four words
result_last_o            out    the words are the last row of the result,
                                flagged from a register
last_context_o[1:0]      out    the same flag for each context, from a
                                register of its own
result_data_o[3:0]       out    words, beyond s zero
result_ready_i           in     the four words were taken, low while the
                                slot's previous result waits for its
                                write-back (section 5.3)
done_o[1:0]              out    N' stored, or the last result row selected
busy_o[1:0]              out    context running
idle_o                   out    nothing running and no wipe in progress
state_o, state_n_o       out    sequencer states and complements
=======================  =====  ==============================================

The front end writes a context only when the context is not running, except
for the words of the operation it has just started (section 5.1). The half
counts the A and B words written to a context since its last start, in index
order, and issues a group only when its words have arrived. Words written in
the cycle of ``start_i`` or later count. ``busy_o`` of a context is high from
the cycle after ``start_i`` through the cycle of its ``done_o`` pulse, which
is the cycle after the last result row is selected, and ``start_i`` for that
context may come in the cycle after the pulse. The
front end raises ``start_i`` two cycles after the launch decision, no later
than the first row of the command reaches the load port (section 3.3).

For N' the half waits for the low four words of N, and ``done_o`` pulses
once N' is stored and every word of N has arrived. The state output holds
the sequencer state of context 0 in bits 3:0 and of context 1 in bits 7:4,
the result port in bits 14:8 and the wipe in bit 15. A wipe runs for 16
cycles after ``wipe_i``. Words offered during it are dropped, and the lanes
take zero operands so that the multiplier and column pipelines are zero when
it ends.

The command unit is built so that neither the raw command port nor the
halves' result ports drive the enables of its wide registers. An empty
waiting place, and the running fields of an idle slot, follow the command
port in every cycle, so an acceptance only sets the places' valid bits. The
next valid bits of the places and slots are formed apart for a launch from a
place and for a launch at acceptance, and the acceptance decision picks one
of them at the end. The launch decision takes each slot's last-row flag from
a register of the half that drives nothing else, and enters it at its end.
The checks of a waiting command are formed from registers as a set of slots
whose last row must be selected and a set whose last row must not be
(assertion ``MontReadySplit``). The checks of each candidate that read only
the command and the ownership map, its producer decoded, and the compares of
the command's s with the stored and running sizes of that producer are
registered from the values that these take in the next cycle (assertion
``MontTermsNow``). The launch decision and the drop of a command whose check
fails then join those registers with the live tags (assertion
``MontFaultSplit``). The candidate compares are registered from the values
that both sides take in the next cycle, without the launch decision. A slot
whose running fields followed its place in the last cycle uses the place's
compare as its running compare (assertion ``MontTagMatch``). The operand
reader's view of each waiting command and of the command on the port is
registered beside the launch decision, and the launched command is picked
from those registers in the next cycle, so the decision drives no wide
select. The reader's first two steps of each view, and the row address and
bank mask of its first memory request, are formed ahead of those registers
and picked with the view. After the launch cycle the request of the
reader's next step is registered with that step, so no step or address
logic lies between the reader's registers and ``opmem_req_o``. In every
cycle, the launch cycle included, the request at the port equals the one
formed from the command and its next step (assertion ``MontRequestAhead``). The memory requests and the load
ports take the drop of a halt or wipe from a copy of the wipe state of their
own (assertion ``MontPortDrop``).

9 Budgets
=========

The budgets below are those of Primrose-PKA Architecture, section 11. L_m
counts from the cycle of the producer's last selected row to the cycle of
the consumer's own last selected row, with no grant refused, in a chain of
16 products. The block figure is a chained product at s = 8 or 16 less one
at s = 4, divided by the extra blocks, and the PAIR step is a ladder of 16
steps on each context with the q steps half a step behind the p steps. The
measured column was measured by the chain-measure and measure groups of the
pri_mont unit testbench (``make test-pri_mont``) on commit 5a0f748, with
every run of the target passing. The array of the release RTL (commit
4c480a4) differs from that of 5a0f748 only in assertions and in the
package's state-check enumeration.

=========================================================  ======  ========
Item                                                       Budget  Measured
=========================================================  ======  ========
L_m, s = 4, inside a chain of dependent products           40      46
Cycles a block, s = 8                                      21      27
Cycles a block, s = 16                                     24      27
Cycles a block, s = 32                                     24      37
PAIR step at s = 16, p and q on two contexts, both         150     161.9
MOD_LOAD at any s (s = 4 and s = 64)                       100     83
=========================================================  ======  ========

Of the 46 cycles of the chained L_m, the front end takes 3, because the half
keeps a context busy through the cycle of its done pulse, one cycle after
the last select, and the launch is registered (section 3.3). The rest, and
the whole of the block figures, are the half engine's. Every figure above
the budget is a miss and is listed with its figure in Primrose-PKA, section
Known issues.

The array's synthesis figures on the RTL of commit 57e830f follow, at the
ASAP7 slow corner with the constraints and the synthesis setting of
Primrose-PKA Synthesis, section 2, measured by ``make synth``. Slack is the
estimate of the layout, and the ideal slack is the worst endpoint with
ideal clocks and unbuffered wide nets. The requirement is the clock period
on every endpoint with ideal clocks. Ends counts the endpoints below zero
by the ideal timing.

==============  =====================  ========  ========  ======  ====  =======  =========  ======
Part            Target                 Slack ps  Ideal ps  TNS ps  Ends  Cells    Registers  Result
==============  =====================  ========  ========  ======  ====  =======  =========  ======
Front end       ``synth-mont_front``   114       73.8      0.0     0     67,155   10,886     pass
Half engine     ``synth-mont_half``    124       97.2      0.0     0     297,554  54,246     pass
Whole array     ``synth-mont``         93        109.9     0.0     0     644,009  119,345    pass
==============  =====================  ========  ========  ======  ====  =======  =========  ======

The front end's worst endpoint is the store read from ``alu_read_i`` to
``alu_row_o``, which the ALU's chained sources need within the cycle
(section 10.4), and which its run times between two port budgets. The half
engine's worst endpoint runs inside a context's sequencer, from the low
word of the modulus to the seed of N' (97.2 ps). In the whole array no
endpoint comes within 100 ps of the clock.

The half engine picks the chosen context's lane operands and read words
behind their registers, and its operand files read from kept copies of the
cycle counts, whose next values the grant selects last (section 4.4). A
request compares the written M*N count with the row's need and with the
pass length side by side, and the product gates of the quotient sum and the
old-word terms of the column sums are decided a cycle ahead of the products
(sections 4.2 and 4.5). The front end's launch loop starts from the
registered candidate terms, the launched command is picked behind its
registers, and the reader's first memory request is formed ahead of them
(section 8).

10 Chained Issue
================

10.1 Tags
---------

Every result of the array and of pri_malu carries a tag of eight bits,
``chain_tag_t``, whose fields are listed below.

==========  ====  ============================================================
Field       Bits  Meaning
==========  ====  ============================================================
owner       1     issuing sequencer (``owner_e``)
producer    3     ``chain_producer_e``: CP_SLOT0 to CP_SLOT3 (0 to 3) for an
                  array slot, CP_ALU (4) for pri_malu, 5 to 7 unused
seq         4     sequence number given by the owner
==========  ====  ============================================================

A product takes the tag (``owner``, slot, ``seq``) of its command. An MC_PAIR
on context c produces (``owner``, c, ``seq``) on half 0 and (``owner``,
2 + c, ``seq``) on half 1. pri_malu gives its results the tag (``owner``,
CP_ALU, ``seq``) of its own command.

Sequence numbers belong to the owner, which keeps one four-bit counter for
its array commands. For every MC_MUL and MC_PAIR it issues, the owner advances
the counter, modulo 16, past every value that ``chain_o`` shows as a stored,
running or waiting tag of its own slots. A slot has at most three live
results, so at most 12 of the 16 values are skipped, and a new tag never
equals a live one. A stored result stays until its slot's next result however
many commands go to other slots, so a counter that only increments is not
enough. The array does not check the ``seq`` of a command, because issuers
that do not chain leave it zero. A chained candidate that matches more than
one live tag of its producer names no single result and is a fault (section
3.4). The counters start at zero with every job. A result stored by the
previous job with the same map stays live until its slot's next result, so
the owner skips its tag from the first command of a job, as it skips every
live tag.

10.2 Chained sources
--------------------

A chained source (``chain`` set) names two candidate producers and a pick.
A source with one producer names it twice. The command is launched only when
both candidates are held (section 3.3), and every row of the source is then read
from the store of ``candidate[pick]``. In every cycle a waiting command
classifies each candidate against its producer:

* held: the producer's stored tag is valid and equal, or the producer
  selects the last row of that result in this cycle,
* coming: it equals the tag of the product running on the producer slot,
  which has not selected its last row, or of the command waiting in its
  place (for CP_ALU, of pri_malu's running or waiting command),
* otherwise it names no result, and the command is dropped with
  ST_SLOT_OWNER.

A result is named only by a command accepted after the command that
produces it. A producer on the other port (pri_malu for an array command,
the array for an ALU command) must have been accepted in an earlier cycle,
because each unit sees the other's tags one cycle late. A candidate CP_ALU
on a product above 16 words is a fault (section 3.4), because an entry of the
ALU store holds 16 words.

The status ``chain_o`` gives, for every slot, the stored, running and
waiting tag, each with a valid bit (``chain_ref_t``), from registers, and a
``last`` bit that is high in the cycle in which the slot selects the last
row of its running product. The stored tag of slot k becomes valid, with the
new tag, in the cycle after that, so a testbench sees the last select of a
product as the cycle in which ``last`` is high. A faulted command shows on
``fault_o`` with ST_SLOT_OWNER in the cycle after the check that failed.
Both units check the candidates of a command from the cycle after its
acceptance, against the other unit's tags registered once, which is why a
producer on the other unit must have been accepted in an earlier cycle.

10.3 Result lifetime and the issuers' rules
-------------------------------------------

A stored result can be copied from the cycle after its last select until the
first row of its slot's next result is selected. The consumer pulls: it
copies the words when it starts, and nothing makes the producer wait for it.
The issuers keep the following rules, and the array checks each one:

1. A command that names a result is offered after the producing command was
   accepted, in a later cycle when the producer is on the other unit.
2. Every command that names a stored result starts before the first row of
   the next result of the producing slot is selected. Assertion
   ``MontStoreLive`` fires when that row is selected while a waiting command
   still names the old tag or a started command still has rows to copy from
   it. The command then finds the tag gone at its start and faults, so a
   broken rule fails the job and never gives a wrong operand.
3. An operand-memory word that a waiting or started command reads from
   memory is not written by a later command until ``read_pending_o`` of the
   reading slot falls (section 5.1), whichever issuer owns that slot, so an
   issuer that writes a register read by another issuer's command watches
   that command's slot too. ``read_pending_o`` rises in the cycle after the
   command is accepted, so the issuer counts the command as pending from
   the cycle in which it offers it, and holds back a writer that it offers
   in that cycle to either unit.
4. A product's destination is read from operand memory, or written by
   another command, only after the product's done pulse, because its
   write-back follows the chain. Before that pulse the result is named by
   its tag.
5. A result is checked (verify-after-sign, the below-modulus compare, the
   curve rechecks, the X25519 zero test) from operand memory after its
   write-back, never from a store, so a flipped bit between the chain and
   operand memory is caught.

In a ladder on one context, step k + 1 names both results of step k and is
the next product on both slots, so rule 2 holds by itself. In crossed chains,
a consumer on another slot must be the next command there or wait behind a
product that ends before the producer slot's next product selects.

10.4 The ALU
------------

pri_malu takes array results and gives its own the same way. Its side is
specified in section 11, and the ports that join the two units are listed
below. Each row port follows section 5.2: the requester drives it from its
registers in cycle t, the owner of the store answers in the same cycle from
its flops, and the requester registers the row at the end of t. A result
selected in cycle P can therefore be read from P + 1. The array registers
``malu_chain_i`` at its input, so it sees the ALU's tags one cycle late and
launches a command whose latest candidate is an ALU result in P + 1 at the
earliest, P being the ALU's last select.

=====================  ======================================================
Port of pri_mont       Meaning
=====================  ======================================================
alu_read_i[j]          ``chain_read_t`` from pri_malu for its source j (a, b,
                       c), ``store`` naming an array slot
alu_row_o[j]           ``chain_row_t``, the row read
malu_read_o            ``chain_read_t`` into pri_malu's store, ``store``
                       naming an entry
malu_row_i             ``chain_row_t``, the row read
chain_o                ``mont_chain_status_t`` of the four slots
malu_chain_i           ``malu_chain_status_t`` of pri_malu
clear_o                a CLEAR was accepted
=====================  ======================================================

The chain types are listed below with their fields, most significant first.
Widths are in bits.

=======================  =========  ======  ======================================
Type                     Field      Bits    Meaning
=======================  =========  ======  ======================================
``chain_ref_t``          valid      1       the tag is live
                         tag        8       ``chain_tag_t``
``chain_word_t``         parity     1       XOR of the data bits
                         data       64      word
``chain_row_t``          [3:0]      4 x 65  ``chain_word_t`` of words 4r to 4r +
                                            3, element i word 4r + i
``chain_read_t``         valid      1       row requested
                         store      2       array slot, or ALU entry {owner,
                                            seq[0]} of the tag
                         row        4       row r (words 4r to 4r + 3)
``mont_chain_status_t``  last       4       slot k selects the last row of its
                                            product in this cycle
                         stored     4 x 9   ``chain_ref_t`` per slot
                         running    4 x 9   ``chain_ref_t`` per slot
                         waiting    4 x 9   ``chain_ref_t`` per slot
``malu_chain_status_t``  last       1       pri_malu selects the last row of a
                                            result in this cycle
                         last_tag   8       tag of that result
                         stored     4 x 9   ``chain_ref_t`` per entry index
                                            {owner, seq[0]}
                         running    9       ``chain_ref_t`` of the command running
                         waiting    9       ``chain_ref_t`` of the command waiting
=======================  =========  ======  ======================================

Every field of a status is driven from registers except ``last`` and
``last_tag``, which follow the result port of their cycle. Element k of an
array field belongs to slot or entry k. pri_malu reports an entry of its
store under the index {owner, seq[0]} of the result it holds and leaves the
other owner's two indices invalid.

10.5 Constant time
------------------

Which sources are chained is fixed by the step program, never found by
comparing addresses. In a ladder the secret bit drives ``pick``, and it
selects between the program's two candidates in one multiplexer stage, on
the candidate tags registered with the command. The launch waits for both
candidates, whichever is picked, so a consumer starts a fixed number of
cycles after the later of the two. Every chained row is read through the
same kind of row port and register, whether it comes from the own half, the
other half or pri_malu, and lands one cycle after it is read. Whether a
candidate's row is still on its result port or already in its store follows
from the program's schedule, not from the bit. Rows of stores never wait. Whether a row of
B and a row of C share a cycle depends only on the ``chain`` bits. Both halves
of a pair start together, and write-backs leave in the order of their last
selects. The cycles and the operand-memory traffic of a step therefore do
not depend on the bit.

10.6 Cycle accounts
-------------------

The account below follows one chained MC_MUL at s = 4 whose A is the result
of the product before it on the same slot and whose B comes from operand
memory. Cycle P is the cycle of the producer's last selected row, and the
half frees the context in the next cycle (section 8).

=========  ===================================================================
Cycle      Event
=========  ===================================================================
P          last row of the producer selected into its store, the consumer's
           launch decided and registered
P + 1      row 0 of A read from the store, row 0 of B requested from operand
           memory
P + 2      ``start_i``, row 0 of A on the half's load port
P + 3      row 0 of B on the half's load port, first block in the files
P + 41     the consumer's last row selected, 39 cycles after ``start_i``
=========  ===================================================================

The front end adds two cycles, from the producer's last select to the
consumer's ``start_i`` with its first row on the load port. The half takes
39 cycles from ``start_i``, with its first row in that cycle and the second
in the next, to its last select at s = 4 (section 4). The chained L_m sums to
41 and misses the budget of 40 by the cycle of the registered launch (section
3.3). The half engine of section 4 keeps a context busy through the cycle of
its done pulse, one cycle after the last select, so the launch comes a cycle
later than this account assumes, and the measured L_m is 46 (section 9).

The quotient loop per block runs inside the half and takes nothing from the
front end. Its account is that of section 4: 21 cycles at s = 8 against a
budget of 21, and 21 at s of 9 or more, at most 24 when the other context's
loop falls in the same cycles, against a budget of 24.

The ladder step at s = 16 runs one MC_PAIR on context 0 (p) and one on
context 1 (q), the q step started half a step after the p step. A step of
one context is launched in the cycle of the last select of its previous
step, which both halves reach in the same cycle because they run the same
pattern. Both B and C are chained, so the rows go in 1 + 4 + 3 = 8 cycles:
row 0 of B and C at S, rows 0 to 3 of A at S + 1 to S + 4 and rows 1 to 3 of
B and C at S + 5 to S + 7, with S = P + 2. A step of one context therefore
lasts two cycles of the front end and the half's latency at s = 16 with the
other context running beside it, and both ladders advance one step in that
time. A half issues 144 lane cycles a step for the two products (72 each,
with the top cycles of the last M*N pass on the tail adders). Section 4
estimates the step at 150 cycles, the budget, with each context leaving the
lanes about 22 cycles between its steps, which the other context fills, so
the extra front-end cycle is hidden as long as the other context has rows
ready. The half engine as built does not retire the last M*N pass on the
tail adders (section 4.10), and the step measures 161.9 cycles in the whole
array (section 9).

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
chained or not, is also written to operand memory behind the chain. With
every source chained and no grant refused, L_a at s = 4 is 2 cycles when the
producer is pri_malu and 3 when it is an array slot, for MA_ADD, MA_SUB,
MA_ADD_SUB and MA_SUB_SUB, against the budget of 7 of Primrose-PKA
Architecture, section 11. At s = 9 it is 6 and 7. These figures are measured
by the chain runs of ``make test-pri_malu``, which also measure a fused form
whose sources are all in operand memory at 7 cycles at s = 4, from acceptance
to done.

An ALU command carries the tag (``owner``, CP_ALU, ``seq``) of its result.
The command arbiter sets ``owner`` from its grant. Each owner keeps two
four-bit counters, one for its array commands (section 10.1) and one for its
ALU commands, and advances the ALU counter by one with every ALU command it
issues and with no other command. Consecutive ALU commands of an owner
therefore have consecutive ``seq`` values. Its sources have the type of an
array source, ``mont_src_t``: a chained source names two candidate producers
and a pick, and the pick (the secret bit in a ladder) selects between them in
one multiplexer stage on the candidate tags registered with the command.
``forward`` and ``half`` are zero, because the ALU has no address-compare
forwarding. Which sources are chained is fixed by the step program and never
found by comparing addresses. An issuer that does not chain leaves ``seq``
and every ``chain`` bit zero.

The ALU holds two commands, one running and one waiting behind it, or two
waiting. A command is accepted while an entry is free, and an entry is free
again in the cycle in which its command selects its final row, so the next
command of a chain is accepted in time to start in the cycle before the
result it names is selected. A waiting command reads its operand-memory sources only when it
starts, so the issuer's scoreboard holds back later writers of those
registers until ``read_pending_o`` of the ALU falls, as for an array slot.
``read_pending_o`` is high from the cycle after an acceptance while a command
waits or the read stage has not issued every group of a started command.
Both sequencers hold such writers until the command's done pulse, which
follows its last read, so they keep the rule without the output, and it is
left unconnected at the top level.

11.2 Launch, start and row ports
--------------------------------

A command whose sources are all in operand memory starts in the cycle it is
accepted when no command waits and the read stage is idle, and waits
otherwise. A waiting command classifies its candidates every cycle as
held, coming or naming no result, by the rules of section 10.2, from its own
status and from the array's ``chain_o`` registered for one cycle, of which
only ``last`` is taken from the current cycle. An array result is therefore
held from the cycle of its last select. An ALU result is held from the cycle
before its final select, when its final group has passed the ALU's tag
register. A command is checked from the cycle after its acceptance, so a
producer on the array must have been accepted by pri_mont in an earlier
cycle.

A waiting command whose sources are all chained starts in the cycle in which
every candidate of every chained source is held, if the read stage is idle.
A waiting command with a source in operand memory is launched in that cycle
and starts in the next, so the array's status never reaches an operand-memory
request in the cycle it changes. Neither starts before the read stage has
issued the last group of the command before it. The start waits for both
candidates of a source, whichever is picked, so the start cycle does not
depend on the pick.

Chained rows are requested from the ALU's tag register in the cycle after the
last memory read of their group, or after the start cycle of a group that
reads no memory source. A row of an array store is read through
``alu_read_i[j]`` (source j = a, b, c) from the store's flops. A row of the
ALU's own store is read from its flops, and a row of the named result that
its carry stage selects in that cycle is written through from the result
port. A row of another result selected into the same entry in that cycle is
not, so the read takes the old row from the flops, as the array's port does.
The three
sources of a fused form have a port each and are read in the same cycle.
Every chained row is registered and enters the sum stage in the next cycle
together with the memory rows of its group, which arrive two cycles after
their request. A chained row therefore takes the same time whichever store
it comes from.

The read stage serves one command at a time, one group a cycle. In each
group cycle it reads every chained row of the group at once, and each
operand-memory source of the group in a cycle of its own, so a group takes
max(1, m) cycles, where m is the number of sources read from operand memory.
The groups a command reads are listed below, with G = ceil(s / 4).

========================================  ==================================
Command                                   Groups read
========================================  ==================================
MA_ADD, MA_SUB, MA_ADD_SUB, MA_SUB_SUB    1 when G = 1, otherwise 2 G - 1
MA_HALVE                                  G + 1, the last one a flush group
MA_CMP, MA_ZERO, MA_COPY, MA_SELECT       G
MA_LOAD_MOD                               G
MA_IMM                                    G, reading nothing
========================================  ==================================

Memory reads have the ALU's operand-memory port ahead of its write queue,
which takes the banks that the read stage leaves free and drains at the
latest when a group waits for a free queue row, so a group is never delayed
by a write-back of the ALU. The next command starts at the earliest in the
cycle after the read stage has issued the last group of the command before
it. Chained commands of one
group whose candidates are held can therefore start in consecutive cycles,
and a command at s = 4 with two sources in operand memory holds the read
stage for two cycles. A command whose candidate is the ALU's own previous
result starts in the cycle before that result's final select.

Every row copied from a store is checked against its parity bit, and a
mismatch fails the job with ST_OPMEM_PARITY, as in the array. The ALU reads
its modulus from its own copy, loaded by MA_LOAD_MOD once per context, one
cycle ahead of the row, so a chained command reads nothing but its operands.

11.3 Result store
-----------------

The ALU store has two entries of 16 words, each with a tag and a valid bit,
and 16 words is the one limit of a chained ALU result. The entry of a result
is bit 0 of its ``seq``, so results alternate between the entries and a
consumer knows the entry from the tag. The carry stage writes each selected
row into the entry and into the write queue of four rows in the same cycle,
with the parity bit of each word formed from the selected word and words
beyond s written as zero. The entry's valid bit clears when the first row of
a result is selected into it. The tag becomes valid, and ``last`` is
announced with it, in the cycle of the final row in time, which is the row
selected last and not the top group. A modular command of more than one
group selects its top group (the group whose borrow picks the candidate) in
the first pass and groups 0 to G - 2 in the second, so its final row is group
G - 2 of the second pass. A command whose result is not stored (MA_LOAD_MOD,
MA_CMP, MA_ZERO and every command above 16 words) empties the entry of its
``seq`` at its final row, so an entry holds only the result of the owner's
last or last but one ALU command and a tag never names a result 16 commands
old. A result can be copied from the cycle after its last select up to and
including the cycle in which the first row of the owner's second ALU command
after it is selected, by the array and by the ALU alike, and the issuer must
start every consumer of a result so that its copy ends by then (rule 2 of
section 10.3, assertion ``MaluStoreLive``). The start of every job empties
both entries, as a CLEAR and a halt do, so the ALU counters start at zero
with every job and a job never finds a result of the job before it. A
candidate that matches both a stored tag and the tag of a running or waiting
command names no single result and is a fault (section 10.1). The done pulse
of an ALU command follows the write of its last row to operand memory.

The carry stage never waits. The read stage issues the last read of a group
that writes only while the write queue has a row for it, so the queue never
overflows, and every group is selected three cycles after its issue. When the
array holds the banks, the rows wait in the queue and the read stage waits
before it issues a group, so a refused grant moves a later start, never a
select. An ALU result is held only once its final group has been issued and
has left the tag register, so its final select is certain to come in the next
cycle.

Only one owner issues ALU commands in a job, because the inversion service
of pri_mexp uses no ALU command while pri_ecc runs, so the alternation holds
for every program. The ALU commands of RSA_CRT and DH above 16 words take
their ALU sources from operand memory after the producer's done. The array
stores hold 64 words, so the ALU chains array results at every s.

The ALU reports ``malu_chain_i`` to the array from registers: the stored tag
of each of its two entries, under the index {owner, ``seq[0]``} of the tag it
holds, with the other owner's two indices invalid, the tag of its older
command as ``running`` and of its younger one as ``waiting``, whether each
has started or not, and ``last`` with the tag of the result whose last row
is selected in the cycle. The array's row port ``malu_read_o`` reads entry
``store[0]`` of its index from the flops of the store. Every candidate is
compared with the whole tag, owner included, so a result of one owner never
matches a tag of the other.

A modular command of more than one group rereads every chained source in its
second pass from the producer's store, so its copy ends with its last
second-pass read, and the producer's next result must not be selected
before then.

11.4 L_a inside a chain
-----------------------

L_a is counted like L_m in section 10.6, from the producer's last selected
row (cycle P) to the ALU's own last selected row. The accounts below are for
s = 4, one row, with every source chained. They hold for MA_ADD, MA_SUB and
the fused forms MA_ADD_SUB and MA_SUB_SUB, whose three rows arrive in the
same cycle. The first is for a producer on pri_malu.

=========  ===================================================================
Cycle      Event
=========  ===================================================================
P - 1      final row of the producer in the sum stage, the consumer started
P          final row of the producer selected, row 0 of every chained source
           read from the tag register and written through from the carry
           stage, modulus row read from the ALU's copy
P + 1      sum stage: carry-save levels and chunk sums for both carry-ins
P + 2      carry stage: chunk prefix, candidate pick, row selected into the
           ALU store and the write queue
=========  ===================================================================

The second is for a producer on an array slot, whose store is read from its
flops from the cycle after the select.

=========  ===================================================================
Cycle      Event
=========  ===================================================================
P          last row of the producer selected (``last`` of ``chain_o``), the
           consumer started
P + 1      row 0 of every chained source read through ``alu_read_i``,
           modulus row read
P + 2      sum stage
P + 3      carry stage, row selected
=========  ===================================================================

L_a is therefore 2 cycles at s = 4 from an ALU result and 3 from an array
result, against the budget of 7 of Primrose-PKA Architecture, section 11. A
source in operand memory adds one cycle at s = 4, because the command is
launched from a register and its memory row arrives two cycles after the
request. With G = ceil(s / 4) rows and G of two or more, the first pass reads
one row a cycle and selects the top row two cycles after its read, and the
second pass rereads the lower rows and selects the last of them 2 G cycles
after P, so L_a is 2 G from an ALU result (4 at s = 6, P-384, and 6 at s = 9,
P-521) and 2 G + 1 from an array result. The chain runs of ``make test-
pri_malu`` measure these figures for every modular form at s = 3, 4, 6, 9, 12
and 16. With b in operand memory they measure 3 cycles at s = 4 and 8 at s =
9.

11.5 Checks, faults and clearing
--------------------------------

A chained candidate that names no result (section 10.2) drops the command,
which writes nothing and pulses no done, and ``fault_o`` pulses with
ST_SLOT_OWNER in the cycle after the check, as in the array. A producer
dropped by a fault fails the job in the same way, and the halt that follows
empties every waiting command, so no command waits for a result that will
not come. A candidate CP_ALU on a command above 16 words, of the ALU or of
the array, names no result and is dropped with the same fault, and so is a
chained MA_LOAD_MOD source. A chained row read after the tag it copies has
left its store (the producer selected the first row of its next result
before the copy ended) fails the job with ST_SLOT_OWNER, so a broken rule 2
never gives a wrong operand. Assertion ``MaluStoreLiveRead`` fires when the
array reads an entry that is taking its next result.

The ALU's check commands never take chained sources. Every result that
leaves the engine enters its checks (the verify-after-sign of RSA_CRT, the
below-modulus compares, the DH release check, the curve rechecks and the
all-zero X25519 test) from operand memory after its write-back, so a flip
between the chain and the write-back is caught. The write requests carry the
parity formed at the carry stage in ``wparity``, and operand memory stores it
as given, as it does for the array (section 5.3), so a word flipped between
the carry stage and the bank is caught when it is read.

A CLEAR empties the ALU's waiting commands and both store entries without a
fault and without a done. pri_mont tells pri_malu of it by its clear output
in the cycle it accepts MC_CLEAR. pri_mexp issues MC_CLEAR only at the end of
a job, when no ALU command of either owner is held, so no ALU command is cut
and no issuer waits for a done that a CLEAR dropped (assertion
``MaluClearQuiet`` fires when a CLEAR finds a started command still reading).
The end of compute waits until every ALU write-back is done, because
``idle_o`` stays low while the write queue holds a row.

A halt drops the waiting and the running commands and every write-back in
the ALU's write queue in the cycle ``halt_i`` is seen, empties the store, and
the ALU issues no write request from that cycle on. Nothing of a failed job
is therefore written after the window is zeroized.
