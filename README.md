# Pinios-TDEC

Pinios-TDEC is a turbo codec subsystem in SystemVerilog for QPP-interleaved
parallel-concatenated convolutional codes with K from 40 to 6,144 bits. It
decodes and encodes the jobs that software queues in descriptor rings in
system memory, and moves all data through its AXI4 manager. One clock,
`clk`, runs the whole block, with a target of 450 MHz on ASAP7. The units
and their data paths are shown below.

```
        AXI4-Lite                                                  irq
            |                                                       ^
        ptd_csr ---- ptd_job_queue (fetch, check, completion, interrupts)
                       |  ^                                |  ^
                       v  |                                v  |
        ptd_agu (QPP set-up, table)                    ptd_encoder
                       v                               ptd_rate_match
        ptd_derm (de-rate-match, HARQ)                     |
                       v                                   |
        ptd_llr_store (2 halves x 8 banks)                 |
                       v                                   |
        ptd_iter_ctrl -> ptd_siso_array <-> ptd_perm_net <-> ptd_ext_store
                       v                                   |
        ptd_output (hard decisions, soft output)           |
                       |                                   |
                  ptd_dma (AXI4 manager, 256-bit) ---------+
```

## Features

Every feature below runs in `make test` and is checked bit for bit against
the reference model or the interface specification.

* Register file (AXI4-Lite), two descriptor rings with doorbells, a shared
  completion ring with phase bit, level-based interrupt coalescing by count,
  age and error, and the sticky completion-write error with retry.
* Parameter checks of every descriptor field, including the exact QPP test.
  Each failing job completes in order with its status and field.
* AXI4 manager with 256-bit data, 8 read and 8 write bursts outstanding, any
  alignment, round robin per burst and clean abort on SLVERR or DECERR.
* De-rate-matching at 32 positions per cycle with puncture mask, start offset,
  repetition with any number of wraps, input shift and saturation.
* HARQ store and combine, with the write-back after every read has
  succeeded. A combining job that finds both channel-store halves free writes
  both, so its decode starts while the write-back reads the copy.
* Decoding with eight radix-4 max-log-MAP engines, windows and sub-windows of
  32 steps, next-iteration initialization with the pooled boundary store,
  QPP and table interleaving, per-half-iteration scale factors, CRC and
  stability early stop, hard-decision and soft-output export, statistics.
* Descriptor read-ahead of up to eight descriptors per transfer with several
  transfers in flight, a prefetch queue and its own checkers per ring, and
  completion records written in shared bursts with several writes in flight.
* DMA clients with several transfers in flight and a burst request every
  cycle, sized for a 200-cycle memory.
* Overlapped encode jobs through the encoder and rate matcher, in QPP and
  table mode.
* Two builds, the default and one with the encoder, HARQ, table mode and
  soft output left out.

## Documents

The design and its verification are described in the documents below.

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Specification: ports, registers, descriptors, records, data formats, decoder arithmetic |
| `doc/architecture.rst` | Microarchitecture |
| `doc/test_plan.rst` | Test targets, AXI4 port checks, directed runs, coverage, cover points and formal proofs |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `dv/model/README.rst` | Reference model, test cases, accuracy runs and sampled frames |
| `sw/ptd_regs.h` | Register, descriptor and completion-record layout for software |

## Build and test

The test command is `make -j4 ci`. `.ci/run` installs the missing Debian
tools and NumPy, fails if slang, SymbiYosys, eqy or the Verible formatter is
missing, and then runs the test command. On a clean clone of commit e71d011
with an empty HOME, `.ci/run` passed in 2,959 s on an 8-core, 24 GB machine
beside a layout run, above the half hour that CI aims at. 367 of the 368
top-level runs pass, and the one listed failure fails with its text. Line
coverage was 952 of 966 (98.55 %), branch coverage 1,759 of 1,778
(98.93 %), 89 of 89 cover points, and `make mutants` closed all 46 rows in
382 s at four jobs. Later commits change only kept layout reports,
documents and the two case generators of `dv/model`, which still write the
same case files.

The targets of `make ci` are listed below.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, on the testbench and on the proof harnesses (`make lint-formal`), with the waivers and their reasons in `rtl/lint/ptd_lint.vlt`, `dv/tb/ptd_tb_lint.vlt` and `formal/ptd_formal_lint.vlt`. `make format-check` holds every SystemVerilog file under `rtl/`, `formal/`, `dv/` and `syn/` to Verible's formatting with `rtl/lint/verible_format.flags`. A statement that Verible leaves as written, because it does not fit on a line, must have Verible's spacing between its tokens, and no line may pass 100 columns unless it holds only a comment or a string literal. |
| `make test` | Unit and top-level tests in parallel (Test Plan section 1), including frames 0 to 23 of the sampled frames and the directed runs on rules of the specification (Test Plan section 1.2). A run listed in `dv/tests/known_fail.txt` that fails with the text given for it there is reported as XFAIL and does not fail the target, and any other failure of it does. With `COVERAGE=1`, as in `make ci`, the same runs are built with Verilator line and user coverage. |
| `make elab` | Yosys reads both builds and rejects undriven nets, multiple drivers, combinational loops and latches. |
| `make coverage` | The line, branch and cover-point report of the coverage runs against `doc/test_plan.rst` (Test Plan section 2). It fails on missing run data, an unparsed line, a point not hit or a figure under 90 %. |
| `make formal` | SymbiYosys proofs of the QPP generator, of the job queue, of the end of a SISO array run and of the done rule of a SISO engine (Test Plan section 6). Anything but PASS fails. |
| `make mutants` | Each deliberate test bug of `dv/mutants/mutants.tsv` on a copy, against its own test, or an equivalence proof where the row says so (eqy on the module, or SymbiYosys on the unit that holds it). Builds are reused through ccache where it is installed. |

