=======================================
Primrose-PKA interface specification
=======================================

1 Design
========

Primrose-PKA is a public-key offload engine with one clock (``clk_i``) and
one active-low asynchronous reset (``rst_ni``). Software places 64-byte
descriptors in submission rings in host memory and writes a doorbell
register. The engine reads each descriptor and its operands through a
128-bit AXI4 manager, runs the operation on an internal Montgomery array,
writes the result as a big-endian octet string and then writes a 16-byte
completion record to the ring's completion ring. Private keys enter only
through the key-load port and are held in sixteen key slots. Random words
enter through the entropy port.

There are eight rings. Jobs from all rings share one pipeline of three
stages (load, compute, store). One job computes while the next one loads,
and completions of one ring are written in submission order.

This configuration builds RSA_PUB, RSA_CRT, DH, MOD_MUL, MOD_EXP, MOD_INV
and MOD_RED (section 7) and the curve operations ECDSA_SIGN, ECDSA_VERIFY,
ECDH and X25519 (section 9).

All multi-byte fields in host memory are little-endian unless the text says
otherwise. Operands and results are big-endian octet strings as in PKCS #1 and SEC 1.

2 Ports
=======

2.1 Clock, reset and interrupts
-------------------------------

The following table lists the clock, reset and interrupt pins.

================  =====  =====  ====================================================
Signal            Dir    Width  Meaning
================  =====  =====  ====================================================
``clk_i``         in     1      Clock, 480 MHz. All ports are synchronous to it.
``rst_ni``        in     1      Reset, active low. Asserted asynchronously and
                                released synchronously to ``clk_i``.
``irq_ring_o``    out    8      Ring completion interrupts, level, active high.
``irq_error_o``   out    1      Error interrupt, level, active high.
================  =====  =====  ====================================================

2.2 Register port
-----------------

The register port is an AXI4-Lite subordinate with 32-bit data and a 12-bit
byte address. Its signals are listed below.

====================  =====  =====  ===============================================
Signal                Dir    Width  Meaning
====================  =====  =====  ===============================================
``s_axil_awvalid``    in     1      Write address valid
``s_axil_awready``    out    1      Write address ready
``s_axil_awaddr``     in     12     Write byte address
``s_axil_awprot``     in     3      Ignored
``s_axil_wvalid``     in     1      Write data valid
``s_axil_wready``     out    1      Write data ready
``s_axil_wdata``      in     32     Write data
``s_axil_wstrb``      in     4      Byte strobes. Only 4'hF is accepted.
``s_axil_bvalid``     out    1      Write response valid
``s_axil_bready``     in     1      Write response ready
``s_axil_bresp``      out    2      OKAY (2'b00) or SLVERR (2'b10)
``s_axil_arvalid``    in     1      Read address valid
``s_axil_arready``    out    1      Read address ready
``s_axil_araddr``     in     12     Read byte address
``s_axil_arprot``     in     3      Ignored
``s_axil_rvalid``     out    1      Read data valid
``s_axil_rready``     in     1      Read data ready
``s_axil_rdata``      out    32     Read data
``s_axil_rresp``      out    2      OKAY (2'b00) or SLVERR (2'b10)
====================  =====  =====  ===============================================

The write address and write data channels are independent, and either may
arrive first. One write and one read are in progress at a time, and a read
may proceed while a write is in progress. Every channel may be held off by
backpressure. An access whose address bits 1:0 are not zero answers SLVERR
and changes nothing, and such a read returns 0.

2.3 Memory port
---------------

The memory port is an AXI4 manager with 128-bit data and 64-bit addresses.
Its signals are listed below.

====================  =====  =====  ===============================================
Signal                Dir    Width  Meaning
====================  =====  =====  ===============================================
``m_axi_awvalid``     out    1      Write address valid
``m_axi_awready``     in     1      Write address ready
``m_axi_awid``        out    4      Always 0
``m_axi_awaddr``      out    64     Write address, 16-byte aligned
``m_axi_awlen``       out    8      Beats minus one, 0 to 15
``m_axi_awsize``      out    3      Always 3'b100 (16 bytes)
``m_axi_awburst``     out    2      Always 2'b01 (INCR)
``m_axi_awcache``     out    4      Always 4'b0011
``m_axi_awprot``      out    3      Always 3'b000
``m_axi_wvalid``      out    1      Write data valid
``m_axi_wready``      in     1      Write data ready
``m_axi_wdata``       out    128    Write data, byte i in bits 8i+7:8i
``m_axi_wstrb``       out    16     Byte strobes
``m_axi_wlast``       out    1      Last beat of a burst
``m_axi_bvalid``      in     1      Write response valid
``m_axi_bready``      out    1      Write response ready
``m_axi_bid``         in     4      Write response ID, expected 0
``m_axi_bresp``       in     2      OKAY, EXOKAY, SLVERR or DECERR
``m_axi_arvalid``     out    1      Read address valid
``m_axi_arready``     in     1      Read address ready
``m_axi_arid``        out    4      Always 0
``m_axi_araddr``      out    64     Read address, 16-byte aligned
``m_axi_arlen``       out    8      Beats minus one, 0 to 15
``m_axi_arsize``      out    3      Always 3'b100 (16 bytes)
``m_axi_arburst``     out    2      Always 2'b01 (INCR)
``m_axi_arcache``     out    4      Always 4'b0011
``m_axi_arprot``      out    3      Always 3'b000
``m_axi_rvalid``      in     1      Read data valid
``m_axi_rready``      out    1      Read data ready
``m_axi_rid``         in     4      Read data ID, expected 0
``m_axi_rdata``       in     128    Read data, byte i in bits 8i+7:8i
``m_axi_rresp``       in     2      OKAY, EXOKAY, SLVERR or DECERR
``m_axi_rlast``       in     1      Last beat of a burst
====================  =====  =====  ===============================================

Every burst is INCR with 1 to 16 beats of 16 bytes and never crosses a
4 KiB boundary. Up to eight read bursts and four write bursts are
outstanding. All IDs are 0, so responses must return in issue order. A
write whose first or last beat is partial uses byte strobes, and bytes
outside the target range are never written. SLVERR and DECERR are both
treated as an error. EXOKAY is treated as OKAY. The engine takes at most one
read beat per cycle, and m_axi_rready can be low in any cycle, for example
while operand memory serves the compute stage.

The engine reads descriptors, operands and nothing else. It writes results
and completion records and nothing else.

2.4 Key-load port
-----------------

The key-load port carries key material from the chip's root of trust. Its
signals are listed below.

================  =====  =====  ======================================================
Signal            Dir    Width  Meaning
================  =====  =====  ======================================================
``key_valid_i``   in     1      Beat valid
``key_ready_o``   out    1      Beat accepted when high with ``key_valid_i``
``key_data_i``    in     64     Header or data word
``key_slot_i``    in     4      Target slot, sampled on the header beat
``key_last_i``    in     1      Marks the final beat of a load
================  =====  =====  ======================================================

The protocol is given in section 10.

2.5 Entropy port
----------------

The entropy port carries random words from a conditioned source. Its signals
are listed below.

======================  =====  =====  ================================================
Signal                  Dir    Width  Meaning
======================  =====  =====  ================================================
``ent_valid_i``         in     1      Word valid
``ent_ready_o``         out    1      Word accepted when high with ``ent_valid_i``
``ent_data_i``          in     64     Random word
``ent_health_fail_i``   in     1      The source's health test failed for this word
======================  =====  =====  ================================================

Accepted words enter a pool of 32 words together with their health flag.
``ent_ready_o`` is high when the engine is out of reset, STATUS.READY is set
and the pool is not full. A job that uses random words takes them from the
pool during its load stage and fails with ST_ENTROPY if any of them carried
the health flag. RSA_CRT takes two words and DH one (section 7.6), and the
curve operations take the counts of section 9.3. The other built operations
take none. The pool hands out words in the order they were accepted, so word
0 of a job is the oldest word in the pool. A job that passes validation
takes its words at the start of its load stage, whatever happens later in
the load, and a job that fails validation takes none. A job aborted in the
first cycles of its load stage may or may not have taken its words.

2.6 Handshake rules
-------------------

On every valid/ready pair, valid does not depend on ready, and the payload is
held stable while valid is high and ready is low. The same is required of
the host on the inputs. Ready may fall in any cycle, and a beat transfers
only in a cycle where both are high.

3 Registers
===========

3.1 Access rules
----------------

Registers are 32 bits wide at 4-byte aligned offsets. The following rules
apply to every access:

* A read or write of an offset that the map does not list answers SLVERR.
  Such a read returns 0.
* A write with a strobe other than 4'hF answers SLVERR and changes nothing.
* A write to a read-only register answers OKAY and changes nothing.
* Bits not listed read as zero and ignore writes.
* A write takes effect in the cycle in which its s_axil_bvalid rises. A read
  returns the value held in the cycle before its s_axil_rvalid rises, so a
  read whose rvalid rises no later than the write's bvalid returns the value
  from before the write.

3.2 Global registers
--------------------

The global registers are listed below. Access RW is read-write, RO read-only,
WO write-only (reads return 0 with OKAY) and W1C write one to clear.

=================  ===========  ======  ============  ===========================================
Name               Offset       Access  Reset         Fields
=================  ===========  ======  ============  ===========================================
ID                 0x000        RO      0x50524B41    Block identifier
VERSION            0x004        RO      0x00010000    Version 1.0
STATUS             0x008        RO      0             0 READY, 1 ALARM
IRQ_STATUS         0x010        W1C     0             7:0 RING, 8 JOB_FAULT, 9 KEY_LOAD_ERROR,
                                                      10 ALARM
IRQ_ENABLE         0x014        RW      0             Same bits as IRQ_STATUS
WATCHDOG           0x018        RW      0             31:0 job cycle limit, 0 disables
WIDTH              0x01C        RW      6             2:0 exponent window width
SLOT_STATUS        0x020        RO      0             15:0 bit k set when slot k is loaded
SLOT_CLEAR         0x024        WO      0             15:0 write 1 to clear slot k
ERR_INFO           0x028        RO      0             7:0 STATUS, 10:8 RING, 11 RECORD_FAILED,
                                                      27:16 INDEX, 31 VALID
ERR_COUNT          0x02C        RW      0             31:0 error events, saturating
KEY_STATUS         0x030        RW      0             7:0 key-load errors, saturating
SLOT_GRANT[k]      0x040 + 4k   RW      0             7:0 rings that may use slot k
=================  ===========  ======  ============  ===========================================

Field behaviour is as follows.

* STATUS.READY is set when the reset sweeps of operand memory and the key
  slots have finished (section 13). STATUS.ALARM is set when a state
  mismatch is detected and stays set until reset.
* WIDTH holds the value written. Its use is described in sections 7.4 and 9.4.
* A write of any value to ERR_COUNT or KEY_STATUS clears it. ERR_COUNT
  stops at 0xFFFFFFFF and KEY_STATUS at 0xFF.
* ERR_INFO holds the most recent error event and keeps it until the next
  one or a reset. VALID is set by the first event after reset.
* SLOT_GRANT[k] bit r allows ring r to use slot k.

3.3 Ring registers
------------------

Ring r has a block of registers at 0x100 + 0x40 * r. The offsets below are
relative to that base. Offsets 0x30 to 0x3C of each block are not mapped.

