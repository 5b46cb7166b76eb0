.. =============================================================================
.. test_plan.rst : Pinios-TDEC test plan and coverage
.. =============================================================================

###########################
Pinios-TDEC Test Plan
###########################

1. Verification
===============

Pinios-TDEC is verified by self-checking unit testbenches for the hardest
units and by a top-level testbench that drives ``ptd_top`` through its ports
with an AXI4 memory model, an AXI4-Lite master and an interrupt monitor.
Expected values come from the bit-exact reference model in ``dv/model`` or
from the interface specification, never from the design. Bound checker
modules in ``rtl/chk`` hold the concurrent assertions and stay on in every
run.

The test targets are listed below. Each runs in ``make test``. With
``COVERAGE=1``, which ``make ci`` sets, the same targets are built with
coverage instrumentation and each test still runs once.

==============  ================================================================
Target          Testbench and runs
==============  ================================================================
``test-regs``   Register header against the package, and the register file
                against the register map and configuration rules, both builds
``test-ram``    RAM wrappers against their macro models
``test-siso``   One SISO engine against the model, nine runs and two bound-
                checker runs that must stop
``test-dma``    AXI4 manager with five read and five write clients, five seeds,
                with a phase behind a memory that holds AWREADY until the
                first W beat of its burst and a phase of 60 failed writes
                whose later bursts wait behind a held AWREADY while writes
                of the same ID queue up, and a second build with the stop of
                the completion client that runs the stop phase (144 trials,
                the last 48 on that memory) and the failed-write phase, two
                seeds
``test-derm``   De-rate-matcher, channel store and output stage, both builds,
                and the resets under traffic of section 1.5
``test-array``  Iteration control and SISO array, twelve runs
``test-enc``    Encoder and rate matcher, twenty-one runs
``test-agu``    QPP and table address generation, seven runs
``test-perm``   Permutation network and extrinsic store, nine runs, both builds
``test-jq``     Register file, job queue and descriptor checks, both builds
``test-model``  Self-tests of the reference model and case generator
``test-top``    Top level, the runs of ``dv/tests/top_tests.txt``, both builds
==============  ================================================================

1.1 AXI4 port checks
--------------------

Three parts of the top-level testbench check the AXI4 port in every run of
``test-top``. The memory model (``ptd_axi_mem_bfm``) checks each request as
it accepts it. The manager checker (``ptd_axi_mgr_chk``) checks the bursts of
the block against the buffers of the descriptors it has seen on the port. The
memory checker (``ptd_axi_mem_chk``) checks the responses of the memory model
against the requests of each ID. It reads the port signals, the memory
contents, the error ranges of the test and the error plusargs, but none of
the model's queues, so it does not share a fault in how the model orders its
responses. It works the same way in every reordering, interleaving and stall
setting of the memory.

The rules are listed below.

===================  ==========================================================
Checker              Rule
===================  ==========================================================
Memory model         INCR bursts of size 5 and at most 32 beats that do not
                     cross 4 KiB, cache 0011, prot 000
Memory model         At most 8 read and 8 write bursts outstanding
Memory model         AR, AW and W held stable until ready
Memory model         WLAST on the last beat of each burst, no strobe below the
                     start address
Memory model         With ``+axi_aw_wait_w``, AWREADY only after a W beat of
                     the burst is seen, and no address left waiting for one
                     for 20,000 cycles
Memory model         With ``+axi_w_wait_aw``, WREADY only after the AW
                     handshake of the burst (with ``+axi_aw_wait_w`` also
                     while its AWVALID is seen), and no W beat left waiting
                     for its address for 20,000 cycles
Manager checker      Each burst on a client ID of the build
Manager checker      Each data transfer starts a buffer of a descriptor read
                     on the port and is split only at the 32-beat limit or a
                     4 KiB boundary
Manager checker      Bursts of one ID in transfer order, with no other transfer
                     of the ID between the bursts of one transfer
Manager checker      Write strobes cover exactly the bytes of the buffer where
                     the buffer is known, and every strobe of a record write
                     is set
Manager checker      Descriptor reads on whole descriptors, record writes on
                     record boundaries
Manager checker      A record write carries at most eight records and stays
                     inside the completion ring
Manager checker      At most one burst of a failed transfer after its error
                     response, and a later write transfer of the ID only after
                     every burst of the failed one has its response
Manager checker      HARQ read only after the last write response of the
                     write-back to the same bytes
Manager checker      No input, HARQ or table read of a decode job requested
                     before the last write response of the write-back of an
                     earlier job on the same HARQ buffer
Manager checker      W beats, also ahead of their address, taken by the
                     accepted addresses in order, with WLAST on the last beat
                     of each
Manager checker      At most two W bursts ahead of their address, each from
                     the first cycle its first beat is offered until its AW
                     handshake
Manager checker      At most four descriptor reads in flight, each from its AR
                     handshake to its last R beat
Manager checker      The first part of a split HARQ read (from HARQ_ADDR + P)
                     directly before its second (from HARQ_ADDR), and the
                     table read of a table-mode encode job directly after its
                     input read
Manager checker      No data transfer left unfinished without an error at the
                     end of the run
Memory checker       Every R beat and B response on an ID with a request
                     outstanding
Memory checker       Each R beat belongs to the oldest unfinished read of its
                     ID, and its data equals the memory line at its address
Memory checker       RLAST on exactly the last beat of the burst
Memory checker       RRESP of every beat is the injected error of its burst,
                     else the error of a range that holds the beat, else OKAY
Memory checker       A B response only for the oldest write of its ID whose
                     address and every W beat were accepted in earlier cycles
Memory checker       BRESP is OKAY for a write without an error, else the
                     injected error or that of a range one of its beats touches
===================  ==========================================================

A descriptor read that crosses a 4 KiB boundary is issued as two bursts, so
a burst on ID 0 that starts at a 4 KiB boundary where the previous one ended,
with no more than 32 beats between the two, is counted with the read before
it. A separate read that starts there is therefore counted with its
predecessor, so the count of reads in flight can be low but never high. The
read pairs are recognized by the start beat and length of each transfer,
with P computed from K, WINDOWS, MEMORY and K0 of the descriptor (section
2.4 of the interface specification). A transfer whose buffer is a part of two
jobs in different roles is not judged. The second part may be missing only
when a read of the job (input LLRs or HARQ buffer, or the encoder input) has
returned an error since the first part started, and a second part left
missing at the end of the run fails it as well. Within one 32-byte beat the
split position is not seen on the port, because the HARQ reads seen start on
beat addresses.

In ``make test-top`` on both builds (259 runs, 255 passed and the 4 known
failures of ``dv/tests/known_fail.txt`` failed with their own text), four
descriptor reads were in flight at some time in 122 runs, and no run had
more. 846 split HARQ reads in 57 runs and 444 table reads of encode jobs in
46 runs came in order. The known failures stop before the checker prints
its counts. Each new check was seen to fail on a scratch copy of the
checker, which is not kept. With a limit of three reads, ``stream_mix``
stopped in cycle 114 and ``ring_size_edges`` in cycle 6,223 at the burst that
made four. With the two parts of each split HARQ read and of each table-mode
encode read exchanged in the checker's list, ``harq_store_combine`` and
``corner_k40_m1`` stopped at the first part of their first split read, and
``table_mode`` at the first table read of an encode job.

Two write responses of one ID with the same code, and two reads of one ID
with the same length and data, look the same on the port. A swap of them is
not caught, and it does not change what the block receives. Read data is
compared with the memory contents in the cycle of its handshake, so a write
to the same beat while the read is in flight would fail the run. The buffers
of one run never share a beat, and the manager checker fails a HARQ read that
overtakes its write-back.

Each rule of the memory checker was seen to fail on a copy of the memory
model with one planted fault per run. These copies are not kept, so no make
target repeats this check. The faults were two read bursts of one ID
swapped, both with reordering across IDs (the settings of
``axi_free_k6144``) and without it (``k6144_m1`` with ``+axi_reorder=0``),
two write responses of one ID swapped where one carried an error
(``cpl_err_inflight``), RLAST one beat early, the injected read or write
error moved to the next burst of its ID, and an R beat or a B response on an
unused ID. Every run stopped at the first wrong response, by cycle 4,341,
far below the watchdog. Without the memory checker the swapped reads were
found only by the completion records about 10,000 and 26,000 cycles later,
and the moved write error was not found.

At the end of each run the manager checker reports how errors ended
transfers. It counts the transfers that an error ended before their last
burst was issued, the write transfers of the same ID held back until every
issued burst of such a failed write had its response, and the later bursts.
A later burst is a burst of a failed transfer requested after the cycle in
which its error response was accepted. Bursts requested in or before that
cycle and accepted after it are counted apart, because the rule allows them
freely. The ``late_burst`` runs of section 1.2 reach the later burst on
purpose, and their counts in ``make test-top`` are given in the table below.
No run had more than one later burst in a transfer.

=====================  ====================  ============  ====================
Run                    Transfers             Rounds        Later bursts
=====================  ====================  ============  ====================
``late_burst_rd``      Input LLR read        36            27
``late_burst_rd``      HARQ read             36            22
``late_burst_rd``      Decode table read     36            0
``late_burst_rd_min``  Input LLR read        36            27
``late_burst_wr``      HARQ write-back       35            4
``late_burst_wr``      Soft-output write     35            0
``late_burst_wr``      Encoder output write  16            5
``late_burst_wr``      Hard-decision write   61            1
``late_burst_wr_min``  Hard-decision write   61            1
=====================  ====================  ============  ====================

Among the other error runs only ``dma_err_each_kind`` (one read) and
``dma_err_early_lat`` (one write) had a later burst. The decode table read
had none in any round, and the soft-output write had later bursts in an
exploratory sequence of rounds but none in the sequence that is kept. The
hard decisions of K = 6,144 fill two bursts around a 4 KiB boundary, and only
a write response in exactly one cycle (a latency of 51 cycles) leaves the
second burst queued.

The limit of one later burst was seen to fail on a scratch copy of the
testbench shell, which is not kept, in which R and B responses reach the
block a number of cycles after the port takes them. With one cycle,
``late_burst_rd`` stopped in cycle 141 with ``AR id 1 burst at
000020009000, 32 beats: burst of a transfer requested 2 cycles after its
error response``, while ``late_burst_wr`` still passed. With 41 cycles,
``late_burst_rd`` stopped in cycle 180 and ``late_burst_wr`` in cycle 62,930
on the second later burst of a HARQ write-back (``AW id 0``, 23 cycles after
its error response).

1.2 Directed runs on rules of the specification
-----------------------------------------------

Some rules of the interface specification have directed top-level runs of
their own, in the last sections of ``dv/tests/top_tests.txt``. A run whose
name ends in ``_min`` uses the build without options. The write-order, BUSY
and interrupt checks read one log of port events, which a monitor in
``ptd_tb_tests`` keeps from reset in every run. It samples the ports of
``ptd_tb_top`` at the rising edge and stamps each event with the cycle count
of ``ptd_tb_top``, the count the interrupt reference (``+irq_ref``) uses. An
AXI4 burst counts from the first cycle of its valid and its response from its
handshake. A register write counts from the later of its AW and W handshakes
and takes effect in the first cycle of its BVALID, and a register read counts
from its AR handshake. The write-order checks compare record writes with the
responses of data writes. The BUSY check compares STATUS reads with descriptor
reads, record write responses and register writes that have taken effect. The
interrupt runs compare the cycles of ``irq`` edges with those of completion
write responses and register writes, and run under the interrupt reference as
well. The software model and the interrupt reference take STATUS.BUSY for
completion ring writes from the ports. A descriptor counts from the first
cycle of its read's ARVALID until CPL_PROD passes its record, and a run that
writes CPL_BASE or CPL_SIZE with both rings disabled after a failed descriptor
read fails, because discarded descriptors are not counted. The runs and the
rules they check are listed below.

==================================  =======  ==================================================
Runs                                Section  Rule and check
==================================  =======  ==================================================
``fetch_disable_bound`` and         3.3      At most 16 descriptors of a ring are read after
``fetch_disable_bound_min``                  the write that clears ENABLE, and none after a
                                             read of CTRL returns ACTIVE clear.
``dma_err_pair``                    5.4      When both transfers of a pair fail, DETAIL names
                                             one of them with its own response.
``cpl_full_cons`` and               4.3      Behind a full completion ring, CONS runs at most
``cpl_full_cons_min``                        25 (decode) and 44 (encode) descriptors ahead of
                                             the records of its ring, and 20 on the encode
                                             ring of the build without the encoder.
``cpl_page_ref`` and                4.3      Record writes that meet at a 4 KiB boundary are
``cpl_page_ref_min``                         separate writes with their own responses.
``late_burst_rd``,                  2.4      Long reads (input LLRs, HARQ buffer, decode
``late_burst_rd_min``,                       table) and long writes (HARQ write-back, soft
``late_burst_wr`` and                        output, encoder output, hard decisions across a
``late_burst_wr_min``                        4 KiB boundary) fail on their first burst, one
                                             job at a time, under a fixed memory latency and
                                             a pause of the address ready after that burst.
                                             The manager checker fails a second burst
                                             requested after the error response, and the run
                                             fails when no burst at all was requested after
                                             one. Every job completes with DMA_ERR and the
                                             code and response of its transfer.
``harq_wb_fail_chain``              4.4, 12  A long storing job and a long combining job fail
                                             their HARQ write-backs halfway, with short
                                             combining jobs on the same buffer between and
                                             after them. Every job completes with its own
                                             status, the failed ones write no output, and the
                                             first read of the buffer follows the last
                                             response of the failed write-back.
``harq_out_order``                  4.4      Twelve combining jobs place their hard decisions
                                             inside their own HARQ buffers. Every output write
                                             is requested after the last write response of
                                             the write-back of its job, and the hard decisions
                                             are the bytes that remain.
``harq_wb_table_read``              4.4      A storing QPP job writes both channel-store
                                             halves and a table-mode combining job on the same
                                             HARQ buffer follows it. The table read of the
                                             later job is requested after the last write
                                             response of the earlier write-back.
``harq_wb_table_k512``              4.4      The same at K = 512 on eight windows and a fixed
                                             150-cycle memory, checked by the manager checker
                                             and the model.
``aw_wait_w_k40`` and               2.1      A memory that takes a write address only after a
``aw_wait_w_k40_min``                        W beat of its burst, with WREADY always high. One
                                             K = 40 job completes OK with the model's bytes.
``aw_wait_w_mix`` and               2.1      The same memory under ``stream_mix`` and under
``aw_wait_w_throughput``                     ``throughput`` with its rate target.
``w_wait_aw_k40`` and               2.4      A memory that takes the W beats of a burst only
``w_wait_aw_k40_min``                        after its AW handshake. One K = 40 job completes
                                             OK with the model's bytes.
``w_wait_aw_both_k40`` and          2.4      The same memory with AWREADY also held until a W
``w_wait_aw_both_k40_min``                   beat of the burst is offered, so that each
                                             channel waits for the valid of the other.
``w_wait_aw_mix``,                  2.4      Data after address under ``stream_mix``,
``w_wait_aw_both_mix``,                      ``encode_mix`` and ``stream_mix_min``, the second
``w_wait_aw_enc`` and                        run with both waits. The run fails when no W
``w_wait_aw_mix_min``                        burst ever waited for its address.
``commit_at_b_mix``,                4.4      A memory that writes the beats of a burst only at
``commit_at_b_enc`` and                      its B handshake, and drops them after an error,
``commit_at_b_mix_min``                      so that reads before the response return the old
                                             bytes and writes of different IDs land in the
                                             order of their responses. Every record and
                                             checked buffer must match the model.
``commit_at_b_overlap``,            4.4      The same memory under overlapping output buffers
``commit_at_b_overlap_min``,                 (``out_overlap``), HARQ chains (``harq_chain``)
``commit_at_b_harq_chain`` and               and hard decisions inside the HARQ buffer of
``commit_at_b_harq_out``                     their job (``harq_out_order``), where a write
                                             requested before the response of the write it
                                             must follow leaves the wrong bytes.
``commit_at_b_faults`` and          12       The same memory under ``stream_faults`` and
``commit_at_b_wb_err``                       ``dma_err_harq_wb``, where failed write bursts
                                             leave no byte behind.
``next_cycle_mix``,                 2.4      Every ready high, every R beat and B response
``next_cycle_mix_min``,                      offered in the cycle after the handshake that
``next_cycle_aw_wait_mix``,                  allows it and no gaps, under ``stream_mix``
``next_cycle_enc`` and                       (also with ``+axi_aw_wait_w``, so that B follows
``next_cycle_harq_chain``                    the AW handshake by one cycle),
                                             ``stream_enc_faults`` and ``harq_chain``.
``cpl_after_data`` and              11, 12   Forty-eight random decode and encode jobs run
``cpl_after_data_min``                       with write responses after 1 to 500 cycles. Every
                                             record write is requested after the write
                                             responses of all data writes of its jobs.
``no_xfer_after_err`` and           12       Jobs fail on each kind of read and on the HARQ
``no_xfer_after_err_min``                    write-back. A job whose read fails writes none of
                                             its buffers, and one whose write-back fails
                                             writes no output.
