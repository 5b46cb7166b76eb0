.. =============================================================================
.. interface.rst : Pinios-TDEC interface specification
.. =============================================================================

###################################
Pinios-TDEC Interface Specification
###################################

1. Design
=========

Pinios-TDEC decodes and encodes parallel-concatenated convolutional codes
with QPP or table interleaving, for block sizes K from 40 to 6,144 bits. The
block runs from one clock, ``clk``, and one synchronous active-low reset,
``rst_n``. Software places 128-byte job descriptors in two rings in system
memory (ring 0 for decode jobs, ring 1 for encode jobs) and writes a producer
index. The block fetches each descriptor, checks every field, moves the data
with its own AXI4 manager, decodes or encodes, writes the results and a
32-byte completion record, and raises a coalesced interrupt.

Every output can be modelled bit-exactly from the rules given here. Memory
is little endian throughout. Bit numbering in a field is LSB first.

2. Ports and reset
==================

2.1 Ports
---------

The ports are listed below. AXI signals follow the AMBA AXI4 and AXI4-Lite
protocols. The address width ``ADDR_W`` is 48.

===================  ======  ====  ==============================================
Port group           Dir     Bits  Description
===================  ======  ====  ==============================================
``clk``              in      1     Clock, rising edge
``rst_n``            in      1     Synchronous reset, active low
``s_axil_aw*``       in/out        AXI4-Lite write address (``awaddr`` 12 bits)
``s_axil_w*``        in/out        AXI4-Lite write data (32 bits, 4 strobes)
``s_axil_b*``        in/out        AXI4-Lite write response
``s_axil_ar*``       in/out        AXI4-Lite read address (``araddr`` 12 bits)
``s_axil_r*``        in/out        AXI4-Lite read data
``m_axi_aw*``        out/in        AXI4 write address (id 4, addr 48, len 8)
``m_axi_w*``         out/in        AXI4 write data (256 bits, 32 strobes)
``m_axi_b*``         in/out        AXI4 write response
``m_axi_ar*``        out/in        AXI4 read address (id 4, addr 48, len 8)
``m_axi_r*``         in/out        AXI4 read data (256 bits)
``irq``              out     1     Interrupt, level, active high
===================  ======  ====  ==============================================

2.2 Reset
---------

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, no
AXI4-Lite ready or valid output is asserted, no AXI4 valid output is asserted
and ``irq`` is low, so no port accepts a transfer while the logic behind it is
in reset. Every register takes its reset value and every job, queue entry and
pending transfer is dropped. RAM contents are not reset, and nothing reads
them before writing them.

Inside the block every unit takes the same reset on the same rising edge. A
valid or request output between two units is low from the first rising edge
with ``rst_n`` low. In the cycle in which ``rst_n`` falls it can still hold
its last value, and the unit on the other side, which is reset on the same
edge, takes no transfer from it. Only the ports of the block are gated by
``rst_n`` itself.

The first cycle with ``rst_n`` high is a normal cycle. An AXI4-Lite access
presented in it is accepted as at any later time.

A reset in the middle of traffic abandons outstanding AXI4 transactions. The
system must reset the block together with its AXI4 peers, because responses to
abandoned transactions would otherwise arrive at a manager that no longer
expects them. Rings, buffers and the completion ring in memory keep whatever
was written before the reset.

2.3 AXI4-Lite subordinate
-------------------------

The subordinate accepts one read and one write at a time. Write address and
write data can arrive in either order or together. Byte strobes are honoured
on every register. Accesses to an offset that is not in the register map
return SLVERR, and reads of such offsets return zero. Writes to read-only
registers or fields are ignored and return OKAY. ``awprot`` and ``arprot`` are
ignored. Reads have no side effects.

Address bits 1:0 are ignored. A write at 0x08D with strobes 0010 therefore
writes byte 1 of COAL_TIMEOUT, and a read at 0x001 returns ID. A write whose
strobes are all clear changes no byte but is otherwise a write of its
register. An accepted BASE or SIZE write of that kind still sets the ring's
indexes to zero, a CPL_CONS write still restarts the age counter (section 6),
and a W1C write clears nothing.

2.4 AXI4 manager
----------------

The manager issues INCR bursts of 32-byte beats (``size`` 5) with at most 32
beats, and no burst crosses a 4 KiB boundary. At most 8 read and 8 write
bursts are outstanding, each from its address handshake until its last R beat
or its B handshake. ``cache`` is 0011 and ``prot`` is 000. Buffers can start
at any byte address and have any byte length, so the first and last beats of
a write can carry partial strobes. Bytes outside a buffer are never written.
Reads can fetch whole beats that extend past a buffer. A buffer is split into
bursts only where the 32-beat limit or a 4 KiB boundary requires it.

Several transfers of one ID can be outstanding at once. Bursts of one ID are
issued in the order of the transfers they belong to, and the bursts of one
transfer in address order. W bursts are issued in the order of their AW
addresses and can lead them, because WVALID does not wait for AWREADY. At
most 2 W bursts lead their AW at any time. A W burst leads its AW from
the first cycle in which WVALID is asserted for its first beat until its AW
handshake.

The HARQ read of a combining job is two transfers, because combining walks
the circular buffer from K0 (section 8.3). The first reads the Ncb - P bytes
at HARQ_ADDR + P and the second the P bytes at HARQ_ADDR. The second is left
out when P is 0. Each is split into bursts like any other buffer, so the last
beat of the second transfer can be the first beat of the first. P is the
first position of the decoder sub-window (section 9.4) that holds K0, as given
in the table below. In it, step x lies in window w = floor(x / S), and
u(x) = wS + 32 floor((x - wS) / 32) is the first step of its sub-window.

==========================  ==============================================
K0                          P
==========================  ==============================================
K0 < K                      u(K0)
K <= K0 < K + 2m            K
K + 2m <= K0 < 3K + 2m      K + 2m + 2 u(x), x = floor((K0 - K - 2m) / 2)
3K + 2m <= K0               3K + 2m
==========================  ==============================================

