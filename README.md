# Toile-FEC

Toile-FEC is a turbo codec subsystem shared by eight host queues. Four
decoder engines of eight windowed MAP units each decode 8-state (LTE-Advanced)
and 16-state (CCSDS) constituent codes for blocks of 40 to 8,960 bits. Software
talks to it through descriptor and completion rings in system memory, one
AXI4-Lite register slave and one AXI4 256-bit master, and every queue has its
own DMA window, HARQ partition and interrupt. Encode jobs run on one turbo
encoder and demap jobs on one soft demapper, which also serves decode jobs
whose input arrives as I/Q symbols.

This tree is release 1.1 of the RTL, its testbenches, proofs and documents.
Release 1.1 replaces the radix-2 MAP units of release 1.0 with radix-4 units
that take two trellis steps per cycle, and brings the interleaver, the result
buffers, the LLR export and the HARQ output up to that rate. The figures
below and the known issues at the end describe this tree, and a figure that
was measured on the radix-2 units of release 1.0 says so.

```text
              AXI4-Lite slave                         AXI4 256-bit master
                    |                                         ^
               +---------+   job heads    +--------+     +--------+
  irq[7:0] <---|  tf_qm  |--------------->| tf_sch |     | tf_dma |<--- clients
               +---------+                +--------+     +--------+
                  ^    | descriptor fetch,     | dispatch     ^
       job ends   |    | completion writes     v              |
         +--------------+  results  +---------------+  load  +-------+
         | tf_end_merge |<-tf_out<--| tf_eng x 4    |<-------| tf_rr |
         +--------------+           | 8 x tf_map    |        +-------+
                 ^   ^              | tf_ilv tf_itc |            ^
                 |   |              +---------------+            | symbols
                 |   +---------- tf_enc                   +------------+
                 +-------------- tf_dmp_job ------------->| tf_dmp_arb |
                                                          |   tf_dmp   |
                                                          +------------+
```

The design is described in `doc/architecture.rst`, and everything visible at
the ports and registers, with the bit-exact arithmetic, in
`doc/interface.rst`. Software uses `sw/tf_regs.h`.

## Features

What is built and tested today:

* the register file and queue manager (tf_qm): eight queues with descriptor
  and completion rings, doorbells, interrupts, per-queue DMA windows and HARQ
  partitions, drain, queue reset and block soft reset (the AXI4-Lite slave
  closes before the unit reset, so no read is answered from a cleared
  register), descriptor checks, window registers locked while a queue is
  busy,
* the AXI4 master (tf_dma): 16 reads and 8 writes outstanding, INCR bursts of
  up to 16 beats without 4 KB crossings, one ID per client, every request
  checked against its queue's region before its first burst, writes issued
  only once fully buffered,
* the scheduler (tf_sch): deficit round robin charged in estimated engine
  cycles, or in estimated load-path cycles when a decode job's fill takes
  longer, with the completion correction by the cycles that every job used
  whatever its status, 2^s refills, per-queue in-flight caps (a weight or
  DRR_QUANTUM of 0 acts as 1), a latency class with preemption of a
  preloaded job,
* rate recovery (tf_rr): circular-buffer de-rate-matching with the
  programmable column permutation, filler and dummy positions, repetition,
  HARQ combining with saturating adds into separate input and output offsets
  and the HARQ output streamed from the fill lap where no add comes back to
  the k0 window, natural-order input and I/Q symbol input through the demapper, with no
  HARQ output for a QPP pair that is not a permutation (`tf_qpp_check`),
* four decoder engines (tf_eng): eight radix-4 MAP units each, which take
  two trellis steps per cycle with the same arithmetic, bit for bit, as two
  radix-2 steps, 13-bit modulo state metrics, 8-state and 16-state codes, the
  max-log, constant and best-fit corrections, boundary metrics from the
  previous iteration, two interleaved segments with windows of 32 steps for K
  above 1,024 and one segment with windows of 64 steps up to K = 1,024, QPP
  and table interleaving (tf_ilv) with extrinsic banks split into even and
  odd halves, a 16-lane write network, a QPP position table built at two
  entries per cycle and paced interleaved half-iterations for QPP with an
  odd K / 8, and CRC and stability early termination (tf_itc),
* the soft demapper (tf_dmp): four symbols per cycle, QPSK to 1024-QAM with
  Gray labels per dimension, max* trees with the queue's correction, shared
  by demap jobs (tf_dmp_job) and symbol-input decode loads through tf_dmp_arb,
* the encoder (tf_enc): both constituent codes with termination, QPP or
  loaded-table interleaving at eight bits per cycle, and rate matching from
  k0 for E bits,
* the output unit (tf_out): packed hard decisions and a-posteriori LLR
  export, read from both half-banks at 16 LLRs a cycle into a ring of 256
  rows and written in tiles with several writes outstanding, the engine
  released as soon as its results are read, and per-queue statistics of jobs, half-iterations, CRC failures and
  unit cycles counted from the merged end port (tf_end_merge).

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, with a `.f` file list per unit and `rtl/tf_top.f` for the whole block |
| `rtl/include/tf_defs.vh` | shared widths, fields and encodings |
| `dv/model/` | NumPy reference model (bit-true decoder, float Log-MAP, rate recovery, CRC, demapper, records) |
| `dv/tb/` | top-level SystemVerilog testbench with AXI BFMs and host tasks |
| `dv/units/` | unit testbenches (MAP unit, interleaver, engine, DMA, queue manager registers, rate recovery, scheduler, output, demapper, demap jobs, encoder, end merge, QPP check, FIFO and RAMs) |
| `dv/checkers/` | bound SystemVerilog checkers with concurrent assertions |
| `dv/formal/` | SymbiYosys proofs |
| `doc/` | specification, architecture, design notes and the design review |
| `syn/` | OpenROAD flow configuration for ASAP7 synthesis and timing, one SDC for every unit, and in `syn/pnr/` the layout configuration, the table of layout units and the script that cuts a unit's children at their ports |
| `dv/gate/` | gate-level runner of the MAP unit netlist and its macro models |
| `sw/` | C register header |
| `tools/mutants/` | mutant table and its scripts (deliberate test bugs, applied to copies) |

