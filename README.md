# Pinios-TDEC

Pinios-TDEC is a turbo codec subsystem in SystemVerilog for QPP-interleaved
parallel-concatenated convolutional codes with K from 40 to 6,144 bits. It
decodes with eight radix-4 max-log-MAP engines, de-rate-matches with HARQ
combining, encodes and rate matches the transmit path, and moves all data
through its own AXI4 manager from descriptor rings in system memory. One
clock, `clk`, runs the whole block, with the target of 450 MHz on ASAP7.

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

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Specification: ports, registers, descriptors, records, data formats, decoder arithmetic |
| `doc/architecture.rst` | Microarchitecture |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `doc/test_plan.rst` | Test targets, coverage method, cover points and exclusions |
| `sw/ptd_regs.h` | Register, descriptor and completion-record layout for software |

## Build and test

The test command is `make -j4 ci`, which runs lint, test and elab side by
side. `.ci/run` installs what is missing and calls it. On a clean clone with
an empty HOME it took 644 seconds on this 8-core machine (`.ci/run`).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on the build with the four options left out. Waivers are in `rtl/lint/ptd_lint.vlt`, each with its reason. |
| `make test` | Unit tests and top-level tests in parallel, including frames 0 to 23 of the sampled frames. A run listed in `dv/tests/known_fail.txt` is reported as XFAIL and does not fail the run. |
| `make elab` | Yosys reads both builds and rejects undriven nets, multiple drivers, combinational loops and latches. |

The targets below run outside `make ci` (known issues give the reason for
each one that belongs in CI).

| Target | What it runs |
| --- | --- |
| `make coverage` | Every simulation target of `make test` again with Verilator line and user coverage, then the line, branch and cover-point report against `doc/test_plan.rst`. |
| `make formal` | SymbiYosys proofs of the QPP generator and of the job queue. |
| `make mutants` | Each deliberate test bug of `dv/mutants/mutants.tsv` on a copy, against its own test, or an eqy proof where the row says so. |
| `make frames` | The RTL top level on all 200 sampled frames against the model. |
| `make accuracy` | FER curves of the fixed-point and floating-point models. |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7: synthesis of `ptd_top`, and layout of each unit through its flat-port wrapper in `syn/`, with `scripts/pnr_report.py` reading the reports. |
| `make test-netlist` | The synthesized `ptd_top` on the K = 40 one-window decode (Verilator) and from X through reset (Icarus). |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Icarus Verilog, the OpenROAD flow, Python 3 with NumPy.

## Features

The features below run in `make test`. Each is checked bit for bit against
the reference model or against the specification.

* Register file (AXI4-Lite), two descriptor rings with doorbells, a shared
  completion ring with phase bit, level-based interrupt coalescing by count,
  age and error, and the sticky completion-write error with retry.
* Parameter checks of every descriptor field, including the exact QPP test,
  with each failing job completing in order with its status and field.
* AXI4 manager with 256-bit data, 8 read and 8 write bursts outstanding, any
  alignment, round robin per burst and clean abort on SLVERR or DECERR.
* De-rate-matching at 32 positions per cycle with puncture mask, start offset,
  repetition with any number of wraps, input shift and saturation, and HARQ
  store and combine with write-back after every read has succeeded.
* Decoding with eight radix-4 max-log-MAP engines, windows and sub-windows of
  32 steps, next-iteration initialization with the pooled boundary store,
  QPP and table interleaving, per-half-iteration scale factors, CRC and
  stability early stop, hard-decision and soft-output export, statistics.
* Descriptor read-ahead of up to eight descriptors per transfer with several
  transfers in flight, a prefetch queue and its own checkers per ring, and
  completion records written in shared bursts with several writes in flight.
* DMA clients with several transfers in flight and a burst request every
  cycle, sized for a 200-cycle memory.
* Overlapped encode jobs through the encoder and rate matcher, QPP and table
  mode.
* Both builds: the default, and the one with encoder, HARQ, table mode and
  soft output left out.

## Measured results

The results below were measured by the make target named in each row.