An SLVERR or DECERR response ends the transfer it belongs to and no other. A
burst counts as requested in the first cycle its ARVALID or AWVALID is
asserted. At most one burst of the failed transfer is requested after the
cycle in which the error response is accepted (a B response or R beat with
both valid and ready high), because the block's address queue can already hold
it. No other burst of that transfer follows. Its read bursts that were already
issued are accepted to their last beat and their data is discarded. Its write
bursts that were already issued carry all their W beats, and the bytes of such
a burst are written when the burst itself succeeds. Bytes that no issued burst
covers are not written. Later transfers of the same ID and transfers of other
IDs complete normally. A later read transfer of the same ID can be issued
while bursts of the failed one are outstanding. If the error arrives before
the last burst of a failed write transfer has been issued, later write
transfers of the same ID start only after every issued burst of the failed one
has its response. What the error does to the job is given in section 12.

Each client of the manager has its own ID, listed in the table below.
Responses must return in order within one ID and can be reordered across IDs.
The encoder reads the interleaver table of a table-mode encode job on its own
ID 4, directly after that job's input read, because encode jobs do not use
the table RAM of the decoder.

===  =================================  ================================
ID   Read client                        Write client
===  =================================  ================================
0    Descriptor fetch                   HARQ write-back
1    Input LLRs                         Hard decisions
2    HARQ read                          Soft output
3    Interleaver table of decode jobs   Completion records
4    Encoder input and table            Encoder output
===  =================================  ================================

2.5 Parameters
--------------

The build options are parameters of ``ptd_top``, listed below. Each removes
its logic and memories when 0, and CAPABILITY reports its value.

===============  =======  ===================  ===========================
Parameter        Default  CAPABILITY field     Logic removed when 0
===============  =======  ===================  ===========================
``ENCODER_EN``   1        ENCODER (bit 0)      Encoder and rate matcher
``HARQ_EN``      1        HARQ (bit 1)         HARQ store and combine
``TABLE_EN``     1        TABLE (bit 2)        Table-mode interleaving
``SOFT_OUT_EN``  1        SOFT_OUT (bit 3)     Soft-output export
===============  =======  ===================  ===========================

3. Registers
============

3.1 Register map
----------------

The registers are listed below. Offsets are in bytes and every register is 32
bits. Access types are RO (read only), RW (read and write) and W1C (write 1 to
clear).

======  ===============  ======  ============  ===================================
Offset  Name             Access  Reset         Description
======  ===============  ======  ============  ===================================
0x000   ID               RO      0x5054_4443   Block identifier
0x004   VERSION          RO      0x0001_0000   Major (31:16) and minor (15:0)
0x008   CAPABILITY       RO      build         Build options and geometry
0x00C   STATUS           RO      0             Activity
0x020   DEC_BASE_LO      RW      0             Decode ring base, bits 31:0
0x024   DEC_BASE_HI      RW      0             Decode ring base, bits 47:32
0x028   DEC_SIZE         RW      1             Decode ring size, log2 entries
0x02C   DEC_CTRL         RW      0             Decode ring enable and status
0x030   DEC_PROD         RW      0             Decode ring producer index
0x034   DEC_CONS         RO      0             Decode ring consumer index
0x040   ENC_BASE_LO      RW      0             Encode ring base, bits 31:0
0x044   ENC_BASE_HI      RW      0             Encode ring base, bits 47:32
0x048   ENC_SIZE         RW      1             Encode ring size, log2 entries
0x04C   ENC_CTRL         RW      0             Encode ring enable and status
0x050   ENC_PROD         RW      0             Encode ring producer index
0x054   ENC_CONS         RO      0             Encode ring consumer index
0x060   CPL_BASE_LO      RW      0             Completion ring base, bits 31:0
0x064   CPL_BASE_HI      RW      0             Completion ring base, bits 47:32
0x068   CPL_SIZE         RW      1             Completion ring size, log2 entries
0x070   CPL_PROD         RO      0             Completion ring producer index
0x074   CPL_CONS         RW      0             Completion ring consumer index
0x080   IRQ_STATUS       W1C     0             Interrupt causes
0x084   IRQ_MASK         RW      0             Interrupt enables
0x088   COAL_COUNT       RW      1             Record count threshold
0x08C   COAL_TIMEOUT     RW      0             Age threshold in cycles
0x090   CPL_ERR          W1C     0             Completion-record write error
0x094   CPL_ERR_INDEX    RO      0             Ring index of the failed record
======  ===============  ======  ============  ===================================

3.2 Fields
----------

The fields of each register are given below. Bits not listed read as zero
and ignore writes.

==============  ======  =========================================================
Register        Bits    Field
==============  ======  =========================================================
CAPABILITY      0       ENCODER: encoder and rate matcher present
CAPABILITY      1       HARQ: HARQ store and combine present
CAPABILITY      2       TABLE: table-mode interleaving present
CAPABILITY      3       SOFT_OUT: soft-output export present
CAPABILITY      11:8    ENGINES: number of SISO engines (8)
CAPABILITY      23:16   ADDR_W: address width (48)
STATUS          0       BUSY: a descriptor lies between the start of its
                        read and the passing of its record by CPL_PROD
                        (timing in section 6)
x_BASE_LO       31:0    Base address bits 31:0. Bits 6:0 of a descriptor ring
                        base and bits 4:0 of the completion ring base read as
                        zero.
x_BASE_HI       15:0    Base address bits 47:32
x_SIZE          3:0     log2 of the number of entries, 1 to 15. A write of
                        another value is ignored.
DEC/ENC_CTRL    0       ENABLE: fetch descriptors from this ring
DEC/ENC_CTRL    8       BAD_DB (W1C): a producer index of the ring size or
                        more was written
DEC/ENC_CTRL    16      ACTIVE (RO): a descriptor read of this ring is in
                        flight (timing in section 6)
