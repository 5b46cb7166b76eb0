.. =============================================================================
.. architecture.rst : Pinios-TDEC microarchitecture
.. =============================================================================

##############################
Pinios-TDEC Microarchitecture
##############################

1. Overview
===========

Pinios-TDEC is built as a four-stage job pipeline around one AXI4 manager.
Jobs travel between stages as a token (``ptd_pkg::job_t``) that carries every
descriptor field, the job's outcome and the resources it holds. Each stage
holds at most one job and hands the token on with a valid/ready handshake, so
jobs of one ring stay in order without a reorder buffer. A job that failed a
check or a transfer keeps travelling as a token, and each stage passes it on
without work. All units run on ``clk`` and reset synchronously on ``rst_n``.

The units and their connections are shown below.

.. code-block:: text

      AXI4-Lite                                                   irq
          |                                                        ^
      ptd_csr ---- ptd_job_queue (fetch, check, completion, interrupts)
                     |  ^                                   |  ^
                     v  |                                   v  |
   +----------- ptd_agu (QPP set-up, table) ---+       ptd_encoder
   |                 v                         |       ptd_rate_match
   |            ptd_derm (de-rate-match, HARQ) |            |
   |                 v                         |            |
   |            ptd_llr_store (2 x 8 banks)    |            |
   |                 v                         |            |
   |  ptd_iter_ctrl -> ptd_siso_array <-> ptd_perm_net <-> ptd_ext_store
   |                 v                                      |
   |            ptd_output (hard, soft, statistics)         |
   |                 |                                      |
   +---------------- ptd_dma (AXI4 manager, 5 read and 5 write clients)
                           |
                       AXI4 256-bit

2. Job pipeline
===============

The stages and the resources each one holds are listed below.

==========  =====================  =============================================
Stage       Units                  Resources
==========  =====================  =============================================
Fetch       ptd_job_queue          Prefetch queue and checkers of the ring
Set-up      ptd_agu                Shadow QPP start values, table RAM
Load        ptd_derm               One channel-store half, both for a HARQ job
                                   that finds them free (section 5)
Decode      ptd_iter_ctrl,         Channel-store half, extrinsic store,
            ptd_siso_array,        hard-decision set
            ptd_perm_net,
            ptd_ext_store
Output      ptd_output             Hard-decision set until read
==========  =====================  =============================================

The decode stage takes the next job into shadow configuration while the
current job runs, so labels, tail metrics and start values are ready when the
last write of the current job has landed. Every resource is released when the
token leaves the stage that holds it, whatever the job's status.

Encode jobs take their own path through ``ptd_encoder`` and
``ptd_rate_match`` (section 7), where several jobs are in flight at once.
Completions of both paths meet in the job queue, which writes the records to
the shared completion ring in the order the tokens return.

3. Register file and job queue
==============================

3.1 Descriptor fetch
--------------------

``ptd_csr`` decodes AXI4-Lite accesses and holds the configuration registers.
``ptd_job_queue`` reads descriptors ahead of the jobs in flight, checks them
and writes the completion records. Each ring has a fetch index F beside its
CONS. ``ptd_jq_fetch`` decides a read of ring r when ENABLE is set, F differs
from PROD and the ring's prefetch queue has room for the whole read. The read
covers n = min(8, (PROD - F) mod size, size - F) descriptors at BASE + 128 F,
so it never passes PROD or the ring end, and F advances by n at the decision.
Decisions alternate between the rings when both can be read, and one is made
in every cycle in which the request register is free or is being accepted.

A read belongs to the transfer FIFO from the cycle it is decided. The FIFO
keeps the ring, first index, count and a drop flag of every read in flight,
and CTRL.ACTIVE of a ring is set while the FIFO holds one of its reads.
Room is counted per ring as queued descriptors plus descriptors requested and
not yet returned, so the queue never refuses a beat and ``data_ready`` stays
high. An accepted BASE or SIZE write sets F with CONS to zero. Such a write is
ignored while ACTIVE is set, so no read returns into a moved ring.

Beats return in request order, so the head of the FIFO names the ring of each
beat. The fourth beat of a descriptor pushes a queue entry and advances CONS.
A failing beat ends its read (the DMA delivers every beat before it and then
one error beat). The descriptor that holds it is pushed as a FETCH_ERR entry
and CONS moves past it. F is set back to the descriptor after it, the younger
reads of the ring are marked drop (their beats are discarded and their room
comes back with their last beat), and the rest is read again.

The parameters of the job queue are listed below. The ring size itself is the
SIZE register, so a proof can work with rings of two or four entries.