| Quantity | Result | Target | Measured by |
| --- | --- | --- | --- |
| Decode throughput, K = 6,144, rate 1/3, 6 iterations, 4 jobs, 200-cycle memory | 1.134 bits per cycle (21,667 cycles) | >= 1.11 | `make test-top` (`throughput`) |
| Decode throughput as above, every job combining with its HARQ buffer | 1.064 bits per cycle (23,091 cycles) | >= 1.11 | `make test-top` (`throughput_harq`, known failure) |
| Latency, K = 40, 8 iterations, 100-cycle memory, doorbell to record | 996 cycles | <= 2,000 | `make test-top` (`latency_k40`) |
| Stream of 64 decode jobs, K = 40, 8 iterations, 200-cycle memory | 0.091 bits per cycle (28,235 cycles) | none | `make test-top` (`stream_k40`) |
| Encode stream, 64 jobs of K = 504, E = 531, steady state, 200-cycle memory | 16.57 bits per cycle, 16.74 with packed buffers | >= 16 | `make test-top` (`enc_stream_k504`, `enc_stream_k504_packed`) |
| Encode streams, 16 jobs of K = 6,144 at E = 30,720, 18,444 and 6,468, steady state | 63.55, 48.35 and 16.84 bits per cycle | >= 16 | `make test-top` (`enc_stream_e30720`, `enc_stream_e18444`, `enc_stream_e6468`) |
| Encoder alone, K = 504, and K = 6,144 at E = 6,468 and 18,444, 200-cycle port model | 16.59, 16.84 and 48.03 bits per cycle | 16 | `make test-enc` (`perf504`, `perf095`, `perf`) |
| Half-iteration length | K/(2M) + 32 cycles, the same in the top-level QPP runs | <= K/(2M) + 32 | `make test-array` (fails above +32) |
| SISO engine window | S/2 + 25 cycles | | `make test-siso` |
| Largest radix-4 candidate spread, saturated inputs | 506 | < 512 | `make test-siso` (`review`) |
| De-rate-matcher first pass, K = 6,144, rate 1/3 | 583 cycles | about 600 | `make test-derm` |
| QPP start values | at most 30 cycles | < 100 | `make test-agu` |
| Descriptor check latency | at most 54 cycles | < 97 (three encode-ring checkers at 33.2 cycles per job) | `make test-jq` |
| DMA read rates alone, 200-cycle memory: input LLRs, HARQ read, both together | 0.98, 0.98 and 0.97 beats per cycle | one beat per cycle | `make test-dma` |
| DMA write rates alone, 200-cycle memory | 0.88 (completion records) to 1.00 beats per cycle | | `make test-dma` |
| Bit-exact match on 200 sampled frames (seed `frames-200`, K 40 to 6,144, every window count and automatic, memory 2 and 3, rates 1/5 to 0.95, HARQ, table mode, CRC and stability stop, soft output on and off) | 200 of 200 on the default build, 59 of 59 option-free frames on the build without options | every frame | `make frames` |
| Accuracy, K = 6,144, rate 1/3, 6 iterations, 8 windows, scale 8 to 14 ramp, gain 6: gap to float log-MAP at FER 1e-2 | 0.286 +/- 0.009 dB (fixed 0.822 dB, float 0.536 dB, 2,000 to 4,000 frames a point) | <= 0.3 dB with gap + 2 sd | `make accuracy` (about 2 hours on 3 processes) |
| Line, branch and cover-point coverage of `rtl/*.sv` | 97.49 % of lines, 98.02 % of branches, 81 of 81 cover points, no exclusions | 90 %, 90 %, every point | `make coverage`, on the tree before the pipelined DMA, job queue and encoder were merged |
| QPP generator is a conflict-free permutation, K <= 64 | proven, bounded, depth 49 to 78, 14 configurations | proof | `make formal` |
| Job queue loses and duplicates no job, prefetch queues included, rings of 2 and 4 | proven, bounded (abc bmc3), depth 80 on rings of 2 and 64 on rings of 4; every pending job retires within 40 + 8 (n - 1) cycles once the environment turns cooperative | proof | `make formal` (about 6 minutes a task) |
| Deliberate test bugs | M16 equivalent (eqy), the other 29 killed (M36 by the array run `early_beat`), 22 of them with a passing baseline after the rewrites and the others only before them | every row closed | `make mutants` (rows run in parts, not in one pass) |
| Layout of `ptd_output` (8,749 cells), 450 MHz, WC and BC | 13,145 of 13,145 nets routed, 0 DRC, setup +650.5 / +797.2 ps, hold +21.1 / +48.9 ps | all nets, no DRC, no negative slack | `make -C syn pnr DESIGN_NAME=ptd_output_flat` |
| Layout of `ptd_csr` (2,426 cells), 450 MHz, WC and BC | 2,742 of 2,742 nets routed, 0 DRC, setup +247.5 / +595.0 ps, hold +8.7 / +50.9 ps | all nets, no DRC, no negative slack | `make -C syn pnr DESIGN_NAME=ptd_csr_flat` |
| Unit cells (flops) after synthesis | `ptd_csr` 2,426 (317), `ptd_iter_ctrl` 21,362 (3,815), `ptd_job_queue` 37,707 (7,123, 14 macros), `ptd_output` 8,749 (1,999), `ptd_agu` 71,112 (10,088, 96 macros), `ptd_siso_engine` 54,930 (7,204) | | synthesis step of `make -C syn pnr DESIGN_NAME=<unit>_flat` |