## Building and testing

The checks need Verilator, slang, Yosys with `read_slang`, SymbiYosys, Python 3
and NumPy. The test command is:

```sh
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on every shipped build),
`make elab` (Yosys finds no latch, combinational loop, undriven or multiply
driven net), `make test` (every test in a `dv/**/tests.list`, judged by
`dv/run_tests.py`), `make formal` (every SymbiYosys proof under `dv/formal`,
see `doc/verification.rst`) and `make mutants`. `bash .ci/run` installs what
is missing and then runs `make ci`. Coverage (`make coverage`) is not part of
`make ci`, because one run of the whole list with coverage counters took
38 minutes and 7,652 CPU seconds on 8 shared cores, over the half hour that
CI aims at. Other
targets:

| target | what it does |
| --- | --- |
| `make accuracy` | Eb/N0 sweep of the model against float Log-MAP (outside CI, 2 h 6 min with `ACCURACY_JOBS=2` on a shared machine) |
| `make synth-unit UNIT=tf_map` | ASAP7 synthesis and OpenSTA timing of one unit (needs `FLOW_HOME`) |
| `make mutants` | runs the mutant table against the tests named in it |
| `make formal` | the SymbiYosys proofs of tf_fifo, tf_ilv_net, tf_sch (ownership and progress), tf_qm_cpl and tf_dma, one line each with engine, depth and time; fails on a failed or undecided proof or a missing tool (part of CI) |
| `make coverage` | runs the test list with `COVERAGE=1` and reports line and branch coverage of every unit of `rtl/` and the cover points of the test plan (doc/verification.rst, outside CI) |
| `make synth` | ASAP7 synthesis of the whole design bottom-up, each partition once per parameter set with the others as black boxes, with cells, area, macros and worst paths per partition and in total (needs `FLOW_HOME`, outside CI) |
| `make elab-macros` | the ASAP7 macros that every RAM wrapper size and the whole design map to (needs `FLOW_HOME`) |
| `make pnr` | layout of every unit of `syn/pnr/units.tsv` with the stock OpenROAD flow, from `syn/pnr/config.mk` and `syn/constraint.sdc`, through routing and the final report at the WC and BC corners, one table in `build/pnr/summary.txt`. It fails unless every unit has setup and hold slack of at least 0 at both corners, no router DRC violation and no unrouted net. `UNIT=<unit>` runs one row, `PNR_JOBS` and `PNR_CORES` set the runs at a time and their threads (needs `FLOW_HOME`, outside CI, many hours, doc/timing.rst) |
| `make gate UNIT=tf_map` | gate-level simulation of the tf_map netlist in Icarus Verilog with the ASAP7 cell models, from unknown state, against the model's vectors (needs `FLOW_HOME`, outside CI). `NETLIST` defaults to the synthesized netlist of `make synth-unit UNIT=tf_map` (doc/verification.rst) |

## Measured results

Every figure comes from the make target or test named beside it, run on the
RTL as committed, unless its row says that it was measured on the radix-2 MAP
units of release 1.0. Timing figures are at a 2,604 ps clock at the WC
corner, after synthesis only (no placement, clock tree or hold repair) unless
the row names `make pnr`.

| figure | target | measured | where |
| --- | --- | --- | --- |
| decoded throughput: information bits of 64 jobs (16 per engine) of K = 6,144, rate 1/3, six full iterations, early termination off, 100-cycle reads, from the first doorbell to the last completion. The fill and drain at either end count against the rate, so the figure is conservative | at least 1,600 Mb/s at 384 MHz with radix-4 MAP units (850 Mb/s in the requirements) | 1,662.2 Mb/s (seed 1) | `top_throughput` in `make test` |
| the same 64 jobs with a new QPP pair (K, f1, f2) on every job, no wait for the position table allowed (DR-R4-2) | reported | 1,662.2 Mb/s | `top_throughput_pair_change` in `make test` |
| the same 64 jobs with LLR export on every job, and with HARQ combining on every job (DR-R4-7, DR-R4-8) | at least 1,600 Mb/s with export, at least 1,400 Mb/s with HARQ | 1,647.5 Mb/s with export, 1,549.7 Mb/s with HARQ (seed 1) | `top_throughput_export`, `top_throughput_harq` in `make test` |
| engine utilization from one weight-1 queue, 32 jobs of K = 6,144 (DR-9) | within 2 points of the bound of the radix-4 cycle model (92.0%) | 90.5% | `dr_single_queue` in `make test` |
| engine utilization of 16 early-terminated CCSDS K = 8,920 table jobs (DR-12) | within 2 points of the bound of the radix-4 cycle model that counts every read beat (67.3%, so 65.3%). The plan's bound of 78.6% left out the 558 table beats of each job, an error of the plan | 63.2%, not met (80.3% for the same jobs with QPP against a bound of 81.9%) | `dr_table_early_utilization`, `dr_table_early_qpp` in `make test` |
| first of two latency-class K = 1,024 jobs against busy engines (DR-11) | 16,000 cycles, at most one preemption per running job | 6,651 and 4,603 cycles in two rounds (seed 1), 6,659 and 5,981 (seed 2), each seed 4 preemptions in 4 running jobs | `dr_latency_pair`, `dr_latency_pair_s2` in `make test` |
| engine cycles of one K = 6,144 job at 12 half-iterations | | 5,386 (439 per half-iteration in the MAP units, 449 from start to start) | `tf_eng` in `make test` |
| latency-class K = 1,024 job while seven queues keep the engines busy | 16,000 cycles | 6,154 cycles (seed 1) | `top_latency` in `make test` |
| fairness, weights 1, 1, 2, 2, 4, 4, 8, 8, 1,000 jobs of K 256 to 2,048 | within 5% of the weight share, relative to that share | worst +3.4% (6 iterations), worst +3.5% (iteration cap 1) | `top_fairness_1000_long`, `top_fairness_1000_cap1` in `make test` |
| fairness of the scheduler alone, 1,000,000 cycles | within 5% | worst 0.41% | `sch_fair` in `make test` |
| fairness over the first 200 completions, same queues, K 256 to 2,048 | the lag bound of doc/scheduler.rst | every queue within its bound, largest lead +1,740 cycles, largest shortfall 3,657 (seed 1) | `top_fairness_200_short` in `make test` |
| the same with LLR export on every job of the two weight-8 queues, engine cycles occupied from dispatch to release (doc/scheduler.rst) | the lag bound of doc/scheduler.rst | every queue within its bound, largest lead +2,936 occupied cycles (queue 0, bound +28,038), the exporting queues at -3,796 and +257 (seed 1) | `top_fairness_200_export` in `make test` |
| occupied engine cycles of a weight-1 queue whose K = 512 jobs decode in full and end WINDOW, beside a weight-8 queue, 50,000 cycles | the lag bound of doc/scheduler.rst, from cycle 0 and from cycle 5,000 | queue 0 at 15.38% against 11.11%, lead +8,477 (bound +9,681), after the warm-up 13.50%, lead +4,297 (bound +49,416) (seed 1); 62.13% and 64.51% on the RTL that refunded failed jobs | `top_failing_tenant_window` in `make test` |
| the same with queue 0 reset after one of its jobs has decoded, 11 times | its lead within the lag bound | 12.65%, lead +3,064 (bound +9,681), after the warm-up 10.29% (seed 1); 13.04% on the RTL that refunded failed jobs, so the test does not tell the two apart | `top_failing_tenant_reset` in `make test` |
| fairness of the scheduler alone, K = 1,024 at cap 15 beside K = 6,144 at cap 6, engines at the schedule's cycles, 2,000,000 cycles (DR-18) | within 5%, no correction at CORRECTION_CLAMP | worst 1.27%, largest correction 960 | `sch_dr18` in `make test` |
| best-fit model against float exact Log-MAP at FER 1e-2, K = 1,024, 6 iterations, with the radix-4 recursions of the model | at most 0.1 dB | 0.064 dB (0.861 against 0.797 dB), 100 to 219 frame errors per decoder at each bracketing point, the same figures as with the radix-2 recursions | `make accuracy ACCURACY_JOBS=2` (2 h 6 min) |
| tf_map (radix-4) after synthesis: WC setup slack, area, cells, macros | met at 384 MHz, at most 23,600 um² (DR-R4-4) | +1,106.5 ps, 16,798.0 um², 110,384 cells, 16 macros | `make synth-unit UNIT=tf_map` (doc/map.rst) |
| tf_map_acs, the radix-4 recursion loop, after synthesis: slack of the two loop stages, area (DR-R4-3) | met at 384 MHz | +1,345 ps and +1,154 ps, 2,358.7 um², 19,681 cells | `make synth-unit UNIT=tf_map_acs UNIT_FILE_LIST="rtl/common.f rtl/map.f"`, loop stages read from its netlist with OpenSTA |
| tf_map_acs, the radix-4 recursion loop, after layout at 30 % utilization: WC and BC setup and hold WNS, register-to-register setup at WC, router DRC count (DR-R4-3) | met at 384 MHz at WC and BC, no DRC violation | setup +53.5 ps (WC, port path under its budget) and +709.9 ps (BC), loop stage 2 +814.1 ps, hold +60.1 and +36.8 ps, 0 DRC, 21,620 cells, 8,112.9 um² | `make pnr UNIT=tf_map_acs UNIT_FILE_LIST="rtl/common.f rtl/map.f"` with the per-unit configuration that `syn/pnr/config.mk` replaced, on the same RTL of tf_map_acs; not run again as the row `tf_map_acs_alpha` (doc/timing.rst) |
| WC setup slack and BC hold on data pins, tf_qm (107,917 cells, 16,171.4 um², 13 macros) | met at 384 MHz | +702.0 ps, +0.8 ps | `make synth-unit UNIT=tf_qm` (doc/timing.rst) |
| WC setup slack and BC hold on data pins, area and macros of tf_sch | met at 384 MHz | +616.9 ps, -1.0 ps on 715 macro write-data pins before hold repair, 66,968 cells, 9,623.5 um², 17 fakeregfile_32x46 | `make synth-unit UNIT=tf_sch` (doc/timing.rst) |
| WC setup slack and BC hold on data pins, area of tf_qm_queue, tf_dmp_job, tf_rr_job (before the fold) and tf_itc | met at 384 MHz | tf_qm_queue +654.9 ps, +19.2 ps, 399.2 um²; tf_dmp_job +887.4 ps, +22.9 ps, 1,790.0 um²; tf_rr_job +748.6 ps, +14.0 ps, 1,116.7 um²; tf_itc +374.7 ps, +14.1 ps, 327.9 um² | `make synth-unit UNIT=<unit> UNIT_FILE_LIST="rtl/common.f rtl/<qm, dmp, rr or eng>.f"` (doc/timing.rst) |
| fill of a combining K = 40 job with E = 2^20 - 1 through the fold store of tf_rr, command to hand-off | ceil(E / 16) + (2 + c) W + 256 = 65,984 (doc/rate_recovery.rst) | 42,663 cycles, of which the fold 42,410 | `rr_long_e` in `make test` |
| one queue of weight 1 posting K = 40 jobs with E = 2^20 - 1 beside seven queues of ordinary jobs, service counted as load-path cycles of the heavy queue and engine cycles of the others, over 200 completions of the others | every queue within the lag bound of doc/scheduler.rst | 200 completions in 167,419 cycles, one heavy job holding the load path 39,903 cycles, heavy queue +22,011 over its share (bound +121,648), the others within -8,154 to +980 (seed 1) | `top_heavy_load` in `make test` |
| WC setup slack and BC hold on data pins, area and macros of tf_rr, before the fold store | met at 384 MHz, at most 50,000 um², soft buffers in at most 72 macros | +382.7 ps, +1.3 ps, 209,567 cells, 40,711 um², 54 fakeregfile_128x64 (the fold store adds 16, see the known issues) | `make synth-unit UNIT=tf_rr` (doc/timing.rst) |
| whole design before this release's changes (without the fold store), bottom-up in 39 partitions: cells, area, ASAP7 macros, worst WC setup slack and BC hold slack on data pins (no placement, before hold repair) | setup met at 384 MHz | 6,909,203 cells, 1,508,539.1 um², 2,603 macros; setup +154.8 ps (tf_ilv_table), no failing data path; hold -30.0 ps at 4,784 macro pins inside RAM wrappers, fed by the 20 ps port budget (every partition without macros meets hold) | `make synth SYNTH_JOBS=3` (1 h 58 min on a shared machine, doc/timing.rst) |
| one radix-4 engine (tf_eng with its eight MAP units, interleaver, result buffers and RAMs), from the same run | setup met at 384 MHz, at most 396,000 um² (DR-R4-4) | 1,460,166 cells, 332,337.5 um², 584 macros; setup +154.8 ps (tf_ilv_table), no failing data path | `make synth SYNTH_JOBS=3` (doc/timing.rst) |
| ASAP7 macros of the whole design | | 2,619 (384 fakeram7_128x64, 384 fakeram7_256x32, 128 fakeram_256x64, 800 fakeram_512x8, 233 fakeregfile_128x64, 582 fakeregfile_32x46, 108 fakeregfile_64x64) | `make elab-macros` |
| tf_eng_result alone, two results per bank and cycle: cells, area, macros, WC setup slack, BC hold on data pins | met at 384 MHz | 22,770 cells, 16,508.8 um², 96 macros, +820.6 ps, -30.0 ps before hold repair | `make synth-unit UNIT=tf_eng_result UNIT_FILE_LIST="rtl/common.f rtl/eng.f"` |
| gate-level check of the synthesized radix-4 tf_map netlist (with tf_map_buffer) from X state: unknown control outputs, mismatches against the model | none | none in the `map_model` cases K = 40 and 48 with all eight units from the netlist, and K = 1,024 and the two odd cases of K = 1,032 (LTE and CCSDS) with units 0 and 7 | `make gate UNIT=tf_map` with `GATE_ARGS` choosing the cases (outside CI, 2 to 9 min per case on a shared machine, 397 s of CPU time at K = 1,024; doc/verification.rst) |
| demapper rate, out_ready high | 4 symbols per cycle | 4.000 | `dmp_rate` in `make test` |
| 16-QAM demap job of 65,536 symbols at 100-cycle reads, first read to last write response | at least 3.8 symbols per cycle for at least 24,000 symbols | 3.914 | `codec_rate` in `make test` |
| symbol-input decode job beside a stream of long demap jobs (DR-10) | alone + 1,024 cycles | 2,153 against 1,994 alone | `codec_dr10` in `make test` |
| cycles of a K = 6,144 encode job at 100-cycle memory latency | the bound of the encoder alone in doc/interface.rst, latencies at its DMA client port (2,036 + latencies) | 2,234 | `enc_cycles_k6144` in `make test` |
| formal proofs, wall time of each in the `bash .ci/run` of this tree on eight cores shared with a coverage run | under about 3 minutes each on one core | 17 of 17 pass: cpl 35 s (unbounded), sch 84 s (depth 23), sch_progress 25 s (unbounded), dma_window_check 13 s, dma_window_read 26 s, dma_window_write 29 s, dma_window_cover 28 s, dma_split 1 s, fifo 5 s, ilv_net 1 s and ilv_net_lanes8 50 s (3 and 8 lanes), ilv_net_lanes16_rank 132 s, ilv_net_lanes16_column 64 s and ilv_net_lanes16 171 s (the engine's 16 lanes and 16 FIFOs of depth 48, 1-bit entries, unbounded), the three covers 1, 2 and 78 s | `make formal` in `make ci` |
| mutants (deliberate test bugs on copies), 105 rows, 55 datapath and 50 control | all killed or proved, at most 2 waived | 82 killed, 21 proved, M004 and M085 waived (`tools/mutants/waivers.tsv`) | `make mutants` in `make ci` |
| line and branch coverage of `rtl/` per unit, and the cover points of the test plan with those of the radix-4 review rows | 90% of lines and 90% of branches in every unit, every cover point hit | 99.7% of lines and 99.3% of branches in total, lowest unit tf_itc (95.5% of lines, 94.2% of branches), 90 of 90 cover points and bins hit, 156 tests passed | `make coverage TEST_JOBS=4 TB_BUILD_JOBS=4` (outside CI, 38 min 10 s on 8 cores shared with `bash .ci/run`; the two table-wait tests added after it started were run into the same data, doc/verification.rst) |

`make test` runs the MAP-unit, interleaver, engine, DMA, register,
rate-recovery, scheduler, output, demapper, encoder, demap-job, end-merge,
QPP-check and FIFO/RAM testbenches, the model's self-tests, a check of the
test runner's judgement of known failures (`runner_known_failures`), a SymbiYosys proof of the
interleaver's write network (k-induction at depth 4 on 3 lanes, 2 banks and
FIFOs of 4), and the top-level queue, decode, encode, demap, corner-case,
reset and design-review tests, every result compared with the model. Every simulation starts from random register
values (Verilator `--x-initial unique` and `+verilator+rand+reset+2`, seeded
by the test's seed), so a missing reset shows up.

### CI time

`make ci` runs the test runner, the mutant runner, the formal proofs, lint
and elaboration side by side in one `make -k -j$(nproc)`. The two runners
take a token of make's job server for every job beyond their first, so the
run keeps as many jobs going as there are cores. The top-level testbench is
built once, by a job of its own that starts first with half of the cores,
and its tests wait for it without holding a core. Within each runner the
longest jobs start first, by the CPU seconds of the last run
(`dv/test_times.tsv` on a fresh clone). Both runners print the wall and CPU
seconds of every test and mutant row, and the CPU total of their phase.

Every Verilator build compiles through ccache when it is installed (`.ci/run`
installs it), with its cache in `build/ccache`. The top-level, engine,
tf_ilv and tf_qm testbenches keep their generated files apart
(`--output-groups 0`), so a mutant's copy recompiles only the files that its
change touches. Mutant rows compile the testbenches of the top, the engine,
tf_ilv, tf_rr, tf_qm, tf_dmp and tf_map (`tb_map`) at `-O0`, because their
tests are short, and the tf_dma testbench always builds at `-O0`. The other
unit testbenches keep `-Os` in the rows. There `-O0` saved two seconds of a
whole build at most, or slowed the test by more than it saved (tf_sch,
`tb_maxstar`, tf_qpp_check), as measured in doc/verification.rst. Rows of
tf_ilv, the engine, tf_rr and tf_qm name short tests of their unit with
watchdogs sized to them (`tf_ilv_qpp_check`, `tf_ilv_qpp_small`,
`tf_ilv_table`, `tf_eng_short`, `tf_eng_odd`, `rr_short`, `qm_regs`,
doc/verification.rst), and no row builds the whole top. The tf_dma rows run
`dma_random_seed1` with a watchdog of 60,000 cycles. M010 is judged by the tf_qm_cpl proof of
`make formal` (row test `formal:cpl`). Note that GCC writes a different
precompiled header on every build, and Verilator compiles every file of a
testbench against it, so a row reuses cached objects only when its header
came from ccache too. The mutant runner therefore runs `tf_eng_short` once on
an unmodified copy before its eight rows start, and fails if that run fails.

Three runs of `bash .ci/run`, each in a clean clone with an empty HOME, ran on
8-core machines. The first, with no other work on the machine, is of the
tree before the layout table and its scripts, with the same RTL and tests.
The other two are of this tree and ran on another day beside layout runs,
so the host may differ and the CPU seconds include the cost of sharing the
cores.
CPU seconds are user and system time from `/usr/bin/time -v`.

| cores | wall time | CPU seconds | result |
| --- | --- | --- | --- |
| 8 | 31 min 42 s | 13,813.5 (user 13,221.0, system 592.5) | passed: `make test` 186 passed with 4 known failures as listed, `make mutants` 88 killed, 21 proved, M004 and M085 waived, `make formal` 17 of 17, lint and elaboration clean |
| 8, shared with three layout runs of `make pnr` | 23 min 07 s | 9,446.4 (user 8,871.1, system 575.4) | passed, the same counts, on this tree before its last two changes of the layout settings |
| 8, shared with up to nine layout runs of `make pnr` | 34 min 48 s | 12,008.5 (user 11,309.6, system 699.0) | passed, the same counts, on this tree before the last changes of the documents and the layout table (`make test` 6,031, `make mutants` 4,679 CPU seconds) |

In the first run `make test` took 7,682 CPU seconds and `make mutants` 4,781,
and in the second 4,896 and 3,530. The first used at most 5.4 GB of disk,
because the mutant runner keeps only the logs of each row. Every run is above
the 9,000 CPU seconds allowed on the slowest host, so on two cores such a run
can take close to two hours. The largest
items are `top_fairness_1000_long` (1,023 CPU seconds in this run), the
top-level build, and the rows M129 and M125 (298 and 250), whose test
`rr_long_e` runs jobs of E = 2^20 - 1. An earlier tree of this work, pinned
with `taskset -c 0,1` on a machine loaded by other builds, took 1 h 45 min
and 11,027 CPU seconds. The engine testbench now builds at `-O1`, which saved
about 120 CPU seconds (doc/verification.rst, CI time).

### Layout

The design is laid out unit by unit (`make pnr`), because it has about 6.9
million cells, past the 40,000 at which the requirements allow that. Each
row of `syn/pnr/units.tsv` is one run of the stock flow from the one
`syn/pnr/config.mk` and the one `syn/constraint.sdc`. A module named in the
table is laid out on its own and cut out of every other unit, where its
connections become ports with the budgets of the SDC, so the top, the engine
and the other parents are laid out as their own logic between cuts. The
table has 59 rows: every parameter set of 38 modules, among them 21 RAM
wrapper sizes, and `syn/pnr_units.py` checks that it covers every one that
the design instantiates. One row is at a reduced size: the interleaver's
16-lane write network `tf_ilv_net` (313,139 cells) is laid out with 2 of its
16 banks. Nets that only pass through a unit from one cut to another are
wires of the level above and are laid out in no run (doc/timing.rst, Layout).

Of the 59 rows, 24 finished a layout in this tree and met every figure at
WC and BC. Their figures, from `build/pnr/<unit>/summary.txt` of `make pnr`
with the hold-repair setting of each run, and the names of the other 35 are
in doc/timing.rst, Layout.


## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.txt`,
each with its reason and a pattern of the failure that it expects. Such a
test is reported KNOWN, and does not fail `make test`, only while it exits
with 0 or 1 and every FAIL, ERROR, `%Error` and `%Fatal` line of its log
matches the pattern, so any other failure, time-out or crash of it fails the
run, and a listed test that passes is reported PASS with "now passing".