The targets below run outside `make ci`.

| Target | What it runs |
| --- | --- |
| `make frames` | The RTL top level on all 200 sampled frames against the model. |
| `make accuracy` | FER curves of the fixed-point and floating-point models. |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7: synthesis of `ptd_top` with the per-unit breakdown (`make -C syn units`), and layout of each unit, through its flat-port wrapper in `syn/` where the unit has interface ports. The reports of each finished run are copied into `syn/signoff/` (`make -C syn keep` and `keep-synth`), and `make -C syn pnr-report` prints the layout table from them with `scripts/pnr_report.py`. Flops are mapped by `syn/dff_map.v`, which gives each synchronous reset its own gate at the flop, so that the netlist leaves reset with known state in a simulation from X. |
| `make test-netlist` | The synthesized `ptd_top` on the K = 40 one-window decode (Verilator) and from X through reset (Icarus). For Verilator the cell instances are replaced by their Liberty functions, which `make test-gl-cells` checks cell by cell against the vendor models and `make test-gl-inline` checks by equivalence on netlist modules. |

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
and eqy, Icarus Verilog, the OpenROAD flow, Python 3 with NumPy, and ccache
where installed.

## Measured results

The results below were measured by the make target named in each row. A
section number without a document refers to the interface specification.

| Quantity | Result | Target | Measured by |
| --- | --- | --- | --- |
| Decode throughput, K = 6,144, rate 1/3, 6 iterations, 4 jobs, 200-cycle memory | 1.138 bits per cycle (21,591 cycles) | >= 1.11 | `make test-top` (`throughput`) |
| Decode throughput as above, every job combining with its HARQ buffer | 1.107 bits per cycle (22,196 cycles) | >= 1.11 | `make test-top` (`throughput_harq`, known failure) |
| Decode stream in steady state, 8 jobs as above, from the write response of record 2 to that of record 8 (6 jobs) | 1.230 bits per cycle (29,976 cycles) | >= 1.11 | `make test-top` (`stream_plain`) |
| Decode stream in steady state as above, every job combining with its HARQ buffer | 1.230 bits per cycle (29,971 cycles) | >= 1.11 | `make test-top` (`stream_harq`) |
| Latency, K = 40, 8 iterations, 100-cycle memory, from the doorbell write to the write response that carries the record | 938 cycles | <= 2,000 | `make test-top` (`latency_k40`) |
| Stream of 64 decode jobs, K = 40, 8 iterations, 200-cycle memory | 0.092 bits per cycle (27,799 cycles) | none | `make test-top` (`stream_k40`) |
| Encode stream, 64 jobs of K = 504, E = 531, steady state, 200-cycle memory | 17.26 bits per cycle, 17.11 with packed buffers | >= 16 | `make test-top` (`enc_stream_k504`, `enc_stream_k504_packed`) |
| Encode streams of 64 jobs at E = 480 (K = 128 and 96), E = 520 (K = 104) and E = 531 (K = 504), 24 buffer placements each, steady state, 200-cycle memory | 15.93 to 16.86, 15.82 to 16.49, 17.05 to 17.69 and 16.96 to 17.46 bits per cycle, 5 of the 96 placements below 16; over 240 placements each, 15.71 to 16.90, 15.08 to 17.00, 16.94 to 18.29 and 16.16 to 18.74 | >= 16 at every placement | `make enc-sweep` (outside CI) |
| Encode streams, 16 jobs of K = 6,144 at E = 30,720, 18,444 and 6,468, steady state | 63.55, 48.35 and 16.84 bits per cycle | >= 16 | `make test-top` (`enc_stream_e30720`, `enc_stream_e18444`, `enc_stream_e6468`) |
| Encoder alone, K = 504, and K = 6,144 at E = 6,468 and 18,444, 200-cycle port model | 16.59, 16.84 and 48.03 bits per cycle | 16 | `make test-enc` (`perf504`, `perf095`, `perf`) |
| Half-iteration length | K/(2M) + 32 cycles, the same in the top-level QPP runs | <= K/(2M) + 32 | `make test-array` (fails above +32) |
| SISO engine window | S/2 + 25 cycles | | `make test-siso` |
| Largest radix-4 candidate spread, saturated inputs | 506 | < 512 | `make test-siso` (`review`) |
| De-rate-matcher first pass, K = 6,144, rate 1/3 | 583 cycles | about 600 | `make test-derm` |
| QPP start values | at most 30 cycles | < 100 | `make test-agu` |
| Descriptor check latency | at most 30 cycles | < 97 (three encode-ring checkers at 33.2 cycles per job) | `make test-jq` |
| DMA read rates alone, 200-cycle memory: input LLRs, HARQ read, both together | 0.98, 0.98 and 0.97 beats per cycle | one beat per cycle | `make test-dma` |
| DMA write rates alone, 200-cycle memory | 0.91 (completion records) to 1.00 beats per cycle | | `make test-dma` |
| Bit-exact match on 200 sampled frames (seed `frames-200`, K 40 to 6,144, every window count and automatic, memory 2 and 3, rates 1/5 to 0.95, HARQ, table mode, CRC and stability stop, soft output on and off) | 200 of 200 on the default build, 59 of 59 option-free frames on the build without options | every frame | `make frames` |
| Top-level stress runs on fixed seeds (random mixed decode and encode streams with legal and illegal jobs, an SLVERR or DECERR on a transfer of every kind, ring control during descriptor reads, a full completion ring with writes in flight, reset with every queue full), both builds, the pipelined section of `dv/tests/top_tests.txt` | 29 of 29 pass, each up to about 150,000 cycles | every run | `make test-top` |
| AXI4 port checks on every top-level run (Test Plan section 1.1), the manager against the rules of section 2.4 and the memory responses against the requests of each ID, with a memory that reorders responses across IDs, interleaves read data and stalls every channel | no checker failure in the 260 runs of both builds on commit 672aa69, 21 of them with the widest memory freedom (`axi_free_*`). 257 pass, `throughput_harq` and `enc_stream_k96` fail on their rate only and `harq_wb_table_read` on the start of a table read | every run | `make test-top` |
| Descriptor reads in flight and the order of read pairs on the port (Test Plan section 1.1): split HARQ reads on ID 2, encoder input and table reads on ID 4 | at most 4 reads in every run, 4 reached in 122 of the 259 runs. 846 split HARQ reads in 57 runs and 444 encoder table reads in 46 runs in order | at most 4 (section 4.1), the order of section 2.4 | `make test-top` |
| Interrupt reference on the ports (`+irq_ref`): `irq` every cycle, every IRQ_STATUS and CPL_PROD read, the coalescing timer in stream runs, each completion burst a write of its own | 23 of 23 runs pass | `irq` and every read at the exact latencies of section 6 | `make test-top` (`stream_timer_*`, `irq_*_ref*`, `cpl_page_ref*`, `cpl_base_busy*`, `cpl_cons_ignored*`, `irq_coal_edges*`, `irq_mask_pending*`, `irq_w1c_race*`) |
| Transfers of failed jobs on the port (`+check_job_xfers`, Test Plan section 1.6): bad tables, parameter and fetch errors, and DMA errors on every kind of transfer | no burst past the failing stage for 936 failed jobs in 48 runs, 40 on the default build and 8 on the build without options | none after the stage the record names (sections 7, 8.6 and 12) | `make test-top` |
| Descriptors of a ring read after the write that clears ENABLE, two 8-descriptor reads held at the AR channel | 16, none after ACTIVE reads clear, both builds | at most 16 (section 3.3) | `make test-top` (`fetch_disable_bound*`) |
| Descriptors CONS runs ahead of the records of its ring behind a full completion ring of 4 entries, decode and encode ring | 23 and 43 on the default build, 24 and 18 on the build without options | at most 25 and 44, 20 for the encode ring without the encoder (section 4.3) | `make test-top` (`cpl_full_cons*`) |
| Accuracy, K = 6,144, rate 1/3, 6 iterations, 8 windows, scale 8 to 14 ramp, gain 6: gap to float log-MAP at FER 1e-2 | 0.282 +/- 0.005 dB, gap + 2 sd 0.291 dB (fixed 0.823 dB, float 0.541 dB, 10,000 frames at each of four points per curve, bootstrap sd) | <= 0.3 dB with gap + 2 sd | `make accuracy` (42 min on 2 processes) |
| Line, branch and cover-point coverage of `rtl/*.sv`, `.ci/run` on commit e71d011 with 368 top-level runs | 98.55 % of lines (952 of 966 points), 98.93 % of branches (1,759 of 1,778), 89 of 89 cover points, no exclusions | 90 %, 90 %, every point | `make coverage` (in `make ci`) |
| QPP generator is a conflict-free permutation, K <= 64 | proven, bounded, depth 49 to 78, 14 configurations | proof | `make formal` |
| Job queue, fetch to job tokens: reads stay between CONS and PROD, tokens leave in ring order once each with their descriptor's status and tag, or FETCH_ERR after a failed beat; free environment | proven, unbounded (k-induction, smtbmc with Yices, closes at depth 3, 32 invariants) on rings of 2 (32 s, 9 s alone) and on rings of 2 and 4 (52 s, 13 s alone) | proof | `make formal` |
| Job queue, completion records: passed in take order with ring, index, tag, status and phase, only after an OKAY write, never into unconsumed slots; free environment with write errors | proven, unbounded (abc pdr) on rings of 2 with the completion writer's jobs-ahead input free; bounded depth 25 on rings of 4 with it held high, as in a long stream | proof | `make formal` |
| Job-queue progress once the environment turns cooperative | completion within 16 + 4 (n - 1) cycles, unbounded; fetch within 40 + 8 (n - 1) cycles, bounded depth 60, cooperative within 6 cycles of reset | proof | `make formal` |
| SISO array with stub engines: a cycle with the enable low never ends a run; controller switches jobs only while the array is idle | proven, unbounded (k-induction, smtbmc with Yices, closes at depth 8, 5 invariants), 12 s | proof | `make formal` |
| SISO engine started only while idle: `done` only while busy, and held in a cycle after one with the enable low | proven, unbounded (k-induction, smtbmc with Yices, closes at depth 2, 11 invariants), 2 to 3 s alone and 5 to 8 s beside six CPU-bound processes, under 0.1 GB | proof | `make formal` (`ptd_siso_engine.done_busy`) |
| `make formal` run time, 20 tasks two at a time, before the array task was added | about 690 s in all, longest task 138 s (`k64_m1`), load 11 to 13 | | `make -j2 formal` |
| Deliberate test bugs | 45 of 45 closed in one pass (24 control, 21 datapath rows): 41 killed by their own test, M16 equivalent (eqy), M51, M52 and M53 equivalent (sequential miters, below), none waived, 732 s at 4 jobs within `.ci/run` on commit 02b03d8 | every row closed, at most two waived | `make mutants` (in `make ci`) |
| Deliberate test bug M51 with the miter started from any equal state | equivalent from every start in which both copies agree, SymbiYosys proof (abc pdr without its time-sliced schedule) of `ptd_formal_llr_scale` against its mutated copy, 248 s, 0.2 GB | proof | `scripts/run_mutants.sh build/mutants 1 M51`, the script of `make mutants` |
| Deliberate test bugs M52 and M53 in `ptd_siso_array` (control rows) | equivalent from reset, k-induction on the array with stub units against its mutated copy, with a controller that switches jobs only while the array is idle, about 5 s each | proof | `scripts/run_mutants.sh build/mutants 1 M52` and `M53` |
| Synthesis of the layout pieces under the port budgets, 450 MHz, WC, cells (worst setup) | encoder body 43,480 (+181.9 ps), encoder core without the table check 18,222 (+212.4), one table-check part 24,977 (+387.7), encoder output 31,991 (+224.8); DMA write clients 18,187 (+182.3), DMA read clients 39,980 (+166.7); derm write-back 27,156 (+70.6); `ptd_siso_engine` 55,654 (7,204 flops, +543.8 before its reset arrival of 0.35); SISO array without engines, row buffers and pool 27,252 (2,556 flops, +26.7), boundary-metric pool 26,352 (16 macros, +333.0), one row buffer 7,508 (768 flops, +194.9). The encoder figures are of tree 8fd1483, before the job-done entries of its body and output files, the DMA clients of tree 487e914 | no negative slack | `make -C syn synth DESIGN_NAME=<piece>` |
| Timing of the synthesized netlists of the storage and control pieces under the budget files of this release (synthesis does not read the port arrivals, so each netlist was synthesized once and timed again with the later budget files, not synthesized again) | `ptd_job_queue` 42,190 cells (+55.8 ps), `ptd_csr` 2,795 (317 flops, +140.9), `ptd_agu_table` 50,359 (96 macros, +116.3), `ptd_llr_store` 13,616 (16 macros, +447.8, synthesized again after its decode tail took a register), `ptd_ext_sets` 42,771 (128 macros, +224.7), `ptd_perm_net` 49,531 (+64.9), extrinsic sub-banks 1,162 (48 macros, +225.5); with the budget files before them, the job queue failed by 430.6 ps, the table RAM by 292.4 ps, the channel store by 20.6 ps, the permutation network by 214.2 ps, and the extrinsic sets passed by 2.5 ps | no negative slack | `make -C syn synth DESIGN_NAME=<piece>` followed by OpenSTA on its `1_synth` netlist with `syn/constraint.sdc` (no make target of its own) |
| Synthesis of the full default `ptd_top`, 450 MHz, WC, before placement | 1,272,565 cells (147,733 flops, 399 macros), 285,829 um2 in the unit report, worst setup +476.4 ps, no failing endpoint; the worst path runs between two DMA write clients (32 levels) | no negative slack | `make synth` on tree eadef07, before the read register of the AGU table RAM went in (synthesis 47 min 44 s and 5.7 GB peak, 53 min and 6.3 GB with the timing and unit reports, beside layouts and tests), reports in `syn/signoff/ptd_top` |
| Per-unit breakdown of that synthesis, cells (flops, macros) | encoder 172,161 (18,534, 31), `u_agu` 73,184 (10,126, 96), `u_csr` 2,792 (317), `u_derm` 107,307 (9,036), `u_dma` 106,649 (18,424, 50), `u_ext_store` 45,223 (3,968, 176), `u_iter_ctrl` 21,308 (3,827), `u_job_queue` 50,611 (7,999, 14), `u_llr_store` 13,359 (199, 16), `u_output` 8,842 (1,999), `u_perm_net` 50,018 (3,578), `u_siso_array` glue 53,353 (5,950, 16), each of 8 engines about 70,950 (7,972) | | `make -C syn units`, part of `make synth` (`syn/signoff/ptd_top/units_1_synth.rpt`) |
| Synthesized `ptd_top` from X in Icarus with the vendor cell models: 16 reset cycles, then 64 cycles | every AXI valid and ready and `irq` known at the end of reset and in every cycle after it. The earlier netlist turned `m_axi_wvalid` X, because synthesis had folded a synchronous reset into next-state logic, which `syn/dff_map.v` now prevents | every control output known | `make test-gl-reset` on the netlist of tree eadef07 (4 min 48 s, 13.3 GB peak) |
| Unit cells (flops, macros) after synthesis | `ptd_csr` 2,426 (317), `ptd_output` 8,749 (1,999), `ptd_iter_ctrl` 21,362 (3,815), `ptd_agu` without the table 20,476 (3,147), `ptd_agu_table` 49,852 (6,781, 96 macros), `ptd_job_queue` 37,707 (7,123, 14 macros), SISO array glue 37,386 (4,573, 16 macros), `ptd_siso_engine` 54,930 (7,204), `ptd_ext_store` 39,423 (3,559, 176 macros), `ptd_derm` 102,762 (9,032), `ptd_dma` 105,510 (18,387, 50 macros), `ptd_encoder` 131,842 (18,512, 31 macros) | | synthesis step of `make -C syn pnr DESIGN_NAME=<unit>_flat`, on the tree before the shorter first-job path |