=================  =======  ================================================
Parameter          Default  Meaning
=================  =======  ================================================
``QUEUE_DEPTH``    16       Descriptors in the prefetch queue of each ring
``BURST_DESCS``    8        Descriptors per read at most
``TRANSFERS``      4        Descriptor reads in flight, both rings
``DEC_CHECKERS``   2        Checkers of the decode ring
``ENC_CHECKERS``   3        Checkers of the encode ring
``CPL_SLOTS``      16       Records taken and not yet acknowledged
``CPL_BURST``      8        Records per write at most
``CPL_TRANSFERS``  4        Record writes in flight
=================  =======  ================================================

3.2 Ring queues and checks
--------------------------

``ptd_jq_ring`` holds one ring's prefetch queue, a ``ptd_ram_1r1w`` of 64 rows
of 256 bits (four rows per descriptor) with the index, error flag and
response of each entry in flops. Its reader moves the head entry into a
1,024-bit assembly register in five cycles and hands it to the next checker
in rotation. The checkers are ``ptd_jq_check`` instances. Each one checks
every field and runs the QPP test on ``ptd_jq_qpp``, a modular multiplier
that takes two multiplier bits per cycle and a binary GCD unit that halves a
difference in the step that forms it. The result is ready at most 30 cycles
after the checker takes its descriptor (``make test-jq``, every legal K), and
the test fails above 97 cycles, the limit at which three checkers still pass
one job every 33.2 cycles. Results are taken in the same rotation, so jobs of
one ring stay in descriptor order, and the checker holding the oldest job
drives the ring's job port directly.
Because each ring has its own queue, room and checkers, a job waiting for the
decoder never holds back an encode job, and the reverse.

3.3 Completion records
----------------------

``ptd_jq_complete`` takes finished tokens round robin from the decode path,
the encode path and, without the encoder, the encode ring's local
completions. A token is taken when the record buffer has a free entry and the
ring is not full, that is (T + 1) mod size differs from CPL_CONS for the slot
T of the next record. Taking assigns the slot and the phase, and the record is
stored in a 16-entry ``ptd_ram_1r1w``.

A write covers the waiting records from the issue pointer, at most eight and
never past the ring end or a 4 KiB boundary, so the DMA never splits it and
every write has one response. It starts at once when no record write is in
flight. While one is in flight, the next starts only with eight records or
when no job is ahead of the writer, and a write cut short at the ring end or
the boundary waits like any other. A job is ahead from its descriptor read
until its token is taken. ``ptd_job_queue`` flags this when its count of
descriptors in flight exceeds the records held, one cycle late because the
flag is registered. In a stream the records taken during one write round trip
therefore share the next write, so the stream holds one write burst for its
records, and the last records go as soon as they are taken. Responses return
in request order. An OKAY response retires the write's records one per cycle,
advancing CPL_PROD and strobing ``ptd_jq_irq``, so interrupts count only
records whose write has been acknowledged.

A failed response sets CPL_ERR with the first record of that write and stops
new writes. Responses of writes issued before the retry are collected and
never change CPL_ERR or CPL_PROD. When CPL_ERR.VALID has been cleared and the
last of them has returned, the issue pointer goes back to CPL_PROD and every
record from there is written again unchanged.

3.4 Budget
----------

The supply rates of the job queue behind a 200-cycle memory are listed below
against an encode stream at E = 480, which needs one job every 30 cycles for
16 bits per cycle.

==========================  ==========================================  ======
Step                        Rate                                        Cycles
                                                                        per job
==========================  ==========================================  ======
Descriptor reads            16 descriptors per round trip of about       15
                            245 cycles
Reader                      four row reads and one hand-over             5
Checks                      3 checkers, at most 32 cycles each           11
Hand-over and record take   one per cycle                                1
Record writes               one write of up to eight records per         26
                            round trip of about 210 cycles
==========================  ==========================================  ======

The DMA keeps at most 8 write bursts open, each for about 210 cycles from its
grant to its response. The record writes of a stream hold one of them, which
leaves 7 for the encoder output, about one job every 30 cycles. Each further
record burst in flight would cost the output one job per round trip, which is
why a partial record write waits while jobs are ahead. The rates of the
E = 480 streams over buffer placements are measured by ``make enc-sweep``.

Decode jobs ask far less of the job queue. The stream of 64 decode jobs at
K = 40 and eight iterations (``stream_k40``, reported without a target) and
the K = 40 latency run (``latency_k40``) are timed by ``make test-top``, and
their current figures are in the README (Measured results).

4. DMA
======

``ptd_dma`` is an AXI4 manager with 256-bit data that serves five read and
five write clients, each with its own AXI ID. A client can present its next
request as soon as ``req_ready`` allows, while its earlier transfers are still
in flight, and each client can be granted a burst in every cycle. At most 8
read and 8 write bursts are open at a time. A read burst is open from its
grant to its last beat and a write burst from its grant to its response.