==============  =======  ======  =====  =================================================
Name            Offset   Access  Reset  Fields
==============  =======  ======  =====  =================================================
SQ_BASE_LO      0x00     RW      0      31:6 submission ring base, bits 5:0 read 0
SQ_BASE_HI      0x04     RW      0      31:0 submission ring base bits 63:32
CQ_BASE_LO      0x08     RW      0      31:6 completion ring base, bits 5:0 read 0
CQ_BASE_HI      0x0C     RW      0      31:0 completion ring base bits 63:32
SIZE            0x10     RW      2      3:0 log2 of the entry count
CTRL            0x14     RW      0      0 ENABLE, 1 ABORT, 2 RESET_INDEX
WEIGHT          0x18     RW      1      7:0 consecutive jobs per turn
SQ_TAIL         0x1C     RW      0      11:0 submission tail (doorbell)
SQ_HEAD         0x20     RO      0      11:0 submission head
CQ_TAIL         0x24     RO      0      11:0 completion tail
CQ_HEAD         0x28     RW      0      11:0 completion head
STATUS          0x2C     RO      0x8    0 ENABLED, 1 STOPPED, 2 BUSY, 3 PHASE
==============  =======  ======  =====  =================================================

Field behaviour is as follows.

* SIZE takes values from 2 to 12. The whole value written is clamped, so a
  value below 2 stores 2 and a value above 12 stores 12. A write while
  CTRL.ENABLE is set is ignored.
* CTRL.ENABLE holds the value written. Writing CTRL with ENABLE set clears
  STOPPED. ABORT and RESET_INDEX act when written as 1 and read as 0.
* RESET_INDEX acts only while ENABLE is clear and BUSY is clear, and is
  ignored otherwise. It zeroes SQ_TAIL, SQ_HEAD, CQ_TAIL and CQ_HEAD and
  sets PHASE.
* SQ_TAIL and CQ_HEAD store the value written ANDed with 2^SIZE - 1.
* A WEIGHT of 0 counts as 1.
* STATUS.ENABLED mirrors CTRL.ENABLE. STOPPED is set by an abort.
  BUSY is set while a descriptor read, a job or a completion write of the
  ring is in progress. A descriptor that was read ahead and waits to start
  does not set BUSY. PHASE is the value written into the next record. It
  resets to 1, so the reset value of STATUS is 0x8.

4 Rings
=======

4.1 Submission ring
-------------------

A ring of 2^SIZE entries starts at SQ_BASE, entry i at SQ_BASE + 64 * i.
Software writes descriptors at SQ_TAIL and then writes the new tail to
SQ_TAIL. The ring is empty when SQ_HEAD equals SQ_TAIL, so it holds at most
2^SIZE - 1 pending descriptors. The engine reads an entry only after the
doorbell covers it and may read it at any time from then until the job
enters its load stage. SQ_HEAD advances by one when a job enters its load
stage, and software may reuse the entry once SQ_HEAD has passed it.

While a ring is enabled and not stopped, the engine reads up to two
descriptors ahead of the job pipeline. Each descriptor is read as one burst
of four beats.

4.2 Completion ring
-------------------

A completion ring of 2^SIZE entries of 16 bytes starts at CQ_BASE, entry i at
CQ_BASE + 16 * i. The engine writes the record of each job at CQ_TAIL and then
advances CQ_TAIL. Software reads records at CQ_HEAD and writes the new head
to CQ_HEAD. The engine keeps at most 2^SIZE - 1 records written and not
consumed, counting jobs in flight, and a ring with no free entry starts no
job.

The record's phase bit is the ring's PHASE when the record is written. PHASE
is 1 after reset and after RESET_INDEX and toggles each time CQ_TAIL wraps to
0, so software that zeroes the completion ring sees new records by their
phase bit.

The record is written only after every write response of the job's result
has returned. A record whose write answers SLVERR or DECERR is counted as
written. CQ_TAIL advances and the ring interrupt is raised as usual, and the
error is logged with RECORD_FAILED set (section 11).

4.3 Scheduling
--------------

A ring is eligible to start a job when it is enabled, not stopped, has a
descriptor read ahead, has a free completion entry and, for an operation that
takes random words, the pool holds enough words. Eligible rings are served in
weighted round-robin order. After reset the pointer is on ring 0. The ring
under the pointer starts up to WEIGHT jobs in a row before the pointer moves
to the next ring, and rings that are not eligible are skipped.

A ring lacks only random words when it would be eligible but for the words
its job takes. The pool is held for one such ring at a time, whatever the
pointer and the weights. When the pool is not held and one or more rings lack
only random words, it is held for the first of them in ring order after the
ring that held it last (ring 0 after reset). The holding ring keeps the pool
until its job starts or the ring is disabled or aborted. While the pool is
held, only the holding ring takes random words, and jobs of other rings that
take no random words go on. A ring that lacks only random words therefore
holds the pool after at most seven holds of other rings, each of which lasts
until the words of one job (at most 11) are in the pool and that job starts.

A descriptor that fails a check of steps 1 to 7 of section 8.2 needs no
random words to start. One that fails only a slot check waits for the words
of its opcode and curve.

Apart from the pool hold of a descriptor that fails only a slot check, a
failing or stopped ring does not delay the jobs of any other ring, except
that an abort taking effect in the cycle in which the scheduler picks the
ring's job cancels that pick, and no ring starts a job in that cycle.

4.4 Enable, disable and abort
-----------------------------

A ring starts fetching when CTRL is written with ENABLE set. Clearing ENABLE
stops new jobs from starting. Jobs already in the pipeline finish normally,
and descriptors read ahead are dropped and read again after the ring is
enabled. BUSY falls when the last of them has written its record.

Writing CTRL with ABORT set stops the ring at once and sets STOPPED. The
effect on each of the ring's jobs depends on its stage:

* Descriptors read ahead are dropped. SQ_HEAD is not moved, so they are read
  again when the ring is restarted.
* A job in the load or compute stage, or one that has left the load stage
  and waits for the compute stage, ends with ST_ABORTED and writes no
  result. Its operand reads are drained and discarded. The compute cycles
  recorded for a job aborted in compute are given in section 12.
* A job that has left the compute stage, whether it waits for the store
  stage or is in it, completes normally.

A job whose status was already decided before the abort (for example a job
that failed validation and waits to write its record) keeps that status.
Writing CTRL with ENABLE set (and ABORT clear) restarts the ring. A write
with both ENABLE and ABORT set aborts the ring and leaves it stopped.

Software must change SIZE only while the ring is disabled and must write
RESET_INDEX after changing it.

5 Descriptor
============

A descriptor is 64 bytes, eight little-endian 64-bit words. Its fields are
listed below.

======  =======  =================  ==================================================
Word    Bits     Field              Meaning
======  =======  =================  ==================================================
0       7:0      opcode             Operation (section 7)
0       11:8     slot               Key slot, 0 when the opcode uses none
0       15:12    curve              Curve, 0 when the opcode uses none
0       28:16    size_bits          Modulus or field size in bits
0       31:29    reserved           Must be zero
0       63:32    tag                Copied into the completion record
1       63:0     in0_addr           Address of input 0
2       31:0     in0_len            Length of input 0 in bytes
2       63:32    in1_len            Length of input 1 in bytes
3       63:0     in1_addr           Address of input 1
4       63:0     in2_addr           Address of input 2
5       31:0     in2_len            Length of input 2 in bytes
5       63:32    result_len         Length of the result buffer in bytes
6       63:0     result_addr        Address of the result buffer
7       63:0     reserved           Must be zero
======  =======  =================  ==================================================

Every input and result address must be 16-byte aligned. The address and
length of an input that the opcode does not read must be zero.

6 Completion record
===================

A completion record is 16 bytes. Its fields are listed below.

======  =====  ====================================================================
Bytes   Bits   Field
======  =====  ====================================================================
0..3    31:0   tag from the descriptor, 0 after a descriptor read error
4..5    15:0   descriptor index in the submission ring, bits 15:12 zero
6       7:0    status (section 8)
7       0      phase
7       7:1    zero
8..11   31:0   compute cycles, 0 when the job did not enter the compute stage
12      7:0    ring number
13..15         zero
======  =====  ====================================================================

Compute cycles count from the cycle the job enters the compute stage to the
cycle the compute stage reports its status.

7 Operations
============

7.1 Built operations
--------------------

The public operations built in this configuration are listed below. All
take a modulus N in input 0, use no key slot and no curve, and write one
result of ceil(size_bits / 8) bytes. The private-key operations RSA_CRT and
DH are described in section 7.6 and the curve operations in section 9.

==========  ======  =============  ===========  ===============  ==================
Opcode      Code    Sizes (bits)   Input 1      Input 2          Result
==========  ======  =============  ===========  ===============  ==================
RSA_PUB     0x01    1,024..4,096   m, below N   e, nonzero       m^e mod N
MOD_MUL     0x20    129..4,096     a, below N   b, below N       a * b mod N
MOD_EXP     0x21    129..4,096     a, below N   e, nonzero       a^e mod N
MOD_INV     0x22    129..4,096     a, nonzero   unused           a^(N-2) mod N
                                   and below N
MOD_RED     0x23    129..4,096     x            unused           x mod N
==========  ======  =============  ===========  ===============  ==================

N must be odd and have exactly size_bits significant bits. The exponent e
may be any nonzero value of up to size_bits bits, including values not below
N. MOD_INV returns a^(N-2) mod N, which is the inverse of a when N is prime.
The engine does not test N for primality. MOD_RED takes x of up to
2 * size_bits bits. 0^e is 0 for any nonzero e.

7.2 Input fields
----------------

Each input is read from its address as an octet string of its length, most
significant byte first. Leading zero bytes are stripped, and an empty string
is the value zero. The table below gives the limits of each input field.

=======================  ==================  ===============================
Input                    Length limit        Significant bits at most
=======================  ==================  ===============================
in0, in1, in2            512 bytes           size_bits
in1 of MOD_RED           1,024 bytes         2 * size_bits
=======================  ==================  ===============================

A length above its limit fails validation with ST_OPERAND_LONG even when the
extra bytes are zero. A value with more significant bits than its field
fails the load with ST_OPERAND_LONG. Operand reads cover the 16-byte beats
from the input address to the last byte of the input and no others.

7.3 Result
----------

The result is written to result_addr as I2OSP(value, ceil(size_bits / 8)),
most significant byte first. result_len must be at least that length. Bytes
of the buffer beyond it are not written. The result is written only after every check of the
job has passed, and only a job that completes with ST_OK leaves it in host
memory (section 8.3).

7.4 Exponent window width
-------------------------

RSA_PUB, MOD_EXP and MOD_INV use a sliding window over the exponent with a
table of 2^(w-1) odd powers. The verify-after-sign of RSA_CRT does not use
WIDTH, because it runs a ladder of fixed length (section 7.6). The width of
a job is

   w = min(WIDTH clamped to 2..6, size limit, length limit).

The job takes WIDTH once, in its load stage (section 15), and applies the
size limit there. The size limit is the largest width whose table fits in
the job's window of 1,024 words beside the eight fixed regions. With
s = max(3, ceil(size_bits / 64)) words per operand and pad4(s) = s rounded
up to a multiple of four, it is the largest w with
(8 + 2^(w-1)) * pad4(s) <= 1,024. The resulting limits are listed below.

==================  ===========  ===================
size_bits           s            Size limit
==================  ===========  ===================
129..1,536          3..24        6
1,537..2,560        25..40       5
2,561..4,096        41..64       4
==================  ===========  ===================

The compute stage applies the length limit to that width and never reads
WIDTH again. Let b = floor(log2 E) + 1 be the significant bits of the value
E of the exponent that the job scans (e for RSA_PUB and MOD_EXP, N - 2 for
MOD_INV), so neither the input's length nor leading zero bits count. For
MOD_INV, b equals size_bits except for N = 2^(size_bits - 1) + 1, where it is
one less. The length limit is listed below. A width-w
window spends 2^(w-1) products on the table and, for a random exponent,
about b / (w + 1) multiplies on the exponent, so each row starts at
b = w (w + 1) 2^(w-2), the length from which its width costs no more
products on average than the width below it. An exponent with a dense bit
pattern can cost a few products more than at the next width.

==================  ===================
Exponent bits b     Length limit
==================  ===================
0..23               2
24..79              3
80..239             4
240..671            5
672 and more        6
==================  ===================