### Layout

Each piece is laid out at 450 MHz (2,222 ps) and judged at WC and BC on all
nets routed, no router DRC violation and no negative setup or hold slack.
`make -C syn pnr-report` reads the reports kept in `syn/signoff/` and fails
a row whose tree is not this release, unless the piece's files are unchanged
since that tree or a kept proof from reset covers it (`syn/signoff/README.rst`).
`make -C syn pnr-all` lays out every piece and fails with the names of the
pieces that failed. Each boundary between pieces has one arrival time shared
by both sides (`syn/constraint.sdc`, `syn/budget/`), with a hold floor of
25 ps, a BUFx2 driver on every input and 3 fF on every output. After
clock-tree synthesis the virtual clock of each piece takes the midpoint of
its own mean clock arrival at WC and BC (`syn/cts_latency.tcl`). The AGU is
laid out as its table RAM and the default-build AGU without it, the SISO
array as one engine, one row buffer, its boundary-metric pool and the rest
of the array, and the extrinsic
store as its sub-banks and its output sets.

The sign-off script (`syn/signoff.tcl`) takes the worst slack over every
path group, the paths into the outputs included, and times the ports
against a virtual clock at the midpoint of the routed tree's mean arrival
at WC and BC. Up to tree f5fa193 it read the core-clock group only, so no
path into an output was judged. Judged again over every group against the
virtual clock of clock-tree synthesis, nine of the ten layouts of the port
budgets failed hold at BC on an output by 19.5 to 42.4 ps, because the
routed trees came out 40 to 120 ps earlier at both corners than the tree of
clock-tree synthesis that their repair had used.