* `dr_table_early_utilization` fails: 16 early-terminated CCSDS K = 8,920
  table jobs reach 63.2% engine utilization against a target of 65.3%, two
  points below the bound of the radix-4 cycle model with every read beat
  counted (67.3%). Each job reads 837 input and 558 table beats over the one
  read channel. A trace with `+load_trace` shows that the tables are ready in
  time, the fills take about 1,475 cycles each and the channel is idle in
  about 90 cycles of each fill (doc/design_review.rst, DR-12). The outputs
  of the same run are checked by `dr_table_early`, which passes. A table
  credit of 64 beats, alone and with the newest table load held back while
  the load path has a burst waiting, measured 61.2% and is not in the design.
* A half-iteration that is running when its job is aborted, and the
  speculative half-iteration after a passing CRC, run to their barrier, as
  doc/engine.rst specifies, because the MAP units cannot stop mid-run. At
  K = 6,144 that holds the engine for up to 449 cycles before the ABORTED end
  or the next job.
* A queue's overtakes while it waits are bounded only when every end
  correction is smaller than the smallest charge (doc/scheduler.rst,
  progress bound). With the reset clamp of 4,096, a queue whose jobs end far
  below their estimate gets most of each charge back, stays positive and
  holds off the refill that a queue without credit waits for. Its engine
  cycles stay bounded, its dispatches do not. The unbounded progress proof
  (`sch_progress`) uses a clamp of 1, below its smallest charge of 8, and
  leaves out preemption, and no test aims at this case.