4.1 Transfers and bursts
------------------------

Each client holds a transfer table. An accepted request is written into a
free slot with its beat address, its memory and client beat counts, its start
lane, tail and first burst length, and ``req_ready`` (registered) stays high
while a slot is free. The alignment state of a transfer thus travels with its
bursts as a slot number. The issue side walks the slots in request order and
keeps the address, the beats left and the length of the next burst in
registers. The length of the burst after a grant is computed in the grant
cycle, so the client can request again in the next cycle, and the next slot
is loaded in the cycle of the last grant of a transfer. A burst is split only
where the 32-beat limit or a 4 KiB boundary requires it.

The transfer table, the issue side, the burst tag FIFO and the status of each
slot (failure, response code, stored rows, issued flag and open bursts) are
the same in read and write clients and are placed in ``ptd_dma_burst_gen``.
Each client instantiates it and supplies the buffer room, the stop condition
of a failed transfer and the events that count rows and close bursts.

The arbiter is round robin over the requesting clients and grants one burst
per cycle while fewer than 8 bursts are open in that direction and the
two-entry AR or AW queue has room. A read burst is requested only when its
client's receive buffer has room for every beat of it, and a write burst only
when all of its data is in the send buffer, so RREADY stays high and the W
channel never waits on a client.

4.2 Read clients
----------------

Every grant pushes the slot number into the client's burst tag FIFO of 8
entries, and the last beat of the burst pops it. Data of one ID returns in
order, so the head tag names the transfer of each arriving beat. The lookup
stage reads the start lane and the failed flag of that slot, the beat is
rotated, and it is stored as one row of the receive buffer. The slot number
travels with the beat to the store stage, where each slot counts its stored
rows, its failure and its drained bursts.

The output side serves the oldest slot. It reads a row when that slot has a
stored row it has not read, merges it with the held row, and pushes a client
beat into a three-entry output FIFO. The start lane, byte count and flags
travel with each read step, so the next transfer follows in the next cycle.
The slot is freed when its last or error beat enters the output FIFO.

4.3 Write clients
-----------------

A write client takes data beats in request order into its send buffer and
counts the rows written to each slot. A burst of the slot being issued is
requested when that slot has every row the burst needs. A grant pushes the
burst into the two-entry AW queue and the eight-entry W order FIFO in the same
cycle, so W beats never wait for AWREADY. The AW entry carries the client,
address, length and W order slot. The W order entry carries the client, start
lane, tail lane, extra beat and first and last flags, and the W path rotates
and strobes the beats from these. A burst of the completion client is released
to W only when it is shown on AW or dropped by the stop, so no W beat leaves
for a dropped burst. A second burst tag FIFO per client maps each write response
to its slot. The oldest slot gets its response when all of its beats have
been taken and every issued burst has its response.

4.4 Buffers and rates
---------------------

The buffers are sized for a 200-cycle memory. A read client with B beats of
buffer keeps at most B beats in flight, so it runs at about B / 240 beats
per cycle. The R channel carries at most 256 beats per 240 cycles in 8
bursts. The read clients are listed below with their buffer, their transfer
slots and the lowest rate of two 18,444-byte transfers over the five seeds of
``make test-dma``, alone behind a fixed 200-cycle memory with full ready.

==============  ======  =====  ====  ======================================
Read client     Buffer  Slots  Rate  Need
==============  ======  =====  ====  ======================================
Descriptors     4 KiB   4      0.54  Four 8-descriptor reads in flight
Input LLRs      8 KiB   4      0.98  One beat per cycle
HARQ read       8 KiB   4      0.98  R channel shared with input LLRs
Table           2 KiB   4      0.27  2K bytes within one decode
Encoder input   2 KiB   8      0.27  Eight K = 504 inputs in flight
==============  ======  =====  ====  ======================================

Rates are in beats per cycle. With input LLRs and HARQ read streaming
together, the R channel carries at least 0.97 beats per cycle. Sixteen 1 KiB
descriptor reads take 1,058 cycles, and a stream of 63-byte encoder-input
reads completes one transfer every 26.5 to 29.5 cycles.

The write clients are listed below in the same way, with the rate at which
each takes data. A send buffer covers the burst being filled and the burst
being sent, because rows are freed as their W beats leave.

==============  ======  =====  ====  ======================================
Write client    Buffer  Slots  Rate  Need
==============  ======  =====  ====  ======================================
HARQ            2 KiB   4      1.00  Write-back at one beat per cycle
Hard decisions  2 KiB   4      1.00  24 beats per job
Soft output     2 KiB   4      1.00  192 beats per job
Completion      1 KiB   8      0.91  Several record writes in flight
Encoder output  2 KiB   8      1.00  Eight K = 504 outputs in flight
==============  ======  =====  ====  ======================================