The table below is the output of `make -C syn pnr-report` on the commit it
names. A row passes when its layout is of a tree whose files of the piece
are unchanged since (`same`) or proven by `scripts/equiv_piece.sh` (`eq`),
and its reports were written by the sign-off script of this release
(`judge.txt`). The layouts of tree aebcd97 were judged again from their
work folders. Every row that fails on its tree is a layout of an earlier
tree, port delays or sign-off, and its figures are not sign-off of this
release.

```
release f8ff6c5
unit                         cells      nets    routed       drc  setup WC   hold WC  setup BC   hold BC      tree      h:mm   peak GB
ptd_siso_engine              55654     54990     54990         0     117.3      20.4     455.2      43.0   4073280      1:53      18.0  pass same
ptd_perm_net_flat         FAIL signoff/ptd_perm_net_flat/signoff.rpt: nets, latency or slack lines missing
ptd_ext_sets_flat         FAIL no kept reports
ptd_siso_array_flat       FAIL no kept reports
ptd_array_pool            FAIL no kept reports
ptd_array_rowbuf              7508      7486      7486         0      70.9      67.5     342.7      50.1   aebcd97      0:50       3.4  pass eq c6a33f0
ptd_agu_table_flat        FAIL no kept reports
ptd_job_queue_flat        FAIL no kept reports
ptd_iter_ctrl_flat           20534     23353     23353         0     201.1      21.9     388.1      12.3   aebcd97      2:59       7.6  pass eq c6a33f0
ptd_llr_store_flat        FAIL no kept reports
ptd_ext_banks_flat            1162     10522     10522         0       1.5     -13.1     241.3      45.1   06f9f8c      0:19       5.3  FAIL hold WC -13.1 ps; tree 06f9f8c is not the release, changed rtl/ptd_derm_expand.sv rtl/ptd_derm_wb.sv, no proof from reset
ptd_csr_flat                  2795      3186      3186         0     159.6      26.9     326.0       0.0   06f9f8c      0:13       2.5  pass eq c6a33f0
ptd_output_flat               8776     12206     12206         0       4.8      22.3     122.6       5.2   06f9f8c      0:31       4.5  pass eq c6a33f0
ptd_agu_body_flat            21337     25681     25681         0      24.0      27.8     130.5      21.0   aebcd97      1:16       8.1  pass eq c6a33f0
ptd_derm_body_flat           19223     24448     24448         0       2.9      15.3     128.1      20.6   3972cfe      0:55       8.2  pass eq f7ed4a9
ptd_derm_bytes_flat          14983     14874     14874         0      62.4      26.4     388.4      11.0   4073280      0:17       6.4  pass same
ptd_derm_expand_flat         29302     29155     29155         0      24.2      22.4     386.9      19.4   4073280      1:21      10.0  pass same
ptd_derm_wb_flat             30000     30267     30267         0      28.8       9.7     193.1       4.6   4073280      0:48      10.9  pass same
ptd_dma_body_flat            28287     34141     34141         0     114.4      16.4     356.2      23.9   aebcd97      1:22      11.0  pass eq c6a33f0
ptd_dma_rd_clients_flat   FAIL signoff/ptd_dma_rd_clients_flat/signoff.rpt: nets, latency or slack lines missing
ptd_dma_wr_clients_flat      18080     23776     23776         0      99.2      23.5     256.5      13.6   aebcd97      1:42       8.1  pass eq c6a33f0
ptd_encoder_body_flat     FAIL signoff/ptd_encoder_body_flat/signoff.rpt: nets, latency or slack lines missing
ptd_enc_core_flat            17673     20103     20103         0      75.7      10.0     283.5      12.5   aebcd97      1:00       6.5  pass eq c6a33f0
ptd_enc_seen                 24977     20928     20928         0     109.5      66.6     353.8      35.5   aebcd97      1:32       8.4  pass eq c6a33f0
ptd_enc_output_flat       FAIL signoff/ptd_enc_output_flat/signoff.rpt: nets, latency or slack lines missing
```