An exponent of 65,537 (b = 17) therefore takes w = 2 whatever WIDTH holds.
The length limit applies to these three opcodes only. ECDSA_VERIFY takes its
width by section 9.4 and the inversion service uses a width of 3. The width
changes the compute cycle count only. Results do not depend on it.

The products of an exponentiation are chained (Primrose-PKA Montgomery
Array, section 10). Every table product after the first, every squaring and
multiply of the window whose accumulator is the product before it, and
every squaring of R^2 mod N after the first names the product before it on
slot 0 by its tag. It is offered once that product has launched and every
earlier product has its done pulse, and it starts with the last select of
that product. An operand that the sequence wrote itself (a table entry, or
the accumulator taken from the table by the first window) is read from
operand memory after the done pulse of its writer. The exit product follows
the last window in the same way, and the range compare waits for the done
pulse of the exit product.

7.5 Operand window regions
--------------------------

Each job runs in one of two operand-memory windows of 1,024 words. The
regions of the public operations are given here and those of RSA_CRT and DH
in section 7.7. Region k
of the window starts at word k * pad4(s) and is pad4(s) words long, except the
table, which holds 2^(w-1) entries of pad4(s) words. The regions are listed
below.

======  ========  ===========================================================
Index   Region    Contents
======  ========  ===========================================================
0       RG_N      N (input 0)
1       RG_A      input 1: m, a, or the low words of x
2       RG_B      input 2: e or b, the high words of x for MOD_RED
3       RG_R2     R^2 mod N, with R = 2^(64s)
4       RG_ACC    accumulator
5       RG_TMP    scratch
6       RG_RES    result, read by the store stage
7       RG_ONE    Montgomery form of one, and scratch
8       RG_TABLE  odd powers x, x^3, ... (RSA_PUB, MOD_EXP and MOD_INV)
======  ========  ===========================================================

The MOD_RED input x is 2s words long and is placed from the start of RG_A,
so it occupies RG_A and the low words of RG_B, which MOD_RED does not
otherwise use. MOD_MUL and MOD_RED do not use RG_TABLE. Words of a region
beyond the operand length are zero after the load. A job's window is
zeroized after its record is written, so no operand or result word is left
behind for the next job.

7.6 Private-key operations
--------------------------

RSA_CRT and DH take their key from a key slot (section 10) and read input 0
only. Input 1, input 2 and the curve field must be zero. The slot must be
loaded, granted to the ring and hold a key of the type in the table below
whose size_bits equals the descriptor's, otherwise validation fails with
ST_SLOT_EMPTY, ST_SLOT_UNGRANTED or ST_SLOT_TYPE (section 8.2). The
operations are listed below.

==========  ======  =============  ========  ==========  ============  ===================
Opcode      Code    Sizes (bits)   Slot      Input 0     Random words  Result
==========  ======  =============  ========  ==========  ============  ===================
RSA_CRT     0x02    1,024..4,096   RSA_CRT   m, below N  2             s, the signature
DH          0x03    1,024..4,096   DH        g, below p  1             g^x mod p
==========  ======  =============  ========  ==========  ============  ===================

Input 0 holds at most size_bits significant bits (section 7.2). The result
is written as I2OSP(value, ceil(size_bits / 8)) as in section 7.3.

Each job takes its random words from the pool during its load stage. They
are read as unsigned 64-bit integers r_p and r_q for RSA_CRT (words 0 and
1) and r for DH. With the key components of section 10.2, the exponents are
blinded as follows.

=========  ========================  ===========================================
Opcode     Blinded exponent          Ladder steps
=========  ========================  ===========================================
RSA_CRT    dp' = dp + r_p (p - 1)    64 sp + 65 for each prime,
           dq' = dq + r_q (q - 1)    sp = ceil(ceil(size_bits / 2) / 64)
DH         x' = x + r (p - 1)        64 sn + 65, sn = ceil(size_bits / 64)
=========  ========================  ===========================================

A blinded exponent is below 2^(64 sp + 64), or 2^(64 sn + 64) for DH. The
exponentiations are Montgomery ladders that run exactly the number of steps
in the table, one step for each bit position of the blinded exponent from
the top position down to bit 0, whatever the values of the key, the input and
the random words. Both values of every bit take the same steps.

An RSA_CRT job computes the following, with all values as unsigned integers
and p, q, dp, dq, qinv, N and e taken from the slot.

1. s_p = m^dp' mod p and s_q = m^dq' mod q.
2. h = qinv (s_p - s_q) mod p, where s_q is first reduced modulo p.
3. s = (s_q + h q) mod N.
4. Release checks, in this order: s must be below N, otherwise the job fails
   with ST_RESULT_RANGE, and s^e mod N must equal m, otherwise it fails with
   ST_VERIFY_FAIL. Either failure writes no result bytes.

The result is s. When p and q are primes with N = p q, and dp, dq and qinv
are the CRT components of a private exponent d, s = m^d mod N and the
verify passes. p may be below q or above it. The engine does not test p, q
or N for primality or for N = p q. A key that is not consistent gives a
result that fails the verify in almost every case, and the result is then not
released.

A DH job computes the ladder registers R0 = g^x' mod p and R1 = g^(x' + 1)
mod p. Before release R1 must equal g R0 mod p, otherwise the job fails with
ST_VERIFY_FAIL, and R0 must be below p, otherwise it fails with
ST_RESULT_RANGE. The result is R0, which is g^x mod p when p is prime. The
range check comes first when both fail.

Every ladder step is one MC_PAIR whose shared multiplicand is R_b, the
register selected by the step's bit b. Half 0 computes R_b R_(1-b) and half 1
computes R_b^2, so a step gives both new registers at once. The step form
depends on the job and the size, as listed below.

=========================  ==========  =====================================
Job                        Prime size  Steps
=========================  ==========  =====================================
RSA_CRT, 1,024..2,048      s_p <= 16   p on context 0 and q on context 1,
                                       side by side, q a fixed D cycles
                                       behind p
RSA_CRT, 2,049..4,096      s_p > 16    p, then q, both on context 0
DH                         any         one ladder on context 0
=========================  ==========  =====================================

The first step of each ladder reads its three sources from the entry
registers in operand memory, and every later step is chained on the step
before it as described below. Both halves of a pair start together and end
in the same cycle, so the cycles of every step and its operand-memory
traffic depend only on the size. The exponent words are read by pri_recode
at fixed steps.

With p and q side by side, the first step of the q ladder is offered
exactly D = 8 (s_p - 8) cycles after the first step of the p ladder is
accepted, which is 64 cycles at s_p = 16 and 0 up to s_p = 8, where the
steps are bound by latency and gain nothing from the offset. Every later step
of either ladder follows its own step before, so the step boundaries of the
two contexts fall apart and the lanes of a half are less often idle at both
boundaries at once. Both ladders run the same number of steps.

The ladder steps are chained (Primrose-PKA Architecture, section 5,
Dependent products). Step k + 1 is offered once the waiting places of its
slots are empty, so it waits in its slot behind step k and takes its three sources from the
result stores of step k. Only the first step reads its sources, the entry
registers, from operand memory. Step k leaves its new R_(1-b) in the store of
half 0 and its new R_b in the store of half 1. Each chained source of step
k + 1 names both results as candidates, and the bits of steps k and k + 1
select R_b (sources A and C) and R_(1-b) (source B) between the two stores in
one multiplexer stage. Step k + 1 then starts a fixed number of cycles after
the last selected word of step k for both values of the bit, and every
result is still written back to the ladder registers, half 0 first.

The verify-after-sign computes s^e mod N with a Montgomery ladder over all 64
bit positions of the e field of the slot, bit 63 first, whatever the length
of e. It runs exactly 64 steps of one MC_PAIR on context 0 at s_n, issued
and selected by the bits of e in the same way as the ladder steps. It starts from
R0 = R mod N and R1 = s R mod N, both given by one MC_PAIR of R^2 mod N with
1 and with s, and ends with one product of R0 and 1. The verify therefore
takes 66 array commands at every e.

The release checks take every operand from operand memory after its
write-back, never from a result store. The range compare of s, the first
MC_PAIR of the verify and the compare of s^e mod N with m read s, the
verify's exit product and m from their registers once the done pulse of
the product that wrote them has been seen. The DH check likewise forms
g R0 from R0 in operand memory after the last write-back of the ladder and
compares it with R1 from operand memory. A flipped word between a result
store and its write-back is therefore seen by the checks.

The Fermat inversion that pri_mexp runs as a service for pri_ecc (k^-1 mod n
of ECDSA_SIGN and the inversions of Z) is chained as section 7.4 describes.
It uses windows of three bits whatever WIDTH holds, and its table (x, x^3,
x^5 and x^7) starts from x in operand memory. Each squaring and multiply
waits in the waiting place of slot 0 behind the product before it and takes
that product's result from the store of the slot. The table entries and the
input come from operand memory, so src and exponent must not change until
the service's done. The done comes after the write-back of the last
product, and pri_ecc reads the result from operand memory. The service
takes the cycles below with the other slots idle, measured by ``make
test-pri_compute-long COMPUTE_ONLY="Inversion service"`` on dc1a80a, whose
RTL is the release RTL of 4c480a4.

==========  ========  =========
Modulus     Products  Cycles
==========  ========  =========
P-256 p     301       13,687
P-521 p     696       67,252
==========  ========  =========

A product at s = 4 therefore takes about 45.5 cycles, close to the chained
product latency of the array (Primrose-PKA Montgomery Array, section 9).
With products running on slots 1 to 3 the P-256 inversion takes 14,136
cycles in the same run, because slot 1 shares the lanes of half 0.

With p and q side by side, each array step of the entry of p is posted and
the same step of q runs beside it on context 1, so both primes enter in
about the time of one. The ALU steps of q use the ALU's second modulus
context, which leaves p loaded in the first one until Garner. The squarings
of R^2 mod N are chained on one another as in section 7.4.

The compute cycles of RSA-2048 CRT are accounted below by stage. The stage
boundaries are taken from the private-key sequencer's program counter. The
measured column is the stage report of ``make test-pri_compute-long
COMPUTE_ONLY="RSA_CRT 2048"`` on dc1a80a, whose eight jobs give the same
report, and the planned column is the budget of each stage.

=====================================  =========  =========  ========================
Stage                                  Measured   Planned    Method
=====================================  =========  =========  ========================
Input checks                           143        149        one ALU check at a time
R^2 mod N, blinding of dp and dq       3,256      3,280      load of N and both
                                                             blindings posted beside
                                                             the doublings, chained
                                                             squarings
y = R_p^4 mod N                        74         0          copy of R^2 mod N when
                                                             s_n = 2 s_p
Entry of p and of q                    968        1,400      q beside p on context 1
MOD_LOAD of p and q, ladder switch     5          100        p and q stay loaded
                                                             from their entry
Garner                                 1,207      1,250      no reload of p
Verify-after-sign                      20,146     20,700     64 MC_PAIR steps at
                                                             s = 32, entry and exit
Start, range compare, done             25         29
Outside the ladder                     25,824     26,908
Ladder, 1,089 steps and D              176,488    163,414    q behind p by D = 64,
                                       (162.0)    (150)      chained steps
RSA-2048 CRT compute cycles            202,314    190,322    budget 207,000, target
                                                             220,000
=====================================  =========  =========  ========================

The ladder step stays above the planned 150 cycles because of the array's
product latency (Primrose-PKA Montgomery Array, section 9). At the top level
``make test-top-perf_crt2048`` measures 202,316 compute cycles and 202,711
cycles from doorbell to completion on dc1a80a. Both are within the target of 220,000 and the budget of 207,000.

The compute cycle count of RSA_CRT and DH depends only on the opcode and
size_bits (section 14).

7.7 Window regions of RSA_CRT and DH
------------------------------------