* The lag bound of short fairness runs assumes that every backlogged queue
  takes part in every refill. A queue whose next head is not yet in view when
  a refill starts misses it. How often that happens has not been measured.
* `corner_soft_reset_status` cannot show when STATUS busy falls. The
  AXI4-Lite slave takes no read from four cycles before the unit reset to the
  cycle after its release, so a busy flag that fell anywhere in that span, or
  one cycle after the release, reads the same at the ports
  (doc/verification.rst, Soft reset and STATUS).
* The largest single costs of `make ci` are the top-level testbench build
  (561 CPU seconds on an idle machine, 1,134 on a loaded one) and
  `top_fairness_1000_long` (354) in `make test`, and the miter proof of M077
  (212, 295 on a loaded machine, with 2.4 GB of memory) in `make mutants`.
  Most of the simulation time of the long fairness run goes to the design
  itself, so less logging would not shorten it. `make -n ci` runs the two runners for real,
  because their recipes are marked with `+` for make's job server.
* `make synth` takes the design in 39 partitions (37 with the radix-2 MAP
  units), each with its large children as black boxes, and a path that
  crosses a partition boundary is checked against the 30 % port budgets on
  both sides. That passes a path
  that uses 70 % of the cycle on each side, so the figures hold only as far
  as the budgets do. The reset pins of the top fail recovery by up to
  17,337.9 ps, because the output of the unit reset synchronizer drives the
  3,287 flops of that partition with no buffer tree before placement, and
  the macro pins of the RAM wrappers fail hold by up to 30 ps against the
  20 ps port budget. Both wait for the reset tree and hold repair of
  placement. On a loaded machine the 16-lane write network `tf_ilv_net`
  took 118 minutes of synthesis, nearly all in one ABC call, tf_dmp 68 and
  tf_rr 64.