## Known issues

* The four-job throughput run with HARQ combining on every job reaches 1.107
  bits per cycle against 1.11, 55 cycles short (`throughput_harq`, listed in
  `dv/tests/known_fail.txt`), the best figure after two attempts. The first
  job's 1,154 R beats of input LLRs and old HARQ buffer cannot be hidden
  behind a decode, although its write-back already overlaps its decode, its
  check takes at most 30 cycles and its two reads start together. Smaller
  hard-decision bursts would save about 19 cycles, which would not close the
  gap and which the burst rule of section 2.4 of the interface specification
  does not allow. In steady state, where the decode sets the pace, a
  combining stream reaches 1.230 bits per cycle, the same as a stream without
  HARQ (`stream_harq`, `stream_plain`). Each job then takes about 4,996
  cycles, 4 more than its twelve half-iterations of K/(2M) + 32 cycles.
* The accuracy target is met with little margin. The gap plus two standard
  deviations is 0.291 dB against 0.3 dB, and the standard deviation covers
  only the binomial noise of the frame counts, not the error of the line
  fitted through four points of each curve. Most of the remaining loss comes
  from the backward start of the 32-step sub-windows (`dv/model/README.rst`,
  section 6). A 32-step warm-up recursion before each sub-window removes most
  of these frame errors in the model, but it adds a sub-window to every
  half-iteration (K/(2M) + 48 against + 32) and a radix-4 unit per engine,
  and it is not in the design.
