.. =============================================================================
.. design_review.rst : faults found in the architecture and their fixes
.. =============================================================================

#########################
Pinios-TDEC Design Review
#########################

1. Scope
========

Concrete cases were worked through the architecture before the design work,
using only the requirements and the architecture itself. A fault is listed
only when a case fails on it. The cases of section 3 were added when the
architecture was checked against the requirements a second time. Each fault
changed the architecture as stated in its row, and the last column names the
test or run that covers it. Every named run passes in ``make test`` except
``throughput_harq``, a known failure that misses its rate floor (R13).

2. Base architecture
====================

The faults found in the base architecture are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 26 32

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Channel store on the extrinsic map (one step per row). At K = 6,144 and
       M = 8 the 32 positions of one de-rate-matcher cycle fall in 16 rows of
       two sub-banks, so a rate-1/3 load takes about 6,144 cycles against a
       5,008-cycle decode.
     - High
     - The channel store has its own map. Each row holds 32 steps of one
       field, rows are banked by window group, and a row assembler writes
       them whole. Each engine reads one row per field every 16 cycles.
     - ``make test-derm`` measures the first pass at K = 6,144, rate 1/3 (583
       cycles). The top-level run is ``throughput``.
   * - R2
     - A boundary store of 24 entries per engine aliases at K = 3,080 with
       automatic M (25 sub-windows per window), K = 6,136 with M = 4 (48) and
       K = 6,144 with M = 1 (192).
     - High
     - The eight engines' stores form one pool. Window w uses the stores of
       engines w·8/M to (w+1)·8/M - 1 by sub-window index.
     - Top-level bit-exact runs ``k3080_mauto``, ``k6136_m4`` and
       ``k6144_m1``. ``make test-array`` runs the same sizes against the
       model.
   * - R3
     - At K = 6,144, M = 8, half-iteration 2, engine w+1 overwrites the
       window-edge backward metric in cycles 16 to 31 and engine w reads it near
       cycle 384, getting the current value instead of the previous one.
     - Medium
     - The window-edge entries are kept in two copies that alternate by
       iteration.
     - Top-level bit-exact runs ``k6144_m8`` and ``k40_m4`` (eight
       iterations), and the ``make test-array`` run ``pool``.
   * - R4
     - Job n (memory 3, polynomials 13/15) finishes its last sub-window while
       job n+1 (memory 2, 7/5) starts with one set of labels, tail metrics and
       geometry, so one job decodes on the wrong trellis.
     - High
     - The next job starts after the previous job's last write. Its
       configuration is prepared in a shadow copy during its load stage.
     - Top-level run ``backtoback``.
   * - R5
     - SLVERR or DECERR on a completion-record write. Only that record could
       deliver the error. A retry loops forever, and a skip leaves a stale
       phase bit.
     - High
     - A sticky CPL_ERR register holds the ring index and the response, and
       the interrupt is raised at once. Completion holds until software
       clears the error, and then the record is written again.
     - Top-level runs ``cpl_write_err`` and ``cpl_write_error``.
   * - R6
     - Job n (K = 40, HARQ combine) reserves output set 0 and then fails its HARQ
       write-back. Its stages are skipped, the set is never read out, and job
       n+1 stalls at half-iteration 0.
     - High
     - Every resource a job holds is released when it leaves the pipeline for
       any reason.
     - Top-level run ``dma_err_harq_wb``.
   * - R7
     - Job A stores HARQ buffer B and leaves the load stage with write bursts
       unacknowledged. Job B combines on the same buffer and reads old bytes on
       another AXI ID.
     - High
     - The load stage ends only after the last HARQ write response.
     - Top-level run ``harq_store_combine`` with reordering across IDs.
   * - R8
     - HARQ combine with SLVERR on input burst 10 of 19 (or BAD_TABLE). The
       lower part of the HARQ buffer is combined and the rest is not.
     - Medium
     - Write-back happens only after every read and the table check succeeded,
       from the store. A write-back error leaves the buffer undefined, and the
       record says so (HARQ_STATE).
     - Top-level run ``dma_err_input``.
   * - R9
     - QPP start values are formed by repeated addition. Reaching pi(7S) at
       K = 6,144 takes 2,688 additions, about 1,900 cycles exposed on the
       first job.
     - High
     - The start values come from a stride-S recursion with a few serial
       modular products, in under 100 cycles.
     - ``make test-agu`` checks the start values over every legal K and M and
       their cycle count.
   * - R10
     - The modulo bound covered state metrics (375) but the radix-4 compare sees
       metric plus two-step branch metric, up to 625.
     - Medium
     - Ls + La is saturated to 7 bits before the branch metrics, so the metric
       spread is at most 282 and the candidate spread at most 470. The
       candidate spread is asserted.
     - The bound checker runs in every SISO test. ``make test-siso`` runs
       saturated inputs on feedback 0x9 with feedforward 0xB and on 0xD with
       0xB.