* The gate-level check of tf_map runs the cells with zero delay and reads no
  SDF, so it checks function and reset state, not timing. Its K = 1,024 case
  takes two of the eight units from the netlist, because each netlist unit
  costs about 0.1 s of CPU time a cycle, and the internal checker
  `tf_map_chk` cannot be bound to a netlist.
* `make pnr` fails: of its 59 units, 24 were laid out and met every figure at WC and BC, and the other 35 did not finish a layout here (doc/timing.rst, Layout, names them). Runs took 15 minutes to over an hour and a half per unit on two threads and up to 11 GB in detailed routing, and four large units beside each other were stopped by the memory limit. The figures of the units that met were taken with earlier hold-repair settings (column hold repair of the Layout table), so a plain `make pnr` runs them again. Nets that pass between two cut children are timed in no layout, and tf_ilv_net is laid out with 2 of its 16 banks, so the AND of its sixteen room flags is not in any layout.
* The cover point `c_table_wait` is hit only by the unit test
  `tf_ilv_table_wait`, whose testbench starts an interleaved half-iteration
  before the QPP table is built. The engine's natural half-iteration always
  outlasts the table build, so no engine or top-level test reaches it.
* tf_rr adds the repetition laps of a circular buffer in its fold store only
  when the job has at most 16,384 non-null positions (K up to 5,456 without
  filler). Larger jobs keep laps of windows, at about 30 values a cycle. The
  fold takes ceil(N / 32) cycles per lap of N values, so at K = 40 it adds
  26.4 values a cycle, not the 32 of a read beat, and at worst 18 (N = 54).
  The fixed part of a fill grows with K, about three laps of windows, up to
  about 1,900 cycles at K = 5,456, so a job whose E is little above N at
  large K is charged less than the load path it holds
  (doc/rate_recovery.rst, doc/scheduler.rst).