``table_err_bad_entry``             8.6      Decode and encode tables with an entry of K or
                                             more, or a repeated entry, in their first beat
                                             and a read error on their last beat complete
                                             with DMA_ERR and transfer code 3, and a storing
                                             job leaves its HARQ buffer unchanged. The same
                                             tables without the error complete with
                                             BAD_TABLE.
``desc_noise`` and                  5.1      Legal decode and encode jobs (HARQ store and
``desc_noise_min``                  5.2      combine, table mode, soft output, CRC and
                                    7        stability stop, K from 40 to 6,144) carry random
                                             bits in every reserved bit, in bytes 0x48 to
                                             0x5F and in every field their jobs do not use.
                                             Outputs, records and statistics match the model
                                             run on the clean descriptors.
``status_busy`` and                 3.2      STATUS is read back to back around doorbells
``status_busy_min``                          and ENABLE writes. BUSY is set from the first
                                             cycle of a descriptor read until CPL_PROD
                                             passes the last record, 4 cycles after its
                                             write response or one more for each record
                                             before it in the same write, and clear when no
                                             descriptor is in flight and no enabled ring
                                             holds one to read, also after a doorbell on a
                                             disabled ring. The run repeats until a read has
                                             landed on each bound of the set span.
``cpl_err_keep`` and                3.2, 6   A record write fails with SLVERR, a later one
``cpl_err_keep_min``                         with DECERR. RESP and INDEX name the failed
                                             burst on the port and keep their values after
                                             VALID is cleared, after the records are written
                                             again and after the completion ring is moved.
``axil_early_unmapped``,            2.3      The AXI4-Lite master presents the next access of
``axil_early_strobes``,                      each direction in the cycle after the one before
``axil_early_irq``,                          it is accepted, while that response is still due
``axil_early_stream`` and their              (``+axil_early``). BREADY and RREADY are held low
``_min`` twins                               for 0 to 24 cycles, drawn at random, from the
                                             acceptance of each access or from the response
                                             before it. A register access with no other queued
                                             behind it is followed by a probe of a random
                                             unmapped offset from 0x100 up. The subordinate
                                             must not accept the address or data of a second
                                             access in a direction before the response
                                             handshake of the first, and it can in the cycle
                                             of that handshake. Every response must carry the
                                             code of its offset, with zero data on an unmapped
                                             read, and no access may still wait for its
                                             response at the end of the run. A run also fails
                                             when no write address, no write data or no read
                                             address was offered while the response before it
                                             was held by a low ready. The runs repeat
                                             ``reg_unmapped``, ``reg_strobes``,
                                             ``irq_coal_edges`` under the interrupt reference
                                             and ``stream_mix`` traffic. The acceptance check
                                             is made in every run by ``ptd_axil_master``, but
                                             only these runs offer a second access. The reset
                                             runs present a read and a write in the same
                                             cycle, which the early mode cannot do, so a reset
                                             with accesses of the early mode in flight is not
                                             run.
``cpl_phase_restart`` and           3.3      A completion ring of two runs through seven passes
``cpl_phase_restart_min``                    with the phase checked in memory. Writes of the
                                             same CPL_SIZE and CPL_BASE_LO and a new
                                             CPL_BASE_HI, each made when the next phase is 0,
                                             restart the ring at slot 0 with phase 1. A
                                             CPL_SIZE of 0 restarts nothing, and a rewritten
                                             DEC_SIZE restarts the descriptor reads at slot 0.
``cpl_base_busy`` and               3.3      Jobs of both rings are held behind slow writes
``cpl_base_busy_min``                        with both rings disabled. CPL_BASE_LO,
                                             CPL_BASE_HI and CPL_SIZE written while BUSY is
                                             set keep their values, CPL_PROD is not
                                             restarted and the records land in the old ring.
                                             The same writes with BUSY clear move and resize
                                             the ring.
``cpl_cons_ignored`` and            3.3, 6   CPL_CONS writes of the ring size or more, ahead of
``cpl_cons_ignored_min``                     CPL_PROD or backward keep CPL_CONS, and irq
                                             still rises exactly COAL_TIMEOUT + 6 cycles after
                                             the response. A write of the current index or one
                                             step restarts the age, so irq rises
                                             COAL_TIMEOUT + 2 cycles after the write takes
                                             effect.
``irq_coal_edges`` and              6        COAL_COUNT 1 raises irq exactly 6 cycles after
``irq_coal_edges_min``                       the response, COAL_TIMEOUT 1 after 7, and both
                                             thresholds at 0 raise nothing. A threshold
                                             written at or below P or the age raises irq 2
                                             cycles after the write takes effect. A COAL_COUNT
                                             of the ring size never holds on a full ring.
``irq_mask_pending`` and            6        With COUNT, TIMER and ERROR pending, irq follows
``irq_mask_pending_min``                     each IRQ_MASK write 1 cycle after it takes effect,
                                             and the mask never changes IRQ_STATUS. ERROR
                                             alone keeps irq up after the other causes clear.
``irq_w1c_race`` and                6        A W1C of TIMER is swept across the cycle in which
``irq_w1c_race_min``                         its condition holds again after a CPL_CONS write.
                                             A clear that takes effect before that cycle drops
                                             irq for exactly the cycles until TIMER is set
                                             again, a later one leaves irq high, and the sweep
                                             must land on both sides of the boundary.
``reg_rules`` and                   2.3      Accesses at address bits 1:0 of 1 to 3 reach their
``reg_rules_min``                   3.2      register. A producer index takes bits 15:0 and
                                    3.3      only its strobed bytes, and BAD_DB follows the
                                             merged index. BASE and SIZE writes without
                                             strobes keep their values and set the indexes to
                                             zero, and on an enabled ring they change nothing.
                                             Only its own ENABLE locks a descriptor ring, and
                                             either ENABLE locks the completion ring. Both
                                             rings then run again from slot 0.
``active_timing`` and               4.1      One descriptor per round, with DEC_CTRL or
``active_timing_min``               6        DEC_CONS read back to back. ACTIVE must be clear
                                             before the doorbell takes effect, set from 1
                                             cycle after it until 7 cycles after the last R
                                             beat of the descriptor read and clear from then
                                             on, and CONS must have advanced in every read
                                             from that cycle. Rounds shift the doorbell until
                                             reads have landed on each bound.
``irq_no_strobe`` and               2.3      A CPL_CONS write without strobes restarts the age,
``irq_no_strobe_min``               6        so irq rises COAL_TIMEOUT + 2 cycles after it
                                             takes effect. W1C writes without strobes leave
                                             TIMER, ``irq``, CPL_ERR.VALID and CPL_WRITE set,
                                             and no record is written again.
``desc_bounds`` and                 7        Decode and encode descriptors at K = 6,144 sit on
``desc_bounds_min``                          each limit of E, K0 (both memories), the QPP
                                             coefficients, the polynomials and the puncture
                                             mask, and one step past it. Decode jobs add
                                             WINDOWS at K = 6,136, MIN_HALF = HALF_LIMIT = 32,
                                             the shift limits, CRC_LEN 24 and 1, and an input
                                             buffer at the top of the 48-bit space. Accepted
                                             jobs decode or encode zero data, and failing ones
                                             carry the field code of the first failing check.
                                             On the build without the encoder every encode
                                             descriptor completes UNSUPPORTED with code 1.
``ring_size_edges`` and             3.2      Both descriptor rings and the completion ring run
``ring_size_edges_min``             3.3      at two entries for thirteen jobs each, then at
                                    4.1      32,768 entries for 32,792 jobs each. A producer
                                    4.3      index of the ring size sets BAD_DB and is ignored,
                                             and a SIZE of 0 or 16 keeps the size and the
                                             indexes. The same writes to CPL_SIZE keep the
                                             phase, which the next two rounds check. The large
                                             rings are placed with every base bit below the
                                             entry size written as one, and those bits read
                                             back as zero. After the wrap PROD, CONS and
                                             CPL_PROD hold the expected indexes, every record
                                             has its phase, and every slot is read exactly once
                                             in each pass with no read across the ring end.
``check_order`` and                 7        Every pair of field checks fails together on one
``check_order_min``                          descriptor, with two variants of most checks, and
                                             the record carries the code of the earlier one.
                                             Checks that the encode ring skips are paired with
                                             those it makes, and two skipped checks complete
                                             OK. The build without options adds UNSUPPORTED
                                             for table mode, HARQ and soft output. Statuses
                                             come from the model.
``check_limits`` and                7        K and OP at the top of their fields (8,184 and
``check_limits_min``                         8,191, OP 15), WINDOWS 5, 6, 7, 10, 12 and 14, F1
                                             and F2 above 4,095, QPP codes at the divisibility
                                             limit (K = 4,096 with F2 = 2, K = 5,880 and
                                             6,088), E where 20 K = 19 E holds exactly (K =
                                             152 and 6,080) and one below, K0 of 32,767, every
                                             SCALE byte at 17, and each address bit from 48 to
                                             63 of every address a job uses, on both rings.
``check_sweep``,                    7        At every legal K from 40 to 6,144, and with memory
``check_sweep_min`` and                      3 and 2 on alternate sizes, F2 lacking the largest
``check_sweep_enc``                          prime of K or the factor 2, F1 sharing a factor
                                             with K, E at 20 K / 19 rounded up and at 5 K and
                                             one step past each, K0 at Ncb - 1 and Ncb, WINDOWS
                                             8 and K + 4. A descriptor that passes the check
                                             under test fails a later one, so its code shows
                                             which checks passed and no job moves data. The
                                             encode ring runs the QPP, E and K0 rows.
``dma_err_edges`` and               5.4      Combining jobs fail on the second part of a split
``dma_err_edges_min``               12       HARQ read, on the beat both parts share and on the
                                             first part, at K = 6,144 and at K = 40 on one
                                             window. Output writes fail after a completed
                                             write-back with HARQ_STATE 1, and a combine of
                                             zero LLRs then decodes the stored buffer. Inputs,
                                             tables and outputs of one or two beats fail on
                                             both rings, each job followed by a plain one, or
                                             by a table-mode job after a failed or bad table.
                                             Descriptors that fail a field check or need an
                                             option complete FETCH_ERR with tag zero when a
                                             beat of theirs fails.
                                             ``axi_free_dma_err_edges`` and its ``_min`` twin
                                             repeat both with the widest memory freedom of
                                             section 1.3.
``dma_err_resp_swap`` and           4.2      Every transfer fails with the response that
``dma_err_resp_swap_min``           5.4      ``dma_err_each_kind`` does not use, on the first
                                             or the last beat of its buffer, and descriptor
                                             reads fail on each of their four beats. DETAIL
                                             holds the transfer code and the response, and a
                                             FETCH_ERR record has tag zero.
``dec_stop_stats`` and              5.3      HALF_USED reaches 32 at the limit, a CRC pass or a
``dec_stop_stats_min``              10       stability stop ends a job after one
                                             half-iteration, stability wins over a CRC pass in
                                             the same half-iteration and over the limit at
                                             MIN_HALF = HALF_LIMIT = 32, and a CRC checked at
                                             HALF_LIMIT 1 fails. SIGN_FLIPS reaches 1,006 at
                                             K = 6,144. A job whose input read fails, or whose
                                             output write fails after a CRC pass, carries zero
                                             statistics.
``soft_sat_shift``                  8.4      Extreme LLRs repeated over the buffer saturate the
                                    8.7      stored HARQ bytes at -127 and 127, and IN_SHIFT +3
                                             and -3 and DEC_SHIFT 3 round at their limits.
                                             Every soft-output byte of a K = 6,144 job at high
                                             Eb/N0 saturates at -127 or 127, and none is -128.
``enc_ratematch_edges``             8.3      Encode jobs run at E = 43 and 200 for K = 40 and
                                    11       at 6,468 and 30,720 for K = 6,144, with K0 on both
                                             sides of every region of the circular buffer, on
                                             positions that are not sent and with sparse masks
                                             that wrap the buffer several times. The last
                                             output byte carries zeros above bit E mod 8.
``out_overlap`` and                 4.4      Four decode jobs share their hard-decision and
``out_overlap_min``                 11       soft-output buffers at byte offsets, and a later
                                             job's hard decisions lie in an earlier job's soft
                                             output and its soft output over hard decisions.
                                             Four encode jobs share an output buffer in the
                                             same way. Some buffers start before or end after
                                             the one they overlap, within its 64 guard bytes.
                                             Every byte is compared with the model, which keeps
                                             the later job's bytes. The build without options
                                             runs five decode jobs on hard decisions only.
``cpl_cons_take`` and               4.4      Two records are pending on a completion ring of
``cpl_cons_take_min``                        four, so of two more jobs the first takes the last
                                             free slot and the second waits. A CPL_CONS write
                                             that frees one slot is swept one cycle per round,
                                             from 3 cycles before the first job's hard-decision
                                             write response to 3 cycles after its record write,
                                             which bound the take. Each round is counted from
                                             its own hard-decision response and aimed from its
                                             own hard-decision write request, because the
                                             response can move by a cycle against the doorbell
                                             and against the request. A round counts for the
                                             cycle it hits, unless its record write moved
                                             against its response, and a cycle still left out
                                             is aimed at again, in up to six rounds. Each round
                                             reads CPL_CONS back and receives both records
                                             within 20,000 cycles of the write, and the second
                                             record write must start after the CPL_CONS write
                                             takes effect. The memory answers after a fixed 20
                                             cycles, and the run fails when a cycle of the
                                             window is left out.
``enc_stale_qpp_31`` and            8.6      A QPP job (K = 40, F1 = 17, F2 = 30) is followed
``enc_stale_qpp_63``                11       by 31 or 63 encode jobs that fail a field check or
                                             run in table mode, then by a QPP job with F2 = 10.
                                             Every output and record matches the model. The
                                             build without options has no encoder.
``seq_qpp_gaps`` and                4.4      Decode QPP jobs at K = 40, each with
``seq_qpp_gaps_min``                12       coefficients, E, K0, mask and code other than the
                                             one before, behind gaps of 15 to 129 jobs: table
                                             jobs, field errors, bad tables, failed input
                                             reads and HARQ write-backs of QPP jobs of other
                                             coefficients and rate, and encode jobs. The build
                                             without options fills the gaps with field errors,
                                             UNSUPPORTED jobs and failed input reads.
``seq_dec_params`` and              4.4      Runs of 16 to 64 equal decode jobs, each followed
``seq_dec_params_min``                       by a job that changes one parameter: E and K0,
                                             the mask, K, WINDOWS, the code, the iteration
                                             limits, the CRC and stability stops, the shifts,
                                             SCALE, soft output, table mode and HARQ store or
                                             combine.
``seq_dec_geometry`` and            4.4      300 decode jobs whose K (40 to 6,144), WINDOWS,
``seq_dec_geometry_min``                     code, coefficients, E, K0 and stops change at
                                             every job, behind slow writes, so the output
                                             stage lags.
``seq_table_slots``                 12       Table decode jobs, each with its own random table
                                             and a rate other than the one before, behind gaps
                                             of 0 to 64 bad tables, failed table, input and
                                             HARQ transfers, QPP jobs and field errors.
``seq_harq_gaps``                   4.4      A HARQ store and a combine on the same buffer
                                    12       with 0 to 64 jobs between them: jobs without
                                             HARQ, on other buffers, with failed HARQ reads,
                                             write-backs or input reads, and field errors.
``seq_enc_params``                  11       The encode runs of ``seq_dec_params`` (E, K0,
                                             mask, K, coefficients at one K, code, table
                                             mode), failed reads and writes of QPP jobs, K =
                                             6,144 between small jobs and a decode job after
                                             every eighth.
``seq_enc_tables``                  11       The same on the encode ring, with failed input,
                                    12       table and output transfers, bad tables and QPP
                                             jobs in the gaps.
``seq_table_sizes``                 8.6      128 table jobs, two decode and two encode jobs in
                                    12       turn, whose K changes at every job of a ring
                                             between 40 and 6,144, with good tables, repeated
                                             entries, entries of K or more or with bit 15 set,
                                             and failed table reads on the first, a middle or
                                             the last beat.
``seq_harq_copy``                   4.4      48 HARQ jobs at K = 40 to 6,144, each the first
                                    12       after a drain, so the loader fills both
                                             channel-store halves, followed by up to three
                                             short jobs. Every fifth fails its write-back.
``seq_long_runs``                   4.4      Runs of 127 to 256 equal decode or encode jobs,
                                    11       each followed by a job of other coefficients, E,
                                             K0 and mask, then both rings at once, changing
                                             every 128 decode and every 64 encode jobs.
``seq_enc_geometry``                11       400 encode jobs whose K, code, coefficients, E,
                                             K0 and mask change at every job, with decode jobs
                                             between them.
``seq_ring_wraps`` and              4.1      Decode, encode and completion rings of 4, 8 and 8
``seq_ring_wraps_min``                       slots (8, 4 and 4 without options) and drains
                                             after 3 and 7 jobs (5 and 3), so the rings wrap
                                             at different times. Each slot keeps a descriptor
                                             of its own kind.