x_PROD, x_CONS  15:0    Ring index, 0 to size - 1
IRQ_STATUS      0       COUNT (W1C)
IRQ_STATUS      1       TIMER (W1C)
IRQ_STATUS      2       ERROR (W1C)
IRQ_STATUS      3       CPL_WRITE (RO): copy of CPL_ERR.VALID
IRQ_MASK        3:0     Enable of each IRQ_STATUS bit
COAL_COUNT      15:0    Count threshold, 0 disables the count cause
COAL_TIMEOUT    23:0    Age threshold in cycles, 0 disables the timer cause
CPL_ERR         0       VALID (W1C): a completion-record write failed
CPL_ERR         5:4     RESP: AXI response of the failed write
CPL_ERR_INDEX   15:0    Completion ring index of the first record of the
                        failed write. RESP and INDEX keep their values after
                        VALID is cleared.
==============  ======  =========================================================

3.3 Configuration writes
------------------------

A write to the BASE or SIZE registers of a descriptor ring is ignored while
that ring's ENABLE or ACTIVE is set. A write to CPL_BASE or CPL_SIZE is
ignored while either ENABLE is set or STATUS.BUSY is set. An accepted BASE or
SIZE write sets the ring's producer and consumer indexes, and the point from
which it reads next, to zero. For the completion ring it also restarts the
phase at 1.

A write of a producer index equal to or above the ring size is ignored and
sets BAD_DB. A producer index can be written while the ring is disabled, and
fetching starts when ENABLE is set. Software moves PROD only forward.

Clearing ENABLE stops new descriptor reads of the ring from the cycle in
which the write takes effect (section 6). Reads that started earlier still
run, and their bursts can be issued on the AR channel after the write
response. Together they cover at most 16 descriptors of the ring, because a
read starts only when the ring's prefetch queue has room for all of its
descriptors (section 4.1). Every descriptor received before or after the
write completes normally. Descriptors received before an accepted BASE or
SIZE write complete with their old ring index.

ACTIVE is set for each of those reads from the cycle in which the write takes
effect until it clears after the read's last R beat (section 6). A read of
CTRL whose AR handshake is in or after that cycle therefore returns ACTIVE set
while any of them is outstanding. Once such a read returns ACTIVE clear, no
descriptor of the ring is read until ENABLE is set again, and CONS moves only
with an accepted BASE or SIZE write. To move or resize a ring, software clears
ENABLE, waits until ACTIVE is clear and then reads CONS. The descriptors below
CONS will complete, and none at or above it has been consumed.

CPL_CONS moves only forward, up to CPL_PROD. A write of a value at or above
the completion ring size, or of a value that lies more slots ahead of
CPL_CONS than CPL_PROD does, is ignored and does not restart the age counter
of section 6.

4. Rings
========

4.1 Descriptor rings
--------------------

Entry i of a descriptor ring is the 128 bytes at BASE + 128 i. The ring holds
the descriptors from the consumer index up to, but not including, the
producer index, modulo the size. Software keeps at most size - 1 descriptors
in a ring, so the ring is empty when PROD equals CONS.

The block reads descriptors ahead of the jobs in flight. Each read covers up
to eight consecutive descriptors, starting at the first descriptor not yet
requested, and never passes PROD or the last entry of the ring. Up to four
reads are in flight, and each ring holds up to 16 received descriptors that
have not entered checking. A read starts only when the ring's prefetch queue
has room for all of its descriptors, so the descriptors of a ring that are
requested and not yet received, together with those received and not yet in
checking, never exceed 16. When both rings can be read, reads alternate
between them, so a busy encoder never stalls decoding.

CONS advances by one when all 128 bytes of a descriptor have been received, in
ring order. A CONS read returns the advanced index when its AR handshake is 7
or more cycles after the R beat that completes the descriptor. A slot below
CONS may be reused by software. A slot from CONS to PROD - 1 must not be
changed, because the block can read it again (section 4.2).

4.2 Failed descriptor reads
---------------------------

When a beat of a descriptor read returns SLVERR or DECERR, the descriptor
holding the first failing beat completes with FETCH_ERR, and CONS advances
past it. The descriptors before it in the same read run normally. The
descriptors after it, and those of any later read of the same ring already
requested, are discarded and read again. The new read waits for ENABLE like
any other, so nothing is read again while the ring is disabled. The outcome
of each descriptor therefore depends only on the responses to its own beats,
never on how descriptors were grouped into reads.

4.3 Completion ring
-------------------

Record i of the completion ring is the 32 bytes at CPL_BASE + 32 i. A record
is given its slot when the block takes the finished job, and only while
(slot + 1) mod size differs from CPL_CONS at that time, so one entry always
stays empty. Records are written in slot order. A write carries up to eight
consecutive records and never passes the ring end or a 4 KiB boundary, so
every record write is a single burst with a write response of its own.
Several record writes can be in flight. CPL_PROD advances past a record when
the write responses of it and of every earlier record have returned OKAY. It
advances by at most one record per cycle, with the latency given in section
6. Every record carries a phase bit. Records of the first pass through the
ring have phase 1, and the phase toggles each time the slot index wraps to
zero, so software can find new records by polling memory up to CPL_PROD.

Two record writes that meet at a 4 KiB boundary are therefore separate
writes. CPL_PROD passes the records of the first one after its own response,
without waiting for the second. When only the second one fails, CPL_ERR_INDEX
names the record at the boundary and CPL_PROD stops there (section 6).

A full completion ring stalls completion. Jobs back up behind it and fetching
stops when the queues are full. Nothing is dropped, and the block resumes
when software advances CPL_CONS.

While the ring is full, that is while CPL_PROD is one slot behind CPL_CONS,
every record taken has passed CPL_PROD. The descriptors that CONS of a ring
has passed and whose records CPL_PROD has not are then the jobs held inside
the block: at most 25 for the decode ring and 44 for the encode ring, or 20
for the encode ring of a build without the encoder. The figures are made up
as given in the table below, where the decode stage holds three jobs (the
next one, the decoding one and the finished one). While the ring is not full,
records taken and not yet written can add up to 16 more, and never more than
size - 1.

===========================================  ======  ======
Jobs held between CONS and the record        Decode  Encode
===========================================  ======  ======
Received descriptors (section 4.1)           16      16
Hand-over to a checker                       1       1
Checkers                                     2       3
Set-up, load, decode and output stages       6       --
Encoder job slots and write-response queue   --      24
Total                                        25      44
===========================================  ======  ======