* The half-iteration meets K/(2M) + 32 with no spare cycle. Only
  `make test-array` fails on the figure, and the top-level runs print it.
* Encode streams at E = 480 miss 16 output bits per cycle (section 11 of
  the specification) at some buffer placements. A partial record write now
  waits for the record write in flight while jobs are ahead, also where it
  is cut at the ring end or a 4 KiB boundary, so the records of a stream
  hold about one of the 8 write bursts and 64 records go out in 10 to 11
  writes. Over 240 placements per size (`make enc-sweep ENC_SWEEP_SEEDS=240`,
  outside CI), K = 128 at E = 480 gives 15.71 to 16.90 bits per cycle (45
  below 16), K = 96 at E = 480 gives 15.08 to 17.00 (51 below), K = 104 at
  E = 520 gives 16.94 to 18.29 and K = 504 at E = 531 gives 16.16 to 18.74.
  The lowest figure is 15.08 (K = 96, placement_214). The rate falls with
  the number of output write bursts, because each output buffer split at a
  4 KiB boundary takes a burst of its own (a mean of 16.17 at 64 output
  bursts for 64 jobs, 15.72 at 69, and 72 at placement_214). The read side
  also bounds it: with 150-cycle reads the failing placements reach 16.8 to
  17.3. `enc_place_k96_slow` passes at exactly 16.000 and `enc_place_k128`
  at 16.116, so neither has margin. The encoder alone sustains 19.5 bits per
  cycle at K = 96 and 128 (`make test-enc`, `perf096` and `perf128`).
* The job-queue proofs run at reduced sizes (queue depth 2, two transfers in
  flight, one checker per ring, rings of 2 and 4), with the QPP test as a
  stub and registers without reset starting at zero. A ring of 2 holds at
  most one descriptor from CONS to PROD - 1, so only the task on rings of 4
  has two transfers of one ring in flight. Ten of the 32 invariants of the
  fetch induction speak of the proof's own descriptors, read model or QPP
  stub and have no counterpart in `ptd_jq_fetch_chk`. Fetch progress is
  proven only to depth 60, with the environment cooperative within 6 cycles
  of reset. Completion order and phase on rings of 4 are bounded at depth
  25, because abc pdr did not converge there in 28 minutes. The wiring
  between the fetch and completion parts inside `ptd_job_queue` is checked
  only in simulation, by `ptd_jq_retire_chk`, and the interrupt unit only by
  `make test-jq` and the interrupt reference of the top-level runs (Test
  Plan sections 6.2 and 6.4). The completion harness never changes
  CPL_SIZE, so the registered ring-size mask of `ptd_jq_complete` is checked
  against a size change only in simulation, by `cpl_mask_current` in
  `ptd_job_queue_chk`.
* `make synth` of the full top ran on tree eadef07 and meets 450 MHz before
  placement with +476.4 ps. The AGU table RAM has since taken a read
  register and reads each table beat one cycle ahead, a change that moved
  its worst path after clock-tree synthesis from -290.9 to +35.8 ps. The
  full top has not been synthesized with it. The slang front end gives every
  instance its own module, so the eight engines are mapped eight times,
  which is most of the 48 minutes of synthesis.