``seq_fetch_gaps``,                 4.2      QPP jobs of a new coefficient pair and rate
``seq_fetch_gaps_once`` and                  behind 1 to 64 descriptors whose read fails on
``seq_fetch_gaps_min``                       one beat or on all four, on both rings in turn
                                             (the decode ring without options). The ``_once``
                                             run writes each producer index once.
``seq_draw_0003`` and               4.4      542 and 596 jobs in blocks of 1 to 65 equal jobs,
``seq_draw_0022``                   12       drawn from six decode and six encode job kinds
                                             that change between blocks (any K, code, rate,
                                             mode, stop, HARQ buffer and failure).
The same runs with ``_wslow``                Write responses after 1,000 to 3,000 cycles, or
or ``_rslow`` appended                       reads after 600 to 1,500 cycles with interleaved
                                             data.
``enc_place_k128``,                 11       Encode streams of 64 QPP jobs at K = 128, 96, 104
``enc_place_k96``,                           and 504 (E = 480, 480, 520 and 531) with every
``enc_place_k104`` and                       buffer in a 64 KiB region of its own, timed as
``enc_place_k504``                           the ``enc_stream_*`` runs against 16 bits per
                                             cycle. ``make enc-sweep`` runs 24 placement seeds
                                             of each and fails below 16. Every ``+perf`` run
                                             also prints its write bursts per kind, records
                                             per record write and bursts outstanding
                                             (``PERF_WR``).
``enc_place_k128_slow``,            11       The same streams at the slowest placements
``enc_place_k96_slow`` and                   found in placement_01 to placement_240
``enc_place_k128_records``                   (placement_134 and placement_205), and at the one
                                             with the most record writes (placement_85).
==================================  =======  ==================================================

1.3 Corner cases
----------------

The corner cases are checked by model cases in the section Corner cases
of ``dv/tests/top_tests.txt``. Each job is compared bit for bit with the
model, and a job whose read or HARQ write-back fails must leave its output
buffers as they were, because no output write starts for it (sections 11
and 12 of the specification). Every case also runs with the widest memory freedom of
the ``axi_free_*`` runs (reordering and interleaving across IDs, latencies
of 1 to 400 cycles, ready at 40 %, gaps at 30 % and stalls of up to 200
cycles). Read data is not interleaved in ``axi_free_k40_m1_min``, because
its reads overlap too little for the memory to interleave them. The runs that
already touched each corner before these cases were
added, and how far they go, are listed below.

=========================  ==================================================  ============
Corner                     Earlier runs                                        Strength
=========================  ==================================================  ============
K = 40 on one window with  ``k40_m1`` (one job, memory 3, all positions        thin
tail bits                  sent), ``latency_k40`` and ``stream_k40``. No
                           memory 2, no punctured or repeated tail, no table
                           or HARQ at M = 1.
All eight windows on one   ``table_mode`` and ``axi_free_table``: the          thin
bank                       ``one_bank`` table at K = 512 (memory 3 and 2,
                           decode and encode). Nothing at K = 6,144, at a K
                           whose window is not a multiple of 32, or with
                           other conflict patterns.
Repetition over more than  ``repetition_wrap`` (up to 4.3 passes at K = 40,    fair
one pass                   64 and 104), ``soft_sat_shift`` (4.7 passes at
                           K = 512), ``enc_ratematch_edges`` and the random
                           streams. Nothing at K = 6,144 or with combining.
SLVERR during HARQ         ``dma_err_harq_wb``, ``dma_err_harq_wb_early``,     strong
write-back                 ``harq_wb_fail_chain``, ``no_xfer_after_err``,
                           ``dma_err_each_kind``, ``dma_err_resp_swap`` and
                           the fault streams. No table-mode job, no split
                           HARQ read and no K = 40 one-window job.
Reset in the middle of a   ``reset_mid_half`` and ``reset_mid_half_min`` (one  fair
half-iteration             zero-data job, one reset point), ``reset_sweep``
                           (K = 40, 401 reset points) and the
                           ``reset_full_queues`` runs. The job after the
                           reset is a plain one, and no reset lands during a
                           table-mode conflict or a HARQ write-back.
=========================  ==================================================  ============

The new runs are listed below. Each uses the case of its name, and the
``axi_free_`` run of the same suffix repeats it with the memory freedom above.

============================  =================================================================
Run                           Jobs
============================  =================================================================
``corner_k40_m1``             K = 40 on one window, sub-windows of 32 and 8 steps: rate 0.93
                              from K0 = 40 and 38, memory 2 and 3, extreme LLRs on the tail,
                              four passes from K0 in the tail parity while combining with a
                              random buffer, HARQ reads split at P = 40 and 110, table mode, a
                              CRC stop after one half-iteration, and two and four windows.
``corner_k40_m1_min``         The same on the build without options, with encode descriptors
                              and jobs that need an option between them, all UNSUPPORTED.
``corner_table_banks``        Tables ``bank_sweep`` (every window on one bank and parity for
                              the whole half-iteration), ``bank_alternate`` (bank and parity
                              change every step), ``swapped_identity`` and ``reverse``
                              (``dv/model/README.rst``, section 3) at K = 6,144, 6,128 (S =
                              766), 3,080, 1,000, 512 and 48 (S = 6).
``corner_rep_sat``            E = 5K with masks of one bit in 31 or 32, up to 4.7 passes, at
                              K = 40, 104 and 6,144. Combining onto random buffers and a
                              store, combine, combine chain with extreme LLRs and IN_SHIFT +3,
                              so the sums saturate at -127 and 127.
``corner_punct95``            The smallest legal E at K = 6,144, 6,128, 3,080, 1,000 and 40,
                              with odd K0 in every region and odd puncture periods.
``corner_harq_wb_err``        SLVERR and DECERR on the first, a middle and the last beat of
                              write-backs at K = 6,144 (combine with a split read, store at
                              E = 5K), of a table-mode combine behind its table check and of
                              K = 40 one-window jobs, with good combining jobs between them.
``corner_enc_edges``          Encode jobs at K = 40 and 6,144 with E at both limits, in QPP
                              mode and with random, swapped-identity, bank-sweep, reverse and
                              QPP tables, beside decode jobs of the same sizes.
``corner_subwindow``          Windows whose last sub-window holds one to four step pairs (S mod
                              32 = 2, 4, 6 or 8) or one pair less than 16 (S mod 32 = 30), in
                              QPP and table mode, on one to eight windows.
``corner_table_read_order``   Table-mode decode jobs with a bad table or a failed table read
                              and a failed input or HARQ read in the same job. The table is
                              read and checked first, so they end with BAD_TABLE or with
                              DMA_ERR on the table read (code 3).
``corner_table_read_pairs``   The remaining pairings: a failed table read with a failed HARQ
                              read, bad tables and failed table reads with both the input and
                              the HARQ read failing, and storing jobs with a table fault, whose
                              HARQ buffers are checked unchanged.
``corner_stream``             48 random jobs up to K = 6,144 with the tables above, combining
                              onto earlier buffers and errors on write-backs, reads and tables.
``corner_stream_min``         40 random jobs up to K = 6,144 on the build without options.
============================  =================================================================

A run with ``+reset_case=NAME`` first submits every job of the case NAME,
resets the block at a reset point of section 1.4, and then runs its own case
from the first register write, with the memory preload of that case written
over the abandoned one. The runs below give the point with the older
plusargs ``+reset_on``, ``+reset_count`` and ``+reset_delay``, whose events
are input-LLR read beats (``input``), HARQ write-back bursts (``harq_wr``) and
hard-decision write bursts (``hard``). The reset lasts 8 to 16 cycles drawn
from the seed. The run fails if STATUS.BUSY is clear at the reset, so the
reset always lands on jobs in flight. Where the position of the reset inside
a half-iteration is given below, it follows from the timing of the jobs,
because the testbench watches only the ports. The runs are listed below.

==========================  ==============================  ===================================
Run                         Abandoned case and reset        Case checked after the reset
==========================  ==============================  ===================================
``reset_corner_table``      ``corner_table_banks``, 3,000   ``corner_harq_wb_err``
                            cycles after the 600th input
                            beat, during the bank-sweep
                            decode of the first job (two
                            half-iterations of about
                            6,500 cycles)
``reset_corner_harq_wb``    ``corner_harq_wb_err``, 20      ``corner_harq_wb_err``
                            cycles after the fourth
                            write-back burst, during a
                            failed write-back beside its
                            decode
``reset_corner_k40``        ``corner_k40_m1``, 100 cycles   ``corner_rep_sat``
                            after the third input beat
``reset_corner_k40_again``  The same, 250 cycles after it   ``corner_k40_m1``
``reset_corner_min``        ``corner_stream_min``, 1,500    ``corner_k40_m1_min``
                            cycles after the 200th input
                            beat
==========================  ==============================  ===================================

A sweep of 104 such runs was made by hand with the default build. The cases
``corner_table_banks``, ``corner_harq_wb_err``, ``corner_stream`` and
``corner_rep_sat`` were abandoned after 1, 50 or 400 input beats, 1 or 10
write-back bursts or 1 hard-decision burst, and ``corner_enc_edges`` after
1 or 50 input beats, each a further 0, 7, 333 or 2,111 cycles on, and each
was followed by one of five corner cases. Every run
reset with STATUS.BUSY set and passed. The sweep is not in the list.

1.4 Reset
---------

Every run of ``test-top`` starts with 16 cycles of reset. In every cycle in
which ``rst_n`` is low, ``ptd_tb_top`` fails the run when an AXI4-Lite ready
or valid output or an AXI4 valid output of the block is high, and
``ptd_irq_monitor`` fails it when ``irq`` is high. Section 2.2 of the
interface specification does not name the AXI4 ready outputs, so every later
reset only counts the reset cycles in which RREADY or BREADY is high and
prints the count. Both stayed low in every reset cycle of the runs of this
section and of the ``+reset_case`` runs on both builds.

Resets in mid-traffic are placed by one reset point in ``ptd_tb_case``, which
the ``+reset_case`` runs of section 1.3, the ``reset_traffic`` runs and the
``reset_mid_*_burst`` runs share. The run waits for the event of the point,
then for ``+reset_delay`` cycles, and holds ``rst_n`` low for
``+reset_cycles`` cycles. It fails if the event has not come within 4,000,000
cycles or before software has taken every record of its case. Every reset,
also those of the older runs below, clears the error ranges of the memory
model and what software knows of the rings, and the memory model must hold no
burst in the first cycle after it. The plusargs of a point are listed below.

==================================  ==============================================
Plusarg                             Meaning
==================================  ==============================================
``+reset_at=rd``                    Beat ``+reset_beat`` of the ``+reset_nth`` or a
                                    later read burst of ID ``+reset_id``
``+reset_at=wr``                    The same for a write burst, where beat 0 lies
                                    after the AW handshake and before the first W
                                    beat
``+reset_at=w_lead``                The ``+reset_nth`` or a later W burst begun
                                    ahead of its AW handshake
``+reset_at=b_wait``                A write burst of ID ``+reset_id``, the
                                    ``+reset_nth`` or a later, with all its W
                                    beats and no response
``+reset_at=rd_beats``              The ``+reset_nth`` read beat of ID
                                    ``+reset_id``, counted over all its bursts
``+reset_at=wr_bursts``             The AW handshake of the ``+reset_nth`` write
                                    burst of ID ``+reset_id``
``+reset_at=quiet``                 100 cycles of an idle bus after the first input
                                    read. The decode must not have written a hard
                                    decision or a record by the end of the delay.
``+reset_cycles``                   Reset length, by default drawn from the seed,
                                    1 to 40 cycles in ``reset_traffic`` and 8 to 16
                                    elsewhere
``+reset_on``, ``+reset_count``     ``input`` is ``rd_beats`` of ID 1, ``harq_wr``
                                    and ``hard`` are ``wr_bursts`` of ID 0 and 1,
                                    and the count is ``+reset_nth``
``+reset_dir``                      The same as ``+reset_at``
==================================  ==============================================

The point is ``rd`` by default, with ID 0, beat 1, the first burst and no
delay.

The ``reset_traffic`` runs load a model case and run its set-up up to its
first WAIT, with software taking and checking records, until the reset
point. In the first cycle after the reset, a read of STATUS and a write are
presented together. The write sets COAL_COUNT to 0xABC, or with
``+first_write=doorbell`` it writes DEC_PROD = 1, a doorbell on the decode
ring at its reset base and size. ``+access_delay`` moves both accesses that
many cycles later. The handshakes of both accesses and the first cycle of
BVALID must fall in the same cycles, counted from the cycle in which the
accesses are presented, as those of the same two accesses on the idle block
later. BVALID must also come 2 cycles after the later of the AW and W
handshakes (section 6). STATUS must read 0, the written register its new
value and every other register its reset value. Slot 0 of the decode ring
holds a zero-data job, which must complete once the ring is enabled, behind
the doorbell of the first cycle or one written after the register checks,
with no other record. Before the ring is enabled, the encode ring is moved
to a base of its own, except under ``+same_base``, where both rings stay at
the reset base 0 with the encode ring empty and disabled. The whole case
then runs again from its set-up, and every record and checked byte must
match the model.

The memory model is reset together with the block, as section 2.2 requires
of the system. A response to a burst issued before a reset therefore never
reaches the block, and no run presents one, because the specification
leaves that case to the system.

The rules of section 2.2 and the runs that check them are listed below. The
runs of the test ``reset_traffic`` are those of the second table.

==========================================  ==========================================
Rule                                        Runs
==========================================  ==========================================
No AXI4-Lite ready or valid output, no      Every run in its first reset, and every
AXI4 valid output and ``irq`` low while     reset of the runs in this table
``rst_n`` is low
Every register at its reset value           ``reg_reset`` and ``reg_reset_min``, and
                                            after every reset of the runs below
Jobs, queue entries and pending transfers   ``reset_idle``, ``reset_mid_*``,
dropped                                     ``reset_full_queues*``, ``reset_cpl_err``
                                            and ``reset_sweep`` (bus idle after the
                                            reset, then a clean job), and the
                                            ``reset_traffic`` runs (only the record
                                            of the doorbell job, then the case again)
RAM contents never read before they are     The ``reset_traffic`` runs, whose case
written                                     matches the model after a reset in
                                            mid-traffic
An AXI4-Lite access in the first cycle      ``reset_idle``, ``reset_mid_*``,
after the reset is accepted as at any       ``reset_full_queues*``, ``reset_cpl_err``
later time                                  and ``reset_sweep`` (a read of ID and a
                                            write of COAL_COUNT), and the
                                            ``reset_traffic`` runs (a read of STATUS
                                            and a write, a doorbell in
                                            ``reset_doorbell`` and
                                            ``reset_same_base``). Every run checks the
                                            values and the cycles of every handshake
                                            against the same accesses on the idle
                                            block.
Reset in a half-iteration                   ``reset_mid_half``, ``reset_mid_half_min``,
                                            ``reset_sweep``, ``reset_traffic_half``
                                            and ``reset_traffic_half_min``
AXI4-Lite accesses in flight dropped        ``reset_axil`` and ``reset_axil_min``
==========================================  ==========================================

The ``reset_axil`` runs reset the block across a register access, 24 times
in each run. The AXI4-Lite master holds back one channel (``hold_aw``,
``hold_w``, ``hold_b`` or ``hold_r``) until the reset. The reset comes 0 to 3
cycles after the AW handshake with W held, the W handshake with AW held, the
later handshake of a whole write, the first cycle of a held BVALID, an AR
handshake or the first cycle of a held RVALID. It lasts 1 cycle in the first
round and 1 to 16 cycles drawn from the seed after that. The write goes to a
ring, completion or interrupt register, never to COAL_COUNT. Every reset is
followed by the checks of ``reset_idle``, so the cut access must leave no
register changed, no response and no AXI4 traffic behind.

The runs of the test ``reset_traffic`` are listed below. A reset length given as
random is drawn from the seed, which is the run name.

=============================  =======  ======================  ==========================  ======
Run                            Build    Case                    Reset point                 Cycles
=============================  =======  ======================  ==========================  ======
``reset_traffic_desc``         default  ``stream_mix``          descriptor read, beat 2     1
``reset_traffic_desc_min``     minimal  ``stream_mix_min``      descriptor read, beat 1     random
``reset_traffic_input``        default  ``stream_mix``          input read, beat 3          random
``reset_traffic_input_min``    minimal  ``stream_mix_min``      input read, beat 1          1
``reset_traffic_table``        default  ``table_mode``          table read, beat 4          random
``reset_traffic_harq_rd``      default  ``harq_store_combine``  HARQ read, beat 5           random
``reset_traffic_harq_wb``      default  ``harq_store_combine``  HARQ write-back, beat 7     1
``reset_traffic_hard``         default  ``backtoback``          hard decisions, beat 3      random
``reset_traffic_hard_min``     minimal  ``stream_mix_min``      hard decisions, address     random
``reset_traffic_soft``         default  ``backtoback``          soft output, beat 9         1
``reset_traffic_cpl``          default  ``stream_mix``          record write, address       1
``reset_traffic_cpl_min``      minimal  ``stream_mix_min``      record write, address       random
``reset_traffic_enc_rd``       default  ``encode_mix``          encoder input, beat 2       random
``reset_traffic_enc_wr``       default  ``encode_mix``          encoder output, beat 5      1
``reset_traffic_w_lead``       default  ``stream_mix``          W burst ahead of its AW     random
``reset_traffic_w_lead_min``   minimal  ``stream_mix_min``      W burst ahead of its AW     1
``reset_traffic_b_wait``       default  ``stream_mix``          hard decisions, response    random
``reset_traffic_b_wait_min``   minimal  ``stream_mix_min``      record write, response      1
``reset_traffic_half``         default  ``k6144_m8``            half-iteration              random
``reset_traffic_half_min``     minimal  ``reset_long_min``      half-iteration              1
``reset_doorbell``             default  ``harq_store_combine``  HARQ write-back, beat 7     1
``reset_doorbell_min``         minimal  ``stream_mix_min``      descriptor read, beat 1     random
``reset_doorbell_late``        default  ``harq_store_combine``  HARQ write-back, beat 7     1
``reset_same_base``            default  ``harq_store_combine``  HARQ write-back, beat 7     1
``reset_same_base_min``        minimal  ``stream_mix_min``      descriptor read, beat 1     random
=============================  =======  ======================  ==========================  ======