A stream of 67-byte encoder-output writes completes one transfer every 27.5
to 30.4 cycles with 8 in flight. Every buffer is a ``ptd_ram_1r1w``. The
8 KiB buffers map onto eight 128x64 fakeregfile macros, 4 KiB onto four
128x64, 2 KiB onto four 64x64 and 1 KiB onto six 32x46, 50 macros in all.
The transfer tables and tag FIFOs are flops, about 107 bits per slot.

The buffer size and slot count of every client come from the functions
``dma_rd_buf_beats``, ``dma_rd_slots``, ``dma_wr_buf_beats`` and
``dma_wr_slots`` of ``ptd_pkg``, which the layout wrappers in ``syn/`` use
too. Slot and buffer pointers wrap by overflow, so both counts must be powers
of two, and each client stops elaboration with an error when one is not.

4.5 Errors and reset
--------------------

An SLVERR or DECERR ends the transfer it hits and no other, and no further
burst of that transfer is issued. On a read, the failing beat and the later
beats of the transfer are dropped and their rows given back at once. The
client receives the whole client beats that lie before the failing beat, then
one error beat once every issued burst of the transfer has returned. Later
transfers of the client keep running, and their data follows the error beat.

On a write, the issued bursts of the failed transfer carry all their W beats,
and beats the client still pushes for it are taken and dropped. Its rows that
were buffered but not sent lie between the rows of its last burst and those
of the next transfer, and rows are freed in ring order, so the issue side
skips them only after the last response of the failed transfer has returned
and then moves on. Later transfers keep their data and complete normally.

Reset clears every slot, tag FIFO, pointer, credit count and queue.
``req_ready`` is low in reset and high in the first cycle after it.

5. Load path
============

``ptd_derm`` walks the circular buffer 32 positions per cycle. A prefix count
of the puncture mask tells how many received bytes each group of positions
takes, and a row assembler collects 32 steps of one field into a 256-bit row
before writing it, because the macros have no write mask. Repetition passes
read, add and write whole rows. With HARQ store or combine the combined
buffer is read back from the store and written to memory after every read of
the job has succeeded, and the stage ends only after the last write response.
The write-back drives the HARQ write client from an output register backed
by a skid register. The write data port therefore comes from flops, a beat
can still leave in every cycle in which the client is ready, and the
write-back takes one cycle longer.

A combining job reads its input LLRs and its old HARQ buffer together, and
the two streams share the R channel. The HARQ buffer is read in two transfers
when K0 is not 0 (from the unit that holds K0 to the end, then from the start
up to that unit), and the second is requested as soon as the first is
accepted. The input read of a combining job is requested together with the
first HARQ read, as soon as ``ptd_derm_setup`` has the start position (about
six cycles after the job is taken). Requested alone, the input would take all
eight open bursts, and the R channel would idle while the first HARQ bursts
waited for a free one. At K = 6,144 and rate 1/3 the load stage of a
combining job takes about 2,200 cycles. It reads 1,154 beats over R behind a
200-cycle memory and then writes back 577 beats and waits for the last
response (about 825 cycles). This is hidden behind the previous job's decode
of about 5,000 cycles.

The first job of a run has nothing to hide behind. When a job with HARQ store
or combine finds both channel-store halves free, the loader writes every row
to both halves (``copy`` on the load port). Once every read of the job has
succeeded, the job's half is marked loaded and its token goes to the decode
stage with HARQ_STATE set to the internal value PENDING, while the write-back
reads the rows back from the other half, so the decoder and the write-back
do not meet on a bank. The write-back outcome follows on ``wb_note`` (error
flag and response) when the last write response has returned, and the loader
takes no new job before then, so a later job on the same HARQ buffer still
reads the written-back data. The set-up stage sees the same token and holds
the table read of a later table-mode job until the note, because the load
stage of the earlier job ends only at its last write response. The other half is free again when the note is
sent. ``ptd_iter_ctrl`` holds the finished job until the note has arrived and
then resolves HARQ_STATE. A failed write-back turns the token into DMA_ERR
with the write-back transfer code, and its hard-decision set is not reserved,
because the output stage skips a failed token. The job's channel half is
released as for any decoded job. In a run of four combining jobs this hides
the first write-back, about 825 cycles.