4.4 Ordering
------------

Jobs of one ring complete in descriptor order. Records of the two rings
interleave in the order in which the jobs finish, and that order is free.

Where two requests meet on one address or resource, the outcome is the one
given in the table below.

===============================================  ==========================================
Case                                             Outcome
===============================================  ==========================================
Producer index written while a descriptor        The new value bounds the next read. No
read is in flight                                descriptor is skipped, and none is read
                                                 twice except after a failed beat
                                                 (section 4.2).
BASE or SIZE written while a read of the ring    The write is ignored.
is in flight
Producer index rewritten with its current value  No effect
CPL_CONS written while records are taken or      The full check of a record uses CPL_CONS
written                                          as it was when the record was taken. The
                                                 new value applies to records taken
                                                 later.
IRQ_STATUS bit cleared while its condition       The bit stays set (section 6)
holds
Register read in the cycle a write takes         Either the old or the new value is
effect                                           returned. The order is free.
Two decode jobs on one HARQ buffer               The later job reads the data written back
                                                 by the earlier job. No read of the later
                                                 job starts before the last write
                                                 response of the earlier job's HARQ
                                                 write-back.
Two decode jobs on one HARQ buffer, the earlier  The later job still waits for the last
job's write-back failed                          write response of the earlier write-back
                                                 and then reads the buffer as memory holds
                                                 it. Its data is undefined, as the earlier
                                                 record's HARQ_STATE 2 says, and its status
                                                 depends only on its own transfers.
Two decode jobs with overlapping hard-decision   The later job's data is written after the
or soft-output buffers                           earlier job's writes have completed, so the
                                                 later job's bytes remain.
HARQ write-back and the hard-decision or         The write-back may still run while the job
soft-output writes of the same job               decodes. Its output writes start only after
                                                 the last write response of its write-back,
                                                 so a buffer shared by the two ends with the
                                                 output bytes.
HARQ write-back of a decode job and the          The order is free and the bytes are
hard-decision or soft-output writes of an        undefined.
earlier decode job on the same bytes
A buffer read by one job and written by          The order is free and the data read is
another, or any buffer shared by a decode        undefined.
and an encode job
===============================================  ==========================================

5. Descriptors and records
==========================

5.1 Decode descriptor
---------------------

A decode descriptor is laid out as below. Reserved bits are ignored.

======  =======  ==============  ===============================================
Offset  Bits     Field           Description
======  =======  ==============  ===============================================
0x00    31:0     TAG             Copied to the completion record
0x04    3:0      OP              1 = decode
0x04    20:8     K               Block size
0x04    27:24    WINDOWS         Window count M: 0 (automatic), 1, 2, 4 or 8
0x04    29:28    MEMORY          Encoder memory m: 2 or 3
0x04    31       ILV_MODE        0 = QPP, 1 = table
0x08    3:0      POLY_FB         Feedback polynomial, bit i = tap of D^i
0x08    7:4      POLY_FF         Feedforward polynomial, bit i = tap of D^i
0x08    9:8      HARQ_MODE       0 = off, 1 = store, 2 = combine
0x08    12       SOFT_OUT        Export a posteriori LLRs
0x08    18:16    IN_SHIFT        Input shift, signed: +n left, -n right
0x08    21:20    DEC_SHIFT       Decoder shift, right 0 to 3
0x0C    12:0     F1              QPP coefficient f1
0x0C    28:16    F2              QPP coefficient f2
0x10    15:0     E               Number of received LLRs
0x10    30:16    K0              Start offset in the circular buffer
0x14    31:0     PUNCT_MASK      Parity mask, bit 1 = transmitted
0x18    5:0      PUNCT_PERIOD    Mask period, 1 to 32
0x18    13:8     HALF_LIMIT      Half-iteration limit, 1 to 32
0x18    21:16    MIN_HALF        Half-iterations before an early stop
0x18    23       STAB_EN         Enable the stability stop
0x18    28:24    CRC_LEN         CRC length L, 0 (off) to 24
0x1C    23:0     CRC_POLY        CRC polynomial, bit i = coefficient of x^i
0x20    63:0     IN_ADDR         Received LLRs, E bytes
0x28    63:0     HARQ_ADDR       HARQ buffer, Ncb bytes
0x30    63:0     TABLE_ADDR      Interleaver table, 2K bytes
0x38    63:0     OUT_ADDR        Hard decisions, K/8 bytes
0x40    63:0     SOFT_ADDR       Soft output, K bytes
0x60    7:0      SCALE[h]        Scale factor of half-iteration h, at
                                 0x60 + h for h = 0 to 31, 0 to 16
======  =======  ==============  ===============================================

5.2 Encode descriptor
---------------------

An encode descriptor uses the same layout. OP is 2. The fields TAG, K, MEMORY,
ILV_MODE, POLY_FB, POLY_FF, F1, F2, E, K0, PUNCT_MASK, PUNCT_PERIOD, IN_ADDR
(K bits packed, K/8 bytes), TABLE_ADDR and OUT_ADDR (E bits packed) are used,
and every other field is ignored.

5.3 Completion record
---------------------

A completion record is laid out as below. Bytes 0x10 to 0x1B and every bit not
listed are written as zero.

======  =======  ==============  ===============================================
Offset  Bits     Field           Description
======  =======  ==============  ===============================================
0x00    31:0     TAG             TAG of the descriptor, zero after a fetch error
0x04    7:0      STATUS          Status code (section 5.4)
0x04    15:8     DETAIL          Failing field or failing transfer
0x04    16       RING            0 = decode ring, 1 = encode ring
0x04    21:20    HARQ_STATE      0 = unchanged, 1 = updated, 2 = undefined
0x08    15:0     INDEX           Descriptor ring index of the job
0x0C    5:0      HALF_USED       Half-iterations of the output decisions
0x0C    8        CRC_CHECKED     CRC_LEN was nonzero
0x0C    9        CRC_PASS        The output decisions pass the CRC
0x0C    13:12    STOP_REASON     0 = limit, 1 = CRC, 2 = stability
0x0C    28:16    SIGN_FLIPS      Sign flips of the output half-iteration
0x1C    31       PHASE           Phase of this pass through the ring
======  =======  ==============  ===============================================