The private-key operations use the layouts below, with S = pad4(sn),
P = pad4(sp) and offsets in words from the start of the window. Every region
starts on a four-word boundary and is a whole number of four-word groups
long, so word i of every register is in bank i mod 4. The random words are
written at offset 992 (word 0 at 992, word 1 at 993) for every opcode that
takes them.

The regions of RSA_CRT are listed below. The key components are
copied one after the other from offset S, each padded to four words.

==================  ====================  ==============================
Region              Offset                Words
==================  ====================  ==============================
m (input 0)         0                     S
p, q, dp, dq, qinv  S + k P, k = 0..4     P each
N                   S + 5 P               S
e                   2 S + 5 P             4
working registers   2 S + 5 P + 4         S
result s            3 S + 5 P + 4         S
working registers   4 S + 5 P + 4         15 pad4(sp + 2)
==================  ====================  ==============================

For a 4,096-bit key (S = 64, P = 32) the layout ends at word 960.

The last region holds fifteen registers of pad4(sp + 2) words: the blinded
exponents, the entry values of both primes and the ladder registers, two
sets of R0 and R1 for each prime. Garner and the verify-after-sign then
reuse the region as registers of S words. The verify uses the first six: two
sets of R0 and R1 for its ladder (R mod N and s R to start), one for the
exit product, which the final compare with m reads, and one for the constant
1.

The regions of DH are listed below, with X = pad4(sn + 2).

==================  ====================  ==============================
Region              Offset                Words
==================  ====================  ==============================
g (input 0)         0                     S
p                   S                     S
x                   2 S                   S
working registers   3 S                   4 S
result              7 S                   S
ladder registers    8 S                   4 S
blinded exponent    12 S                  X
==================  ====================  ==============================

For a 4,096-bit key the layout ends at word 836.

8 Status codes and checks
=========================

8.1 Status codes
----------------

The status codes are listed below. Codes 0x10 to 0x3F are input errors and
codes 0x40 to 0x7F are faults. Only faults raise JOB_FAULT and the error
interrupt. Codes 0x01 and 0x02 are outcomes of a job that ran correctly and
write no result.

==================  =====  ======================================================
Status              Code   Raised when
==================  =====  ======================================================
ST_OK               0x00   The job completed and its result was written.
ST_SIG_INVALID      0x01   ECDSA_VERIFY found the signature wrong.
ST_SIGN_RETRY       0x02   ECDSA_SIGN drew k = 0 or computed r = 0 or s = 0.
ST_ZERO_MODULUS     0x10   A modulus is zero (N, or p, q or N of an RSA_CRT
                           key, or p of a DH key).
ST_EVEN_MODULUS     0x11   A modulus is even and nonzero.
ST_SIZE_RANGE       0x12   size_bits is outside the opcode's range.
ST_OPERAND_RANGE    0x13   An operand that must be below its modulus is not,
                           or a coordinate of Q is not below p.
ST_ZERO_EXPONENT    0x14   An exponent is zero (e of RSA_PUB or MOD_EXP, dp,
                           dq or e of an RSA_CRT key, x of a DH key).
ST_SCALAR_RANGE     0x15   d of an ECC slot is 0 or not below n.
ST_SIG_RANGE        0x16   r or s is outside 1 to n-1.
ST_POINT_OFF_CURVE  0x17   An input point is not on the curve.
ST_POINT_INFINITY   0x18   An input point is (0, 0), the point at infinity.
ST_X25519_ZERO      0x19   The X25519 output is zero.
ST_SLOT_EMPTY       0x1A   The slot is not loaded, or was cleared or reloaded
                           before its copy into the window finished.
ST_SLOT_UNGRANTED   0x1B   SLOT_GRANT of the slot does not include the ring.
ST_SLOT_TYPE        0x1C   The slot's key type, size or curve does not match.
ST_RESERVED_BITS    0x1D   A reserved or unused descriptor field is nonzero.
ST_BAD_OPCODE       0x1E   The opcode is not built in this configuration.
ST_MISALIGNED       0x1F   An input or result address is not 16-byte aligned.
ST_OPERAND_LONG     0x20   An input length or value exceeds its field.
ST_RESULT_LENGTH    0x21   result_len is below ceil(size_bits / 8).
ST_MODULUS_LENGTH   0x22   N, or p of a DH key, does not have exactly
                           size_bits significant bits.
ST_NOT_INVERTIBLE   0x23   MOD_INV of zero.
ST_BAD_CURVE        0x24   The curve field names a curve the opcode does not
                           take.
ST_AXI_READ         0x40   A descriptor or operand read answered SLVERR or
                           DECERR.
ST_AXI_WRITE        0x41   A result write answered SLVERR or DECERR.
ST_OPMEM_PARITY     0x42   A read of the job's operand-memory window found
                           bad parity.
ST_KEY_PARITY       0x43   A key-slot word read for the job had bad parity.
ST_ENTROPY          0x44   A random word given to the job carried the health
                           flag.
ST_ABORTED          0x45   The ring was aborted while the job was in its load
                           or compute stage or waited for the compute stage.
ST_WATCHDOG         0x46   The job reached the WATCHDOG limit (section 12).
ST_VERIFY_FAIL      0x47   A private-key result failed its verify check
                           (sections 7.6 and 9.4).
ST_RESULT_RANGE     0x48   A result was not below its modulus.
ST_CURVE_RECHECK    0x49   An output point failed its on-curve recheck.
ST_STATE_MISMATCH   0x4A   A control state and its complement copy differed.
ST_SLOT_OWNER       0x4B   An array command named a slot or modulus its issuer
                           does not own, or a chained result that its
                           producer does not hold and will not produce.
ST_WINDOW_ADDR      0x4C   A compute-side access left the computing window.
ST_SECRET_TAG       0x4D   The result region held a word written from a key
                           slot.
==================  =====  ======================================================

ST_RESULT_RANGE, ST_STATE_MISMATCH, ST_SLOT_OWNER, ST_WINDOW_ADDR and
ST_SECRET_TAG arise only from a hardware fault or an injected error.

8.2 Check order
---------------

A job is checked in the order below, and the first check that fails gives
the status. Validation looks only at the descriptor fields, the slot state
and the registers, and reads no memory.

Validation, at the start of the load stage:

1. ST_RESERVED_BITS: word 0 bits 31:29 or word 7 nonzero. For a built
   opcode also the slot field when the opcode uses no slot, the curve field
   when the opcode takes no curve, the address or length of an input the
   opcode does not read, and result_addr or result_len when the opcode
   writes no result.
2. ST_BAD_OPCODE: the opcode is not built.
3. ST_BAD_CURVE: the opcode takes a curve and the curve field names another.
4. ST_SIZE_RANGE: size_bits outside the range of section 7.1, or nonzero
   for a curve operation.
5. ST_MISALIGNED: bits 3:0 of the address of any input the opcode reads, or
   of result_addr, are nonzero. Zero-length inputs are included.
6. ST_OPERAND_LONG: the length of an input the opcode reads is above its
   limit in section 7.2 or 9.2, or a pair input is not exactly 2F octets
   long.
7. ST_RESULT_LENGTH: result_len is below ceil(size_bits / 8), or for a
   curve operation below the length given in section 9.2.
8. ST_SLOT_EMPTY, then ST_SLOT_UNGRANTED, then ST_SLOT_TYPE, for opcodes that
   use a slot.

Load:

9. Inputs in the order in0, in1, in2. For each input, ST_AXI_READ when any
   beat of it answered SLVERR or DECERR, otherwise ST_OPERAND_LONG when its
   value has more significant bits than its field (either value of a
   pair). The first input that fails gives the status, although the later
   inputs may still be read. The curve constants of a curve operation are
   copied during the load stage as well, and that copy cannot fail.
10. Key copy: ST_SLOT_EMPTY or ST_KEY_PARITY.
11. Random words: ST_ENTROPY.

Compute, before any arithmetic result exists. The moduli are N for the
public operations, p, q and N of the key for RSA_CRT and p of the key for
DH.

12. ST_ZERO_MODULUS: any of the moduli is zero.
13. ST_EVEN_MODULUS: any of the moduli is even.
14. ST_MODULUS_LENGTH: N, or p for DH, does not have exactly size_bits
    significant bits. The primes of an RSA_CRT key have no length check.
15. ST_OPERAND_RANGE: m of RSA_PUB, a and b of MOD_MUL, a of MOD_EXP, a of
    MOD_INV or m of RSA_CRT is not below N, or g of DH is not below p.
16. ST_ZERO_EXPONENT: e of RSA_PUB or MOD_EXP is zero, dp, dq or e of an
    RSA_CRT key is zero, or x of a DH key is zero.
17. ST_NOT_INVERTIBLE: a of MOD_INV is zero.

The curve operations take the compute checks below in place of steps 12 to
17, in this order. X25519 has none.

* ST_SCALAR_RANGE: d of the slot is zero or not below n (ECDSA_SIGN, ECDH).
* ST_SIG_RANGE: r or s is zero or not below n (ECDSA_VERIFY).
* ST_OPERAND_RANGE: x or y of Q is not below p (ECDSA_VERIFY, ECDH).
* ST_POINT_INFINITY: Q is (0, 0) (ECDSA_VERIFY, ECDH).
* ST_POINT_OFF_CURVE: Q is not on the curve (ECDSA_VERIFY, ECDH).

Release, after the arithmetic:

18. ST_RESULT_RANGE: the result is not below N, or p for DH.
19. ST_VERIFY_FAIL: the verify check of RSA_CRT or DH failed (section 7.6).

The curve operations end their arithmetic with the outcomes and release
checks of section 9.4 in place of steps 18 and 19: ST_SIGN_RETRY and then
ST_CURVE_RECHECK, ST_RESULT_RANGE and ST_VERIFY_FAIL for ECDSA_SIGN,
ST_SIG_INVALID or ST_OK for ECDSA_VERIFY, ST_CURVE_RECHECK and
ST_RESULT_RANGE for ECDH, and ST_RESULT_RANGE, ST_VERIFY_FAIL and
ST_X25519_ZERO for X25519. The check of the blinded scalar (section 9.3)
comes before these, when the scalar is formed, and ends ECDSA_SIGN and ECDH
with ST_VERIFY_FAIL.

Store:

20. ST_OPMEM_PARITY or ST_SECRET_TAG: the result region is read in full before
    the first result write, and nothing is written if either is found.
21. ST_AXI_WRITE: any write response of the result answered SLVERR or
    DECERR.

ST_ABORTED and ST_WATCHDOG end a job in the stages that sections 4.4 and 12
give. ST_OPMEM_PARITY can end a job in the load, compute or store stage, but
in the store stage only through the scan of step 20, because the result is
written from the copy that the scan read. ST_STATE_MISMATCH, ST_SLOT_OWNER
and ST_WINDOW_ADDR end a job only in the compute stage.

A descriptor whose read answered SLVERR or DECERR completes in its place in
the ring with ST_AXI_READ, tag 0 and compute cycles 0. Its SQ entry is
consumed.

8.3 Failed jobs
---------------

A job that fails writes no result bytes. A job that fails before its store
stage does not write the result buffer at all. When a job fails after its
first result burst was issued (ST_AXI_WRITE, or a watchdog expiry in the store
stage), the engine waits for the responses of all issued bursts, writes zeros
over every byte of every issued burst, waits for those responses and then
writes the record. A burst is issued in the cycle in which its
``m_axi_awvalid`` rises. The zero rewrite uses the addresses, lengths and
strobes of the issued bursts and writes no other byte. A zero-rewrite burst
that answers SLVERR or DECERR is not repeated and leaves the job's status as
it was (ST_AXI_WRITE, or the status of section 12 after a watchdog expiry).
Host memory has then refused the zeros, so the buffer can still hold result
bytes. Every failed job still writes its completion record, and its operand
window is zeroized.

8.4 State checks
----------------