* tf_rr was not synthesized whole with the fold store. The fold unit alone
  (`make synth-unit UNIT=tf_rr_fold UNIT_FILE_LIST="rtl/common.f rtl/rr.f"`)
  gives +380.8 ps, +7.5 ps hold before repair, 12,958 cells and 6,093.0 um²
  with its 16 fakeregfile_128x64, so the soft buffers and the store take 70
  of the 72 macros. Added to the 40,711 um² of tf_rr before, that is about
  46,800 um² against the 50,000 allowed, a sum and not a measurement, and the
  store-row logic added in tf_rr_fill is not measured.
* The completion writer tf_qm_cpl now drops a record whose request has not
  been taken once its ring is marked broken, so the request valid to tf_dma
  can fall without a handshake once, in the cycle after the error response of
  its queue. The hold assertion `a_wr_req_held` of `tf_qm_chk` allows exactly
  that case, because tf_dma keeps nothing of a request before its handshake.
  A request taken in the same cycle as the error response still writes its
  record, whose response then moves no CPL_TAIL (doc/qm.rst).
* A QPP job whose K / 8 is odd runs its interleaved half-iterations paced, at
  one step per cycle, because the two steps of a pair often fall on one
  single-port half-bank (DR-R4-1). Such jobs take about one and a half times
  the cycles of their neighbours in K.