The statistics at 0x0C are zero for encode jobs and for every job whose status
is not OK.

5.4 Status codes
----------------

The status codes are listed below.

====  ===========  =============================================================
Code  Name         Meaning and DETAIL
====  ===========  =============================================================
0     OK           The job completed. DETAIL is zero.
1     BAD_FIELD    A field failed its check. DETAIL is the field code.
2     UNSUPPORTED  The job needs a build option that is left out. DETAIL is the
                   field code.
3     BAD_TABLE    The interleaver table is not a permutation of 0 to K - 1.
                   DETAIL is zero.
4     DMA_ERR      A transfer of the job returned SLVERR or DECERR. DETAIL bits
                   3:0 give the transfer and bits 5:4 the response.
5     FETCH_ERR    The descriptor could not be read. DETAIL as for DMA_ERR.
====  ===========  =============================================================

The transfer codes used in DETAIL are listed below.

====  ========================
Code  Transfer
====  ========================
0     Descriptor fetch
1     Input LLR read
2     HARQ read
3     Table read
4     Encoder input read
8     HARQ write-back
9     Hard-decision write
10    Soft-output write
11    Encoder output write
====  ========================

A job ends with its first failed transfer, and every transfer of a job starts
only after the earlier ones have succeeded, except for the pairs listed
below, which run together. The table read of a table-mode decode job comes
before its input LLR and HARQ reads (section 8.6). When both transfers of
such a pair fail, DETAIL is given as in the table. It never names a transfer that did not fail, and
bits 5:4 always hold the response of the transfer that bits 3:0 name.

=======================================  ========================================
Transfers that can fail together         DETAIL
=======================================  ========================================
Input LLR read and HARQ read of a        Either transfer. Which one is free, even
combining decode job                     when one error reaches the ports first.
Hard-decision and soft-output writes of  Either transfer, as above.
a decode job
Input read and table read of a           The input read (code 4), whose error
table-mode encode job                    comes first because both use ID 4.
=======================================  ========================================

HARQ_STATE tells software what a failed job left in its HARQ buffer. It is 0
when HARQ_MODE is off or the job ended before its write-back started, 1 when
the write-back completed, and 2 when a write-back transfer failed, in which
case the buffer contents are undefined. After a DMA_ERR with HARQ_STATE 1 the
buffer already holds this transmission. To decode it again without adding the
transmission twice, software submits a combine job whose E input LLRs are all
zero.

6. Interrupts
=============

The interrupt causes are levels over the records that software has not yet
acknowledged. The pending count is P = (CPL_PROD - CPL_CONS) mod size. The
conditions are:

* COUNT holds when COAL_COUNT is nonzero and P >= COAL_COUNT.
* TIMER holds when COAL_TIMEOUT is nonzero, P > 0 and the age counter has
  reached COAL_TIMEOUT. The age counter is zero while P is zero and in the
  cycle in which a CPL_CONS write takes effect, and otherwise counts up by one
  in each cycle after one in which P is nonzero, saturating at its maximum.
* ERROR holds when a record with a status other than OK lies among the P
  pending records.

An IRQ_STATUS bit is set after every cycle in which its condition holds.
Writing 1 clears it only when its condition no longer holds. CPL_WRITE mirrors
CPL_ERR.VALID. ``irq`` is asserted one cycle after any IRQ_STATUS bit is set
together with its IRQ_MASK bit, and stays asserted as long as such a bit is
set. Software acknowledges records by writing CPL_CONS and then writing 1 to
the status bits it has handled. An error completion sets ERROR in the cycle
after CPL_PROD passes its record, so it interrupts at once.

A completion-record write that returns SLVERR or DECERR sets CPL_ERR.VALID,
CPL_ERR.RESP and CPL_ERR_INDEX to the first record of that write and
interrupts at once. CPL_PROD stays at that record, and no record write is
requested after the cycle in which the failed response is accepted. Responses
to writes issued before the retry never change CPL_ERR or CPL_PROD. Records
from CPL_ERR_INDEX on can reach memory with the current phase while
CPL_ERR.VALID is set, so software scans no further than CPL_PROD. When
software has written 1 to CPL_ERR.VALID and the last of those responses has
returned, the block writes the failed record and every later record again, in
order and unchanged.

The latencies of the activity bits and of the completion and interrupt path
are given in the table below. Each is counted in clock cycles from its
reference cycle to the first cycle in which the result can be read or seen on
``irq``. The write response of a completion-record write is the handshake on
the B channel for its one burst (section 4.3). A register write takes effect 2
cycles after the later of its AW and W handshakes, which is the first cycle of
its BVALID, and a register read returns the value held in the cycle of its AR
handshake.

============================================  ==================================  ======
Result                                        Reference                           Cycles
============================================  ==================================  ======
STATUS.BUSY and CTRL.ACTIVE set               PROD or ENABLE write takes effect   1
CTRL.ACTIVE clear                             Last R beat of the descriptor read  7
CPL_PROD passes the first record of a write   OKAY write response                 4
CPL_PROD passes each further record           Previous record passed              1
STATUS.BUSY clear                             CPL_PROD passes the last record     0
CPL_ERR.VALID and IRQ_STATUS.CPL_WRITE set    SLVERR or DECERR write response     4
IRQ_STATUS COUNT, TIMER or ERROR set          Cycle in which its condition holds  1
IRQ_STATUS COUNT, TIMER or ERROR cleared      W1C write takes effect              0
CPL_ERR.VALID and IRQ_STATUS.CPL_WRITE clear  W1C write takes effect              0
P and the conditions use the new CPL_CONS     CPL_CONS write takes effect         0
Age counter at zero                           CPL_CONS write takes effect         0
``irq`` follows IRQ_STATUS and IRQ_MASK       Change of either                    1
============================================  ==================================  ======