A QPP job leaves ``ptd_agu`` as soon as its start-value preparation begins,
with ``setup_held`` already set, because the preparation cannot fail. The
decode stage waits for ``agu_ready`` before it switches to the job, and a
failed token that holds a set-up is dropped only once ``agu_ready`` is set,
so an early token never frees a set-up that is still being prepared. A table
job still leaves after its table has been loaded and checked, because its
write-back depends on the check.

``ptd_llr_store`` holds two halves of eight banks, 72 rows of 256 bits each.
Window w owns the banks w·8/M to (w+1)·8/M - 1, and each bank holds 24 rows
per field (systematic, parity 1, parity 2). The loader writes one half while
the decode stage reads the other.

6. Decoder
==========

6.1 SISO engine
---------------

Each ``ptd_siso_engine`` decodes one window, two trellis steps per cycle. The
branch-metric stage saturates Ls + La to 7 bits and sums two-step metrics
ahead of the forward unit, so the radix-4 add-compare-select loop is one add,
one compare and one select. State metrics are 10 bits with modulo
normalization, and four candidates per state are compared by six parallel
comparators. The forward unit computes sub-window n while the backward unit
runs over sub-window n - 1 from a buffer of two sets of 16 step pairs. The LLR
unit takes metrics relative to state 0 and sums them at 13 bits, so the a
posteriori value is exact beyond ±511. The extrinsic is scaled by the
half-iteration's factor, rounded and saturated to 7 bits.

6.2 SISO array
--------------

``ptd_siso_array`` holds the eight engines, their channel row buffers, the
pooled boundary-metric store and the tail unit. A two-entry buffer on the
extrinsic read input and another on the write output let the engines' enable
be decided one cycle ahead, so every engine sees a registered enable of its
own instead of a handshake that fans out to about 3,300 flops per engine.
Engine w reads one row per field every 16 cycles from its window's banks.

The boundary stores of the engines form one pool of 24 entries per engine and
constituent, and window w uses the entries of engines w·8/M to (w+1)·8/M - 1
by sub-window index. The window-edge backward metrics are kept in two copies
that alternate by iteration, because engine w+1 writes them early in a
half-iteration and engine w reads them at its end.

6.3 Interleaver and extrinsic store
-----------------------------------

``ptd_agu`` produces 16 addresses per cycle. In QPP mode each lane runs the
step-2 recursion. Because K = M·S, the window start values reduce to
pi(wS) = S·((f1·w + f2·w²·S) mod M), which needs only 3-bit residues, so they
are ready within 30 cycles of set-up without a multiplier. In table mode the
addresses come from the table RAM, which is loaded and checked for range and
duplicates during set-up. The table RAM has two slots, so a table job can load
while the previous table job decodes. Its rotated read lanes are registered,
because the RAM outputs cross the whole macro array, and each table beat is
read one cycle ahead of its issue, so table and QPP addresses leave the AGU
with the same latency. The geometry of the next job (K, table mode and the
first pair of each bank) travels to the network on its own fields of the
address interface and is taken at the job switch.

``ptd_perm_net`` maps each address to a bank, sub-bank and row with seven
comparisons and one subtraction, and moves reads and writes through 16x16
crossbars, so any lane reaches any sub-bank. In table mode, collisions are
served one access per sub-bank per cycle and the array waits for the beat.
``ptd_ext_store`` holds the 16 extrinsic sub-banks, the two hard-decision sets
and, in builds with soft output, the two soft-output sets. The hard-decision
sets are sliced by sub-bank, so each slice takes at most one write per cycle.
Each slice is a 32x32 RAM with a bit write mask that holds both sets, one
32-pair group per row, and a natural-order 64-bit word takes one row from
every slice and a bank select. The CRC check and the output stage read
independently, so each has its own copy of the 16 slice RAMs. Each set keeps
the geometry of the job that wrote it, because the output stage reads it
after the next job has switched in.

The store is built from two units, which are laid out as separate pieces.
``ptd_ext_banks`` holds the 16 sub-banks. ``ptd_ext_sets`` holds the geometry
of both sets, the register that delays the decision writes by a cycle, the
two hard-decision read ports and the soft-output sets with their read port.
Each unit takes its part of the bank port of ``ptd_perm_net`` through its own
modport of ``ptd_bank_if`` (``banks`` and ``sets``), and no signal passes
between the two.

6.4 Iteration control
---------------------

``ptd_iter_ctrl`` starts each half-iteration after the last write of the one
before, because interleaved reads can touch any address. A token that failed
after set-up is passed on with a ``job_drop`` pulse, which frees the set-up
shadow that the AGU holds for it. A token whose HARQ write-back is still
running (section 5) is decoded normally and held at the end until
``wb_note`` has arrived. The unit counts sign flips for the stability stop
and checks the CRC of the previous half-iteration's decisions at 64 bits per
cycle while the next half-iteration runs. A
hard-decision set handed to the output stage stays reserved until the output
stage has read it.