* With HARQ combining the load path of tf_rr still sets the pace (a load
  every 1,418 cycles against one job every 1,347 cycles of four busy
  engines), and the 128-job run reached 1,605.1 Mb/s (`top_throughput_harq`,
  seed 1). A combining job whose E reaches back into its k0 window still
  writes its HARQ output in a lap of its own, which the next job's reads
  wait for (doc/rate_recovery.rst).
* tf_out reads one result at a time, so a result that ends while another
  engine's result is read waits for that read (up to 565 cycles at
  K = 8,960 with export), and the next job of its engine can then wait in
  its half-iteration 2. Those cycles are counted to the job whose results
  held the engine, not to the waiting one (doc/engine.rst), so the cycles in
  the record of such a job exceed its decoding time. A job that ends with
  WINDOW, BUS or ABORTED reports 0 cycles, so a release wait that it caused
  is counted to no job.
* Over 200 completions the lag bound of doc/scheduler.rst allows a weight-8
  queue more than its whole share, so `top_fairness_200_export` catches only
  gross holding of engines by exporting queues. No test bounds the time from
  the last read of a result to its `res_release`, apart from the unit test
  `out_perf`.
* tf_qm keeps the head descriptor and the 744-bit return slot of every queue
  in flops (about 10,000 flops), because the scheduler loads a whole head in
  the cycle of its pop.
* The hard decisions of tf_eng_result sit in 2 copies x 8 banks x 2
  parities of 19 x 32 bits, each forced onto its own fakeregfile_32x46
  although it is below the 4,096 bits at which the RAM wrappers take a macro,
  so every engine has 32 such macros with 41% of their bits used. Every bank
  takes up to two bits a cycle in the interleaver's order in even
  half-iterations, so the writes cannot be gathered into words and each half
  needs its own write port.
* A table-mode job with HARQ output holds the load path until its engine has
  loaded and checked the table, so its fill, and the loads queued behind it
  for every engine, can wait up to a table load. At a 100-cycle read latency
  a K = 8,920 table takes about 2,380 cycles, because the loader keeps at most
  32 beats in flight, and longer while the engine still loads the table of
  its other slot.
* The encoder's rate matcher takes whole columns in chunks of 16 places, so
  it falls below eight output bits per cycle when most of d0 and d1 is filler
  (about three bits per cycle at K = 256 with F = 248). Every encode job
  waits about 210 cycles for the QPP verdict before its first write, so a
  K = 40 job takes about 213 cycles against a charge of 22. In table mode at
  read latencies above about 64 cycles, client 3's read buffer of 32 beats
  stretches the encode phase.
* A combining HARQ job pays one more lap of tf_rr to read its HARQ input, and
  a lap of a small block is still at least 64 windows.
* The scheduler's progress proof (`sch_progress`) is unbounded only on a
  reduced harness of two queues and one engine with two slots, weights 1 and
  2, a quantum of 32, jobs of K = 0 and a correction clamp of 1, and it
  leaves out preemption. Preemption and job ownership are proved to depth 23
  from reset (`sch`). The per-queue wait is proved as a count of decisions,
  and its bound in cycles is worked out from it in doc/scheduler.rst, not
  proved. The window proof of tf_dma is split into the check and the two
  engines, the engines assuming the check's proved result, on two clients
  with 32-byte aligned requests and regions fixed for the run. The DMA's
  response routing and per-client order (tf_dma_read, tf_dma_wbuf) have no
  proof. The write network is proved at the 16 lanes and 16 FIFOs of the
  engine only with 1-bit entries and split into three proofs (ranks,
  columns, FIFO order), each taking the rules of the ones before as given
  (doc/verification.rst). They and their cover took 273 CPU seconds when
  run one at a time by the runner of `make formal`, against about 180 aimed
  at. The stall contract they assume is asserted by `tf_ilv_chk` in
  simulation.