The control state of every sequencer, and of every unit that a sequencer
drives, is held twice: in its own registers and in a copy that loads the
complement of the next state. Each state and its copy form a pair of their
own, and the guard compares every pair in every cycle. A pair that differs
during compute ends the job with ST_STATE_MISMATCH. A pair that differs at
any time sets STATUS.ALARM. A difference found after the sequencer has
reported its result sets STATUS.ALARM alone, and the job keeps its status.
The pairs are listed in the following table.

==============  =============================================  ==========
Pair            State                                          Compare
==============  =============================================  ==========
SC_RING         ring manager                                   direct
SC_MEXP         exponent sequencer, public part                direct
SC_MONT         array halves                                   direct
SC_MALU         modular ALU                                    direct
SC_RECODE       recoding unit                                  direct
SC_KEY          key store                                      direct
SC_DMA          memory port engine                             direct
SC_ECC          point sequencer engine: state, counters,       direct
                ladder bits, scalar word, blind port requests
SC_MEXP_PRIV    exponent sequencer, private part               direct
SC_MEXP_LADDER  exponent sequencer, ladder                     direct
SC_MONT_FRONT   array front end                                direct
SC_ECC_SLOTS    point sequencer slot table, ALU and service    registered
                entries, check flags and release checks
SC_ECC_PROGRAM  point sequencer instruction register and its   registered
                next-address decode, return stack, job
                registers
SC_ECC_SHAMIR   point sequencer double-scalar unit             direct
SC_ECC_WRITER   curve-constant writer: state, status, row      registered
                pointers and addresses
==============  =============================================  ==========

A registered pair passes its fold through one register, so its difference
reaches the guard one cycle after that of a direct pair. Entries of the
return stack above its pointer, and the writer's row pointers while the
writer is idle, are not read and enter their copy as zero.

The compare is 32 bits wide. A state of the point sequencer that is wider
is folded in 32-bit chunks by exclusive OR, where chunk k for k of 1 and
above enters both at its own bit positions and rotated left by k positions.
Every state bit then has a pattern of its own in the folded word, so any
one or two flips in a pair, in the state, the copy or both, change the
folded pair. A state of at most 16 chunks (512 bits) is folded this way.
A flip of a state bit together with the same bit of its copy leaves the
pair consistent and cannot be found.

The guard drives halt to each unit that takes it from a register of its
own (eight copies), which load the same next state. The guard compares the
copies with each other in every cycle, and copies that differ are handled
as a pair that differs: during compute every copy is set and the job ends
with ST_STATE_MISMATCH, and STATUS.ALARM is set. A copy that differs while
every copy is already set is restored by the next load, and STATUS.ALARM is
set.

9 Curve operations
==================

9.1 Operations
--------------

The curve operations take the curve from the descriptor's curve field and
need size_bits zero. ECDSA_SIGN, ECDSA_VERIFY and ECDH take curve 0 (P-256),
1 (P-384) or 2 (P-521), with the domain parameters of SEC 2. X25519 takes
curve 3 (Curve25519, RFC 7748). Any other curve fails validation with
ST_BAD_CURVE. The operations are listed below.

=============  ======  =======  ===================  ==============  ===========================
Opcode         Code    Slot     Inputs               Random words    Result
=============  ======  =======  ===================  ==============  ===========================
ECDSA_SIGN     0x10    ECC      in0 digest           sn + 2          pair (r, s)
ECDSA_VERIFY   0x11    none     in0 pair Q,          0               none, status ST_OK or
                                in1 digest,                          ST_SIG_INVALID
                                in2 pair (r, s)
ECDH           0x12    ECC      in0 pair Q           1               x of d Q, L octets
X25519         0x13    X25519   in0 u                4               u of k U, 32 octets
=============  ======  =======  ===================  ==============  ===========================

The sizes of each curve are given below. sn is the word count of p and of n,
L the octet length of a field element, and F the octet length of one half
of a pair, L rounded up to a multiple of 16.

==========  ==========  ==========  ====  ====  ====
Curve       bitlen(p)   bitlen(n)   sn    L     F
==========  ==========  ==========  ====  ====  ====
P-256       256         256         4     32    32
P-384       384         384         6     48    48
P-521       521         521         9     66    80
Curve25519  255         (unused)    4     32    32
==========  ==========  ==========  ====  ====  ====

An input or input field that the table does not list must be zero, as must
result_addr and result_len of ECDSA_VERIFY (section 8.2, step 1). The slot
must be loaded, granted to the ring and of the type in the table. An ECC
slot must also hold a key of the descriptor's curve. Otherwise validation
fails with ST_SLOT_EMPTY, ST_SLOT_UNGRANTED or ST_SLOT_TYPE.

9.2 Inputs and results
----------------------

A pair holds two values, each written as a big-endian octet string of
exactly F octets, the first value at the lower address. A pair input must be
exactly 2F octets long. A point Q is the pair (x, y) in affine
coordinates, and a signature is the pair (r, s). The value (0, 0) stands for
the point at infinity. The limits of each input are listed below.

===================  ===================  ======================================
Input                Length in octets     Significant bits at most
===================  ===================  ======================================
digest               0 to 64              8 times the octets read (below)
pair Q               exactly 2F           bitlen(p) for x and for y
pair (r, s)          exactly 2F           bitlen(n) for r and for s
u of X25519          0 to 32              256
===================  ===================  ======================================

A length outside its limit fails validation with ST_OPERAND_LONG, and a value
with more significant bits than its limit fails the load with
ST_OPERAND_LONG. The digest gives e as in SEC 1: when the digest is longer
than L octets only its first L octets are read, and e is their value.
Otherwise e is the value of the whole digest. bitlen(n) is a multiple of
eight for P-256 and P-384, and a P-521 digest of at most 64 octets is never
truncated, so this is the leftmost bitlen(n) bits of the digest in every
case. e is not required to be below n. Only the beats that hold the octets
read are requested, so a read error in a later beat of a longer digest is
not seen.

ECDSA_SIGN writes I2OSP(r, F) at result_addr and I2OSP(s, F) at
result_addr + F, and needs result_len of at least 2F. ECDH writes
I2OSP(x, L) and needs result_len of at least L. X25519 writes I2OSP(u, 32)
and needs result_len of at least 32. A shorter result_len fails validation
with ST_RESULT_LENGTH. ECDSA_VERIFY writes no result.

X25519 strings are big-endian like every other operand, so software reverses
the little-endian strings of RFC 7748 in both directions. The engine clears
bit 255 of u and reduces u modulo p. It clamps the scalar k of the slot as
RFC 7748 decodes it: bits 0, 1, 2 and 255 cleared and bit 254 set.

9.3 Random words and blinding
-----------------------------

The random words are copied into the window during the load stage
(section 7.7 gives their place) and are read as unsigned 64-bit integers,
word 0 first. Their use is listed below.

============  ===================  ==================================================
Opcode        Words                Use
============  ===================  ==================================================
ECDSA_SIGN    0 to sn              nonce value v, least significant word first;
                                   k = v mod n
ECDSA_SIGN    sn + 1               r_k, blinds the nonce; bit 0 is replaced
                                   as section 9.3 gives
ECDH          0                    r_d, blinds d; bit 0 is replaced as
                                   section 9.3 gives
X25519        0 to 3               projective factor lambda, least significant word
                                   first, with bits 255 and 254 cleared and bit 0
                                   set, so that lambda is never 0 modulo p
============  ===================  ==================================================

A secret scalar a (k of ECDSA_SIGN, d of ECDH) is first folded to
a_s = min(a, n - a), which is placed in a working register while a keeps its
own. Only the x coordinate of the ladder's point leaves the engine, and
x(a Q) = x((n - a) Q), so the fold changes no result. Bit 0 of the random
word r_a is then replaced by the inverse of bit 0 of c, so that m = r_a + c
is odd, and the ladder scalar is a' = a_s + m n with c = ceil(2^(t + 65) / n)
and t = bitlen(n). For every a below n and every r_a below 2^64, a' has its
top bit at position t + 65, and the point ladder runs exactly t + 65 steps
(321 for P-256, 449 for P-384, 586 for P-521), one for each bit of a' below
the top one. The result does not depend on r_a, because n Q is the point at
infinity for every point Q of the group. With the fold and an odd m, no
point and no intermediate sum of the co-Z ladder is the point at infinity
for any a from 1 to n - 1, so n - 1 and 1 complete like every other scalar.