6.5 Half-iteration timing
-------------------------

A half-iteration of K/(2M) step pairs takes K/(2M) + 32 cycles when no
sub-bank conflict or write back-pressure stalls it (``make test-array``). The
intervals are listed below for a last sub-window of 16 pairs, which is the
longest case. The AGU and the network bypass their output FIFOs when these are
empty, so the first read beat reaches the array four cycles after
``half_start``. The next half-iteration starts three cycles after the last
write, once that write has landed in its sub-bank, so no read of the next
half-iteration sees an old entry.

=======================================================  ===========
Interval                                                 Cycles
=======================================================  ===========
``half_start`` to first read beat                        4
First read beat to first pair taken (registered enable)  1
First to last pair taken                                 K/(2M) - 1
Last pair taken to last write                            25
Last write to next ``half_start``                        3
Total                                                    K/(2M) + 32
=======================================================  ===========

The 25 cycles after the last pair are the input register and the forward
branch metrics (2), the backward sweep of the last sub-window (16, the first
read one cycle after the forward unit has stored the last pair), and the
backward branch metrics, the LLR unit and the scaling (7). The step data of
the sub-window buffer is read without a register into the backward
branch-metric stage, and the LLR unit takes the metrics relative to state 0
and sums the path metrics in one stage. Neither merge touches the radix-4
loop, which stays one add, one compare and one select.

At a job switch the first half-iteration starts two cycles after
``job_switch``. The tail metrics of the new job are ready seven cycles after
the switch, and the array does not wait for them, because the last window
asks for them only after the forward unit has passed its last sub-window
(asserted in ``ptd_siso_array_chk``).

7. Encoder
==========

7.1 Pipeline
------------

``ptd_encoder`` and ``ptd_rate_match`` form a pipeline of five stages, each
working on its own job: input read, encode, rate match, output write and
response wait. A stage takes its next job in the cycle after it hands on the
last one, or for QPP encodes on the same clock edge, so nothing drains
between jobs. The input of job n+1 is read while job n is encoded and job n-1
is rate matched and written, and the write responses of several earlier jobs
can still be outstanding.

Jobs wait in 16 token slots in arrival order. Each stage keeps its own
pointer into the slots and moves it when it hands the job on, so encode jobs
keep their ring order without a reorder buffer. A job whose status is not OK
passes every stage without work. After its last output beat a job moves from
the slots to an eight-entry completion queue, which keeps only the fields of
its record, until its write response has returned.

The stages and what each one holds are listed below.

=============  ===================  ==============================================
Stage          Module               Holds
=============  ===================  ==============================================
Input read     ``ptd_enc_load``     Input-ring rows, up to 8 reads in flight
Encode         ``ptd_enc_core``     Prepared QPP start values, one lane context
Rate match     ``ptd_rate_match``   Circular-buffer words up to the last read
Output write   ``ptd_enc_write``    Output beat queue, the write being filled
Response wait  ``ptd_enc_write``    Completion-queue entry, up to 8 writes
=============  ===================  ==============================================

7.2 Input read
--------------

The input bits sit in a ring of 64 rows of 256 bits, kept once in natural
order and twice split into eight banks by bit address mod 8. A job of K bits
takes ceil(K/256) consecutive rows, modulo 64, from a base row that travels
in its token. Rows are taken when the read is requested and given back in job
order when the job passes the encode stage. That is after the lanes have
read its last group or, for a job whose read failed, when the encode stage
skips it.
A skip waits until the lanes are idle, so the rows of every earlier job are
back first. A job at K = 504 takes 2 rows and one at K = 6,144 takes 24, so
the ring holds up to 32 small jobs or two large ones and a third being read.

A read is requested as soon as the job's rows are free and fewer than 8 reads
are in flight, whatever the state of earlier reads. A table-mode job requests
its table (2K bytes) directly after its input. A queue of 8 entries keeps the
kind and base row of each request in request order, and the receive side pops
it at each last beat, because the DMA returns a client's data in request
order. Input beats are written to the job's rows. Table beats go to the
lanes, which take them only while that job is encoded, and the table beats of
a job whose input read failed are dropped. An input-read error gives the job
DMA_ERR and touches no other read.

The QPP lane start values (``ptd_enc_prep``) are computed ahead of the encode
stage. A set-up pointer walks the job ring in order, and every QPP job that is
OK when it passes is prepared in a doubling stage (10 cycles) and a lane stage
(16 cycles) that overlap, so a set-up can finish every 16 cycles. Finished
set-ups wait in a queue of two, and the encode stage takes the oldest for a
prepared job. A prepared job that fails later returns its set-up when it is
skipped.