A write point with beat 0 lies after the AW handshake and before the first
W beat of the burst. The ``reset_traffic_w_lead`` runs hold AWREADY until a W
beat of the burst (``+axi_aw_wait_w``) at a ready rate of 50 % and reset when
the third (second in the minimal build) W burst has begun ahead of its AW
handshake (``+reset_at=w_lead``). The ``reset_traffic_b_wait`` runs answer
writes after 200 cycles and reset while the second burst of the ID has all
its W beats and waits for its response (``+reset_at=b_wait``).

The ``reset_doorbell`` and ``reset_same_base`` runs write the doorbell rather
than COAL_COUNT, and ``reset_doorbell_late`` presents the accesses one cycle
after the first, on the traffic and seed of
``reset_doorbell``. The ``reset_same_base`` runs leave both rings at base 0.
There a descriptor read lies in both rings, and the job-queue order checker
takes its ring from the newest transfer of the fetch FIFO, whose address the
fetch checker holds to that ring's base and index. Before that rule the
checker took the ring of the higher base and failed these runs at the first
decode-ring read, although ports, records and memory matched the model.

1.5 Reset in the unit testbenches
---------------------------------

The derm and output testbenches of ``test-derm`` reset their unit once in the
middle of traffic in the runs listed below. The job that opens the reset
point, the beat within it and the length of the backpressure window are drawn
from the seed, which is the run name. ``rst_n`` falls on the falling clock
edge of the cycle in which the beat is presented, so the handshake of that
beat falls on the first rising edge of the reset. The reset lasts
``+reset_cycles`` cycles, or 2 to 12 cycles drawn from the seed when the
plusarg is absent. The memory models and the channel store are reset with the
unit. ``dv/unit/derm/run_reset.sh`` runs the list.

The reset points of ``+reset_at`` are listed below. ``+reset_beat`` selects
the ``first`` or ``last`` beat of a transfer, or by default the beat drawn from
the seed among the beats of the drawn job.

================  =========  ===================================================
Point             Bench      Event
================  =========  ===================================================
``input``         derm       Input LLR read beat (``in_rd``)
``harq_rd``       derm       HARQ read beat of a combining job
``harq_wr``       derm       HARQ write-back beat
``hard``          output     Hard-decision write beat
``soft``          output     Soft-output write beat
``stream``        output     Soft-stream beat taken by the output stage
``backpressure``  both       16 to 200 cycles after an input or hard-decision
                             beat, with every request ready, write-data ready
                             and ``job_out.ready`` held low. Read data already
                             requested still flows.
================  =========  ===================================================

The checks made around the reset are listed below. The outputs checked are
``job_out.valid``, every ``req_valid`` and write ``data_valid``, ``wb_note``,
the ``we``, ``re``, ``tail_we`` and ``loaded`` strobes of the channel-store port
of ``ptd_derm``, and ``hd_rd.re``, ``soft_rd.start`` and ``set_release`` of
``ptd_output``.

==========================  ==================================================
Rule                        Check
==========================  ==================================================
Outputs low in reset        Every checked output is low 1 ns after each
                            rising edge while ``rst_n`` is low
Nothing left over           For 16 cycles after the reset no job is offered,
                            every checked output stays low and both
                            channel-store halves are free
Next jobs exact             The derm bench runs its whole job list again with
                            every check of its normal runs. The output bench
                            runs 12 further jobs with buffers of their own,
                            and a write request after the reset to any other
                            address fails.
Scoreboard flush            Only the fault ranges, write counts, HARQ
                            write expectations and set reservations of the
                            abandoned jobs are cleared. The error count is
                            kept, the jobs in flight are counted as abandoned
                            in the log, and every job after the reset must be
                            checked.
==========================  ==================================================

The runs and their results on the current tree are listed below. A length
given as random is drawn from the seed.

=====================================  =======  ================  =====  ======  ======
Run                                    Build    Point             Beat   Cycles  Result
=====================================  =======  ================  =====  ======  ======
``derm_reset_input_first``             default  ``input``         first  1       pass
``derm_reset_input_beat``              default  ``input``         any    1       pass
``derm_reset_input_last``              default  ``input``         last   random  pass
``derm_reset_harq_rd_first``           default  ``harq_rd``       first  random  pass
``derm_reset_harq_rd_beat``            default  ``harq_rd``       any    1       pass
``derm_reset_harq_rd_last``            default  ``harq_rd``       last   random  pass
``derm_reset_wb_first``                default  ``harq_wr``       first  1       pass
``derm_reset_wb_beat``                 default  ``harq_wr``       any    random  pass
``derm_reset_wb_last``                 default  ``harq_wr``       last   1       pass
``derm_reset_errors``                  default  ``input``         any    random  pass
``derm_reset_backpressure``            default  ``backpressure``  any    1       pass
``derm_reset_backpressure_long``       default  ``backpressure``  any    random  pass
``derm_reset_no_harq_input``           no HARQ  ``input``         any    random  pass
``derm_reset_no_harq_backpressure``    no HARQ  ``backpressure``  any    1       pass
``output_reset_hard_first``            default  ``hard``          first  1       pass
``output_reset_hard_beat``             default  ``hard``          any    1       pass
``output_reset_hard_last``             default  ``hard``          last   random  pass
``output_reset_soft_first``            default  ``soft``          first  random  pass
``output_reset_soft_last``             default  ``soft``          last   1       pass
``output_reset_stream_first``          default  ``stream``        first  1       pass
``output_reset_stream_beat``           default  ``stream``        any    random  pass
``output_reset_backpressure``          default  ``backpressure``  any    1       pass
``output_reset_backpressure_long``     default  ``backpressure``  any    random  pass
``output_reset_no_soft_hard``          no soft  ``hard``          any    random  pass
``output_reset_no_soft_backpressure``  no soft  ``backpressure``  any    1       pass
=====================================  =======  ================  =====  ======  ======

Every run passes. Section 2.2 of the interface specification lets a unit
output stay high in the cycle in which ``rst_n`` falls, up to the first rising
edge of the reset. A stricter check 1 ns after that falling edge was also run
on the same 25 runs. It failed in 22 of them, each only in that first cycle,
on outputs that were high when ``rst_n`` fell (``job_out.valid``,
``harq_rd.req_valid``, ``harq_wr.req_valid``, ``harq_wr.data_valid``,
``llr.we`` and ``llr.re`` of ``ptd_derm``, ``hard_wr.data_valid``,
``soft_wr.data_valid`` and ``hd_rd.re`` of ``ptd_output``).

``run_reset.sh`` reads ``dv/tests/known_fail.txt``. A run listed there with the
text of its error counts as a known failure only while every error it prints
carries that text and the error count of the log equals the errors printed.
Any other error fails the target. No reset run is listed.

1.6 Transfers of failed jobs
----------------------------

Sections 7, 8.6 and 12 of the interface specification limit the transfers
that a failed job can make. With ``+check_job_xfers`` the testbench checks
these limits on the AXI4 port at the end of the run, from the port log of
section 1.2. Each job of the run is entered with its descriptor and its
record. The addresses the job uses (section 7 of the specification) give its
buffers, each with the ID and direction of its transfer. The transfers of a
job fall into stages in the order the specification gives them: the table
read of a decode job, the input and HARQ reads (for an encode job the input
and table reads), the HARQ write-back and the output writes. A failed job can
make transfers up to the stage its record names, and any later burst that
covers one of its buffers fails the run. The stages allowed for each record
are listed below.

=====================================  =========================  ======================
Record                                 Decode job                 Encode job
=====================================  =========================  ======================
BAD_FIELD, UNSUPPORTED or FETCH_ERR    No transfer                No transfer
BAD_TABLE                              Table read                 Input and table reads
DMA_ERR on the table read (code 3)     Table read                 Input and table reads
DMA_ERR on the input read (code 1 or   Table, input and HARQ      Input and table reads
4) or the HARQ read (code 2)           reads
DMA_ERR on the HARQ write-back (8)     Reads and write-back       (none)
DMA_ERR on an output write (9 to 11)   Every transfer             Every transfer
=====================================  =========================  ======================

Section 8.6 states the rule for a decode job with a bad table. For an encode
job with a bad table the check allows the input and table reads and no output
write, which matches the model, where the output buffer of such a job stays
unchanged.

A burst is not charged to a failed job when it also covers a buffer of the
same ID and direction that some job of the run was allowed to use. A read can
fetch whole beats past its buffer, and the jobs of a case can share a HARQ
buffer, so the bytes of such a buffer are left out of the check. Case runs
take each descriptor from its ring slot at the end of the run, because the
slots of a case are never rewritten, and each record from the case. Directed
runs enter every job they post. Jobs and bursts before the last reset are
left out. A run with the plusarg fails when none of its jobs has failed.

The check was seen to fail on a copy of the testbench with a narrower stage
table. Where a bad-table decode job was allowed no transfer, ``table_mode``
stopped at the table read of its first such job. Where a failed input or HARQ
read allowed only the table read, ``job_errors`` and ``stream_faults`` stopped
at the first input read of such a job. The copy is not kept.

The check is on in the runs listed below.

==========================================  ==========================================
Runs                                        Failed jobs
==========================================  ==========================================
``table_mode``, ``axi_free_table``,         Bad tables (a repeated entry or an entry
``desc_noise``,                             of K or more), read errors on tables,
``corner_table_read_order``,                inputs and HARQ buffers, and parameter
``corner_table_read_pairs`` and their       errors, among legal jobs
``axi_free_*`` runs, ``corner_stream``,
``axi_free_stream``
``stream_mix``, ``stream_mix_once``,        Random decode and encode streams with bad
``stream_tiny``, ``stream_tiny_fast``,      tables, parameter errors, fetch errors and
``stream_faults``,                          DMA errors on every kind of transfer
``stream_faults_slow``,
``stream_enc_faults``,
``stream_enc_slow``, ``axi_free_mix``,
``axi_free_faults``, ``axi_free_enc``
and ``stream_timer_*`` (default build)
``table_err_bad_entry``, ``job_errors``     Directed bad tables and failed table,
and ``no_xfer_after_err``                   input, HARQ and write-back transfers
``late_burst_rd``, ``late_burst_rd_min``    Long reads and writes failed on their
and ``late_burst_wr``                       first burst, one job at a time
``badparam``, ``fetch_err``,                Parameter, fetch and DMA errors of the
``fetch_err_burst``, ``dma_err_*``,         model cases
``corner_harq_wb_err``,
``axi_free_harq_wb_err``,
``dec_stop_stats``, ``check_order``,
``check_limits`` and
``axi_free_dma_err_edges``
``job_errors_min``,                         The same kinds of failure on the build
``no_xfer_after_err_min``,                  without options, where every encode job
``badparam_reduced``, ``stream_mix_min``,   and every job that needs an option fails
``stream_faults_min``,                      its checks
``corner_stream_min``,
``desc_noise_min``,
``dma_err_resp_swap_min``,
``check_order_min``, ``check_limits_min``,
``dma_err_edges_min`` and
``axi_free_dma_err_edges_min``
==========================================  ==========================================

Two rules on disabled rings are checked on the port as well. The
``fetch_disable_bound`` runs of section 1.2 fail on a descriptor read after a
CTRL read returns ACTIVE clear (section 3.3). The ``fetch_err_disable`` runs
clear ENABLE right after a failed descriptor beat and count the descriptor
reads from the CTRL read that returns ACTIVE clear to the write that sets
ENABLE again. Any such read fails the run, because the descriptors discarded
after the failed beat must not be read again while the ring is disabled
(section 4.2).
A copy of ``fetch_err_disable`` that set ENABLE again before the count
stopped on the two descriptor reads that followed.

1.7 Soak runs
-------------

A soak run submits one long stream that mixes every kind of job the
specification allows, drawn from a seed name by the soak mode of
``dv/model/gen_case.py`` (``dv/model/README.rst``, section 3.2). Decode and
encode jobs take K from the LTE QPP table, 40, 6,144 and sizes whose window
ends next to a sub-window edge, E from the smallest legal value to 5K, K0 at
the start of every redundancy version, HARQ processes that combine onto one
buffer across drains, good and bad tables, early stop, soft output, iteration
limits, parameter errors and injected errors on every transfer. The rings
hold 4 to 16 descriptors and the completion ring 4 to 32 records. Whenever a
ring would overfill, the set-up waits for every record and then loads new
descriptors into the used slots with ``LOAD``, so every ring wraps many
times. Each run is checked like any other model case: every record, every
checked byte, the AXI4 port checkers and, under ``+check_irq``, the
interrupt causes at each poll.

The soak runs of ``dv/tests/top_tests.txt`` are listed below. Their memory
timing is written out in the list.

=========================  =======  ===================================================
Run                        Build    Stream and bus
=========================  =======  ===================================================
``soak_mix_a``             default  150 jobs, one failed record write, interrupt
                                    reference, ready 60 %, latency 5 to 300
``soak_mix_b``             default  60 jobs, a third at K = 6,144, long HARQ
                                    processes, interleaved and stalled reads
``soak_mix_c``             default  120 jobs up to K = 2,048 with many parameter and
                                    DMA errors and one failed record write, ready
                                    30 % and gaps of 50 %
``soak_mix_d``             default  120 jobs up to K = 1,024 on rings of four slots
                                    and a completion ring of four records, in-order
                                    memory of 200 cycles, COAL_COUNT 3 and
                                    COAL_TIMEOUT 60
``soak_mix_reset``         default  ``soak_mix_a`` after a reset during the
                                    descriptor reads of ``soak_abandon``, whose full
                                    completion ring keeps the block busy
``soak_mix_min``           minimal  100 jobs, encode jobs and most option jobs
                                    UNSUPPORTED between the decodes
``soak_enc_table_tail``    default  One table-mode encode job with a failed input
                                    read, reduced from an earlier draw of the seed
                                    ``soak_0006``
``soak_cpl_err_race_min``  minimal  Thirteen jobs left of the seed ``soak_0001`` of
                                    the build without options, whose failed record
                                    write meets a record write requested before the
                                    writer takes the failed response
``soak_cpl_err_order``     default  The seed ``soak_0138`` with record writes
                                    answered after 1 to 1,001 cycles and a failed
                                    write of record 3
``soak_wide_packed``       default  Wide seed ``wide_0006``, 72 jobs, encoder buffers
                                    packed back to back, every register event,
                                    AXI4-Lite gaps of up to 60 cycles
``soak_wide_rings``        default  Wide seed ``wide_0016``, a decode ring of two
                                    slots, a completion ring of 256 records and
                                    write latency up to 3,200 cycles
``soak_wide_events``       default  Wide seed ``wide_0023``, 90 jobs, moves of the
                                    completion and decode rings, two failed record
                                    writes, read latency of 1,500 cycles in order
``soak_wide_reset``        default  Wide seed ``wide_0024`` after a reset during the
                                    input reads of ``soak_wide_abandon``, five ring
                                    moves on rings of two entries
``soak_cpl_err_race``      default  Nineteen jobs left of the wide seed ``wide_0074``,
                                    whose failed write of record 1 meets a record
                                    write shown on AW in the same cycle
``soak_free_rings2``       default  Free seed ``soak_campaign_0051``, 76 jobs starting
                                    on decode, encode and completion rings of two
                                    entries, six ring moves, AWREADY after a W beat
``soak_free_reset_moves``  default  Free seed ``soak_campaign_0028`` after a reset in
                                    the descriptor reads of
                                    ``soak_free_abandon_moves``, seven ring moves and
                                    two failed record writes
``soak_free_reset_aw``     default  Free seed ``soak_campaign_0043`` after a reset at
                                    the first record write of
                                    ``soak_free_abandon_aw``, decode and completion
                                    rings of two entries, AWREADY after a W beat
``soak_free_reset_min``    minimal  Free seed ``soak_campaign_0029`` after a reset at
                                    the first record write of
                                    ``soak_free_abandon_min``, four ring moves and two
                                    failed record writes