* The queue reset sweeps fail on table loads: the first table burst of
  queue 0 reaches the bus 5 to 8 cycles after reset writes 17 to 20 cycles
  after the first descriptor (`corner_queue_reset_load`, and twice in
  `corner_queue_reset_load_table_behind`), past the 4 cycles that the table
  check of the corner testbench allows, while tf_dma takes about that long
  from a request to its AR. Every reset there ends within 142 cycles, every
  job ends ABORTED and queue 1's jobs match the model.
* A demap job reset 14 to 30 cycles after its descriptor ends ABORTED, but
  read bursts of its queue reach the bus up to 893 cycles after the reset
  write and the reset takes up to 1,057 cycles (`corner_demap_reset`, which
  allows 16 and 500). A 1,024-symbol chunk is one read request of 256 beats,
  and the specification lets tf_dma issue every burst of a request taken
  before the abort, so the test asks more than the specification states.
* The specification says that an aborted job starts no new request "a few
  cycles" after the reset write and gives no figure. The reset sweeps allow
  16 cycles from the write to the last read or write request of the queue on
  the bus, while the table-load check of the corner testbench allows 4.
* M085 survives and is the second waiver, with its reason in
  `tools/mutants/waivers.tsv`: it changes only the values of an idle turn,
  which no output of tf_map shows, and no proof of it is written. M012 and M013 left the table with the word-wide soft
  buffers, whose rows M071 and M072 are killed by `rr_place_seed1` and
  `rr_short`, and `rr_ci_seed1` kills M088 and M089 of the 32-row fill
  windows.
  M008, M015, M018 and M023 are proved equivalent with eqy
  (`tools/mutants/prove.py`). M008 and M015 are hidden only by what a
  neighbour drives, so their proof wrappers constrain that port and the
  neighbour's checker asserts the same rule in every simulation
  (doc/verification.rst). M015 keeps tf_qpp_check out of its proof as a
  black box. M018 is proved on the deficit bank with two queues and 4-bit
  charges, because the refill logic of every queue is the same. M022 is
  proved with a SymbiYosys miter (`tools/mutants/miter.py`) under the
  engine's contract that no result is written before the first result_clear
  after reset, which `tf_eng_result_chk` asserts in simulation. The miter
  carries its own copy of the port lists of the two RAM wrappers, which
  must follow any change to them. M007 is
  killed by a directed case of `top_reg_reset`. M004 is waived with its
  reason in `tools/mutants/waivers.tsv`. M019 was the second waiver and left
  the table with the old tf_out sequencer. The draw of the first 30 rows was not stratified and gave 23 rows
  in control logic and 7 in datapath, not half and half. The new units' rows
  (M031 to M038) name unit tests, and M036 left the table because it does not
  build.
* With the AXI4-Lite write snoop of `tf_tb_corner` planted to see no
  writes (in a copy), `corner_soft_reset_status` fails with a message: its
  first soft reset round reports STATUS busy after the 20,000 cycles that a
  round may take, and the cycle watchdog of the test (50,000 cycles, about
  twice the 22,398 of a passing run) ends it with FAIL after 107 CPU
  seconds. Every AXI4-Lite handshake of the top-level testbench gives up
  with an ERROR after 20,000 cycles, and so do the waits of the global
  reset, latency, DR-10 and HARQ-preempt tests after their own bounds, and
  every top-level test has a cycle watchdog sized to it (doc/verification.rst).
  The sizes were set from the run of the table below, and after that only six
  of the tests were run again with them.
* `top_failing_tenant_reset` passes both with the charge of failed jobs kept
  and with the earlier refund of their whole charge: queue 0 took 15.31% and
  13.04% of the occupied engine cycles over 50,000 cycles (seed 1), both
  inside its bound. A queue that is reset after each decode spends most of the
  run idle in its reset and fetch, so the refund does not show, and only
  `top_failing_tenant_window` and the unit tests of tf_sch catch it.
* M039, M040, M041, M047, M056, M064, M091, M095, M096 and M101 are proved with miters
  (doc/verification.rst). The proofs of M039 and M041 rest on the rule that
  tf_dmp_job gets read beats and demapper groups only while it holds a job
  past its setup, which `a_rd_beat_in_job` and `a_out_in_job` assert in
  simulation, though no test resets the block in the middle of a demap
  job. The proofs of M041, M047 and M064 compare an output only with
  its valid, which holds because every reader of those ports takes the
  payload only with the valid. That was checked by reading the readers'
  RTL, and no assertion covers it. Rows M051 to M067 were drawn in datapath
  files only, to bring the table to half datapath, and none of them fell on
  tf_map_llr, tf_dmp_tree or tf_rr_harq. M060 left the table because it does
  not build.
* Rows M068 and M069 (tf_eng_result) are killed by `tf_eng` in a run of
  those two rows alone.
* The DMA testbench never presents W before its AW is accepted, so a fault
  that lets W start early is not caught by it. At the top level the memory
  model holds AWREADY low for up to 16 cycles while it takes W beats, but in
  every top-level run so far the block offered no W beat before its AW was
  accepted, so W ahead of its address has not been exercised.
* The unit testbenches of tf_dmp_job and tf_end_merge, and the rr testbench's
  symbol-input cases, were written with their RTL, and the rr testbench
  stands in a behavioural demapper. The top-level codec tests were written
  from the specification alone.
* Engine cycle counts and the scheduler's order are not modelled in the
  reference model.