The blinded scalar is checked once it is formed, before the ladder starts:
(a' mod n)^2 must equal a^2 mod n, with a' read back from the ladder's
scalar register, otherwise the job ends with ST_VERIFY_FAIL. The check holds
for both values the fold can select, and it catches a changed blinded
scalar, which the release checks below cannot see.

X25519 is not blinded by a multiple of the group order, because the result
would change for points on the twist. Its ladder runs exactly 255 steps, for
bits 254 down to 0 of the clamped k, and starts from the projective pair
(1 : 0), (lambda u : lambda). The result does not depend on lambda.

9.4 Computation and release checks
----------------------------------

All arithmetic is modulo p for coordinates and modulo n for scalars. An
ECDSA_SIGN job computes the following.

1. k = v mod n, and the affine point (x1, y1) = k' G with the blinded k'.
   (x1, y1) is k G or -k G, and y1 is used only by the on-curve recheck.
2. r = x1 mod n and s = k^-1 (e + r d) mod n, where k^-1 is computed by
   Fermat's method as k^(n-2) mod n.
3. When k, r or s is zero the job ends with ST_SIGN_RETRY and writes no
   result. It is neither an input error nor a fault, so it raises no error
   interrupt. Software submits the job again, and new random words give a
   new nonce.
4. Release checks, in this order: (x1, y1) must be on the curve, otherwise
   ST_CURVE_RECHECK. r and s must be below n, otherwise ST_RESULT_RANGE.
   s k must equal e + r d modulo n, otherwise ST_VERIFY_FAIL.

An ECDSA_VERIFY job computes w = s^-1 mod n, u1 = e w mod n and
u2 = r w mod n, then X = u1 G + u2 Q. It ends with ST_SIG_INVALID when X is
the point at infinity or when the affine x of X, reduced modulo n, differs
from r, and with ST_OK otherwise. ST_SIG_INVALID is neither an input error
nor a fault: it sets no JOB_FAULT and raises no error interrupt. The double
scalar multiplication recodes u1 and u2 to canonical signed digits and
partitions them into windows of constant length nonzero (section 7.4 gives
the width register). A window of w signed digits starts at a nonzero digit,
so its value is odd and its magnitude is at most M(w) = 1, 5, 9, 21 or 41
for w = 2 to 6. The job keeps a table of the odd multiples 1 to M(w) of G
and one of Q, each entry three registers (X, Y, Z), from register 32
upward, and negates Y for a negative digit. Each job takes its width as the
WIDTH register clamped to 2 to 6 and then to the largest w for which
(32 + 3 (M(w) + 1)) pad4(sn) <= 992, which keeps both tables below the
random words. The limits are listed below. Results do not depend on the
width.

======  =================
Curve   Largest width
======  =================
P-256   6
P-384   5
P-521   4
======  =================

The additions of the double scalar loop handle their exceptional cases,
because their operands are public: an addition of two equal points is done
as a doubling, an addition of a point and its negative gives the point at
infinity, and an operand at infinity is passed through. So a valid signature
with u1 G = u2 Q at some step, such as one made with Q = G and e = r, ends
with ST_OK.

An ECDH job computes the point d' Q with the blinded d', which is d Q or
-d Q. The ladder carries
the projective Z coordinate, so that a valid Q with x = 0, such as
(0, sqrt(b)) on P-256, completes with ST_OK and the right shared secret.
Release checks, in this order: the result point must be on the curve and not
at infinity, otherwise ST_CURVE_RECHECK. Its affine x must be below p,
otherwise ST_RESULT_RANGE. The result is x.

An X25519 job runs the Montgomery ladder of RFC 7748 over the clamped k and
the masked u, ending with the projective points (X2 : Z2) = k U and
(X3 : Z3) = (k + 1) U. The result is u' = X2 Z2^(p-2) mod p. The
Kummer-line check below holds for the pair of any scalar, so it catches
faults in the ladder's arithmetic but not a changed scalar bit. The scalar
bits are protected by the complement copies of the control state instead
(ST_STATE_MISMATCH), which cover the sequencer's scalar word, bit counter
and swap bit. Release
checks, in this order: u' must be below p, otherwise ST_RESULT_RANGE. The
two points must lie on the Kummer line of their difference U, that is
(X2 Z3 - X3 Z2)^2 u^2 - 2 ((X2 X3 + Z2 Z3)(X2 Z3 + X3 Z2) + 2 A X2 X3 Z2 Z3) u
+ (X2 X3 - Z2 Z3)^2 = 0 mod p, with A = 486662 and u the masked and
reduced input, otherwise ST_VERIFY_FAIL. When u' is zero the job ends with
ST_X25519_ZERO and writes no result.

The compute cycle count of ECDSA_SIGN, ECDH and X25519 depends only on the
opcode and the curve for every job that passes its input checks
(section 14). ECDSA_VERIFY handles no secret, and its cycle count depends
on u1, u2 and the width.

9.5 Window registers
--------------------

The curve operations divide the window into registers of pad4(sn) words.
Register k starts at word k pad4(sn) of the window. The registers that the
load and store stages use are listed below. The others hold working values,
the blinded scalar and, from register 32 upward, the tables of ECDSA_VERIFY.

========  =====================================================
Register  Contents
========  =====================================================
0, 1      in0: the digest of ECDSA_SIGN in register 0, u of X25519
          in register 0, or the pair Q (x in 0, y in 1)
2         in1: the digest of ECDSA_VERIFY
3, 4      in2: the pair (r, s) of ECDSA_VERIFY
3, 4      results: r and s of ECDSA_SIGN, x of ECDH and u of X25519 in 3
5         key: d of an ECC slot or k of an X25519 slot
15 to 27  curve constants, placed by the load stage
========  =====================================================

The random words lie at word 992 of the window, as for every opcode. Every
register starts on a four-word boundary and is a whole number of four-word
groups long, so word i of every register is in bank i mod 4 whatever the
curve (Primrose-PKA Design Review Findings, DR-16).

9.6 Point programs
------------------

The point programs issue array products and ALU commands with chained
sources (Primrose-PKA Montgomery Array, section 10). A chained source names
a result still in flight by its producer and sequence number, and the
command starts once that result has been selected. Which sources are chained
is fixed by the program. A source whose register depends on a secret bit is
read from operand memory, as in section 14, except where the tables below
name two candidate producers. There the bit selects one of the two tags in
a single multiplexer stage, and the command starts a fixed number of cycles
after the later of the two candidates, so its start does not depend on the
bit. Every result is also written back to operand memory in program order.

The slot ownership map stays as written at compute start for the whole
job: slots 1 to 3 belong to pri_ecc and slot 0 to pri_mexp. The point
sequencer accepts commands in program order, one a cycle. A command waits
in the waiting place of its unit (one for every slot and one in pri_malu),
and the next command is accepted only when the place of its own unit is
free. A later command is therefore never accepted before an earlier one,
but it may start before an earlier one that still waits for its sources on
another unit (W_b starts before W_o in the first table below). The tables
below list the commands in program order with the cycle in which each is
accepted, starts and has its result selected.

The cycle figures of this section are an account at the budgets of the
array and the ALU: a chained product takes L_m = 40 cycles at s = 4 from
the last word of its latest source to its own last word, a product starts
no earlier than the cycle after the last select of the product before it on
its slot, and an ALU command takes L_a = 7 cycles. pri_malu starts a command
at most every four cycles at s = 4. Measured figures are given in section
9.7.

9.6.1 Co-Z ladder bit
~~~~~~~~~~~~~~~~~~~~~

Each bit b of the blinded scalar runs XYCZ-ADDC(R_b, R_1-b) and then
XYCZ-ADD of the sum and the difference, so that R_1-b becomes R_0 + R_1
and R_b becomes 2 R_b on a new common Z. A bit leaves the doubled point
T = (X_T, Y_T) in registers X and Y addressed through b, and the sum
S = (X_S, Y_S) in X1 and Y1 addressed through b. The next bit reads R_b and
R_1-b through its own bit. The change bit c is b XOR the bit before, and
it selects between the candidates of a chained source.

Terms that cancel between the two points are never formed, and the
commands take their differences straight from the products. The sum of the
two Y coordinates of a bit is F = h q, where h is the difference of the Y
coordinates of the sum and the difference point of the bit before and
q = X_S - X_T, so F is the product itself. The difference h = G - G' of the
products G = e g and G' = F g' loses the term A_1 common to both Y
coordinates. The difference of the two X coordinates is D - D' of the
squares. The fused forms take g' = W_b + W - D' from W = W_b + W_o and
g = g' + D' - D without forming the X coordinates first, and
q = X_S + Sigma - D2 comes from the products X_S and Sigma = (X_s + X_d) C2
directly.

The ECDSA_SIGN bit is listed below. Cycle 0 is the cycle in which the bit
starts its first products. Y_b and Y_o stand for the Y coordinates of R_b
and R_1-b, read as T or S through c.

=====  =====  ======================  ====  ======  =====  ====
No.    Value  Computes                Slot  Accept  Start  Done
=====  =====  ======================  ====  ======  =====  ====
P1     F      h q                     1     -6      0      40
P2     C      q q                     2     -5      0      40
P3     W_o    X_o C                   2     0       41     81
P4     D'     F F                     1     1       41     81
P5     W_b    X_b C                   3     2       40     80
A1     Y_T    F - Y_S                       3       40     47
A2     e      Y_b - Y_o                     40      47     54
P6     D      e e                     3     41      81     121
A3     V      W_b - W_o                     47      81     88
A4     W      W_b + W_o                     81      85     92
A5     g'     W_b + W - D'                  85      92     99
P7     A_1    Y_b V                   1     86      88     128
P8     G'     F g'                    3     87      122    162
A6     g      g' + D' - D                   92      121    128
P9     G      e g                     1     93      129    169
A7     d2     D - D'                        121     125    132
A8     X_s    D - W                         125     129    136
P10    C2     d2 d2                   2     126     132    172
A9     X_sd   X_s + D' - W                  129     136    143
A10    h      G - G'                        136     169    176
P11    D2     h h                     2     137     176    216
P12    Sigma  X_sd C2                 3     138     172    212
P13    X_S    X_s C2                  1     139     172    212
A11    Y_s    G - A_1                       169     173    180
A12    V'     X_S + X_S - Sigma             173     212    219
A13    q      X_S + Sigma - D2              212     216    223
P14    Y_S    Y_s V'                  3     213     219    259
A14    X_T    D2 - Sigma                    216     220    227
=====  =====  ======================  ====  ======  =====  ====

Products P3, P5 and P7 read X_o, X_b and Y_b from operand memory at
addresses selected by b. A2 takes Y_T from pri_malu or Y_S from the store
of slot 3 through c. Every other source produced in the bit or the bit
before is chained while its producer's store still holds it (Primrose-PKA
Montgomery Array, section 10.3) and is read from operand memory otherwise.
X_s is the x of R_b + R_1-b on the Z of XYCZ-ADDC, and X_sd adds to it the
x of R_b - R_1-b. P14 of a bit ends in the next bit before A1 reads it. The
first bit forms F = Y_T + Y_S and q = X_S - X_T with two ALU commands from
the output of XYCZ-IDBL, and the tail of the last bit is P1 and A1 on its q.

The bit takes 223 cycles: 14 products and 14 ALU commands. Its chained
path alone (q, P1, A1, A2, D, g, G, h, D2 and q) holds four products and
five ALU commands, 197 cycles. Slot 3 holds W_b until cycle 80 and so
delays D by 27 cycles, and the bit ends 26 cycles after its chained path.
A bit needs 14 times 41 slot cycles, 191 on each of the three slots.

The ECDSA_SIGN ladder carries no Z. After the last bit, XYCZ-ADDC(R_1, R_0)
gives the difference R_1 - R_0 = G as (X_G, Y_G) on a Z' that it shares with
R_0 = (X_0', Y_0'), and 1/Z' = y_G X_G / (x_G Y_G) with the affine (x_G, y_G)
of the curve table. The affine x and y of R_0 are X_0' (1/Z')^2 and
Y_0' (1/Z')^3, so the Z inversion becomes the inversion of x_G Y_G, which
is never zero because x_G and y_G are not zero on the three curves.

The ECDH ladder carries Z, because a peer point may have x = 0
(section 9.4). Its bit adds Z_t = Z q and Z = Z_t d2, which differ from the
Z of the formulas at most in sign and so only negate the affine y of the
result. It is listed below and takes 246 cycles.

=====  =====  ======================  ====  ======  =====  ====
No.    Value  Computes                Slot  Accept  Start  Done
=====  =====  ======================  ====  ======  =====  ====
P1     C      q q                     3     -10     0      40
P2     F      h q                     2     -9      0      40
A1     Y_T    F - Y_S                       -7      67     74
P3     D'     F F                     1     27      68     108
P4     W_o    X_o C                   3     28      41     81
P5     W_b    X_b C                   2     29      41     81
A2     e      Y_b - Y_o                     67      74     81
P6     D      e e                     2     68      82     122
A3     V      W_b - W_o                     74      81     88
P7     A_1    Y_b V                   3     75      88     128
P8     Z_t    Z q                     1     76      109    149
A4     W      W_b + W_o                     81      85     92
A5     g'     W_b + W - D'                  85      108    115
A6     d2     D - D'                        108     122    129
A7     g      g' + D' - D                   122     126    133
P9     C2     d2 d2                   1     123     150    190
A8     X_s    D - W                         126     130    137
A9     X_sd   X_s + D' - W                  130     137    144
P10    G'     F g'                    2     131     132    172
P11    G      e g                     3     132     133    173
P12    Sigma  X_sd C2                 1     150     191    231
P13    X_S    X_s C2                  3     151     190    230
A10    h      G - G'                        152     173    180
P14    Z      Z_t d2                  1     191     232    272
A11    Y_s    G - A_1                       192     193    200
P15    D2     h h                     2     193     194    234
A12    V'     X_S + X_S - Sigma             194     231    238
P16    Y_S    Y_s V'                  1     232     273    313
A13    X_T    D2 - Sigma                    233     235    242
A14    q      X_S + Sigma - D2              235     239    246
=====  =====  ======================  ====  ======  =====  ====

Every step of a bit, the selection through c included, takes the same
cycles and the same operand-memory requests for both values of b and c.

9.6.2 X25519 ladder step
~~~~~~~~~~~~~~~~~~~~~~~~

The step is that of RFC 7748 with the two points addressed through the
swap bit, as in section 9.3. It is listed below, with cycle 0 the start of
its first command, and takes 164 cycles from z3 to z3 on three slots. Its
10 products need 137 cycles of each slot.

=====  =====  ======================  ====  ======  =====  ====
No.    Value  Computes                Slot  Accept  Start  Done
=====  =====  ======================  ====  ======  =====  ====
A1     B      x2 - z2                       -45     0      7
A2     A      x2 + z2                       0       4      11
P1     AA     A A                     3     1       27     67
P2     BB     B B                     2     2       7      47
A3     Dm     x3 - z3                       4       32     39
A4     Cp     x3 + z3                       32      36     43
A5     E      AA - BB                       36      67     74
P3     CB     Cp B                    3     37      68     108
P4     DA     Dm A                    2     38      48     88
P5     T      a24 E                   1     39      74     114
A6     t      DA - CB                       67      108    115
P6     t2     t t                     1     74      115    155
P7     x2     AA BB                   3     75      109    149
A7     s      DA + CB                       108     112    119
P8     z3     u t2                    1     115     156    196
A8     U      AA + T                        116     117    124
P9     z2     E U                     2     117     124    164
P10    x3     s s                     3     118     150    190
=====  =====  ======================  ====  ======  =====  ====