``soak_harq_next_part``    default  Fifteen jobs left of ``soak_campaign_0061``, where
                                    the first HARQ read of a job starts in the beat
                                    after the second HARQ read of the job before it
``soak_harq_wb_owner``     default  Five jobs left of ``soak_campaign_0008``, where a
                                    combining job writes its HARQ buffer back while
                                    the record of an earlier job on that buffer,
                                    which failed its field check, is still to come
=========================  =======  ===================================================

``make soak`` runs many more seeds outside ``make test``, one at a time, and
prints the name, job count, last cycle, run time and verdict of each. It
fails when any seed fails. Each seed also draws its memory latency, ready and gap shares,
reordering or interleaving, stalls, poll interval and interrupt reference.
About one seed in six first submits another stream and resets the block in
its first descriptor reads, its first record write or its first input beats. The variables of the target are listed below.

================  =========  ===================================================
Variable          Default    Meaning
================  =========  ===================================================
``SOAK_SEEDS``    20         Number of seeds
``SOAK_FIRST``    1          Number of the first seed, named ``soak_0001`` on
``SOAK_BUILD``    default    ``default`` or ``minimal``
``SOAK_PREFIX``   soak       Seed name prefix (environment)
``SOAK_TIMEOUT``  3600       Time limit of one run in seconds (environment)
``SOAK_WIDE``     0          1 adds the wide draw (environment)
``SOAK_FREE``     0          1 gives the memory every freedom (environment)
================  =========  ===================================================

The wide draw (``gen_case.py --soak --wide``, ``dv/model/README.rst``,
section 3.2) adds what the first draw never submits. Between doorbells the
set-up writes a producer index again with its own value, writes one of the
ring size or more and clears BAD_DB, writes BASE or SIZE of a ring while the
rings are enabled, writes a CPL_CONS outside the completion ring, or clears
ENABLE of a ring for one to four jobs. At drains it writes new COAL_COUNT,
COAL_TIMEOUT and IRQ_MASK values and a CPL_CONS past CPL_PROD, and it moves a
descriptor ring or the completion ring to a new base and size. Descriptor
rings hold 2 to 64 entries and the completion ring 2 to 256 records. The
field errors include OP on the decode ring, odd window lengths, the last
SCALE byte and the HARQ and soft-output addresses, and the tables include
``one_bank`` and ``bank_alternate``. Some decode jobs take all-zero or
extreme LLRs, some combining buffers start from noise, up to three record
writes fail, one seed in four packs the encoder buffers back to back, memory
latencies reach 4,500 cycles and AXI4-Lite accesses get gaps of up to 60
cycles. The ignored writes are checked by their effect only, through the
records and the checked memory, and under ``+irq_ref`` through the interrupt
reference. The testbench does not read back BAD_DB or the register values
after them.

The free draw (``gen_case.py --soak --free``) keeps the other draws of the
seed and widens only the memory. Every read and write latency is drawn per
burst from 1 cycle up to the drawn maximum or 300 cycles, whichever is
larger. Responses are
reordered across IDs, and on the default build read data must be
interleaved across IDs at least once. Every channel (AR, R, AW, W and B)
starts a stall of 1 to 200 cycles with a chance of 2 % in each cycle.
One seed in three also holds AWREADY low until the first W beat of the
burst has been offered (``+axi_aw_wait_w``).

Case directories and logs are kept in ``build/soak_<build>``, with the drawn
jobs in ``definition.json``. ``dv/tb/reduce_soak.py SEED PATTERN`` reduces a
failure. It deletes runs of jobs from that file, moves the drains of deleted
jobs to the job before them, and keeps a deletion whenever the run log still
matches the pattern. It leaves out the reset of the seed and writes the
remaining jobs to ``reduced.json`` beside the seed.

The seeds run with ``make soak`` on the generator of this commit are listed
below, one at a time beside the layouts. Each failure was reduced with
``reduce_soak.py``, and the reduced case is in the list and in
``dv/tests/known_fail.txt``.

==========  ==================  =======  ======  ===================================
Build       Seeds               Jobs     Passed  Failed
==========  ==================  =======  ======  ===================================
default     soak_0001 to 0154   9,231    153     ``soak_0138`` (``soak_cpl_err_order``)
minimal     soak_0001 to 0040   2,419    39      ``soak_0001`` (``soak_cpl_err_race_min``)
==========  ==================  =======  ======  ===================================

Of the default jobs 6,642 completed OK, 818 with BAD_FIELD, 530 with
BAD_TABLE, 1,121 with DMA_ERR and 120 with FETCH_ERR. 26 default seeds
reset the block during an abandoned stream and 108 had a failed record
write. About 120 earlier default seeds ran on earlier draws of the generator.
They found ``soak_enc_table_tail`` and three seeds in which an injected error
on a shared HARQ buffer met a failed input read of another job, where the
specification leaves DETAIL free and the model names the input read. The
generator no longer places errors on shared buffers.

The soak failures were judged as follows. In ``soak_enc_table_tail`` the
design follows section 12 of the specification, and the end-of-run check of
the testbench, which wanted the bus idle 200 cycles after the last record,
was stricter than the specification. The check now lets the bus drain for up
to 20,000 cycles before it fails, and the run passes.

``soak_cpl_err_order`` failed on a fault of the completion writer, which could
start a record write in the cycle in which it took a failed write response,
because the failure stopped new writes only from the next cycle. That write
used up the rewind that the assertion ``write_in_order`` allows after a
failure, so the assertion failed on the rewrite from CPL_PROD. The assertion
follows section 6 and is unchanged. The writer now starts no write in that
cycle, and the bound checker asserts ``write_stops_on_failure`` (no new record
write request after a failed response while CPL_ERR.VALID is set). The run
passes with the fix. Because the fix changes nothing before that cycle, the
failing write started in it.

``soak_cpl_err_race_min`` failed against section 6. Its write of record 5 was
requested before the writer took the failed response, which the DMA passes on
3 cycles after the B handshake, so the fix above did not reach it. The write
reached the AW channel 10 cycles after the DECERR of records 2 to 4 in cycle
413. The DMA write path now stops the completion client itself. A failed B
response of that client sets a stop flag from the B port, and from the next
cycle a completion burst that has not been shown on AW is dropped from the
head of the AW queue. Its rows are still read from the send buffer, but its
W beats are not sent. The transfer at issue and every later one end
unwritten, and each comes back to the writer with err set and resp OKAY,
which the writer ignores like every response after a failure. The stop ends
once the client holds no transfer and requests none, which is before the
writer can start the rewrite. A burst whose AWVALID rose in the cycle of the
failed response or earlier stays on AW, because AWVALID must not fall before
its handshake and no path from the B inputs to AWVALID is allowed. The
bound checker ``ptd_dma_chk`` asserts ``stop_no_aw`` (no completion burst
rises on AW from the cycle after a failed response until the client is idle)
and ``stop_unwritten`` (unwritten responses only in that window). With the
fix the run passes. No record write starts after cycle 413 until the
rewrite of records 2 to 7 in cycle 784, after CPL_ERR.VALID is cleared.

The wide seeds run on the generator of this commit are listed below, one at
a time beside the layouts.

==========  ==============================  ======  =================================
Build       Seeds                           Passed  Failed
==========  ==============================  ======  =================================
default     ``wide_0001`` to ``0070``,      73      ``wide_0074``
            ``0072``, ``0074``, ``0084``,           (``soak_cpl_err_race``)
            ``0085``
minimal     ``wide_0001`` to ``0025``       24      ``wide_0004`` (record race)    
==========  ==============================  ======  =================================

The memory guard ended the case generation of the default seeds
``wide_0071``, ``0073`` and ``0075`` to ``0083``, which did not run. The
seeds ``wide_0004`` and ``wide_0008`` first failed because two failed record
writes of different responses fell in one write, and the testbench took the
response of the other range. The generator now gives every failed record
write of a stream one response, and the two seeds pass with the seeds
``wide_0002`` and ``wide_0009`` whose draw that changed.

``soak_cpl_err_race`` failed on the default build. The write of record 1
gets SLVERR in cycle 6150, and the interrupt reference saw a write of record
2 on the AW channel in cycle 6156. The reference took a completion write at
its AW handshake, while section 2.4 counts a burst as requested in the first
cycle of its AWVALID. With the fix above and the reference taking each write
at its first AWVALID, the write of record 2 counts as issued in cycle 6150,
the cycle of the failed response, and is one of the writes whose responses
change nothing. The run passes, and records 1 and 2 are written again in
cycle 6334 after the clear in cycle 6197.

On the minimal build ``wide_0004`` meets the record race of
``soak_cpl_err_race_min``. Records 4 to 6 are written in cycle 8294, record 3
gets DECERR in cycle 8398, and a write of record 7 starts in cycle 8401. The
seed runs without ``+irq_ref``, so the interrupt reference only marks
STATUS.BUSY unknown there, and the run stops in cycle 16308 at a later
completion ring move with a message that names a failed descriptor read.
With ``+irq_ref`` added it stops in cycle 8401 with the failure text of
``soak_cpl_err_race_min``, so no case was added for it. A failure of the
interrupt reference that follows an unknown STATUS.BUSY does not yet name
the event that made it unknown. The seed ``wide_0004`` has not been run again since the
stop of the completion client was added.

The seeds below were run with both the wide and the free draw
(``SOAK_WIDE=1``, ``SOAK_FREE=1`` and ``SOAK_PREFIX=soak_campaign`` on
``make soak``), two runs at a time. Every default seed passed at the end of
the campaign, and the cycles are those of that run. The campaign was not
run again after the counts of later bursts (section 1.1) were added to the
manager checker. Apart from
``0061``, the seeds ``soak_campaign_0031`` to ``0070`` last ran before the
second checker fix below, which changes only runs that the checker failed
before. The minimal seeds ran before both fixes, which cannot change a
passing run without HARQ write-backs.

==========  ==========================  =====  ==========  ======  ==================
Build       Seeds                       Jobs   Cycles      Passed  Failed at first
==========  ==========================  =====  ==========  ======  ==================
default     ``soak_campaign_0001`` to   4,261  17,022,941  70      ``0008``, ``0016``,
            ``0070``                                               ``0023``, ``0061``
                                                                   and ``0070``
minimal     ``soak_campaign_0001`` to   3,589  7,086,321   60      None
            ``0060``
==========  ==========================  =====  ==========  ======  ==================

Of the default jobs 3,116 completed OK, 365 with BAD_FIELD, 213 with
BAD_TABLE, 511 with DMA_ERR and 56 with FETCH_ERR. On the build without
options 1,830 of 3,589 jobs ended UNSUPPORTED. 11 default and 8 minimal
seeds reset the block during an abandoned stream, the streams moved a ring
240 times, and 31 default and 27 minimal seeds held AWREADY until a W beat.
The four seeds of the free draw in the list were picked because no other
seed of the campaign combines their states. ``soak_free_rings2`` is the only
default seed that starts with all three rings at two entries.
``soak_free_reset_moves`` is the only default seed with a reset, two failed
record writes and seven ring moves. ``soak_free_reset_aw`` is the only one
with a reset at a record write, AWREADY after a W beat and decode and
completion rings of two entries, and ``soak_free_reset_min`` is the only
minimal seed with a reset and two failed record writes. Each runs in under
90 seconds.

The failures were judged as follows. None was a fault of the design.

``soak_campaign_0008``, ``0016`` and ``0023`` (default build, run line of
``make soak`` as above) failed in ``ptd_axi_mgr_chk`` with "AR id 2 burst at
008e2158eee0 requested in cycle 251470, before the last write-back response
of an earlier job on HARQ buffer 008e2158b6b5, write-back started in cycle
258118" and the same text for input reads. ``reduce_soak.py`` cut them to
five, three and three jobs, and the first is ``soak_harq_wb_owner``. Section
4.4 of the specification allows no read of a later job on a HARQ buffer
before the last write response of the earlier job's write-back, and section
5.4 starts the write-back of a job only after its input read. In each seed
the write-back that started was that of the later job itself. The checker
gave it to the oldest job on the buffer still waiting for a write-back. In
``0008`` and ``0016`` that was a job of the same HARQ process that failed
its field check, whose record was still to come. In ``0023`` it was a second
copy of a descriptor that was read again after a failed beat in front of it
(section 4.2), because the checker registers a descriptor from every read
whose own beats are clean. The testbench was wrong. The checker now gives a
write-back only to a job that has requested its input read, and a job whose
input or HARQ read fails no longer holds the reads of later jobs. The
second copy of a descriptor is still registered, and the new rule is what
keeps it from taking a write-back.

``soak_campaign_0061`` (default build) failed with "AR id 2 burst at
00a3b4d9a940, 26 beats: 1 beats expected in buffer 00a3b4d9a542 to
00a3b4d9a958". ``reduce_soak.py`` cut it to the fifteen jobs of
``soak_harq_next_part``. Two combining jobs read one HARQ buffer with
different P, so their second HARQ reads both start at HARQ_ADDR and both
begin with the same burst of 32 beats. The checker kept both as candidates,
and when the first HARQ read of the second job started in the next beat, at
HARQ_ADDR + P of that job, it took the burst for the rest of the longer
candidate. Section 2.4 lets the second transfer of the first job end in the
beat before, so the design was right. A transfer that may end is now
continued only by a burst whose length fits one of its longer candidates,
and any other burst starts a new transfer. The fifteen jobs leave the
memory no read burst to interleave, so the reduced run leaves out
``+axi_interleave``, which would fail it on that count alone. Its read data
can still be interleaved, as in every run that reorders responses.

``soak_campaign_0070`` (default build) ended after 16 seconds with exit code
143, a SIGTERM that came from outside the run and not from the time limit
of ``SOAK_TIMEOUT``. The seed passed when it was run again.

1.8 Rules without a check
-------------------------

Every rule of the interface specification has a check in the testbenches,
the model or the bound checkers that fails if the design breaks it. The two
rules listed here before, the AXI4-Lite subordinate taking one read and one
write at a time and a CPL_CONS write while records are taken, are now
checked by the ``axil_early_*`` runs and by ``cpl_cons_take`` (section 1.9).
Address bits 1:0, writes without strobes to registers other than a producer
index, a reset across a register access and the latencies of ACTIVE and CONS
had no check that could fail until ``reg_rules``, ``irq_no_strobe``,
``reset_axil`` and ``active_timing`` were added.

1.9 Trace of the interface specification
----------------------------------------

Each rule of the interface specification is traced below to the runs,
checkers or unit tests that fail when the design breaks it. Top-level runs
are named as in ``dv/tests/top_tests.txt``, and a run name stands for its
``_min`` twin where one exists. Every top-level run also carries the port
checks of section 1.1, the reset checks of section 1.4 and, for model cases,
the bit-exact comparison of every record and checked buffer with the model.

=============================================  =======  ====================================================
Rule                                           Section  Check
=============================================  =======  ====================================================
Port widths and directions                     2.1      Both top-level builds (``ptd_top_shell`` connects
                                                        each port by name)
No ready, valid or ``irq`` output in reset     2.2      Every top-level run (section 1.4)
Registers, jobs and transfers dropped          2.2      ``reg_reset``, ``reset_*`` runs (section 1.4)
RAMs never read before they are written        2.2      ``reset_traffic_*`` runs
Unit outputs low from the first reset edge     2.2      Reset runs of ``test-derm`` (section 1.5)
First cycle after reset is a normal cycle      2.2      ``reset_idle``, ``reset_mid_*``, ``reset_sweep``,
                                                        ``reset_traffic_*``, ``reset_axil``
AXI4-Lite accesses dropped by a reset          2.2      ``reset_axil``
AW and W in either order, prot ignored         2.3      Every run (the AXI4-Lite master draws the order
                                                        and ``awprot``/``arprot``)
Byte strobes on every register                 2.3      ``reg_strobes``, ``reg_rules``, ``test-regs``
Address bits 1:0 ignored                       2.3      ``reg_rules``
Writes without strobes and their effects      2.3      ``reg_rules``, ``irq_no_strobe``
Unmapped offsets return SLVERR and read zero   2.3      ``reg_unmapped``
Writes to read-only registers ignored, OKAY    2.3      ``reg_readonly``, ``test-regs``
Reads have no side effects                     2.3      ``cpl_write_error`` (CPL_ERR read twice with VALID
                                                        set), ``irq_count`` (IRQ_STATUS read after its
                                                        condition ended, ``irq`` held high)
One read and one write at a time               2.3      ``axil_early_*`` runs (section 1.2), ``ptd_axil_chk``
Burst form, 8 read and 8 write bursts          2.4      Memory model, every run
outstanding, cache and prot
At most two W bursts ahead of their AW         2.4      Manager checker, every run (``w_wait_aw_*`` and
                                                        ``aw_wait_w_*`` hold one side back)
Bytes outside a buffer never written, split    2.4      Manager checker, every run
only at 32 beats or 4 KiB, transfer order
per ID and address order within a transfer
Split HARQ read: HARQ_ADDR + P first, then     2.4      Manager checker, every run (split reads in
HARQ_ADDR, nothing when P is 0                          ``harq_store_combine``, ``harq_chain``,
                                                        ``corner_*``, streams and soak runs)