7.3 Encode
----------

The lanes issue one group of 16 steps per cycle. When the last group of a
QPP job is issued and the next job is QPP and ready (input loaded, start
values prepared, circular-buffer words free), the lanes load the next job on
the same clock edge. Readiness is decided from registers one cycle earlier,
which is safe because every resource it counts can only grow until the encode
stage takes it. A table-mode job starts only in idle lanes and keeps the next
job waiting until its own last group has left, because its duplicate map and
outcome flags belong to it alone.

Each started job takes one of four contexts, which hold its trellis tables,
memory and circular-buffer bases until its last group has reached the buffer,
because up to three jobs can be in the lanes and constituent encoders at
once. The constituent encoders compute the tail bits from the state after the
last group in the cycle that produces its parity, and the systematic bits are
delayed to meet their parity, so a group reaches the circular buffer whole
with its tail.

``ptd_enc_core`` holds the contexts, the lanes (``ptd_enc_lanes``) and the
two constituent encoders (``ptd_enc_rsc``). The lanes keep the job registers,
the two-beat table queue, the lane positions with their QPP steps, the bank
reads and the data stage. The repeat check of a table job is held in two
``ptd_enc_seen`` parts, each with the map of four of the eight banks. The
lanes register the bank, row and copy of every granted table read and pass
them to the parts in the next cycle, and each part keeps its own repeat flag.
Both directions of the boundary therefore start or end at a register, and
the job's table is bad when a value was out of range or either part found a
repeat.

A table-read error ends the job early. The lanes issue one empty last group
in place of the remaining ones, so the job closes its circular-buffer words
and frees its rows in order, and the job completes with DMA_ERR and transfer
code 3 (table read). Jobs queued behind it run normally.

The circular buffer is a systematic RAM of 256 words and a parity RAM of 512
words of 64 positions, both used as rings. A job takes ceil((K + 2m)/64)
systematic words and floor((3K + 4m - 1)/64) - floor((K + 2m)/64) + 1 parity
words from its own bases, which travel in its token. Words are taken when the
encode starts and given back in job order when the rate matcher stops reading
the job. A job at K = 504 takes 8 and 17 words and one at K = 6,144 takes 97
and 193. The last group and its tail can complete two words in one cycle, so
each RAM is written through a four-entry queue, which never holds more than
three. The encode stage of a job ends when both of its last words are
written.

7.4 Rate match
--------------

The rate-match parameters (``ptd_rm_setup``, 15 cycles) are computed at most
two jobs ahead into one of two sets. The scan reads one word of 64 positions
per cycle from k0 on and wraps after the word that holds Ncb - 1. The
transmit mask of a word depends only on its position, so it is formed and
counted in the two cycles after the read is issued, against the bits still to
send. The scan stops there, at most two words past the last needed one, and
drops those words. The next job's scan starts two cycles later and its
circular-buffer words are given back at the stop, so the rate matcher spends
W + 3 cycles on a job of W words. The compaction and packing behind it run
without a gap between jobs, and each job ends with its own zero-padded last
beat.

7.5 Output write
----------------

The write of a job is requested when its rate matching starts, and its beats
leave the 64-entry output queue in order. After the last beat the job moves
to the completion queue and the next job's write can be requested at once.
Responses return in request order and are matched to completion-queue entries
in order. An entry of a job that wrote nothing needs no response and leaves
in order behind earlier entries. A write error gives that job DMA_ERR, and
writes already requested for later jobs complete normally.

7.6 Budget
----------

The cycles each stage spends on a job in steady state are listed below, with
G = ceil(K/16) groups and W the words the rate matcher scans. The K = 504 and
E = 6,468 runs send one parity bit in 32 from k0 = 0.

=============  ================  ======  ========  ========  =======
Stage          Cycles per job    K=504   E=30,720  E=18,444  E=6,468
=============  ================  ======  ========  ========  =======
Input read     K/256 beats       2       24        24        24
Encode         G                 32      384       384       384
Rate match     W + 3             22      483       292       258
Output write   1 + E/256 beats   4       121       74        27
Rate           E / largest       16.59   63.6      48.0      16.84
=============  ================  ======  ========  ========  =======

The encoder alone therefore reaches 16.59 bits per cycle at K = 504, which
leaves 1.19 cycles per 33.2-cycle job for everything outside it, and 16.84 at
E = 6,468. One empty cycle at each job switch would still give 16.09 at
K = 504, two would give 15.6, so the chained start is needed. Behind a
200-cycle memory a K = 504 stream keeps about 7 input reads and 7 output
writes in flight (about 215 cycles of round trip over 33 cycles per job),
against 8 transfer slots of each DMA encoder client.