The row for STATUS.BUSY and CTRL.ACTIVE set holds for a PROD or ENABLE write
that gives an enabled ring a descriptor to read while BUSY is clear, and
ACTIVE is the bit of that ring. A descriptor read that starts while BUSY is
already set sets ACTIVE of its ring no later than the first cycle of its
ARVALID.

A W1C write of COUNT, TIMER or ERROR leaves the bit set when its condition
held in the cycle before the write takes effect. The conditions are evaluated
on CPL_PROD, CPL_CONS and the age counter of the same cycle. An error record
that is the first of its write therefore raises ``irq`` 6 cycles after the
write response, a failed write raises it after 5, and the TIMER cause raises
it COAL_TIMEOUT + 6 cycles after the response that makes P nonzero. A CPL_CONS
write (section 3.3) is checked against CPL_PROD of the cycle before it takes
effect.

The block takes completion write responses at most every second cycle. This
spacing counts every B handshake on ID 3, the responses ignored after a failed
record write included. Each response is counted from its handshake or from 2
cycles after the cycle from which the previous response was counted, whichever
is later. The first record of a write also waits until the records before it
have passed, so it passes in the later of the cycle given by the table and the
cycle after the previous record.

7. Parameter checks
===================

Every field is checked when the descriptor arrives, in the order of the table
below. The first failing check gives the status and DETAIL of the job. A
failing job is not loaded, decoded or encoded. It keeps its place in the
order of its ring and completes with its status.

====  ============  ===============================================  ==============
Code  Field         Accepted values                                  Applies to
====  ============  ===============================================  ==============
1     OP            1 on the decode ring, 2 on the encode ring.      both
                    When ENCODER is left out, every descriptor of
                    the encode ring that can be read completes
                    UNSUPPORTED with this code.
2     K             Multiple of 8, 40 to 6,144                       both
3     WINDOWS       0, 1, 2, 4 or 8, and K/M even                    decode
4     MEMORY        2 or 3                                           both
5     POLY_FB       Bits 0 and m set, bits above m clear             both
6     POLY_FF       Nonzero, bits above m clear                      both
7     ILV_MODE      UNSUPPORTED for table mode when TABLE is left    both
                    out
8     QPP           In QPP mode: F1 < K, F2 < K, gcd(F1, K) = 1 and  both
                    K divides F2^12
9     E             20 K <= 19 E and E <= 5 K                        both
10    K0            K0 < Ncb                                         both
11    MASK          1 <= PUNCT_PERIOD <= 32 and PUNCT_MASK has a     both
                    set bit below PUNCT_PERIOD
12    HARQ_MODE     0, 1 or 2. UNSUPPORTED for 1 or 2 when HARQ is   decode
                    left out.
13    SOFT_OUT      UNSUPPORTED when set and SOFT_OUT is left out    decode
14    IN_SHIFT      -3 to 3                                          decode
15    HALF_LIMIT    1 to 32                                          decode
16    MIN_HALF      0 to HALF_LIMIT                                  decode
17    CRC           CRC_LEN <= 24, CRC_LEN < K and CRC_POLY has no   decode
                    set bit at or above CRC_LEN
18    SCALE         Every one of the 32 bytes is 0 to 16             decode
19    ADDR          Bits 63:48 clear in every address the job uses   both
====  ============  ===============================================  ==============

With WINDOWS = 0 the window count is 8 when 16 divides K and 4 otherwise. The
QPP test is exact because K <= 6,144 has no prime power above 2^12. An
address is used when the job reads or writes its buffer: IN_ADDR and OUT_ADDR
always, HARQ_ADDR when HARQ_MODE is not off, TABLE_ADDR in table mode and
SOFT_ADDR when SOFT_OUT is set.

8. Data formats
===============

8.1 LLRs
--------

LLRs are two's complement, and a positive value means bit 0. Saturation is
symmetric: an 8-bit value is limited to -127 to 127, a 6-bit value to -31 to
31 and a 7-bit value to -63 to 63. In this document sat_n(x) limits x to
the n-bit range and x >> r is an arithmetic shift that rounds toward minus
infinity.

8.2 Circular buffer
-------------------

The circular buffer of a code block has Ncb = 3K + 4m positions. Position q
holds the bit given in the table below, where c is the information bit, z and
z' the parity of encoder 1 and encoder 2, and x, x' the tail systematic bits of
the two encoders (section 11).

=======================  ===========================================
Positions                Contents
=======================  ===========================================
k, 0 <= k < K            c(k)
K + i, 0 <= i < m        x(i), tail systematic of encoder 1
K + m + i, 0 <= i < m    x'(i), tail systematic of encoder 2
K + 2m + 2k              z(k), 0 <= k < K
K + 2m + 2k + 1          z'(k), 0 <= k < K
3K + 2m + 2i             z(K + i), tail parity of encoder 1
3K + 2m + 2i + 1         z'(K + i), tail parity of encoder 2
=======================  ===========================================

8.3 Puncturing and repetition
-----------------------------

Position q is transmitted when q < K + 2m, or when bit (q - K - 2m) mod
PUNCT_PERIOD of PUNCT_MASK is set. The transmitted sequence starts at
position K0, visits positions in increasing order, wraps from Ncb - 1 to 0,
skips positions that are not transmitted, and ends after E positions. When E
exceeds the number of transmitted positions, positions are visited again, as
many times as needed. Received value e (0 <= e < E) belongs to the e-th
visited position.

8.4 Input shift and combining
-----------------------------

Received LLRs are E signed bytes at IN_ADDR. Value x is shifted first. With
IN_SHIFT = s >= 0 the result is v = sat_8(x * 2^s). With s < 0 and r = -s
the result is v = sat_8((x + 2^(r-1)) >> r). Note that x = -128 with s = 0
gives -127.

Each position q has an accumulator A(q). It starts at sat_8(H(q)), the old
HARQ byte at HARQ_ADDR + q, when HARQ_MODE is combine, and at 0 otherwise.
The received values are added in transmission order, A(q) = sat_8(A(q) + v),
so a position that is not received keeps its start value. With HARQ_MODE
store or combine, every one of the Ncb bytes A(q) is written to HARQ_ADDR + q
after every read of the job (and, in table mode, the table check) has
succeeded. A job that fails before then leaves the HARQ buffer unchanged.

