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
Fetch       ptd_job_queue          Descriptor buffer of the ring
Set-up      ptd_agu                Shadow QPP start values, table RAM
Load        ptd_derm               One channel-store half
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
``ptd_rate_match``, in four overlapping stages (input load, encode, rate
match, write). The input bits and the circular buffer are double-buffered, and
two copies of the input bits, banked by address mod 8, serve the 16 lanes of
the second constituent without conflict for every K. The rate matcher scans
64 positions per cycle. Completions of both paths meet in the job queue, which
writes the records to the shared completion ring in the order the tokens
return.

3. Register file and job queue
==============================

``ptd_csr`` decodes AXI4-Lite accesses and holds the configuration registers.
``ptd_job_queue`` keeps the ring indexes, fetches one 128-byte descriptor per
job through its DMA client, and checks every field in ``ptd_jq_check``. The
QPP test runs on a serial modular multiplier and a binary GCD unit
(``ptd_jq_qpp``) and takes under 150 cycles. The completion writer builds the
32-byte record from the returned token, waits for its write response, and
holds on a full ring or on a failed record write. Interrupt causes are
computed as levels from the completion ring indexes (``ptd_jq_irq``).

4. DMA
======

``ptd_dma`` serves five read and five write clients, each with its own AXI ID.
Bursts are arbitrated round robin per burst and never cross 4 KiB. A read
burst is issued only when its client's receive buffer has room for every beat
of it, and a write burst only when all its data is buffered, so no client
stalls another on the R or W channel. The input-LLR client has an 8 KiB
buffer, enough for eight bursts in flight behind a 200-cycle memory. Read data
is rotated into a packed byte stream, and write data is rotated to the target
alignment with byte strobes. An error response ends the transfer: no new
burst is issued for it, outstanding bursts drain, and the client receives the
error.

5. Load path
============

``ptd_derm`` walks the circular buffer 32 positions per cycle. A prefix count
of the puncture mask tells how many received bytes each group of positions
takes, and a row assembler collects 32 steps of one field into a 256-bit row
before writing it, because the macros have no write mask. Repetition passes
read, add and write whole rows. With HARQ store or combine the combined
buffer is read back from the store and written to memory after every read of
the job has succeeded, and the stage ends only after the last write response.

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
own instead of a handshake that fans out to about 3,300 flops per engine. Engine w reads one row per
field every 16 cycles from its window's banks. The boundary stores of the
engines form one pool of 24 entries per engine and constituent, and window w
uses the entries of engines w·8/M to (w+1)·8/M - 1 by sub-window index. The
window-edge backward metrics are kept in two copies that alternate by
iteration, because engine w+1 writes them early in a half-iteration and engine
w reads them at its end.

6.3 Interleaver and extrinsic store
-----------------------------------

``ptd_agu`` produces 16 addresses per cycle. In QPP mode each lane runs the
step-2 recursion. Because K = M·S, the window start values reduce to
pi(wS) = S·((f1·w + f2·w²·S) mod M), which needs only 3-bit residues, so they
are ready within 30 cycles of set-up without a multiplier. In table mode the
addresses come from the table RAM, which is loaded and checked for range and
duplicates during set-up. The table RAM has two slots, so a table job can load
while the previous table job decodes. The geometry of the next job (K, table
mode and the first pair of each bank) travels to the network on its own fields
of the address interface and is taken at the job switch.

``ptd_perm_net`` maps each address to a bank, sub-bank and row with seven
comparisons and one subtraction, and moves reads and writes through 16x16
crossbars, so any lane reaches any sub-bank. In table mode, collisions are
served one access per sub-bank per cycle and the array waits for the beat.
``ptd_ext_store`` holds the 16 extrinsic sub-banks, the two hard-decision sets
and, in builds with soft output, the two soft-output sets. The hard-decision
sets are flops sliced by sub-bank, so each slice takes at most one write per
cycle, and a natural-order 64-bit word is assembled by a group select and a
bank select. Each set keeps the geometry of the job that wrote it, because the
output stage reads it after the next job has switched in.

6.4 Iteration control
---------------------

``ptd_iter_ctrl`` starts each half-iteration after the last write of the one
before, because interleaved reads can touch any address. A token that failed
after set-up is passed on with a ``job_drop`` pulse, which frees the set-up
shadow that the AGU holds for it. It counts sign flips
for the stability stop and checks the CRC of the previous half-iteration's
decisions at 64 bits per cycle while the next half-iteration runs. A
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

7. Memories
===========

Arrays over 4,096 bits sit behind ``ptd_ram_sp`` and ``ptd_ram_1r1w``. In
simulation these are behavioural. With ``PTD_ASAP7_MACROS`` defined they are
tiled onto the ASAP7 fakeram7 (one port) and fakeregfile (one read, one write)
macros, whose simulation models are in ``syn/models``. ``make test-ram``
compares the tiled wrappers with the behavioural ones.

8. Build options
================

``ENCODER_EN``, ``HARQ_EN``, ``TABLE_EN`` and ``SOFT_OUT_EN`` each remove their
logic and memories when 0. The capability register reports them, and the job
checker completes a job that needs a missing option with UNSUPPORTED.