* `make test-gl-top` passed the K = 40 one-window decode (`k40_m1`) on the
  netlist of tree eadef07, after `make test-gl-cells` (177 cell models) and
  `make test-gl-inline` (6 modules, 41 cell functions). That run compiled
  the Verilator output of the 1.27 million-cell netlist file by file at six
  jobs (517 files, 25 minutes), after its front end had grouped them into
  two files and needed 10 GB. `dv/gl/gl.mk` now asks Verilator for that
  file-by-file output (`--output-groups 0`), and `make test-gl-top` has not
  been run again from the start with it. Neither netlist test has run on the
  netlist of the AGU table change.
* Layout sign-off at WC and BC under the port budgets is missing for many
  pieces (table in the Layout section). Fourteen pieces pass on this
  release under the sign-off of every path group: the SISO engine (setup
  +117.3 ps at WC), the CSR, the output writer, the iteration control, the
  default-build AGU without its table RAM, one channel row buffer, the derm
  body (setup +2.9 ps at WC, after its `r_done` path got 0.20 of the
  period), the derm expansion (setup +24.2 ps at WC, after it took its
  punctured lanes and `r_done` from flops), the derm byte window, the derm
  write-back (setup +28.8 ps at WC, after it drove its write data port from
  registers), the DMA body and write clients, and the encoder core and seen map. The
  extrinsic sub-banks fail after two attempts. Without a hold margin (kept,
  tree 06f9f8c) they meet setup at WC by 1.5 ps and fail hold at WC by
  13.1 ps on write data inputs that reach the 50 ps hold time of the macro
  pins through one buffer. With a hold margin of 30 ps (`make -C syn pnr` on
  tree b8f674f, not kept) hold passed (+29.3 ps at WC) but setup failed at
  WC by 62.2 ps, because hold buffers went onto the read-row path to
  `banks_rd_entry`, which leaves at 0.25 of the period. The permutation
  network, the job queue, the table RAM, the channel store, the extrinsic
  output sets, the DMA read clients, the encoder body and output, the
  boundary-metric pool and the rest of the array have not been laid out
  under these budgets. The rest of the array has 6,009 ports
  on about 3,200 um2 of cells, so its pin placement is the main risk of its
  layout. `syn/cut.tcl` used to drop the reset port of every cut sub-unit,
  so the engines' reset gate (`ARRAY_CLEAR`) had no load in the array
  piece. A cut sub-unit now keeps a gated reset as a port, and the engine
  takes it at an arrival of 0.35.
* The sign-off times the ports against the midpoint of the routed tree,
  while hold repair in the flow used the tree of clock-tree synthesis, which
  was 40 to 120 ps later. Judged against the tree of clock-tree synthesis,
  nine layouts fail hold at BC on an output. Judged against the routed
  tree, the margin moves to the inputs at WC instead, where the extrinsic
  sub-banks fail by 13.1 ps. Several passing pieces keep less than 15 ps of
  hold (the CSR 0.0 ps on a pass-through port, the derm write-back 4.6 ps,
  the output writer 5.2 ps, the encoder core 10.0 ps, the iteration control
  12.3 ps, the DMA write clients 13.6 ps), and the output writer and the
  derm body less than 5 ps of setup at WC (4.8 and 2.9 ps). The flow does
  not yet take the virtual clock from the routed tree before its last
  repair.
* Synthesis under the port budgets found boundaries that did not add up.
  The HARQ write-back drove its data valid from the sum of Ncb and the bytes
  sent, so the write clients had 0.20 of the period left for their ready
  logic. It now counts down a register of bytes left. The DMA burst grant
  arrives at 0.75 of the period, and synthesis folded it into the carry
  chains of the next beat address and of the read-buffer credits, so the
  sums are now formed ahead of it. The job queue, the table RAM, the
  channel store, the permutation network and the extrinsic sets took their
  senders' real arrivals in the files of both sides. The flat wrappers of
  the CSR and the job queue had left out the ring activity of the register
  interface, so the CSR piece had lost 90 of its 317 flops, which also
  holds for its layouts before this release.
* `syn/constraint.sdc` counts an output as a pass-through when it is a
  constant or is reached from `rst_n`, and gives it 0.55. No boundary fails
  on it, but such ports take a later arrival than their logic needs.
* A write client that stops on an error (the completion-record client of
  the build with `WR_STOP`) can take an error response on a transfer after
  the first burst of the next transfer was already issued with OKAY. That
  next transfer then ends with `err` and OKAY, the code for a transfer that
  never reached AW, although bytes of it were written. Neither the
  interface of the write clients nor section 2.4 of the specification says
  what such a client should report. Completion records fit in one burst,
  so the block itself does not reach this case. The DMA bench keeps the
  later writes of a stopping client to one burst.