Error response: at most one later burst,       2.4      Manager checker, ``late_burst_*`` (later
issued bursts completed, held write transfers           bursts reached, section 1.1), ``dma_err_*``,
                                                        ``no_xfer_after_err``, ``stream_faults``
Client IDs of the build                        2.4      Manager checker (each transfer starts a buffer of
                                                        its own client), every run
Encoder table read on ID 4 directly after      2.4      Manager checker, ``table_mode``,
the input read                                          ``corner_enc_edges``, ``stream_enc_faults``
Responses in order per ID                      2.4      Rule of the memory, checked on the memory model by
                                                        the memory checker
CAPABILITY and removed options                 2.5      ``reg_reset``, every ``_min`` run (UNSUPPORTED
                                                        jobs, unused IDs), ``test-regs``
Register map, reset values and access types    3.1      ``reg_reset``, ``reg_readonly``, ``test-regs``
Fields of CAPABILITY, BASE and SIZE            3.2      ``test-regs``, ``ring_size_edges`` (SIZE 0 or 16,
                                                        low base bits written as ones)
STATUS.BUSY                                    3.2      ``status_busy``, interrupt reference (``+irq_ref``)
BAD_DB and ACTIVE                              3.2      ``bad_db``, ``ring_size_edges``,
                                                        ``fetch_disable_bound``, ``fetch_ring_ctrl``
CPL_ERR fields and their retention             3.2      ``cpl_write_error``, ``cpl_err_keep``
BASE and SIZE ignored while ENABLE or ACTIVE   3.3      ``cfg_locked``, ``fetch_ring_ctrl``, ``reg_rules``
CPL_BASE and CPL_SIZE ignored while ENABLE or  3.3      ``cfg_locked``, ``cpl_base_busy``
BUSY
Accepted BASE or SIZE write restarts indexes   3.3      ``cpl_phase_restart``, ``ring_size_edges``,
and phase                                               ``fetch_ring_ctrl``
Producer index of the ring size or more        3.3      ``bad_db``, ``ring_size_edges``, ``reg_rules``
ENABLE cleared: at most 16 descriptors, none   3.3      ``fetch_disable_bound``, ``fetch_err_disable``
after ACTIVE reads clear
Descriptors received before a move keep        3.3      ``fetch_ring_ctrl`` (the ring is moved while its
their old ring index                                    received jobs wait)
CPL_CONS writes that are ignored               3.3      ``cpl_cons_ignored``
Reads of up to eight descriptors, never past   4.1      ``test-jq`` (``tb_jq``), ``ring_size_edges``,
PROD or the ring end                                    ``ring_wrap``
At most four descriptor reads in flight        4.1      Manager checker, every run
16 descriptors per ring requested or held      4.1      ``fetch_disable_bound``, ``cpl_full_cons``
Reads alternate between the rings              4.1      ``test_alternation`` of ``tb_jq``,
                                                        ``db_during_fetch``
CONS advances per descriptor in ring order     4.1      ``ring_wrap``, ``ring_size_edges``
Failed descriptor reads                        4.2      ``fetch_err``, ``fetch_err_burst``,
                                                        ``fetch_err_ring``, ``fetch_err_disable``,
                                                        ``dma_err_resp_swap``
Record slots, one slot empty, slot order,      4.3      Manager checker (record writes), ``cpl_full_*``,
writes within the ring end and 4 KiB, phase             ``cpl_page_ref``, ``cpl_phase_restart``,
                                                        ``ring_size_edges``, interrupt reference,
                                                        ``test_cpl_cut_page`` and
                                                        ``test_cpl_cut_ring_end`` of ``tb_jq``
Full completion ring stalls, nothing dropped   4.3      ``cpl_full_2``, ``cpl_full_4``,
                                                        ``cpl_full_inflight``, ``cpl_full_cons``,
                                                        ``test_cpl_small_rings`` of ``tb_jq``
Jobs held behind a full ring (25, 44, 20)      4.3      ``cpl_full_cons``
Jobs of one ring complete in order             4.4      Record board of the driver, every run
Producer index written while a read is in      4.4      ``db_during_fetch``, ``fetch_ring_ctrl``
flight
BASE or SIZE written while a read is in        4.4      ``fetch_ring_ctrl``
flight
Producer index rewritten with its value        4.4      ``soak_wide_*`` runs (effect on records only)
CPL_CONS written while records are taken       4.4      ``cpl_cons_take``
IRQ_STATUS cleared while its condition holds   4.4      ``irq_count``, ``irq_timer``, ``irq_error``,
                                                        ``irq_w1c_race``
Two decode jobs on one HARQ buffer             4.4      Manager checker, ``harq_chain``,
                                                        ``harq_wb_fail_chain``
Overlapping output buffers of two jobs         4.4, 11  ``out_overlap``
HARQ write-back before the output writes of    4.4      ``harq_out_order``
its job
Descriptor fields, reserved bits ignored       5.1,     Model cases, ``desc_noise``
                                               5.2
Completion record and its statistics           5.3      Model cases, ``dec_stop_stats``
Status codes and DETAIL                        5.4      ``job_errors``, ``badparam``,
                                                        ``dma_err_each_kind``, ``dma_err_resp_swap``,
                                                        ``dma_err_edges``, ``table_err_bad_entry``
Transfers of a job start after the earlier     5.4      ``+check_job_xfers`` runs (section 1.6),
ones succeed, pairs and their DETAIL                    ``dma_err_pair``, ``corner_table_read_*``
HARQ_STATE                                     5.4      ``dma_err_harq_wb*``, ``harq_wb_fail_chain``,
                                                        ``corner_harq_wb_err``, ``dma_err_edges``
                                                        (state 1 after a failed output write)
Interrupt causes, W1C and ``irq``              6        ``irq_*`` runs, interrupt reference
                                                        (``+irq_ref`` and ``stream_timer_*`` runs)
Latency table and response pacing              6        Interrupt reference, ``irq_coal_edges``,
                                                        ``status_busy``, ``active_timing``
Failed record write and its retry              6        ``cpl_write_error``, ``cpl_err_keep``,
                                                        ``cpl_err_inflight``, ``cpl_err_wrap``,
                                                        ``soak_cpl_err_race*``,
                                                        ``test_cpl_error_ahead`` of ``tb_jq``
Field checks and their order                   7        ``param_checks``, ``desc_bounds``, ``badparam``,
                                                        ``check_order`` (every pair of checks),
                                                        ``check_limits``, ``check_sweep*`` (every
                                                        legal K), ``test-jq``
LLRs, circular buffer, puncturing, shifts,     8.1 to   Model cases, ``soft_sat_shift``,
combining and decoder input                    8.5      ``corner_rep_sat``, ``repetition_wrap``,
                                                        ``test-derm``
Interleaver table and its read order           8.6      ``table_mode``, ``table_err_bad_entry``,
                                                        ``corner_table_read_*``, ``test-agu``
Output formats                                 8.7      Model cases, ``enc_ratematch_edges``
Decoder arithmetic, windows, start vectors     9.1 to   Model cases, ``test-siso``, ``test-array``
and tail                                       9.7
Recommended settings                           9.8      Not a rule of the block (``make accuracy``)
Stop conditions, statistics and CRC            10       ``early_stop_crc``, ``stability_stop``,
                                                        ``dec_stop_stats``, ``test-array``
Encoder function                               11       Model cases (``encode_mix``,
                                                        ``corner_enc_edges``), ``test-enc``
Encode rate of 16 bits per cycle               11       ``enc_stream_*``, ``enc_place_*``,
                                                        ``test_cpl_share`` of ``tb_jq`` (record writes
                                                        of a stream share one burst),
                                                        ``test_cpl_last_fails`` of ``tb_jq`` (the last
                                                        records go beside the write in flight),
                                                        ``enc-sweep``
Encode record after its own output write       11       ``cpl_after_data``
Failed encode transfers                        11       ``stream_enc_faults``, ``dma_err_each_kind``,
                                                        ``+check_job_xfers`` runs
DMA error ends the job, no later transfer      12       ``no_xfer_after_err``, ``+check_job_xfers`` runs
Write-back failure during the decode           12       ``dma_err_harq_wb_early``, ``harq_wb_fail_chain``
Resources released, queue never stopped        12       ``stream_faults``, ``corner_stream``
Record after the data write responses          12       ``cpl_after_data``
=============================================  =======  ====================================================

2. Coverage measurement
=======================

2.1 Method
----------

``make test COVERAGE=1`` builds every unit and top-level testbench under
``build/cov`` with Verilator ``--coverage-line --coverage-user`` and runs the
test lists of ``make test`` unchanged, in parallel. ``make ci`` sets
``COVERAGE=1``, so its tests leave the data that its coverage report reads,
and ``make coverage`` alone runs the instrumented tests and then the report.
Each run writes its own data file, named at the start of the run by
``dv/cov/ptd_cov_file.cpp`` through a small module bound into each testbench
top. The data files are merged with ``verilator_coverage`` and checked by
``dv/cov/cov_report.py``, which also writes the annotated sources to
``build/cov/annotate``. The old data is removed before the runs start, so the
report never reads a previous run.