8.5 Decoder input
-----------------

The decoder input at position q is d(q) = sat_6(A(q)) when DEC_SHIFT is 0 and
d(q) = sat_6((A(q) + 2^(t-1)) >> t) for DEC_SHIFT = t > 0. The decoder takes
these values from the circular buffer:

* Ls(k) = d(k), the systematic LLR of bit k;
* Lp1(k) = d(K + 2m + 2k) and Lp2(k) = d(K + 2m + 2k + 1), the parity LLRs
  of step k of constituents 1 and 2;
* Lt1(i) = d(K + i) and Lt2(i) = d(K + m + i), the tail systematic LLRs;
* Lq1(i) = d(3K + 2m + 2i) and Lq2(i) = d(3K + 2m + 2i + 1), the tail parity
  LLRs.

8.6 Interleaver table
---------------------

In table mode the table is K entries of 16 bits at TABLE_ADDR, entry j
holding pi(j). A table with an entry of K or more, or with a repeated entry,
fails the job with BAD_TABLE. A failed table read ends the job with DMA_ERR,
even when an entry read before the failure was already bad. In QPP mode
pi(j) = (F1 j + F2 j^2) mod K.

A table-mode decode job reads its table before any other transfer. Its input
LLR and HARQ reads start only after the table read has succeeded and the
table has passed the checks above, so a job with a bad table ends with
BAD_TABLE and makes no other transfer. An encode job with a bad table
completes with BAD_TABLE and writes no output.

8.7 Outputs
-----------

Hard decisions are K/8 bytes at OUT_ADDR, decision k in bit k mod 8 of byte
k/8. Soft output is K signed bytes at SOFT_ADDR, byte k holding
sat_8(Lapp(k)) of the output half-iteration. Encoder input is K/8 bytes at
IN_ADDR packed the same way as hard decisions. Encoder output is ceil(E/8)
bytes at OUT_ADDR, transmitted bit e in bit e mod 8 of byte e/8, with the
unused high bits of the last byte written as zero.

9. Decoder
==========

The decoder computes max-log-MAP in exact integer arithmetic as defined in
this section. The hardware uses 10-bit state metrics with modulo
normalization. Its results equal the unbounded integer results defined here
for every job that passes the checks.

9.1 Trellis
-----------

The encoder state has three register bits r1, r2, r3 and is numbered
s = r1 + 2 r2 + 4 r3. Memory-2 codes use the same eight states, with r3
holding the delayed r2 and no tap on it. With f(i) the bits of POLY_FB and
g(i) those of POLY_FF, input bit u in state s gives

* a = u XOR f(1) r1 XOR f(2) r2 XOR f(3) r3,
* parity p = g(0) a XOR g(1) r1 XOR g(2) r2 XOR g(3) r3,
* next state s' = a + 2 r1 + 4 r2.

Every state therefore has two successors and two predecessors.

9.2 Branch metrics
------------------

For step k of a constituent, with systematic LLR Ls, a priori LLR La and
parity LLR Lp, the combined input is Lsa = sat_7(Ls + La), and the branch
with input u and parity p has the metric

    gamma = (u = 0 ? Lsa : 0) + (p = 0 ? Lp : 0).

9.3 Recursions and a posteriori LLR
-----------------------------------