The rates measured behind a 200-cycle memory are listed below. The unit runs
put the encoder alone behind a port model that keeps up to 16 transfers per
port in flight. The top-level runs time the steady state from the write
response of the fourth completion record to that of the last, and place each
buffer at a random offset in a region of its own, except
``enc_stream_k504_packed``, whose inputs follow each other at a stride of 63
bytes and outputs at a stride of 67 bytes.

==========================================  ==============================  ==============
Run                                         Case                            Bits per cycle
==========================================  ==============================  ==============
``make test-enc`` (perf504)                 32 jobs, K = 504, E = 531       16.59
``make test-enc`` (perf095)                 8 jobs, K = 6,144, E = 6,468    16.84
``make test-enc`` (perf)                    8 jobs, K = 6,144, E = 18,444   48.03
``make test-top`` (enc_stream_k504)         64 jobs, K = 504, E = 531       16.57
``make test-top`` (enc_stream_k504_packed)  as above, packed buffers        16.74
``make test-top`` (enc_stream_e30720)       16 jobs, K = 6,144, E = 30,720  63.55
``make test-top`` (enc_stream_e18444)       16 jobs, K = 6,144, E = 18,444  48.35
``make test-top`` (enc_stream_e6468)        16 jobs, K = 6,144, E = 6,468   16.84
==========================================  ==============================  ==============

The K = 6,144 runs are bound by the encode stage, as the budget shows.

7.7 Buffers
-----------

The buffers of the transmit path are listed below. The arrays over 4,096 bits
are ``ptd_ram_1r1w`` instances on fakeregfile macros. The overlap uses the
input and circular-buffer arrays of the earlier double-buffered design as
rings, so it adds no RAM, where a third circular-buffer half would have added
24 kbit.

=====================  ==================  ========  ===================
Buffer                 Organization        Bits      Macros
=====================  ==================  ========  ===================
Input, natural order   64 x 256            16,384    4 x 64x64
Input, bank copies     2 x 8 x 64 x 32     32,768    16 x 64x64
Circular buffer, sys   256 x 64            16,384    2 x 128x64
Circular buffer, par   512 x 64            32,768    4 x 128x64
Output beat queue      64 x 257            16,448    5 x 64x64
Token slots            16 x 332            5,312     flops
Completion queue       8 x 62              496       flops
Lane contexts          4 x 99              396       flops
=====================  ==================  ========  ===================

The RAM of the transmit path is 112 kbit, of which 96 kbit are the input and
circular-buffer arrays.

8. Memories
===========

Arrays over 4,096 bits sit behind ``ptd_ram_sp`` and ``ptd_ram_1r1w``. In
simulation these are behavioural. With ``PTD_ASAP7_MACROS`` defined they are
tiled onto the ASAP7 fakeram7 (one port) and fakeregfile (one read, one write)
macros, whose simulation models are in ``syn/models``. ``make test-ram``
compares the tiled wrappers with the behavioural ones. ``ptd_ram_1r1w_mask``
adds a bit write mask, which the fakeregfile macros carry.

The table below lists the arrays over 4,096 bits that are held in flops, with
the reason each is not a macro.

=================  ==========================  ======  ===================================================
Unit               Array                       Bits    Reason for flops
=================  ==========================  ======  ===================================================
``ptd_agu_table``  ``seen`` (16 x 384)         6,144   Cleared in one cycle at every table load, and 16
                                                       bits are tested and set per cycle with the result
                                                       needed in the same cycle. A macro has neither the
                                                       clear nor the same-cycle read, and the 16 banks of
                                                       384 bits would each need a macro of their own.
``ptd_enc_seen``   ``seen`` (2 x 4 x 768)      6,144   Cleared at every job start, and two marks per bank
                                                       and cycle are tested against the current contents,
                                                       which a one-write macro cannot take.
``ptd_encoder``    ``slot`` (16 x 332)         5,312   The job table of the encode pipeline. Five stages
                                                       read their own slot in the same cycle (issue, code,
                                                       set-up, rate match and write) and three update
                                                       status fields, so a one-read macro would need five
                                                       copies and still not take the field writes.
=================  ==========================  ======  ===================================================

The hard-decision sets of ``ptd_ext_sets`` (13,312 bits) are held in 32
``ptd_ram_1r1w_mask`` instances of 32x32, one per slice and reader, which map
onto fakeregfile_32x46 macros.

9. Build options
================

``ENCODER_EN``, ``HARQ_EN``, ``TABLE_EN`` and ``SOFT_OUT_EN`` each remove their
logic and memories when 0. The capability register reports them, and the job
checker completes a job that needs a missing option with UNSUPPORTED.