3. Base architecture against the requirements
=============================================

The faults found by checking the architecture against the requirements are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 26 32

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - With a block-start low value of -282, memory 3, feedback 1+D+D^3,
       feedforward 1+D^3, an all-zero codeword and saturated inputs, a state
       reachable only from illegal start states trails by 532 in the third
       radix-4 step, beyond the modulo compare's range.
     - High
     - The block-start low value is -256 (interface specification, section
       9.5), which bounds the worst candidate difference at 506.
     - ``make test-siso`` runs this case with the spread checker.
   * - C2
     - Count and timer interrupt causes read as sticky events. Software that
       writes the consumer index and is preempted before clearing the status
       bits clears the notice of four newer records and sleeps with them
       unread.
     - High
     - The causes are levels over unacknowledged records, and clearing a status
       bit while its condition holds leaves it set (interface specification,
       section 6).
     - Top-level run ``irq_preempt`` (default and minimal builds).
   * - C3
     - Encode jobs run one at a time through one circular buffer. At K = 6,144
       and E = 18,444 rate matching alone needs 1,153 cycles, and with 200
       cycles of memory latency in series the encoder reaches about 7.8 bits
       per cycle against the required 16. When 16 does not divide K the encoder
       runs at 8 steps per cycle.
     - High
     - Encode jobs are pipelined with prefetched descriptors and inputs and a
       double-buffered circular buffer, and the input bits are kept in two
       copies of eight lanes each so every K runs at 16 steps per cycle.
     - ``make test-enc`` runs ``perf`` (K = 6,144, E = 18,444, 47 bits per
       cycle sustained) and ``perf095`` (16.5). Small blocks stay below 16
       bits per cycle (README, known issues).
   * - C4
     - After a DMA error a HARQ buffer can be unchanged (input read failed) or
       already updated (hard-decision write failed), and the record did not
       tell them apart, so resubmitting with combine can add a transmission
       twice.
     - High
     - The completion record carries HARQ_STATE (unchanged, updated,
       undefined). An updated buffer is decoded again by a combine job with
       zero input LLRs.
     - Top-level runs ``dma_err_input`` and ``dma_err_harq_wb`` check the
       field.

4. Pipelined fetch, DMA and encode paths
========================================