## Known issues

* The four-job throughput run with HARQ combining on every job reaches 1.064
  bits per cycle against 1.11 (`throughput_harq`, listed in
  `dv/tests/known_fail.txt`). The first job moves 1,154 beats over R and then
  writes back its HARQ buffer before its decode can start. From the second
  job on the load (about 2,200 cycles) is hidden behind a decode of about
  5,070 cycles. No steady-state figure of a combining stream is measured.
* The accuracy target is shown only at one standard deviation: 0.286 +/-
  0.009 dB, so `make accuracy` reports FAIL under its rule of gap plus two
  standard deviations. Two settings were tried (a flat scale of 12/16 gave
  0.316 dB). The measured cause is the backward start of the 32-step
  sub-windows: near the crossing most fixed-point failures are one to three
  wrong bits in the last six steps of a sub-window. A 32-step warm-up
  recursion before each sub-window removes most of these frame errors in the
  model, but it adds a sub-window to every half-iteration (K/(2M) + 48 against
  + 32) and a radix-4 unit per engine, and it is not in the design.
* The half-iteration meets K/(2M) + 32 with no spare cycle. Only
  `make test-array` fails on the figure, and the top-level runs print it.
* The K = 504 encode stream has about 3.5 % of margin. It relies on record
  writes sharing bursts, because eight write bursts in flight leave about 8 %
  over the encoder output's one burst per job.
* `make coverage` is not in `make ci`. It took 55 minutes with two jobs on a
  loaded machine, mostly building the two instrumented top-level
  testbenches, and its figures were measured before the pipelined DMA, job
  queue and encoder were merged. It has not been run on the final tree.
* The job-queue proof is bounded, and weaker than intended. The environment
  is free for at most 6 cycles after reset on rings of 2 and 3 on rings of
  4, then turns cooperative, so the order and no-duplicate properties are
  not proved under a free environment over the whole depth. The drain check
  covers up to four pending jobs on rings of 2 and three on rings of 4.
  Descriptor fields are fixed at zero, so the serial QPP test does not run
  in the proof. `abc pdr` did not converge on the order and count
  properties. `make formal` is not in `make ci`, and the whole target has
  not been run in one pass since the job-queue proof changed.
* `make mutants` is not in `make ci`. The 30 rows have not been run in one
  pass since the DMA, job queue and encoder were rewritten (seven rows left
  with their lines and seven were drawn again), so its run time inside CI is
  not known. Eight rows were last killed before the rewrites.
* `make synth` of the full `ptd_top` was stopped by the out-of-memory killer
  during technology mapping (6.0 GB on a loaded machine). Cell count, area,
  macro count, slack and the per-unit breakdown of the top are not measured.
* `make pnr` has finished for `ptd_csr` and `ptd_output` only.
  `ptd_job_queue` (37,707 cells) was stopped in detailed routing. After
  global routing its setup at WC is +2.1 ps on the path from `regs_cpl_size`
  through the unit to `enc_done_ready`, and 18 hold violations remain at WC
  (worst -13.4 ps, `regs_cpl_base[0]` to `cpl_wr.req_addr[0]`).
  `ptd_iter_ctrl` was stopped in detailed routing (setup +795.6 ps after
  global routing, no hold violation). `ptd_siso_engine` is 54,930 cells, too
  large to lay out here beside other work (setup +1,115.4 ps at WC after
  synthesis). `ptd_llr_store`, `ptd_perm_net` and the other units have not
  been laid out, and the glue of `ptd_siso_array` outside the engines has no
  layout wrapper.
* `make test-netlist` has not run, because no `ptd_top` netlist exists.
* Storage over 4,096 bits in flops: the hard-decision sets of `ptd_ext_store`
  (13,312 bits) have no written reason yet, and their move to masked
  fakeregfile macros is not verified. `ptd_agu_table` and `ptd_enc_lanes`
  keep their 6,144-bit `seen` arrays in flops, with the reasons in
  `doc/architecture.rst` (Memories).
* The table RAM (two slots, about 160 kbit) and the encoder buffers (about
  90 kbit) are larger than first planned.