9.6.3 Double-scalar loop
~~~~~~~~~~~~~~~~~~~~~~~~

ECDSA_VERIFY builds its two tables on slots 1 to 3 while pri_mexp computes
w = s^-1 mod n on slot 0, and runs the loop on slots 1 to 3. Each digit
position doubles the accumulator with the a = -3 formulas in the form
below, and a nonzero window end adds the table entry. A source produced by
the doubling or addition before is chained while its producer's store still
holds it.

1. Y2 = Y + Y, delta = Z Z, delta3 = Z (3Z), G4 = Y2 Y2, Z' = Y2 Z.
2. u3 = X + X + X - delta3 (two commands), v = X + delta,
   alpha = u3 v, B4 = X G4, G16 = G4 G4.
3. X' = alpha alpha - B4 - B4, Y' = alpha (B4 - X') - G16 / 2.

The doubling takes 148 cycles on its critical path from X through u3,
alpha, alpha squared and X' to Y', and the addition 235. Its nine products
need 123 cycles of each of the three slots. The general-a routines keep
their present form. The final test compares X with r Z^2, and with
(r + n) Z^2 when r + n < p, in place of an inversion of Z, which gives the
same status as the comparison of section 9.4.

9.6.4 Checks
~~~~~~~~~~~~

No check command takes a chained source. The on-curve recheck, the
comparison of s k with e + r d, the range comparisons and the zero test of
X25519 read their operands from operand memory, after a wait for the
write-back of every result they read, so a word changed between the
final select and operand memory is seen by the check.

9.6.5 Cycle budgets
~~~~~~~~~~~~~~~~~~~

The nonce inversion of ECDSA_SIGN, k^(n-2) mod n, runs in pri_mexp on slot 0
beside the ladder, and the Z inversion (of x_G Y_G for ECDSA_SIGN) follows
the ladder on the same slot. The account above gives the compute cycles
below for P-256 and Curve25519.

=============  =====================================================  =======  =======
Operation      Account                                                Cycles   Budget
=============  =====================================================  =======  =======
ECDSA_SIGN     321 bits of 223, inversion of 268 products,            about    80,000
               checks, blinding, Z recovery, affine form and s        85,000
ECDH           321 bits of 246, Z inversion, checks                   about
                                                                      91,000
ECDSA_VERIFY   inversion of s, 256 doublings of 148 and the           about    85,000
               additions of the windows, at width 6                   65,000
X25519         255 steps of 164, Z inversion, Kummer-line check       about    45,000
               beside the inversion                                   53,000
=============  =====================================================  =======  =======

These are the accounts of the planned programs. The ECDSA_SIGN account
exceeds its budget by about 5,000 cycles and stays within the requirement of
90,000. The three slots hold the excess: a bit needs 191 cycles of each slot
against the 202 of the budget, and the chained path and the slots together
give 223. The X25519 account exceeds its budget by about 8,000 cycles for
the same reason. The built programs take longer, and their measured cycles,
which miss the ECDSA_SIGN requirement, are given in section 9.7.

The ECDSA_VERIFY account holds for a random signature. The worst digit
patterns take longer and miss the budget, as the measured rows of section
9.7 show.

The WIDTH register resets to 6. The double-scalar loop adds one table entry
for each window of u1 and of u2. A scalar below 2^256 has at most 257
canonical signed digits, so it has at most ceil(257 / w) windows, which is
65, 52 and 43 for w = 4, 5 and 6. At width 4 the worst case takes P-256
verification above 110,000 cycles, and at widths 5 and 6 it stays below,
at width 5 by less than 2% (``make test-top-perf_ecdsa256_width`` on
fac948e). WIDTH also sets the table of RSA_PUB, MOD_EXP and MOD_INV, where
the limit by exponent length of section 7.4 keeps the table of a short
exponent such as 65,537 at two entries.

9.7 Built programs and measured cycles
--------------------------------------

Products take chained sources. ALU commands read every source from operand
memory, because the ALU's side of chained issue (Primrose-PKA Montgomery
Array, section 11) is not joined to the point sequencer in this release. A
product that names an ALU result therefore waits for the done pulse of the
ALU command, and an ALU command waits for the done pulse of every product
it reads.

The program marks each product source that may be chained, and marks only
registers outside the ladder pairs. The sequencer chains a marked source
when its register is written by a product in flight that is the newest
command of its slot, and the source then names that product as both
candidates. A product with a later command behind it on its slot could lose
its store to that command before the consumer starts, so such a source, and
every source whose product has been written back, is read from operand
memory after the write-back. Whether a source is chained depends only on
the program and the cycle, never on the scalar bit.

The sequencer keeps the running product and the waiting product of each
slot. A product with a chained source goes to an idle slot when one is
free, otherwise behind its own producer, otherwise behind any running
product whose slot has an empty waiting place. A product without chained
sources goes to an idle slot only (Primrose-PKA Montgomery Array, section
3.2). The rules of Primrose-PKA Montgomery Array, section 10.3, are kept as
follows.

* While an issued product that names a result of slot k has not launched,
  no product is issued to slot k (rule 2).
* A product holds back later writers of its memory sources until
  ``read_pending_o`` of its slot falls after its launch (rule 3).
* Sequence numbers come from one counter, which moves past every value
  that ``chain_o`` shows on the slots of pri_ecc and every product of
  pri_ecc still on its way to the array.

The ROM holds the ECDSA_SIGN bit of section 9.6.1 without Z and the ECDH bit
with Z, in one program whose bit skips Z_t and Z through a branch on the
opcode. Their commands are issued in the order C, F, W_o, W_b, D', Y_T, e,
D, V, Z_t, W, A_1, g', d2, C2, g, G', X_s, G, X_S, X_sd, h, Sigma, D2, Z,
V', Y_s, q, X_T and Y_S. After the last bit of ECDSA_SIGN, the Z recovery
of section 9.6.1 forms the difference R_0 - R_1 = -G with XYCZ-ADD, inverts
x_G Y_3 on the inversion service and multiplies by y_G X_3, which gives
1/Z' up to its sign. The affine y of the result may therefore be negated,
which the on-curve recheck allows (section 9.4). The X25519 step and the
double-scalar loop keep their command order. A curve job takes one cycle
more than the programs alone, because the entry address of its program is
registered before the first fetch.

The pri_ecc testbench records the acceptance, the launch and the last select
of every product and the acceptance of every ALU command in every ladder
bit. A second job with another key must repeat the schedule of every bit
exactly, and the middle bit is printed (``make test-pri_ecc``). The P-256
ECDSA_SIGN bit is listed below, with cycle 0 the cycle in which the bit
instruction is taken and the products in acceptance order, which is program
order. A product that has not launched by the acceptance of the next one
waits in its slot's place or for a source.

=====  ======  ====  ======  ======  ====
No.    Value   Slot  Accept  Launch  Last
=====  ======  ====  ======  ======  ====
P1     C       2     2       4       49
P2     F       3     3       8       53
P3     W_o     1     4       50      93
P4     W_b     3     10      55      99
P5     D'      2     57      58      103
P6     D       1     97      98      142
P7     A_1     2     112     113     157
P8     C2      1     154     155     199
P9     G'      3     156     159     205
P10    G       2     169     170     215
P11    X_S     1     171     201     244
P12    Sigma   2     220     221     265
P13    D2      3     227     228     272
P14    Y_S     1     284     285     329
=====  ======  ====  ======  ======  ====

The ALU commands of the same bit are accepted at cycles 58 (Y_T), 68, 103,
105, 115, 146, 155, 157, 172, 219, 269, 270, 276 and 277 (X_T). The bit
takes 285 cycles, and the ECDH bit with its 16 products 288. Both miss
the 223 and 246 cycles of section 9.6.1 for two reasons. Every ALU hop of
the chained path F, Y_T, e, D, d2, g, G, h, D2 and q passes through a
write-back and an operand-memory read. The products D, G and D2, whose
sources are ALU results, are not chained and so wait for an idle slot: D is
accepted 29 cycles after e, because W_o, W_b and D' occupy the three
slots. The X25519 step takes 167 cycles.

``make test-pri_ecc-schedule`` prints every command of the middle bit of
ECDSA_SIGN and ECDH and of the middle X25519 step, with the cycles of its
acceptance and start, and fails when the bit periods, the product counts,
the product table or the ALU acceptances above differ from the printed
schedule. The figures of the table and the bit periods above were measured
on 5a0f748, where that target passes with all 77 figures equal. The point
sequencer of the release RTL differs from that of 5a0f748 only in its state
copies and their fold.

The compute cycles measured at the top level on P-256 and Curve25519 are
listed below, with the make target that measured each. The verification row
gives the worst of a random signature and signatures built for chosen u1 and
u2 at the reset width. Their canonical recodings have nonzero digits four,
five or six apart, which are all positive, all negative below a positive top
digit, or alternating in sign, or which carry into digit 256, and one pair
has nonzero bits two apart (``make test-top-perf_ecdsa256_width`` on
fac948e runs them all). The worst is the carrying pattern with digits six
apart, which ``make test-top-perf_ecdsa256`` runs at the reset width with
the random signature and two other patterns.

=============================  =======  ========================================
Operation                      Cycles   Target
=============================  =======  ========================================
ECDSA_SIGN                     107,535  ``make test-top-perf_ecdsa256`` on 4c480a4
ECDSA_VERIFY, WIDTH 6, worst   101,253  ``make test-top-perf_ecdsa256`` on 2582bd7
X25519                         69,220   ``make test-top-perf_x25519`` on dc1a80a
=============================  =======  ========================================

ECDSA_SIGN misses the requirement of 90,000 cycles and the budget of 80,000,
and X25519 misses its budget of 45,000, for the reasons above.
ECDSA_VERIFY meets the requirement of 110,000 cycles at width 6.

10 Key slots
============

10.1 Load protocol
------------------

A key load is a header beat followed by the data beats, with ``key_last_i``
high on the final beat. ``key_slot_i`` is sampled on the header beat. The
header is laid out as follows.

=======  ==========  =========================================================
Bits     Field       Meaning
=======  ==========  =========================================================
7:0      key_type    1 RSA_CRT, 2 DH, 3 ECC, 4 X25519
20:8     size_bits   Modulus or prime size, 0 for curve keys
23:21    reserved    Must be zero
27:24    curve       0 for RSA_CRT and DH, 0..2 for ECC, 3 for X25519
31:28    reserved    Must be zero
39:32    words       Number of data beats that follow
63:40    reserved    Must be zero
=======  ==========  =========================================================

On the header beat the slot becomes not loaded. On the final beat the slot
becomes loaded when the header is valid and the number of data beats equals
``words``. A header is valid when the key type is known, the size and curve
are right for the type, the reserved bits are zero and ``words`` equals the
count in section 10.2. Otherwise the slot is zeroized and stays empty, and
the load counts as a key-load error, which increments KEY_STATUS and sets
IRQ_STATUS.KEY_LOAD_ERROR. The data beats of a rejected load are
accepted and discarded.

10.2 Slot formats
-----------------

With sn = ceil(size_bits / 64) and sp = ceil(ceil(size_bits / 2) / 64), the
key types hold the components below, in the order given. Each component is a
run of 64-bit words, least significant word first.

=======  ============  ==========  ====================================  ============
Type     size_bits     curve       Components                            Data words
=======  ============  ==========  ====================================  ============
RSA_CRT  1,024..4,096  0           p, q, dp, dq, qinv (sp words each),   5sp + sn + 1
                                   N (sn words), e (one word)