Cases were worked in the same way through the redesign of descriptor
prefetch, pipelined completion records, DMA clients with several transfers
in flight and overlapped encode jobs before it was built. The faults found
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 26 32

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R11
     - Encode stream at K = 504 in QPP mode with three encode-ring checkers
       in rotation. At the architecture's 150-cycle QPP test the checkers pass
       one job per 50 cycles, which gives 10.6 bits per cycle against 16.
     - High
     - The check latency at K = 504 is measured and the checker count is sized
       from it, so that checkers times 33.2 cycles exceed the latency.
     - ``make test-jq`` measures the check latency and fails above 97 cycles
       (``tb_jq_check``). The top-level run is ``enc_stream_k504``.
   * - R12
     - Bursts split at every 1 KiB boundary. With an encode ring at BASE =
       0x1_0080 and packed input and output buffers, every 8-descriptor read
       becomes two bursts and reads need 1.31 bursts per job against 1.28
       available, which gives 15.7 bits per cycle.
     - Medium
     - A burst is split only where the 4 KiB rule or the 32-beat limit
       requires it. The stream runs state their buffer layout, and one run
       uses a packed layout.
     - ``make test-dma`` (burst boundaries) and the top-level encode stream
       runs.
   * - R13
     - HARQ combine throughput counted from the first doorbell. The first
       job's 577 extra read beats alone give 22,490 cycles for four jobs (1.093
       bits per cycle) against the 22,140 that 1.11 allows, even with the
       write-back hidden behind the decode.
     - High
     - None in the DMA, which keeps the R channel full during a combine load.
       The run keeps its floor of 1.11 and stays in the known issues while it
       misses. A steady-state figure is reported beside it, never instead.
       With the first write-back overlapped (R21) the run gives 1.107 bits
       per cycle (``make test-top``). In steady state, from the second
       record of eight, a combining stream gives 1.230 (``stream_harq``).
     - Top-level runs ``throughput_harq`` and ``stream_harq``.
   * - R14
     - A completion transfer of eight records split at a memory boundary
       fails in its second burst after records 0 to 3 have landed with the
       current phase. Software scanning by phase advances CPL_CONS past
       CPL_PROD.
     - Medium
     - While CPL_ERR.VALID is set, records from CPL_ERR_INDEX on can show the
       current phase, so software bounds its scan by CPL_PROD. A CPL_CONS
       write beyond CPL_PROD is specified.
     - ``make test-jq`` (``test_cpl_error_inflight``). An eight-record write
       fails after its first half has landed, and a CPL_CONS write past
       CPL_PROD is ignored.
   * - R15
     - Two record transfers in flight both fail, and software clears
       CPL_ERR.VALID between the two responses. One rule of the architecture
       sets CPL_ERR again, and another ignores the response.
     - Low
     - Responses to writes issued before the retry never change CPL_ERR. The
       retry starts when VALID is clear and the last such response has
       returned.
     - ``make test-jq`` (``test_cpl_error_inflight``), in which the second of
       three record writes in flight fails.
   * - R16
     - An encoder input-read error frees the job's input rows at once. At K =
       6,144 the rows are then handed to a later job and overwrite the input
       of an earlier job still waiting to be encoded.
     - Medium
     - The rows of a failed job are returned in job order, when the job
       passes the encode stage.
     - ``make test-enc`` (``rows``) places input-read errors between
       K = 6,144 jobs that fill the input ring.
   * - R17
     - An encoder table-read error was not specified. The lanes wait for table
       entries that never come and the encode ring hangs.
     - Medium
     - The job skips its remaining groups, frees its resources in order and
       completes with DMA_ERR and the table-load transfer code.
     - ``make test-enc`` (``tblerr``) places table-read errors early and
       late, each with QPP jobs queued behind.
   * - R18
     - The encoder part allowed 16 output writes in flight against the DMA
       encoder-output client's 8 transfer slots.
     - Low
     - The specification and the budget give one figure, 8.
     - ``make test-enc`` and the top-level encode stream runs.
   * - R19
     - The ordering table still used CPL_CONS at the time of the record write,
       while the pipelined completion checks it when the record is taken.
     - Low
     - The ordering row follows the taking-time rule.
     - ``make test-jq`` (``test_cpl_full_inflight``) fills the completion
       ring with records in flight.
   * - R20
     - After an accepted BASE write with fetch index 5, software writes PROD =
       3 and the fetch reads eight unwritten slots from index 5 of the moved
       ring. A decided transfer waiting in the request register was not
       counted for drop marking or CTRL.ACTIVE.
     - Low
     - The fetch index is set with CONS on every BASE or SIZE write and on a
       rewind. A transfer is in flight from the cycle it is decided.
     - ``make test-jq`` (``test_disable_prefetched`` and
       ``test_resize_prefetched``).
   * - R21
     - First combining job of a run at K = 6,144 decoding while its own
       write-back runs. The write-back reads one row per cycle from the half
       that the engines read one row per field every 16 cycles, and the banks
       have one port. Arbitration either stalls the engines, which lengthens
       the half-iteration, or starves the write-back.
     - Medium
     - A store or combine job that finds both halves free writes every row to
       both. Its token goes to the decoder when every read has succeeded, and
       the write-back reads the copy in the other half. The loader takes no
       new job before the last write response.
     - Top-level runs ``throughput_harq`` and ``harq_store_combine``.
       ``make test-derm`` covers tokens passed on before their write-back.
   * - R22
     - Write-back SLVERR of job 0 while job 0 already decodes. The token
       reserves its hard-decision set at the end of the decode, the output
       stage passes a failed token without reading the set, and job 1 waits at
       half-iteration 0 for the set forever, as in R6.
     - High
     - The decode stage holds the finished job until the write-back outcome
       arrives. A failed write-back makes the token DMA_ERR with the
       write-back code and HARQ_STATE 2, reserves no set and still releases
       the channel half.
     - Top-level run ``dma_err_harq_wb_early`` and ``make test-derm``
       (``harq_wr_err_early``).
   * - R23
     - A QPP token leaves the AGU when its start-value preparation begins.
       With a 2-cycle memory and SLVERR on its first input beat, the failed
       token reaches the decode stage before the preparation ends, its drop
       clears the shadow before the commit sets it again, and the next job
       decodes with the dropped job's start values.
     - High
     - A failed token that holds a set-up is dropped only when ``agu_ready``
       is set.
     - Top-level run ``dma_err_input_early``.
   * - R27
     - An interrupt reference that reads the specification literally expects
       CPL_PROD to pass a completion write's records in the cycle after its
       write response, and ERROR to be set in the cycle after that. The
       block passes the first record 4 cycles after the response and one
       record per cycle, sets COUNT, TIMER and ERROR one cycle after their
       condition and CPL_WRITE with CPL_ERR.VALID, so every run that checks
       ``irq`` cycle by cycle fails. The interface specification gave no
       latency for this path.
     - Low
     - The latencies of the block are stated in the interface specification,
       section 6. The path was checked against them and kept, because every
       cause is set within one cycle of its condition and a W1C write cannot
       clear a cause whose condition still holds.
     - Top-level runs ``irq_error``, ``irq_timer``, ``cpl_write_error`` and
       ``cpl_full_inflight``, whose waveforms show each latency of the table.