Only the files ``rtl/*.sv`` are counted. Bound checkers (``rtl/chk``), the
ASAP7 macro glue (``rtl/asap7``), the macro models, the cover modules and the
testbench are not. Code of a build option counts in the build that contains
it, so the default and the minimal build together cover both sides of each
option.

The figures are computed from the Verilator coverage points as follows:

* Line coverage is the share of Verilator ``line`` points that were reached.
  A line point stands for a block of statements, an arm of an
  ``if``/``else if``/``else`` chain or a ``case`` item.
* Branch coverage is the share of Verilator ``branch`` points and ``case``
  item points that were reached. Verilator gives every ``if`` an ``if`` and
  an ``else`` point, including the empty ``else`` of an ``if`` without one,
  and every conditional operator a ``then`` and an ``else`` point.

A point is identified by file, line, column and kind. The instances of a
module, its parameterizations and the builds that contain it share one point,
which counts as reached when any of them reached it.

The report fails in each of the following cases:

* a test target fails (a run listed in ``dv/tests/known_fail.txt`` counts as
  it does in ``make test``),
* a target that simulates RTL, or a run of ``dv/tests/top_tests.txt``, leaves
  no data,
* a run stops without writing its data, except the two bound-checker runs of
  ``test-siso`` that must stop and a run of ``known_fail.txt`` whose failure
  carries the text of its entry,
* a run leaves a ``coverage.dat`` of its own or a data file without its
  command line,
* a data line cannot be parsed or an exclusion matches no point,
* a cover point is not hit, or is missing from this plan or from the data,
* line or branch coverage is below 90%.

2.2 Results
-----------

The results below were measured by ``make ci`` in ``.ci/run`` on a clean
clone of commit 672aa69, whose top-level list held 260 runs, with the
coverage runs of ``make test`` at the default job count on an 8-core
machine.

==================================  ==================================  ==============
Quantity                            Result                              Target
==================================  ==================================  ==============
Line coverage                       942 of 959 points, 98.23%           at least 90%
Branch coverage                     1,709 of 1,730 points, 98.79%       at least 90%
Cover points hit                    89 of 89                            all
Excluded points                     0
Runs with data                      371
make test with coverage             1,507 s
==================================  ==================================  ==============

3. Cover points
===============

Each cover point below is a cover property in a module of ``dv/cov`` that
``dv/cov/ptd_cov_bind.sv`` binds into the design, and the module name gives
the file (``ptd_cov_top`` is ``dv/cov/ptd_cov_top.sv``). The name is the
module and the property label without the instance path. Every point is
written out on its own, because Verilator merges the points of the
iterations of a generate loop into one. Points on completion records
decode the record as it is handed to the AXI4 manager. Points on jobs count
decode jobs that completed with status OK. The points of ``ptd_cov_fetch``,
``ptd_cov_cpl`` and ``ptd_cov_dma`` watch the descriptor read-ahead, the
record writes and the transfer queue of each DMA client. The last column
names a run that hits the point, as the report of ``make coverage`` lists
them.

===========================================  ==============================================================  ============================
Cover point                                  Condition                                                       Hit by
===========================================  ==============================================================  ============================
``ptd_cov_top.c_status_ok``                  Record with status 0 (OK)                                       top backtoback
``ptd_cov_top.c_status_bad_field``           Record with status 1 (BAD_FIELD)                                top bad_db
``ptd_cov_top.c_status_unsupported``         Record with status 2 (UNSUPPORTED)                              top badparam_reduced
``ptd_cov_top.c_status_bad_table``           Record with status 3 (BAD_TABLE)                                top job_errors
``ptd_cov_top.c_status_dma_err``             Record with status 4 (DMA_ERR)                                  top dma_err_harq_wb
``ptd_cov_top.c_status_fetch_err``           Record with status 5 (FETCH_ERR)                                top fetch_err
``ptd_cov_top.c_bad_field_op``               BAD_FIELD with field 1 (OP)                                     top badparam
``ptd_cov_top.c_bad_field_k``                BAD_FIELD with field 2 (K)                                      top bad_db
``ptd_cov_top.c_bad_field_windows``          BAD_FIELD with field 3 (WINDOWS)                                top badparam
``ptd_cov_top.c_bad_field_memory``           BAD_FIELD with field 4 (MEMORY)                                 top badparam
``ptd_cov_top.c_bad_field_poly_fb``          BAD_FIELD with field 5 (POLY_FB)                                top badparam
``ptd_cov_top.c_bad_field_poly_ff``          BAD_FIELD with field 6 (POLY_FF)                                top badparam
``ptd_cov_top.c_bad_field_qpp``              BAD_FIELD with field 8 (QPP)                                    top badparam
``ptd_cov_top.c_bad_field_e``                BAD_FIELD with field 9 (E)                                      top badparam
``ptd_cov_top.c_bad_field_k0``               BAD_FIELD with field 10 (K0)                                    top badparam
``ptd_cov_top.c_bad_field_mask``             BAD_FIELD with field 11 (MASK)                                  top badparam
``ptd_cov_top.c_bad_field_harq_mode``        BAD_FIELD with field 12 (HARQ_MODE)                             top badparam
``ptd_cov_top.c_bad_field_in_shift``         BAD_FIELD with field 14 (IN_SHIFT)                              top badparam
``ptd_cov_top.c_bad_field_half_limit``       BAD_FIELD with field 15 (HALF_LIMIT)                            top badparam
``ptd_cov_top.c_bad_field_min_half``         BAD_FIELD with field 16 (MIN_HALF)                              top badparam
``ptd_cov_top.c_bad_field_crc``              BAD_FIELD with field 17 (CRC)                                   top badparam
``ptd_cov_top.c_bad_field_scale``            BAD_FIELD with field 18 (SCALE)                                 top badparam
``ptd_cov_top.c_bad_field_addr``             BAD_FIELD with field 19 (ADDR)                                  top badparam
``ptd_cov_top.c_unsupported_op``             UNSUPPORTED with field 1 (OP)                                   top badparam_reduced
``ptd_cov_top.c_unsupported_ilv_mode``       UNSUPPORTED with field 7 (ILV_MODE)                             top badparam_reduced
``ptd_cov_top.c_unsupported_harq_mode``      UNSUPPORTED with field 12 (HARQ_MODE)                           top badparam_reduced
``ptd_cov_top.c_unsupported_soft_out``       UNSUPPORTED with field 13 (SOFT_OUT)                            top badparam_reduced
``ptd_cov_top.c_dma_err_input``              DMA_ERR on transfer 1 (input LLR read)                          top dma_err_input
``ptd_cov_top.c_dma_err_harq_read``          DMA_ERR on transfer 2 (HARQ read)                               top dma_err_input
``ptd_cov_top.c_dma_err_table``              DMA_ERR on transfer 3 (table read)                              top dma_err_input
``ptd_cov_top.c_dma_err_encoder_input``      DMA_ERR on transfer 4 (encoder input read)                      top dma_err_input
``ptd_cov_top.c_dma_err_harq_write``         DMA_ERR on transfer 8 (HARQ write-back)                         top dma_err_harq_wb
``ptd_cov_top.c_dma_err_hard``               DMA_ERR on transfer 9 (hard-decision write)                     top dma_err_input
``ptd_cov_top.c_dma_err_soft``               DMA_ERR on transfer 10 (soft-output write)                      top dma_err_input
``ptd_cov_top.c_dma_err_encoder_output``     DMA_ERR on transfer 11 (encoder output write)                   top dma_err_input
``ptd_cov_top.c_fetch_err_descriptor``       FETCH_ERR on transfer 0 (descriptor fetch)                      top fetch_err
``ptd_cov_top.c_stop_limit``                 Decode record OK, stop reason 0 (half-iteration limit reached)  top backtoback
``ptd_cov_top.c_stop_crc``                   Decode record OK, stop reason 1 (early stop by CRC)             top dec_zero
``ptd_cov_top.c_stop_stability``             Decode record OK, stop reason 2 (early stop by stability)       top dec_zero
``ptd_cov_top.c_minimal_build``              Decode record OK in the build without the four options          top badparam_reduced
``ptd_cov_top.c_read_err_descriptor``        Error response on read ID 0 (descriptor fetch)                  top fetch_err
``ptd_cov_top.c_read_err_input``             Error response on read ID 1 (input LLRs)                        top dma_err_input
``ptd_cov_top.c_read_err_harq``              Error response on read ID 2 (HARQ read)                         top dma_err_input
``ptd_cov_top.c_read_err_table``             Error response on read ID 3 (interleaver table)                 top dma_err_input
``ptd_cov_top.c_read_err_encoder``           Error response on read ID 4 (encoder input)                     top dma_err_input
``ptd_cov_top.c_write_err_harq``             Error response on write ID 0 (HARQ write-back)                  top dma_err_harq_wb
``ptd_cov_top.c_write_err_hard``             Error response on write ID 1 (hard decisions)                   top dma_err_input
``ptd_cov_top.c_write_err_soft``             Error response on write ID 2 (soft output)                      top dma_err_input
``ptd_cov_top.c_write_err_record``           Error response on write ID 3 (completion records)               top cpl_retry_count
``ptd_cov_top.c_write_err_encoder``          Error response on write ID 4 (encoder output)                   top dma_err_input
``ptd_cov_top.c_irq_count``                  IRQ_STATUS.COUNT set                                            top bad_db
``ptd_cov_top.c_irq_timer``                  IRQ_STATUS.TIMER set                                            top irq_preempt
``ptd_cov_top.c_irq_error``                  IRQ_STATUS.ERROR set                                            top bad_db
``ptd_cov_top.c_irq_cpl_write``              IRQ_STATUS.CPL_WRITE set                                        top cpl_retry_count
``ptd_cov_top.c_cpl_full_stall``             Completion ring full with a finished job waiting                top cpl_full_2
``ptd_cov_top.c_windows_1``                  Decode job with M = 1                                           top backtoback
``ptd_cov_top.c_windows_2``                  Decode job with M = 2                                           top backtoback
``ptd_cov_top.c_windows_4``                  Decode job with M = 4                                           top backtoback
``ptd_cov_top.c_windows_8``                  Decode job with M = 8                                           top backtoback
``ptd_cov_check.c_auto_windows_8``           WINDOWS 0 chosen as 8 (16 divides K)                            jq
``ptd_cov_check.c_auto_windows_4``           WINDOWS 0 chosen as 4                                           jq
``ptd_cov_top.c_memory_2``                   Decode job with memory 2                                        top backtoback
``ptd_cov_top.c_memory_3``                   Decode job with memory 3                                        top backtoback
``ptd_cov_top.c_k_40``                       Decode job with K = 40                                          top backtoback
``ptd_cov_top.c_k_6144``                     Decode job with K = 6,144                                       top backtoback
``ptd_cov_top.c_period_1``                   Decode job with PUNCT_PERIOD 1                                  top backtoback
``ptd_cov_top.c_period_32``                  Decode job with PUNCT_PERIOD 32                                 top badparam
``ptd_cov_top.c_repetition_2_wraps``         Decode job with E > 2T (two or more wraps)                      top badparam
``ptd_cov_top.c_harq_off``                   Decode job with HARQ off                                        top backtoback
``ptd_cov_top.c_harq_store``                 Decode job with HARQ store                                      top dec_zero
``ptd_cov_top.c_harq_combine``               Decode job with HARQ combine                                    top dec_zero
``ptd_cov_perm.c_table_read_queue_full``     Table mode, every read lane of a beat queued, some blocked      perm rate
``ptd_cov_perm.c_table_read_stall``          Table mode, next read beat stalled by conflicts                 perm rate
``ptd_cov_perm.c_table_write_queue_full``    Table mode, every write lane of a beat queued, some blocked     perm rate
``ptd_cov_perm.c_table_write_stall``         Table mode, write beat stalled (array waits)                    perm reset
``ptd_cov_iter.c_reset_idle``                Reset in iteration-control state IDLE                           top reset_idle
``ptd_cov_iter.c_reset_start``               Reset in iteration-control state START                          top reset_sweep
``ptd_cov_iter.c_reset_run``                 Reset in iteration-control state RUN                            top reset_mid_half
``ptd_cov_iter.c_reset_drain``               Reset in iteration-control state DRAIN                          top reset_sweep
``ptd_cov_iter.c_reset_check``               Reset in iteration-control state CHECK                          top reset_sweep
``ptd_cov_iter.c_reset_finish``              Reset in iteration-control state FINISH                         top reset_sweep
``ptd_cov_fetch.c_fetch_several_descs``      One descriptor read fetches two or more descriptors             top backtoback
``ptd_cov_fetch.c_fetch_reads_in_flight``    Two or more descriptor reads in flight                          top backtoback
``ptd_cov_fetch.c_fetch_error_read_queued``  Descriptor read fails with a further read in flight             top fetch_err
``ptd_cov_cpl.c_cpl_several_records``        One record write carries two or more records                    top badparam
``ptd_cov_cpl.c_cpl_writes_in_flight``       Two or more record writes in flight                             top badparam
``ptd_cov_cpl.c_cpl_error_write_queued``     Record write fails with a further write in flight               top cpl_err_inflight
``ptd_cov_dma.c_read_error_queued``          First error of a read transfer, another transfer held           dma amber
``ptd_cov_dma.c_write_error_queued``         First error of a write transfer, another transfer held          dma amber
===========================================  ==============================================================  ============================

4. Exclusions
=============

Excluded points are listed in ``dv/cov/exclusions.txt``, one source line each
with its reason, and the report prints every row it applies. No point is
excluded, so the file holds only its header.

5. Tests added for coverage
===========================

The runs below are in the Coverage section of ``dv/tests/top_tests.txt``.

=================  ===========================================================
Run                What it adds
=================  ===========================================================
``reset_sweep``    Resets 401 times, at each cycle from 0 to 400 after the
                   first input read of two K = 40 jobs with the CRC on (one
                   stopping at its half-iteration limit of 1, one stopping
                   early after two half-iterations), and checks after each
                   reset the register values, an access in the first cycle
                   and a clean job. It reaches every state of the iteration
                   control.
``cov_params``     Model case with two windows, puncture period 1 with the
                   automatic window choice of 8, and period 1 on memory 2
                   with two windows and a start offset
=================  ===========================================================

6. Formal proofs
================

``make formal`` runs the SymbiYosys proofs in ``formal/``, one run per task.
Up to four tasks run side by side (``make -j4 formal``), the longest first. A
task passes only when SymbiYosys reports PASS. A failed property, an engine
that stops undecided and a run past its 20-minute limit each fail the target.
Every task prints its result, mode, depth and wall time.

The registers of a harness get their start value in the declaration,
because a proof starts from that state and has no reset before the one the
harness drives. ``make lint`` reads every harness at its default parameters
with Verilator ``-Wall`` and slang (``make lint-formal``), with the waivers
of ``formal/ptd_formal_lint.vlt``.

6.1 QPP generator
-----------------

``ptd_agu_formal`` starts ``ptd_agu`` on one K and window count per task, with
f1 and f2 free among the legal coefficients of that K, and follows one
half-iteration. Every cycle must carry addresses that follow the QPP formula,
lie below K, differ from each other and from every earlier address, and fall
in different sub-banks. The half-iteration must end by FINISH_BY with every
address of 0 to K - 1 seen. Each task is bounded at FINISH_BY + 2 cycles, so
the whole half-iteration lies inside the bound.

6.2 Job queue
-------------

The job-queue proof is split at the job tokens, which keeps each model
small. ``ptd_jq_formal`` covers fetch, the prefetch queues and the checks up
to the tokens handed to the decode and encode paths. ``ptd_jq_cpl_formal``
covers ``ptd_jq_complete`` from the finished jobs to CPL_PROD. The sizes are
reduced by parameter as given below.

=================  ===================  ===========================
Parameter          ``ptd_jq_formal``    ``ptd_jq_cpl_formal``
=================  ===================  ===========================
Ring entries       2 or 4 (task)        2 or 4 (task)
``QUEUE_DEPTH``    2                    -
``BURST_DESCS``    2                    -
``TRANSFERS``      2                    -
Checkers           1 per ring           -
``CPL_SLOTS``      -                    2
``CPL_BURST``      -                    2
``CPL_TRANSFERS``  -                    2
=================  ===================  ===========================

The environment of both harnesses is free in every cycle of the proof.
Software rings a doorbell by any number of entries that fits, toggles
ENABLE, writes BASE or SIZE (two entries or the task's size), consumes
records, clears a record-write error and rewrites CPL_SIZE, at most one
register write per cycle and only where the register file accepts it
(section 3.3 of the interface specification). The read and write ports
accept requests and data and return beats and responses after any delay,
and any read beat or write response can be SLVERR or DECERR. The paths take
tokens and offer finished jobs, with any status, whenever they choose. The
jobs-ahead input of ``ptd_jq_complete`` is free in ``cpl2`` and
``cpl_live2``. ``cpl4`` holds it high, as in a long stream, because with it
free bmc3 did not reach depth 25 within the 1,200 s limit of ``make formal``.

Every descriptor is one of four kinds, chosen freely as software writes it.
All four are otherwise a legal job at K = 40 with memory 3, polynomials 13
and 15 (octal), one window and E = 120. The tag holds the slot index, the
ring and a bit that flips each time software rewrites the slot, so a stale
descriptor shows in the token.

============  ======================  ================================
Kind          Field                   Expected status and field
============  ======================  ================================
Good          f1 = 3, f2 = 10         OK
Bad K         K = 0                   BAD_FIELD, K
Bad QPP       f1 = 2                  BAD_FIELD, QPP
Bad E         E = 0                   BAD_FIELD, E (after the QPP test)
============  ======================  ================================

The QPP test would need up to 30 cycles per job. It is replaced in the
proof by ``formal/ptd_jq_qpp_stub.sv``, which answers 1 to 4 cycles after its
start, at a free cycle, and passes exactly the pair f1 = 3, f2 = 10 at
K = 40, as the real test does. The real test and its latency are covered by
``tb_jq_check``. Registers without a reset start at zero in the proofs, which
removes the unread parts of the 1,024-bit descriptor from the model. The
design must not read such a register before writing it. The proofs assume
this, and the simulations from random initial state check it.

The properties are listed below. Each is an immediate assertion in the
harness and, except where the table says otherwise, a concurrent assertion
of the same name in ``ptd_jq_retire_chk``. That checker, the fetch checker
below and one descriptor model per ring (``ptd_jq_desc_model``), which both
checkers read, are bound to ``ptd_job_queue`` through ``ptd_jq_order_chk``.
They are on in ``make test-jq`` and every top-level run.

======================  =====================================================
Property                Meaning
======================  =====================================================
``a_read_window``       A descriptor read lies in its ring and covers at
                        least one entry, all from CONS to PROD - 1
``a_cons_step``         CONS advances by at most one per cycle
``a_cons_range``        CONS stays inside the ring
``a_cons_bound``        CONS never passes PROD
``a_job_consumed``      A token leaves only for a consumed descriptor
``a_job_order``         Tokens of a ring leave in ring order, each consumed
                        descriptor exactly once
``a_job_status``        A token carries the status and field of its kind, or
                        FETCH_ERR only after a failed beat of its descriptor
                        (the checker holds the FETCH_ERR part)
``a_job_tag``           A token carries its descriptor's tag (proof only,
                        because the tags are the proof's)
``a_open_bound``        A ring holds at most QUEUE_DEPTH + 2 consumed
                        descriptors before their tokens (proof only)
``a_cpl_step``          CPL_PROD advances by at most one per cycle
``a_cpl_range``         CPL_PROD stays inside the ring
``a_record_room``       No record is written into a slot from CPL_CONS to
                        CPL_PROD - 1
``a_record_written``    CPL_PROD passes a slot only after the write of its
                        record has returned OKAY
``a_record_consumed``   Every record passed belongs to a job taken and not
                        yet passed (in the checker, to a consumed descriptor)
``a_record_order``      Records are passed in the order their jobs were
                        taken, with their ring, index, tag and status
                        (in the checker, ring index order per ring)
``a_record_phase``      Every record passed has the phase of its pass
                        through the ring
``a_taken_bound``       At most CPL_SLOTS jobs are taken and not yet passed
                        (proof only)
``a_record_status``     A FETCH_ERR record retires only after a failed read
                        beat of its descriptor (checker only, the proofs
                        hold it in ``a_job_status`` and ``a_record_order``)
``a_drained``           Liveness, below (``a_no_loss`` in the checker)
======================  =====================================================

Liveness is proven under a fairness assumption: at some cycle the
environment turns cooperative and stays so. From then on software writes no
register except to consume records and clear a write error, both rings are
enabled, every port is ready and answers at once without error, and both
paths take every token. With n jobs pending at that cycle (descriptors from
CONS to PROD - 1 and consumed jobs not yet handed over or retired), the
fetch harness requires every pending descriptor to reach its path within
40 + 8 (n - 1) cycles, and the completion harness requires every offered or
taken job to be passed by CPL_PROD within 16 + 4 (n - 1) cycles. In the
completion task the cooperative phase may start at any cycle up to 255 after
reset, and the proof is unbounded because the bound counters are part of the
proved state. In the fetch task it starts at most 6 cycles after reset, so
that the bound ends within the depth. In simulation, ``a_no_loss`` requires
every consumed job to retire within a million cycles unless a record-write
error is pending.

The safety properties of ``ptd_jq_formal`` are proven by k-induction
(SymbiYosys ``mode prove`` with the smtbmc engine and Yices), which closes at
depth 3. The induction step needs the invariants below. They tie the
design's own state to the models of the harness: the transfer FIFO to the
read port, the reservations and the fetch index to CONS, and every consumed
descriptor to the stage that holds it. Each is an immediate assertion in the
harness and, where it speaks only of the design, a concurrent assertion of
the same name in ``ptd_jq_fetch_chk``, where it holds at the full sizes. The
others concern the proof's descriptors, its read model or the QPP stub and
are marked proof only. Because the queue rows and the assembly register have
no reset, ``a_row_blank`` is checked in every cycle, reset included.

=======================================  ==========================================
Invariant                                Meaning
=======================================  ==========================================
``a_xfer_fifo``                          Fill, head, tail and live flags of the
                                         transfer FIFO agree, and a pending request
                                         has its transfer in the FIFO
``a_xfer_drop``                          Dropped transfers of a ring are older than
                                         every kept one
``a_xfer_beats``                         The beat count lies inside the oldest
                                         requested transfer, and is zero without
                                         one
``a_read_model``                         The reads in flight at the port are the
                                         requested transfers, at the same beat
``a_read_order``                         They are the same transfers in the same
                                         order
``a_read_request``                       A pending request is the newest transfer
                                         and lies from CONS to PROD - 1
``a_xfer_range``                         A live transfer covers 1 to BURST_DESCS
                                         entries inside its ring without wrapping
``a_xfer_chain``                         A kept transfer starts where the one
                                         before it in its ring ends, and the oldest
                                         at CONS less the descriptors it has pushed
``a_fetch_ahead``                        The fetch index lies in the ring, ahead of
                                         CONS by the unpushed descriptors of kept
                                         transfers, and not past PROD
``a_reserved``                           The reserved count is the queued
                                         descriptors plus the unpushed ones of live
                                         transfers, at most QUEUE_DEPTH
``a_reset_seen``                         After a BASE or SIZE write, CONS and the
                                         fetch index are zero
``a_fetch_mask``                         The registered size mask of a ring equals
                                         the mask of its SIZE while the ring is
                                         enabled or active (in the checker,
                                         ``fetch_mask_current`` of
                                         ``ptd_job_queue_chk``)
``a_queue_fill``                         Prefetch queue fill and pointers agree, at
                                         most QUEUE_DEPTH
``a_reader``                             The row reader, the capture and the
                                         assembly register step together on one
                                         descriptor
``a_check_count``                        The count of jobs in the checkers equals
                                         the busy units, which follow the retire
                                         pick in rotation
``a_held``                               The consumed descriptors not yet out of
                                         the checkers are the queued, assembled and
                                         checked ones
``a_queue_index``                        Every queue entry holds the index of its
                                         consumed descriptor, and a failed read
                                         only for one with a failed beat
``a_push_room``                          A kept transfer never writes into a full
                                         prefetch queue
``a_assembly_index``                     The assembly register holds the next
                                         descriptor after those in the checkers
``a_check_index``                        Every busy checker holds its descriptor's
                                         index, and FETCH_ERR only after a failed
                                         beat
``a_check_products``                     The products taken at capture belong to
                                         the job under check
``a_check_fails``                        The check results held during the QPP test
                                         belong to the job under check
``a_row_blank``                          Queue rows and assembly beats after the
                                         first hold zero (proof only)
``a_row_read``                           A row read of a later beat returns zero
                                         (proof only)
``a_queue_row``, ``a_push_row``          The first row of every queued or arriving
                                         descriptor is of a proof kind with its own
                                         slot and flip (proof only)
``a_assembly_read``, ``a_assembly_row``  The same for the row being read and the
                                         assembly register (proof only)
``a_check_job``, ``a_check_done``        A checker's job is its decoded descriptor
                                         and, when done, carries the status of its
                                         kind or FETCH_ERR (proof only)
``a_qpp_stub``, ``a_qpp_result``         The QPP stub runs only for the checker
                                         waiting on it, with that job's result
                                         (proof only)
=======================================  ==========================================

The split leaves the wiring between the two parts in ``ptd_job_queue`` (the
ring of each finished job and the path for encode jobs without the encoder)
and the interrupt unit outside the proofs. ``ptd_jq_retire_chk`` covers the
wiring end to end in simulation. The interrupt unit is checked by
``tb_jq`` and by the interrupt reference of the top-level testbench.

The completion harness rewrites CPL_SIZE with the task's own value, so the
registered mask of ``ptd_jq_complete`` never lags a real size change in the
proofs. ``cpl_mask_current`` in ``ptd_job_queue_chk`` checks it in
simulation whenever a ring is enabled or a descriptor, job or record is in
flight.

6.3 SISO array
--------------

``ptd_siso_array_formal`` runs ``ptd_siso_array`` with its eight engines
replaced by ``formal/ptd_siso_engine_stub.sv``. The stub keeps the busy rule
of the engine, holds ``done`` in a register that changes only in a cycle
with the enable high, as the last flag of the scaling stage does, and leaves
every other output free. The harness reaches the array through its layout
wrapper (``syn/ptd_siso_array_flat.sv``), whose ports it takes by name, and
the miter of section 6.5 does the same. The controller and both stores are
free, except that a job switch comes only while the array is idle and never
with a half-iteration start (``a_switch_idle`` of ``ptd_siso_array_chk``). The
proof shows that a cycle of the RUN state with the enable low never ends the
run (``a_stall_stays``). An engine's ``done`` holds until the enable returns,
so ``done_seen`` would reach the same end of the run without its enable
term. The task ``stall`` closes by k-induction at depth 8 with five
invariants on the enable copies, the buffer counts and the beat count. The
covers ``c_stall_done`` and ``c_flush`` are reached at steps 6 and 7, and an
enable that ignores whether a beat is needed makes the task fail at step 5.
These two runs were made by hand.

``ptd_formal_siso_engine`` runs the real ``ptd_siso_engine`` with free
inputs and an extra free reset, as the array gives when it abandons a run,
and assumes only that the engine is started while it is not busy. The task
``done_busy`` of ``formal/ptd_siso_engine.sby`` proves that ``done`` is high
only while ``busy`` is (``a_done_busy``) and that ``done`` holds in a cycle
after one with the enable low (``a_done_holds``). These are the two rules of
the engine stub in the mutant proofs of section 6.5.

The proof is a k-induction (smtbmc with Yices), which closes at depth 2 and
fails its induction step at depth 1. abc pdr, which proved the same two
rules before, took from 66 s to more than the 1,200 s limit on an unchanged
tree, because its search depends on a time limit inside the engine. The
induction needs the invariants below. They follow the end of a window as one
token. The token waits in the read schedule until the last sub-window
starts, and then moves with the enable through the backward stage, the four
LLR stages and the scaling stage to ``done``. The input stage counts the
sub-window ends it has passed on, so the last sub-window counts as written
only once the final pair of the window has reached the buffer. Each
invariant is an assertion of the harness on the engine's own registers, read
by hierarchical name, and is proven with the two rules.

==============================  ==============================================
Invariant                       Meaning
==============================  ==============================================
``a_window_fields``             The last sub-window index is the upper part of
                                the last pair index
``a_token_once``                At most one stage holds the token: the last
                                sub-window not yet started, its read, the
                                backward stage, the LLR stages, the product
                                stage or ``done``
``a_idle``                      An idle engine holds the token nowhere past
                                the read schedule, has no pair in its input,
                                forward or read stage, and has started every
                                sub-window written
``a_read_behind``               The read schedule never passes the sub-windows
                                written
``a_read_sub``                  A read runs on the sub-window before
                                ``next_sub``
``a_read_end``                  Once the last sub-window has started, the
                                input and forward stages are empty and every
                                sub-window is written and started
``a_read_done``                 Once the token has left the read, no read runs
``a_pair_count``                While pairs are taken, the pair index is at
                                most the last, and the sub-window ends written
                                or in flight are those of the pairs taken
``a_sub_count``                 Once every pair is taken, they are all the
                                sub-windows of the window
``a_src_last``, ``a_fwd_last``  The final pair of a window ends a sub-window,
                                and no pair follows it into the input register
                                or the forward stage
==============================  ==============================================

In three runs of its make target
(``make $PWD/build/formal/ptd_siso_engine.done_busy.pass``) the task took 2
to 3 s and under 0.1 GB, on a shared machine with a load of about 20. With
six more CPU-bound processes started beside it (three other proofs and
three busy loops), it took 5 to 8 s in three runs. Faults planted in scratch
copies of the engine make the task fail: ``done`` delayed by one register
behind the clear of ``busy``, and the end flag of the backward stage set on
every pair of the last sub-window. With the harness cut down to the two
rules and run in ``mode bmc`` to depth 30, each fault fails ``a_done_busy``
at step 16, and so does a restart while busy without the start assumption
at step 18. These runs were made by hand and are not repeated by a make
target.

6.4 Results
-----------

The job-queue tasks of the last ``make -j2 formal`` run, on the harnesses
before ``a_fetch_mask`` was added, are listed below. The whole target, with the 14 QPP
tasks (all PASS, depth 49 to 78, 33 to 138 s each), took about 690 s of wall
time on a shared machine with a load of 11 to 13. Each engine run is
single-threaded. The array task ``stall`` and the engine task ``done_busy``,
added after that run, took 12 s and 2 to 3 s on their own.

=================  ============  ==========  ===========  ========  ========
Task               Harness       Ring        Engine       Depth     Time (s)
=================  ============  ==========  ===========  ========  ========
``fetch2``         fetch         2           smtbmc       any (3)   32
``fetch4``         fetch         2 and 4     smtbmc       any (3)   52
``fetch_live2``    fetch         2           bmc3         60        81
``cpl2``           completion    2           pdr          any       59
``cpl4``           completion    4           bmc3         25        57
``cpl_live2``      completion    2           pdr          any       135
=================  ============  ==========  ===========  ========  ========

With ``a_fetch_mask`` and the jobs-ahead input of the completion writer
added, the six tasks passed again, run one at a time (``fetch2`` 11 s,
``fetch4`` 13 s, ``fetch_live2`` 40 s, ``cpl2`` 19 s, ``cpl4`` 27 s and
``cpl_live2`` 44 s).

``cpl2`` and ``cpl_live2`` run abc pdr without its anytime schedule
(``abc pdr -l`` in ``formal/ptd_jq.sby``, where the second ``-l`` turns off
the one SymbiYosys adds). The schedule gives each property a time slice, so
the search depends on the machine load. With it, ``cpl_live2`` took 985 s
and 70 s in two runs of its make target on an unchanged tree, at loads of
about 22 and 12. Without it, five runs of ``cpl_live2`` ended on the same
invariant of 2,006 clauses at frame 36, and three of ``cpl2`` on one of
1,975 clauses at frame 37. In two runs each at a load of 9 to 12, ``cpl2``
took 45 s and 48 s and ``cpl_live2`` 41 s and 46 s. Beside three busy loops
and three other proofs, two of which ended after 53 s and 74 s,
``cpl_live2`` took 113 s.

The fetch tasks hold at every depth. SymbiYosys checks the first three cycles
from reset, then shows that any three consecutive cycles that meet every
assertion are followed by a fourth that meets them too. At depth 2 the
induction step fails, so 3 is the smallest depth that closes. On rings of 2 a
ring never has two transfers in flight, because at most one descriptor lies
from CONS to PROD - 1, so dropped transfers and the chain of transfers of one
ring are covered by ``fetch4`` alone. Faults planted in copies of the RTL
make ``fetch4`` fail: a status check that ignores the QPP test, a fetch index
rewound onto the failed descriptor, a queue entry that records the next
index, a transfer end that also frees the room of the descriptors it pushed,
a reader that starts before the capture of the last descriptor ends, and
younger transfers that are not dropped after a failed beat. With the last
fault ``fetch2`` still passes, as the reasoning above expects. The faulty
copies are not kept, and no make target repeats these runs.

The bounded depths are set by run time, not by the longest job lifetime,
and they do not cover it. ``cpl4`` covers the first records of a ring of
four, with write errors and rewrites. Given 28 minutes on the completion ring
of four, abc pdr proved every property but ``a_record_order`` and
``a_record_phase``. The liveness checks fail on a drain bound that is too
short (planted bounds of 12 + 2 (n - 1) for fetch and 5 + 1 (n - 1) for
completion), so they are not vacuous. These planted bounds were run by
hand and are not repeated by a make target.

6.5 Equivalent planted bugs
---------------------------

A planted bug of ``dv/mutants/mutants.tsv`` that survives its tests and
looks unobservable is proven equivalent, or it stays in the known issues of
the README. ``scripts/run_mutants.sh`` proves a row whose test is ``eqy``
with eqy on the module of the row, with registers matched by name. A row
whose test is ``sby UNIT`` is proven on a unit that holds the bug. A unit
that is not in ``rtl/`` is read from ``formal/``, with the source list
``formal/UNIT.f`` where one exists.

The unchanged and the mutated copy of the unit are flattened into one miter.
Every register of both copies starts from a free value, and each register is
assumed equal to its twin in the other copy in the first cycle only
(``scripts/miter_equal_start.py``). The proof therefore covers every start
in which the two copies agree, reachable from reset or not. A register whose
start value a harness declares, such as the reset sequence of
``ptd_formal_calm``, keeps that value in both copies. Every input is free in
every cycle. Registers are not merged across the copies by the synthesis
passes, because such a merge would also tie registers of one copy together
at the start. The two test forms below differ in how the copies are kept.

=========================================  ==========================================================
Test                                       Proof
=========================================  ==========================================================
``sby UNIT``                               Each copy keeps its own registers. abc pdr must show the
                                           outputs equal in every cycle, so a stall of any length
                                           is covered.
``sby UNIT share [REG...]``                Each pair of twins, except those named REG, becomes one
                                           register that both copies read, and its two next-state
                                           inputs are asserted equal in every cycle. These compares,
                                           the output compare and the assertions of the harness
                                           form one property, proven by k-induction (smtbmc with
                                           Yices, depth 10).
=========================================  ==========================================================

A passing ``share`` proof shows by induction over the cycles that the two
registers of a shared pair would never have differed, so sharing them loses
no behaviour. The registers named REG are those that the bug makes differ.
The invariants that the induction needs are assertions of the harness, and
they are proven with the rest.

The planted bugs judged unobservable are listed below.

==================  =====================================  =========================  ================
Unit                Planted bug                            Proof unit                 Result
==================  =====================================  =========================  ================
``ptd_siso_llr``    valid term of ``sum_last`` dropped     ``ptd_formal_llr_scale``   equivalent (M51)
``ptd_siso_array``  enable term of ``done_seen`` dropped   ``ptd_formal_siso_array``  equivalent (M52)
``ptd_siso_array``  engine-busy term of the ready dropped  ``ptd_formal_siso_array``  equivalent (M53)
==================  =====================================  =========================  ================

``formal/ptd_formal_llr_scale.sv`` holds the LLR and the scaling stage of an
engine, wired as in ``ptd_siso_engine``, where the LLR outputs feed only the
scaling stage. The last flag runs beside valid through both stages, with the
same enable, and the scaling stage gates its output flag with valid, so a
flag set while valid is low is never seen, whatever the start state. From
the equal free start, M51 took 248 s and 0.2 GB with the time-sliced
schedule of abc pdr turned off, and 213 s with it on
(``scripts/run_mutants.sh build/mutants 1 M51``). Run by hand on a scratch copy with the same flow, the
same bug together with the valid term of the scaling stage dropped fails at
step 1. With the reset start of the earlier runner, three variants were run
by hand to show that the proof can fail: that one, a last flag cleared in
the second LLR stage, and an Le one higher. Each failed, the first two at
step 7. The valid term of the scaling stage dropped alone is equivalent as
well, because the LLR stage already gates the flag. None of these runs is
repeated by a make target.

``formal/ptd_formal_siso_array.sv`` holds ``ptd_siso_array`` with its
engines, row buffers, boundary pool and tail unit replaced by the stubs of
``formal/ptd_formal_siso_array.f``. The harness drives every stub output
from an input, which both copies of the miter share, and puts every signal
that a stub reads on an output, which the miter compares. A passing proof
therefore also shows that the real units would see the same inputs in both
copies, so they would give the same outputs. The engine stub is the one of
section 6.3, and the harness holds its ``done_next`` low unless busy is high
after the cycle, so ``done`` changes only in a cycle with the enable high
and rises only where busy is high after that cycle. The rule for ``done`` is
proven on ``ptd_siso_engine`` by ``ptd_formal_siso_engine`` (section 6.3).
The harness
holds reset for three cycles, compares the outputs from the cycle after it,
and assumes that a job switch comes only while the array is idle and never
with a half-iteration start (``a_switch_idle`` of ``ptd_siso_array_chk``).
That assumption is checked in simulation only. The harness asserts the run
end checks of section 6.3, that an engine is started only while idle, that
no engine is busy in IDLE or FLUSH, before the first beat of a run or once
its end has been taken, and that ``done_seen`` follows either the enable
rule or the rule without the enable, together with two registers of its own
that follow both rules.

M52 keeps ``done_seen`` apart and shares every other register. It closes in
2 s, because an end seen only with the enable low is still held by its
engine and a cycle with the enable low never ends a run. The bug of M53
changes no register, so M53 shares all of them. It closes in 2 s, because no
engine is busy when the array is idle or ends a run. Each run of the mutant script on
one row took about 5 s and 0.1 GB. Four runs were made by hand on scratch
copies to show that the proof can fail. With ``done_seen`` shared as well,
M52 fails at step 8. A copy whose ready ignores the job switch fails at
step 3, and a copy whose ``ctl.done`` ignores the write-queue idle fails at
step 6. With ``done_next`` left free, so that ``done`` may rise while the
engine is idle, the M53 proof fails at step 4.
abc pdr did not close M52 in 10 minutes on the miter without shared
registers, nor in a few minutes on the shared one, where it passed frame 200
without a result, which is why the ``share`` form uses k-induction.

7. Performance runs
===================

The decode rate runs are in the Performance section of
``dv/tests/top_tests.txt``. Each is a model case, so every output is also
checked bit for bit against the model. A run that misses its rate or cycle
limit compares its records and memory with the model and checks that the
block is idle before it fails on the limit, so a known rate failure still
checks its data. Each entry of ``dv/tests/known_fail.txt`` gives the text
that the failure of its run must carry, here the message of the rate check
(for example ``bits per cycle, below 1.110``). ``make test`` and the coverage
report count a listed run as a known failure only when its FAIL line carries
that text, so a data mismatch, a checker failure or a crash of such a run
fails them. On a copy whose expected data for ``throughput_harq`` had one
byte changed, ``make test`` of the two listed runs failed on the 1 byte that
differed. The same copy with the match by name alone, as it was before this
rule, reported that mismatch as the known failure and passed. The memory answers every read and
write after exactly 200 cycles, in order and without stalls. Every job has
K = 6,144, rate 1/3, eight windows and six iterations with early stop off. A
run fails below 1.11 decoded bits per cycle (``+perf_min_rate``).

The window closes at the write response that carries the last completion
record. It opens at the first doorbell write, counted from the later of its
AW and W handshakes as in section 1.2, or with ``+perf_from_record=N`` at the
write response that carries record N, counted from 1. The bits counted are
those of the jobs whose records are written inside the window. The latency
run ``latency_k40`` is timed in the same way on one job of K = 40 with eight
iterations behind a memory that answers after 100 cycles, and it fails above
2,000 cycles (``+perf_max_cycles``). The runs are listed below, and their
results are in the README (Measured results).

=====================  ====  ================  ===========================
Run                    Jobs  HARQ              Window
=====================  ====  ================  ===========================
``throughput``         4     none              first doorbell to record 4
``throughput_harq``    4     combine, each     first doorbell to record 4
``stream_plain``       8     none              record 2 to record 8
``stream_harq``        8     combine, each     record 2 to record 8
``latency_k40``        1     none              doorbell to record 1
=====================  ====  ================  ===========================

The encode stream runs (``enc_stream_*``) measure output bits per cycle in
the same way from the write response of record 4, against 16 bits per
cycle. ``enc_stream_k96`` runs 64 jobs of K = 96 and E = 480, the smallest
E for which section 11 of the specification gives the rate. The block
completes a job about every 31 cycles (15.5 bits per cycle), so the run is
listed in ``dv/tests/known_fail.txt``. The encoder's unit run of the same
jobs behind its 200-cycle port model takes exactly 30 cycles a job, set by
its QPP lane set-up. A probe of this stream on a copy whose set-up runs
ahead of the encode stage (not in the design) found 7.9 of the encoder's 8
input reads in flight on average, each 245 cycles from request to last
beat, because descriptor reads hold some of the 8 read bursts.

In the combining runs each job has a HARQ buffer of its own, preloaded with
an earlier transmission. In ``make test-top`` each steady-state run takes 11
to 13 s of simulation wall time, and the model takes about 5 s to write its
case.