DH       1,024..4,096  0           p, x (sn words each)                  2sn
ECC      0             0, 1 or 2   d (4, 6 or 9 words)                   4, 6 or 9
X25519   0             3           k (4 words)                           4
=======  ============  ==========  ====================================  ============

The largest format, a 4,096-bit RSA_CRT key, takes 225 words, the size of a
slot.

10.3 Clear, parity and use
--------------------------

Writing 1 to bit k of SLOT_CLEAR makes slot k not loaded from the cycle after
the write takes effect (section 3.1) and zeroizes it. A parity error on a read
of a slot word zeroizes that slot and fails the job with ST_KEY_PARITY. Reset
zeroizes every slot.

A job that uses a slot copies its components into its operand window during
the load stage, one after the other in the order of section 10.2, each
padded to a whole number of four-word groups. RSA_CRT and DH place the first
component at the offset given in section 7.7. The
copy is atomic against loads and clears. If the slot is cleared, or a header
beat for it arrives, before the copy finishes, the job fails with
ST_SLOT_EMPTY and the partial copy is zeroized with the window. Key words go
only to operand memory and are never written to host memory.

11 Interrupts and error log
===========================

IRQ_STATUS bits are set by hardware events and cleared by writing 1. The
events are listed below.

==================  =====  ==========================================================
Bit                 Index  Set when
==================  =====  ==========================================================
RING[r]             r      ring r advances CQ_TAIL after writing a record
JOB_FAULT           8      a job completes with a fault status (0x40 to 0x7F), or
                           a record write answered SLVERR or DECERR
KEY_LOAD_ERROR      9      a key load is rejected
ALARM               10     STATUS.ALARM changes from 0 to 1
==================  =====  ==========================================================

The outputs are ``irq_ring_o[r] = IRQ_STATUS[r] & IRQ_ENABLE[r]`` and
``irq_error_o = |(IRQ_STATUS[10:8] & IRQ_ENABLE[10:8])``. Input errors set only
the ring bit. When a hardware set and a software clear of the same bit fall
in the same cycle, the bit is set.

An error event occurs for every record with a status of 0x10 or above, and for
every record whose write failed. A record with a status of 0x10 or above whose
write also failed makes one error event, with RECORD_FAILED set. It stores
status, ring, index and RECORD_FAILED in ERR_INFO and increments ERR_COUNT. An
error event in the same cycle as a write to ERR_COUNT leaves ERR_COUNT at 1,
and a key-load error in the same cycle as a write to KEY_STATUS leaves it at
1.

12 Abort and watchdog
=====================

An abort ends the ring's jobs as described in section 4.4.

The watchdog counts, for each job, the cycles in which that job is being
validated, loaded, computed or stored, but not the cycles in which it waits
for a stage to become free. The job takes the WATCHDOG value when it enters
the load stage (section 15), and a value of 0 disables the watchdog for that job. The
count stops in the cycle in which the store stage takes the write unit's
answer to the result write, at most three cycles after its last write
response, and a status already decided is kept. An expiry in those cycles
fails the job, whose result is then rewritten with zeros. When the count reaches the limit the job
fails with ST_WATCHDOG. In validation, load and compute it takes the same
path as an abort in that stage. The outcome in each stage is listed below.

===============================  ==========================================================
Stage at expiry                  Outcome
===============================  ==========================================================
Validation or load               Operand reads are drained, nothing is written to the
                                 result buffer, the record carries ST_WATCHDOG.
Compute                          Compute stops, and the record carries ST_WATCHDOG with
                                 the compute cycles of section 6.
Store, before the first result   Nothing is written to the result buffer, the record
burst                            carries ST_WATCHDOG.
Store, after a result burst      Issued bursts are completed and rewritten with zeros
was issued                       (section 8.3), then the record carries ST_WATCHDOG.
                                 It carries ST_AXI_WRITE instead when a write
                                 response of a result burst answered SLVERR or
                                 DECERR no later than the cycle after the expiry.
Store, record write issued       The watchdog no longer applies, and the record carries
                                 the status already decided.
===============================  ==========================================================

The compute cycles of a job stopped in compute, by an expiry or an abort,
count to the cycle in which the compute stage reports its status (section
6), so they include the cycles the stage takes to stop. Stopping adds at
most 37 cycles, counting the cycle in which the expiry or abort takes
effect, whatever the opcode and size, so a stop in the first cycle of
compute records 37.

The watchdog of a failing job does not stop its ring.

13 Reset
========

While ``rst_ni`` is low every ready output (``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``key_ready_o``, ``ent_ready_o``) and
every valid output (``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_arvalid``) is low, and the interrupt outputs are
low. Reset returns every register to its reset value, empties the entropy
pool, disables every ring and sets every PHASE to 1. AXI transactions in
flight when reset is asserted are abandoned, so the host side of the memory
port must be reset at the same time. A job in its store stage is abandoned
with its writes, so the result buffer of a job that wrote no record can
hold result bytes. A key load in progress is abandoned and its slot is
zeroized by the sweep, and the words in the entropy pool are lost.

After ``rst_ni`` rises the engine zeroizes both operand-memory windows and
all sixteen key slots. STATUS.READY is set when both sweeps are done, at most
4,096 cycles after reset. The ports accept transfers again as listed below.

==================  ====================================================================
Port                Accepts transfers
==================  ====================================================================
Register port       from the first cycle after ``rst_ni`` rises
Key-load port       when the key-slot sweep is done (``key_ready_o`` rises)
Entropy port        when STATUS.READY is set
Memory port         no transaction starts before STATUS.READY is set
==================  ====================================================================

Registers may be written before READY is set. A ring enabled with descriptors
pending before READY starts its first job after READY. The key-slot sweep
finishes no later than READY.

14 Constant time
================

For the private-key operations RSA_CRT, DH, ECDSA_SIGN, ECDH and X25519, the
compute cycle count depends only on the opcode, size_bits and curve, and
not on the key, the operands or the random words. For RSA_CRT this includes
the public exponent e of the slot, so the verify-after-sign takes the same
number of products for every e of up to 64 bits. The ladders issue the same
commands in the same order for both values of every exponent or scalar bit.
The compute stage of such a job takes the same number of cycles whatever the
other window is doing, because the compute side has priority on operand
memory. The load and store stages depend on host memory timing in every
operation.

Dependent products and ALU commands are chained inside the engine
(Primrose-PKA Montgomery Array, section 10). The following rules keep a
chained step independent of the secret:

* Which sources of a command are chained is fixed by the step program and
  never found by comparing addresses.
* A chained source names every candidate producer the program allows and
  the one the secret bit selects. The bit selects among the candidates in
  one multiplexer stage, as it selects operand addresses.
* A consumer starts a fixed number of cycles after the last result word of
  the latest of its candidates, whichever candidate the bit selects.
* Every path into a consumer (its own half of the array, the other half,
  the ALU, operand memory) takes the same number of registered cycles.
* Both halves of a pair start in the same cycle.
* Results are written to operand memory in a fixed order, that of their
  last selected words.

The cycles and the operand-memory traffic of a step therefore do not depend
on the bit. For a source that an issuer forwards by comparing its address
with the array's last result, the rule is that an operand whose
address depends on a secret bit is read from operand memory, never taken
from a result store, so that the bank traffic is the same for both values of
the bit.

The fold of a secret scalar to min(a, n - a) computes n - a, compares a with
n - a over every word and copies one of the two into a fixed register with
the ALU's select, so its commands and addresses do not depend on a. Every
check on a private-key result (verify-after-sign, the below-modulus compare,
the curve rechecks, the X25519 zero test) reads the result from operand
memory after its write-back.

RSA_PUB, MOD_MUL, MOD_EXP, MOD_INV and MOD_RED handle no secret and are not
constant time. Their compute cycles depend on the bit length and digit
pattern of the exponent and on the window width. The input checks of a job
end it in a number of cycles that depends on which check failed.

15 Concurrent requests
======================

The outcome when two requests meet on one address or resource is listed
below. Where the order is free, any of the stated outcomes is correct.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Doorbell write during a descriptor read of the same ring
     - The read in flight is unaffected. Entries newly covered by SQ_TAIL are
       read after it, in ring order.
   * - Doorbell write that moves SQ_TAIL back over pending entries
     - Not supported. Up to two withdrawn entries that were already read
       ahead may still run.
   * - Register write and register read of the same register
     - As given by the access rules of section 3.1.
   * - Two register writes, such as a write to IRQ_STATUS and a write to
       another register
     - The register port takes one write at a time, so the writes apply in
       the order their responses are given.
   * - Hardware set and W1C clear of one IRQ_STATUS bit in one cycle
     - The bit is set.
   * - Error event and write of ERR_COUNT in one cycle, or key-load error and
       write of KEY_STATUS
     - The write clears the count and the event counts, leaving 1.
   * - Key load to a slot whose copy into a window is in progress
     - The job fails with ST_SLOT_EMPTY. The load completes normally.
   * - SLOT_CLEAR of a slot whose copy is in progress
     - The job fails with ST_SLOT_EMPTY. The slot is zeroized.
   * - SLOT_CLEAR of a slot after a job has finished copying it
     - The job completes normally with its window copy. Later jobs see the
       slot empty.
   * - SLOT_CLEAR of a slot during a key load to the same slot
     - When a SLOT_CLEAR takes effect in any cycle after the load's header
       beat up to its final beat, the slot ends empty and the load counts as
       a key-load error. When it takes effect in the cycle of the header beat
       or earlier, the load fills the cleared slot, and when it takes effect
       after the final beat, the load completes and the slot is then
       cleared.
   * - WATCHDOG, SLOT_GRANT or WIDTH write as a job enters its load stage
     - The job takes WATCHDOG in the cycle in which it enters its load stage,
       SLOT_GRANT in the cycle after and WIDTH in the cycle after that. A
       write that takes effect (section 3.1) in or before the cycle in which
       the job takes the register applies to the job, and a later write does
       not.
   * - WATCHDOG, SLOT_GRANT or WIDTH write while a job runs or waits for
       its compute stage
     - The job keeps the values it took in its load stage.
   * - Abort of a ring whose job waits for the store stage or is in it
     - The job completes with its own status and result. STOPPED is set when
       the abort takes effect, and BUSY stays set until the job has written
       its record.
   * - Disable or abort of the ring that holds the pool (section 4.3)
     - The hold ends in the cycle the ring is halted. The next ring in ring
       order that lacks only random words holds the pool.
   * - Abort of a ring whose job is in load or compute while another ring's
       job is in the other stage
     - The aborted ring's job completes with ST_ABORTED. The other job is
       unaffected.
   * - Watchdog expiry while the job is in any stage
     - As listed in section 12.
   * - Abort and watchdog expiry of one job in the same cycle
     - In validation, load or compute the job completes with ST_ABORTED. In
       the store stage the abort does not apply, and the expiry acts as
       section 12 lists.
   * - Watchdog expiry and a write response with SLVERR or DECERR of one
       job in the same cycle
     - The job completes with ST_AXI_WRITE after the zero rewrite, by the
       rule of section 12.
   * - Abort after a job failed (status decided, record not yet written)
     - The job keeps its status.
   * - Write error in the middle of ring A's result write while ring B is
       aborted
     - Ring A's job completes with ST_AXI_WRITE and its result bytes are
       rewritten with zeros. Ring B's job in load or compute completes with
       ST_ABORTED. The two records may be written in either order.
   * - Completions of two rings
     - Each ring's records are written in its own submission order. The order
       between rings is free, and both ring interrupt bits may be set in one
       cycle.
   * - RESET_INDEX while the ring is enabled or busy
     - Ignored.
   * - CTRL write with ENABLE and ABORT both set
     - The ring is aborted and stays stopped.
   * - SIZE write while ENABLE is set
     - Ignored.
   * - Descriptor read error on a ring that is then aborted before the
       descriptor enters load
     - The descriptor is dropped and read again after restart.