5. AXI4 manager checks
======================

The AXI4 manager checker of the top-level testbench compares every burst with
section 2.4 of the interface specification. The disagreements it found are
listed below, each with the change made to the design or to the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 26 32

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R24
     - Encode job with SLVERR on the first burst of its output write and a
       200-cycle write latency. The failure flag of the transfer is set one
       cycle after the registered B response, so the write client requests
       the next 32-beat burst of the failed transfer two cycles after the
       error response.
     - Medium
     - An error B response or R beat holds the burst request of its client in
       the cycle after it is received, before the failure flag is set. A
       burst that is already in the two-entry address queue is still
       requested, so section 2.4 now allows at most one burst of a failed
       transfer after its error response.
     - Top-level run ``dma_err_early_lat``. The assertion
       ``no_grant_on_error`` is in both DMA client checkers.
   * - R25
     - Table-mode encode job. The encoder reads the interleaver table on read
       ID 4, while the ID table of section 2.4 gave the table to ID 3.
     - Low
     - Specification amended. The table RAM of the decoder is not used by
       encode jobs, because the encoder has its own table path, and a read
       on ID 3 would need a client port shared by the AGU and the encoder.
       Section 2.4 now gives the encode job's table read to ID 4, directly
       after the job's input read. Its failure still reports transfer code 3.
     - Top-level runs ``table_mode`` and ``dma_err_each_kind`` (encode table
       SLVERR).
   * - R26
     - Combining job at K = 1,024, m = 3 and K0 = 1,540. The HARQ read starts
       at position 1,478, runs to the buffer end and then reads positions 0
       to 1,477, so two of its bursts are shorter than the rules for one
       buffer allow.
     - Low
     - Specification amended. The order is intended, because combining walks
       the circular buffer from the decoder sub-window that holds K0. Section
       2.4 now states the two transfers and their start position.
     - Top-level runs ``harq_store_combine`` and ``interleaved_reads``.