* Four pieces have never been laid out to the end. Their best figures, on
  earlier trees and port delays, were these (the extrinsic output sets in
  place of the whole store):
  - `ptd_llr_store` passed clock-tree synthesis on a 393 um die at 30 %
    (setup +62.1 ps after hold repair), and its detailed routing on the
    earlier 555 um die passed 19 GB and was stopped.
  - The whole extrinsic store was placed and globally routed with setup met
    and hold failing by 54.8 ps at the soft-output ports, and its detailed
    routing was stopped by the kernel at 23.2 GB. It is now split into its
    sub-banks (1,162 cells, 48 macros) and output sets (42,771 cells, 128
    macros). The sub-banks diverged in global placement (GPL-0305) until
    their cells were padded by two sites for it and the core was shrunk to
    the macro block, and are now laid out (table in the Layout section).
    The output sets (232.5 by 174.8 um at 45 %) and the channel store
    (234.7 by 381.4 um at 52 %) now reach global routing without overflow.
    The sets meet setup and hold after it by 2.1 ps and 9.2 ps. The store
    took its decode tail from a pass-through select of `decode_half` and
    failed it by 61.7 ps at WC. The tail now leaves from a register one cycle
    after the half, which the array's tail sampling two cycles after the
    switch allows, and after global routing the store meets setup by 4.9 ps
    at WC (at the channel-row inputs of 0.70) and hold by 1.5 ps at BC. These
    figures were timed by OpenSTA on the global-routing result, with no make
    target of their own. Neither piece has been routed in detail, and a fit of
    detailed-routing peak against global wire length puts both well above
    the memory left beside other work on this machine.
  - `ptd_agu_table` passed clock-tree synthesis with its macros placed by
    script, with setup +189.0 ps after it.
  - `ptd_job_queue` was placed only, and its detailed routing had been
    stopped for memory four times before.
* Detailed routing of pieces of about 40,000 to 50,000 cells needs 15 to
  20 GB on this flow, so only one such layout can run at a time on a 24 GB
  machine, beside nothing else that is large.
* The `seen` maps of `ptd_agu_table` and `ptd_enc_seen` (6,144 bits each,
  Architecture section 8) have no reset. They are cleared at every table
  load and job start, before any read, which keeps 12,288 flops off the
  reset net. They are the exceptions to the synchronous reset of all
  control state. A partial review of the RTL read the DMA arbiter, FIFOs,
  burst generator and read client, the completion writer, the interrupt
  unit and the register writes and found no other fault than the
  completion-record race, which is fixed. A second pass read the descriptor fetch,
  checks, ring queues and QPP test, the de-rate-matcher (`ptd_derm*`), the
  output writer, the encoder's output write, word queue, input load and
  input buffer, and the iteration control and CRC against the interface
  specification and the architecture. It found no fault in field checks,
  status codes, ring wrap, counter widths, handshakes or reset of control
  state. It found one departure from the wording of section 4.4, the
  table read described in the next item. The other units, among them the
  set-up stage, the SISO array, the interleaver, the channel store, the
  encoder core and the rate matcher, have not been reviewed in that way.
* Every rule of the interface specification is traced to the runs, checkers
  or unit tests that fail on it (Test Plan section 1.9). A CPL_CONS write in
  the cycle in which a record is taken is checked by a sweep over every
  cycle that bounds the take (`cpl_cons_take`), and the AXI4-Lite
  subordinate taking one read and one write at a time by the early-access
  runs (`axil_early_*`). Overlapping output buffers of two decode or two encode
  jobs are checked by model cases (`out_overlap`). The manager
  checker counts a descriptor read that starts at a 4 KiB boundary where the
  previous one ended as part of that one, so its count of reads in flight
  can be low.
* The testbench weaknesses below are known and not fixed.
  - A reset in the middle of a half-iteration is placed by timing only,
    because the testbench watches the ports only.
  - The check of the transfers of failed jobs (`+check_job_xfers`, Test
    Plan section 1.6) passes a burst that also covers a buffer another job
    of the run was allowed to use with the same ID and direction. A failed
    job that shares its HARQ buffer with a later job is therefore not
    checked on that buffer.
  - In a statement that Verible leaves as written, `make format-check` does
    not check the line breaks or the indentation of the continuation lines,
    because Verible gives no layout of its own for them with
    `--try_wrap_long_lines` off.
  - Two planted bugs in `ptd_siso_array` survive the unit tests, the
    engine-busy term of the control ready and the enable term of
    `done_seen`. Both are proven equivalent from reset and are rows M53 and
    M52 of `dv/mutants/mutants.tsv`, but only on the array with stub
    engines, row buffers, pool and tail unit, and only for a controller that
    switches jobs while the array is idle. That controller rule
    (`a_switch_idle` of `ptd_siso_array_chk`) is checked in simulation only.
    The engine rule the stub relies on is proven on `ptd_siso_engine` by
    `make formal`, under the assumption that the engine is started only
    while idle, which the array proof asserts (Test Plan sections 6.3
    and 6.5). The planted bug in `ptd_siso_llr`, the valid term of
    `sum_last`, is proven equivalent from every start in which both copies
    agree and is row M51. Row M48 is caught only by a unit run that abandons
    a half-iteration, which the top level never does.
  - The job-queue unit bench (`dv/unit/jq/tb_jq.sv`) is read by no lint
    target. Read by slang by hand, it gives 19 errors for packages imported
    twice, which Verilator accepts, and none in its record-write tests.
  - The record-write tests of the job-queue bench watch the take of a
    record inside the block (`done_ready` of the job queue), not at the
    ports.
* Three arrays over 4,096 bits are held in flops, with the reasons in
  Architecture section 8 (Memories). They are the 6,144-bit `seen` array of
  `ptd_agu_table`, the two `ptd_enc_seen` parts of 3,072 bits each and the
  encoder's 5,312-bit job table, whose side arrays hold another 496 bits. No
  other storage of `ptd_dma` or `ptd_encoder` holds more than 4,096 bits in
  flops (read from the RTL and the register list of `make -C syn units`).
  The largest are the W queue of `ptd_dma_wr` (1,445 flops) and its held
  beats (1,240).
* The table RAM (two slots, about 160 kbit) and the encoder buffers (about
  112 kbit) are larger than first planned.