The forward and backward recursions are

    alpha(k+1, s') = max over branches s -> s' of alpha(k, s) + gamma(k, s, s')
    beta(k, s)     = max over branches s -> s' of beta(k+1, s') + gamma(k, s, s')

and the a posteriori LLR of step k is

    Lapp(k) = max over branches with u = 0 of [alpha(k, s) + gamma(k) + beta(k+1, s')]
            - max over branches with u = 1 of [alpha(k, s) + gamma(k) + beta(k+1, s')].

Adding a constant to every element of an alpha or beta vector does not change
any result, so start vectors are given up to such a constant.

9.4 Windows and sub-windows
---------------------------

The K steps are split into M windows of S = K/M steps. Window w covers steps
wS to (w+1)S - 1 and is cut into N = ceil(S/32) sub-windows. Sub-window n
covers steps wS + 32n to wS + min(32(n+1), S) - 1. The forward recursion runs
through the whole window. The backward recursion runs separately in each
sub-window, from its last step down to its first.

9.5 Start vectors
-----------------

A constituent runs once in every other half-iteration. Run r of a
constituent is its (r+1)-th run in the job (half-iteration 2r for constituent
1 and 2r + 1 for constituent 2). The start vectors of run r are:

* forward, window 0: 0 for state 0 and -256 for every other state, in every
  run;
* forward, window w > 0: all zero in run 0, and in run r > 0 the vector
  alpha(wS) that window w - 1 reached in run r - 1;
* backward, end of sub-window n < N - 1 of any window: all zero in run 0, and
  in run r > 0 the vector beta(wS + 32(n+1)) that sub-window n + 1 reached in
  run r - 1;
* backward, end of the last sub-window of window w < M - 1: all zero in run 0,
  and in run r > 0 the vector beta((w+1)S) that the first sub-window of window
  w + 1 reached in run r - 1;
* backward, end of the last sub-window of window M - 1: beta(K) from the tail
  (section 9.6), in every run.

9.6 Tail
--------

Constituent c has tail LLRs Lt_c(i) and Lq_c(i) for i = 0 to m - 1. The tail
recursion starts from beta(K + m, s) = 0 for the states with r1 = r2 = 0
when m = 2, or for state 0 when m = 3, and -256 for every other state. The
tail step from state s has input u = f(1) r1 XOR f(2) r2 XOR f(3) r3, so that
a = 0, and parity p = g(1) r1 XOR g(2) r2 XOR g(3) r3. Then, for i = m - 1
down to 0,

    beta(K + i, s) = beta(K + i + 1, 2 r1 + 4 r2) + (u = 0 ? Lt_c(i) : 0) + (p = 0 ? Lq_c(i) : 0).

9.7 Half-iterations
-------------------

Half-iteration h runs constituent 1 when h is even and constituent 2 when h
is odd. Every address a from 0 to K - 1 holds an extrinsic value X(a), which
is zero before half-iteration 0.

Constituent 1 at step k uses address a = k, Ls(a), La = X(a) and Lp1(k).
Constituent 2 at step j uses address a = pi(j), Ls(a), La = X(a) and Lp2(j).
For each step the half-iteration computes Lapp and

    Le = Lapp - Lsa,
    X'(a) = sat_7((Le * SCALE[h] + 8) >> 4),
    hd_h(a) = 1 when Lapp < 0, else 0.

Every X(a) read in half-iteration h is the value written in half-iteration
h - 1. The new values X'(a) replace X(a) for half-iteration h + 1.

The sign flips of half-iteration h are the number of addresses with
hd_h(a) different from hd_(h-1)(a). For h = 0 the comparison is with the
channel decision, 1 when Ls(a) < 0.

9.8 Recommended settings
------------------------

Firmware should program the settings below for LLRs of BPSK or QPSK symbols.
They were chosen with the bit-exact model at K = 6,144, rate 1/3 and six
iterations over AWGN. Other codes, block sizes and rates have not been
measured.

============  ==================================================================
Setting       Recommended value
============  ==================================================================
Input LLRs    Six times the channel LLR 2y/sigma^2, rounded and limited to
              -127 to 127
IN_SHIFT      0
DEC_SHIFT     0
SCALE[h]      8, 9, 10, 11, 12 and 13 for h = 0 to 5, and 14 from h = 6 on
============  ==================================================================

The scale factor starts low because every backward recursion of a
constituent's first run starts from a zero vector at its sub-window end, so
the first extrinsic values are less reliable than later ones. A front end
that delivers another LLR scale should use IN_SHIFT or DEC_SHIFT to bring the
decoder input to about this scale. Input gains from 5 to 7 gave the same
frame error rate within the measurement noise.

10. Iteration control and CRC
=============================

Half-iterations run from h = 0. After half-iteration h, the job stops with
the decisions of h as output when one of the conditions below holds, tested
in this order:

#. STAB_EN is set, h + 1 >= MIN_HALF and the sign flips of h are zero
   (stop reason 2);
#. CRC_LEN is nonzero, h + 1 >= MIN_HALF and hd_h passes the CRC (stop
   reason 1);
#. h + 1 = HALF_LIMIT (stop reason 0).

The record then gives HALF_USED = h + 1, CRC_CHECKED = (CRC_LEN > 0), CRC_PASS
for the decisions of h (zero when CRC_LEN is zero) and the sign flips of h.

The CRC of length L runs over the K decisions in natural order with an L-bit
register that starts at zero. For each decision b, in order k = 0 to K - 1,
the feedback is the register's bit L - 1 XOR b, the register shifts left by
one, and when the feedback is 1 it is XORed with CRC_POLY. The decisions pass
when the register is zero at the end. This is the usual check of a
non-reflected CRC with no final inversion, whose last L bits are the CRC with
its highest-order bit first.

11. Encoder
===========

Each constituent encoder starts in state zero and runs the step of section
9.1 with u = c(k) for encoder 1 and u = c(pi(k)) for encoder 2, k = 0 to
K - 1, producing z(k) and z'(k). Each then runs m tail steps with
u = f(1) r1 XOR f(2) r2 XOR f(3) r3, so that a = 0. Tail step i gives the tail
systematic bit x(i) (or x'(i)) = u and the tail parity z(K + i) (or
z'(K + i)) = p. The circular buffer of section 8.2 is then transmitted as
section 8.3 describes.

Encode jobs overlap. The input of a job is read while earlier jobs are
encoded, rate matched and written, and the output write of a job can be
requested before the responses to the writes of earlier jobs have returned.
Up to 8 input reads and 8 output writes of the encoder are in flight. Encode
jobs complete in ring order, and the completion record of each job is written
after the response to its own output write. Both constituents run 16 steps
per cycle for every K, and a stream of encode jobs behind a 200-cycle memory
sustains at least 16 output bits per cycle in steady state for E of at least
480. Below that the ports bound the rate. A job of that size makes one input
read and one output write, which share the 8 read and 8 write bursts in
flight with the descriptor reads and record writes, and this allows about
one job every 30 cycles behind a 200-cycle memory.

The outcomes where encode jobs meet on one buffer, or where a transfer of one
of them fails, are listed below.

==========================================  ======================================
Case                                        Outcome
==========================================  ======================================
Two encode jobs with overlapping output     The later job's bytes remain, because
buffers                                     both writes use the encoder output
                                            client in job order.
An encode job reads a buffer that an        The order is free and the data read
earlier encode job writes                   is undefined.
The input read of a job fails               The job completes with DMA_ERR and
                                            transfer code 4. Later jobs, whose
                                            reads may already be in flight, run
                                            normally.
The table read of a table-mode job fails    The job's remaining stages are
                                            skipped and it completes with DMA_ERR
                                            and transfer code 3. Later jobs run
                                            normally.
The output write of a job fails             The job completes with DMA_ERR and
                                            transfer code 11. Writes already
                                            requested for later jobs complete
                                            normally.
==========================================  ======================================

12. Errors and resources
========================

A DMA error on any transfer of a job ends the job with DMA_ERR. No further
transfer is started for the job. Its transfers that have already started run
to their end as section 2.4 describes, and their read data is discarded. Its
remaining stages are skipped, and later jobs run normally. Hard-decision and
soft-output buffers of such a job are undefined. A HARQ write-back can fail
while its job already decodes. The decode then runs to its end, no output
write is started, and the record carries DMA_ERR, the HARQ write-back
transfer code and HARQ_STATE 2. A descriptor that cannot be read completes
its ring index with FETCH_ERR. No error of a job stops the queue.

Every resource a job holds (its channel-store half, the table RAM, its
hard-decision set and its job slot) is released when the job leaves the
pipeline for any reason.

The completion record of a job is written after the write responses of all
its data writes have returned.