6. Open points of the interface specification
=============================================

Four points on which the interface specification was silent were closed by a
rule in the specification and a run that fails when the block departs from
it. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 26 32

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R28
     - Decode ring of 128 entries with 60 descriptors and the AR channel held
       for 400 cycles. ENABLE is cleared while two 8-descriptor reads wait in
       the manager, and both are issued after the write response. The
       specification gave no bound for such reads and no rule for when
       software may touch the ring.
     - Low
     - Section 3.3 bounds the reads issued after the write at the 16
       descriptors of the ring's prefetch-queue room, because a read starts
       only with room for all its descriptors (section 4.1). Once a read of
       CTRL after the write shows ACTIVE clear, nothing of the ring is read
       and CONS stays until ENABLE is set again.
     - Top-level runs ``fetch_disable_bound`` and ``fetch_disable_bound_min``
       (16 descriptors read after the write, none after ACTIVE clear).
   * - R29
     - Combining job at K = 40 with SLVERR on one input LLR beat and DECERR
       on one HARQ beat. Both reads fail, and the record names the input read
       for some jobs and the HARQ read for others, depending on the
       latencies. The specification named neither.
     - Low
     - Section 5.4 lists the transfers of one job that run together. For the
       two reads of a combining job and the two output writes either code can
       be given, always with its own response. The input and table reads of
       a table-mode encode job share ID 4, so the input read is named.
     - Top-level run ``dma_err_pair`` (16 combining jobs and 16 jobs with
       both output writes failing, each code named in both groups, and 4
       table-mode encode jobs).
   * - R30
     - Completion ring of 4 entries with 90 decode and 90 encode jobs
       queued. Behind the full ring CONS of the encode ring stands 43
       descriptors ahead of its records, and the specification gave no
       figure.
     - Low
     - Section 4.3 gives the jobs held behind a full ring from the queue
       depths: 25 for the decode ring, 44 for the encode ring and 20 for the
       encode ring without the encoder. Records taken and not yet written add
       up to 16 while the ring is not full.
     - Top-level runs ``cpl_full_cons`` and ``cpl_full_cons_min`` (CONS
       against records passed, checked on every settled read).
   * - R31
     - Completion ring straddling a 4 KiB boundary. A write of records 2 to
       5 is split by the DMA into two bursts with one response, while writes
       of records 2 and 3 and of 4 and 5 look the same at the ports and pass
       CPL_PROD after each response. The interrupt reference took every such
       pair as one write, which is wrong for the second case.
     - Medium
     - A record write stops at a 4 KiB boundary, so every record write is one
       burst with its own response (section 4.3). The interrupt reference
       takes each burst as a write and fails on a burst of more than eight
       records or across a boundary.
     - Top-level runs ``cpl_page_ref`` and ``cpl_page_ref_min``
       (``+irq_ref``) run 16 pairs of writes that meet at the boundary and
       then a failed write at the boundary, which CPL_ERR_INDEX must name. The
       assertion ``write_in_page`` in ``ptd_job_queue_chk`` and
       ``make test-jq`` (``test_cpl_page``) cover the same rule.
