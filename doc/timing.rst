Synthesis and timing
====================

The block runs on one 384 MHz clock (2,604 ps). We synthesize it on ASAP7
with the slang frontend and check setup at the WC corner and hold at the BC
corner in OpenSTA. Two targets do this. ``synth-unit`` runs one unit, and
``synth`` runs the whole design. The RAM wrappers are built with
``TF_ASAP7_MACROS``, so every array above 4,096 bits is tiled onto ASAP7
macros and smaller arrays stay as flops. Inputs arrive 30 % into the cycle and
outputs must leave 30 % before the next edge, as set in
``syn/constraint.sdc``.

The netlist has not been placed. Clocks are ideal, there is no wire load and
no reset tree, so the figures are an early check of logic depth and nothing
more.

Bottom-up synthesis
-------------------

``make synth`` synthesizes the design in partitions. Every module listed in
``SYNTH_PARTS`` of the Makefile is synthesized on its own, once for each
parameter set that occurs in the design, with the other listed modules as
black boxes. The list holds the units under the top, the engine and its large
blocks (the MAP unit, the interleaver, its write network and table banks, the
result buffers and the CRC checker), the demapper lanes, the queue slices and
the two RAM wrappers. ``syn/hier_synth.py`` first elaborates the top with
Yosys and slang, collects the black-box instances and their parameters, and
does the same for every new partition. That gives 39 partitions on the
radix-4 tree and the number of times each occurs. It then runs the flow's
synthesis, netlist load and ``syn/report_timing.tcl`` for every partition,
three at a time
(``SYNTH_JOBS``), and sums cells, area and macros by instance count. The
worst paths of all runs are merged into one list, and each startpoint is
prefixed with its partition. ``build/syn/hier/partitions.txt`` lists every
partition with its instance count, its own figures, the figures with its
black boxes, its worst slacks and the minutes of its synthesis. A netlist that is newer than every source and
was built with the same settings is reused, so a second run repeats only the
timing.

We need the partitions because slang gives every instance a module of its
own, and the flow maps the gates in one ABC pass at the end. A whole engine
therefore went through ABC with eight MAP units, sixteen hard-decision banks
and 64 RAM wrappers each mapped separately, and the run never finished (see
below). Inside a partition the flow still keeps every module above 1,000
NAND2 equivalents as a module of its own (``SYNTH_HIERARCHICAL`` and
``SYNTH_MINIMUM_KEEP_SIZE`` in ``syn/config.mk``), so ABC takes one module at
a time. The flow's size rule stops on a black box without a cost, so
``syn/blackbox_cost.tcl`` gives every black box a cost of zero before
synthesis.

Before the netlist of a partition is loaded, each black-box instance is
renamed after its partition and its parameters are dropped, because a parent
can hold one module with several parameter sets (tf_dma holds three sizes of
``tf_ram_1r1w``). Every black box then gets a stand-in module that holds
only one buffer on each bit of its ports, except the clock and the resets.
``syn/report_timing.tcl`` gives those buffer pins the budgets that
``syn/constraint.sdc`` gives a port. A signal into a black box must arrive
30 % before the edge, and a signal out of one arrives 30 % into the cycle,
with 0 and 20 ps for hold. A path that crosses a black-box boundary is
therefore timed against the port budgets on both sides, in the parent's run
and in the black box's own run. This check is only as good as the budgets.
A path that takes 70 % of the cycle on each side passes both runs, and a
black box whose output comes straight from a register is charged 30 % where
it needs far less. The buffers are added after the synthesis statistics, so
they are not counted in the cells or the area. Reset ports of black boxes
are not timed in the parent, because no reset tree exists yet.

RAM macros
----------

The wrappers ``tf_ram_1rw`` and ``tf_ram_1r1w`` pick their macro from one
table in ``rtl/include/tf_ram_macros.vh``. Single-port arrays go to the
``fakeram`` macros and arrays with a read and a write port to the
``fakeregfile`` macros. The cost of a choice is its number of tiles times
the macro footprint (including the 2 um halo) plus 150 um² for every tile.
The charge stands for the placement site, pin channel and leg of the read mux
that every tile brings. Without it the cheapest footprint often came from many
small macros, and the extrinsic memory alone put 288 macros into each engine.
``make elab-macros`` prints the choice for the sizes below.

.. list-table::
   :header-rows: 1

   * - Array (bits x words)
     - Used for
     - Macros, footprint only
     - Macros, with the tile charge
   * - 17 x 1,120, single port
     - extrinsic memory, 16 per engine
     - 18 fakeram_64x20 (2,556 um²)
     - 5 fakeram7_256x32 (2,845 um²)
   * - 14 x 1,120, single port
     - pi^-1 tables (16) and QPP positions (1) per engine
     - 6 fakeram_512x8 (2,256 um²)
     - the same
   * - 112 x 140, single port
     - pi words, 16 per engine
     - 1 fakeram_256x128 (1,823 um²)
     - the same
   * - 8 x 1,120, single port
     - LLR results, 16 per engine
     - 3 fakeram_512x8 (1,128 um²)
     - the same

For the extrinsic memory the charge costs 289 um² (11 %) per array and saves
13 macros, so an engine drops from 406 to 198 interleaver macros.

Whole-design run
----------------

``make synth SYNTH_JOBS=3`` finished all 39 partitions of the radix-4 tree in
1 h 58 min of wall time on eight cores, which a coverage run and several
testbench builds shared (load 10 to 55), with a peak of 7.3 GB. The slowest
partitions were tf_ilv_net (118 minutes, nearly all in one ABC call), tf_dmp
(68) and tf_rr (64). The table gives one instance of each unit with
everything below it, summed by instance count from
``build/syn/hier/partitions.txt``. Setup is the worst WC slack on a data pin
in the unit's own partitions, and hold the worst BC slack on a data pin
before hold repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um²)
     - Macros
     - WC setup worst (ps)
     - BC hold worst (ps)
   * - tf_eng
     - 4
     - 1,460,166
     - 332,337.5
     - 584
     - +154.8 (tf_ilv_table)
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_dmp
     - 1
     - 458,840
     - 54,497.2
     - 0
     - +539.0 (tf_dmp_metric)
     - +22.3
   * - tf_rr
     - 1
     - 209,957
     - 40,750.9
     - 54
     - +382.7
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_qm
     - 1
     - 108,403
     - 16,193.6
     - 13
     - +319.9
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_dma
     - 1
     - 89,668
     - 23,932.0
     - 115
     - +791.0
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_enc
     - 1
     - 74,212
     - 24,092.5
     - 60
     - +493.3
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_sch
     - 1
     - 66,856
     - 9,599.7
     - 17
     - +581.1
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_out
     - 1
     - 31,301
     - 6,232.8
     - 8
     - +658.5
     - -30.0 (macro pins of its RAM wrappers)
   * - tf_top, own logic
     - 1
     - 29,302
     - 3,890.5
     - 0
     - +1,041.6
     - +20.0
   * - whole design
     - 1
     - 6,909,203
     - 1,508,539.1
     - 2,603
     - +154.8
     - -30.0

No data path fails setup at 384 MHz. The worst setup path runs in
tf_ilv_table, from its ``entry_hit`` register through the merge of a table
entry into the write data of a pi word RAM, which must arrive 30 % before the
edge at the black-box budget. The four engines hold 88 % of the area, and
one engine is within the 396,000 um² of DR-R4-4. The 2,603 macros are 384
fakeram7_128x64, 384 fakeram7_256x32, 128 fakeram_256x64, 800 fakeram_512x8,
217 fakeregfile_128x64, 582 fakeregfile_32x46 and 108 fakeregfile_64x64.

With the radix-2 MAP units of release 1.0 the same target gave 3,959,389
cells, 1,082,116.5 um², 1,787 macros and +236.1 ps in 37 partitions. The
engine grew from 226,548.6 to 332,337.5 um², and tf_out gained its ring of
eight macros.

Every data pin that fails hold (4,784 endpoints, the worst at -30.0 ps) is
a macro pin inside a RAM wrapper partition, fed from the
wrapper's port. The macros' hold time of 50 ps exceeds the 20 ps minimum
input delay of the port budget, with no logic between port and pin. In the
design the pin is driven by a flop of the parent, so the real margin is that
flop's clock-to-output delay and wire less 50 ps, which hold repair fixes
with buffers. Every partition without macros meets hold. No exception was
written for these endpoints.

The asynchronous reset pins of the top partition fail recovery by up to
17,337.9 ps (3,287 endpoints). They all hang on the output of the unit reset
synchronizer in tf_top, one net with no buffer tree before placement, whose
load alone gives an arrival of 14.9 ns. The reset tree built with placement
removes that, so the figure is not a timing result of the RTL, and no
exception was written for it. Removal fails by 5.8 ps on 157 reset pins, for
the reason given under Unit results.

The engine's ABC problems came from the flow more than from the RTL. slang
gives every instance a module of its own, so a whole engine went to ABC
with eight MAP units, sixteen hard-decision banks and 64 RAM wrappers each
mapped separately, and the final ABC pass was stopped unfinished after 54
minutes. The earlier
``synth-top`` target, which read the engine as a black box, also kept every
module, because the flow's size rule stops on a black box without a cost. In
tf_dma that sends 149 modules to ABC one by one, at a few a minute on the
loaded machine. ``syn/blackbox_cost.tcl`` removes that. The largest
single ABC input seen was tf_eng_result's own logic, 46,052 gates (its
eight 256-bit masks and merges), which took about 6 of its 9 minutes in a
first run.

Unit results
------------

Every figure below comes from synthesis only, before placement, and was
measured with the target named in its row, run with ``NUM_CORES=2`` and
``TMPDIR=/tmp`` (ABC hangs in a long temporary path). All rows are of this
tree except tf_rr, whose row predates the rule in ``tf_rr_job`` that stops
requests after a fault. A unit without a file list of its own is given one in
``UNIT_FILE_LIST``. For tf_ilv that is ``rtl/common.f`` followed by its five
files (``tf_ilv_net.v``, ``tf_ilv_qpp.v``, ``tf_ilv_table.v``,
``tf_ilv_load.v`` and ``tf_ilv.v``). The cell count comes from the synthesis
statistics (``syn/unit_stats.py``) and includes the macros. Setup is the
worst WC slack on any endpoint and hold the worst BC slack on data pins
(flop D pins, macro pins and outputs) before hold repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Target
     - Cells
     - Area (um²)
     - Macros
     - WC setup worst (ps)
     - BC hold worst (ps)
   * - tf_sch
     - ``make synth-unit UNIT=tf_sch``
     - 66,968
     - 9,623.5
     - 17 fakeregfile_32x46
     - +616.9
     - -1.0 (715 macro write-data pins)
   * - tf_qm
     - ``make synth-unit UNIT=tf_qm``
     - 107,917
     - 16,171.4
     - 1 fakeregfile_128x64, 12 fakeregfile_32x46
     - +702.0
     - +0.8
   * - tf_qm_queue
     - ``make synth-unit UNIT=tf_qm_queue UNIT_FILE_LIST="rtl/common.f
       rtl/qm.f"``
     - 2,951
     - 399.2
     - none
     - +654.9
     - +19.2
   * - tf_dmp_job
     - ``make synth-unit UNIT=tf_dmp_job UNIT_FILE_LIST="rtl/common.f
       rtl/dmp.f"``
     - 14,123
     - 1,790.0
     - none
     - +887.4
     - +22.9
   * - tf_rr_job
     - ``make synth-unit UNIT=tf_rr_job UNIT_FILE_LIST="rtl/common.f
       rtl/rr.f"``
     - 8,983
     - 1,116.7
     - none
     - +748.6
     - +14.0
   * - tf_itc
     - ``make synth-unit UNIT=tf_itc UNIT_FILE_LIST="rtl/common.f
       rtl/eng.f"``
     - 2,656
     - 327.9
     - none
     - +374.7
     - +14.1
   * - tf_rr, with ``tf_rr_job`` before its fault rule
     - ``make synth-unit UNIT=tf_rr``
     - 209,567
     - 40,711
     - 54 fakeregfile_128x64
     - +382.7
     - +1.3
   * - tf_ilv
     - ``make synth-unit UNIT=tf_ilv UNIT_FILE_LIST=<list above>``
     - not finished
     -
     - 198 (``make elab-macros``, before the stall in the start cycle)
     -
     -

No setup path fails at 384 MHz in the units that were run. The worst paths
and the figures before this release's changes are listed below. A port path
is timed against the 30 % budgets at both ends, so most of these are limited
by the budgets rather than by their logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst WC setup path
     - Before
   * - tf_sch
     - ``cmd_ready`` to ``sch_job_valid`` (port to port). The worst path
       between registers runs from ``charge_valid`` of ``tf_sch_charge`` into
       ``deficit_flat`` of ``tf_sch_deficit`` (+641.1 ps).
     - +581.1 ps, 66,856 cells, 9,599.7 um² in the whole-design run
   * - tf_qm
     - ``end_valid`` through the completion writer's abort choice to the read
       address of the head store, the refill read behind an abort
     - +354.3 ps, 108,119 cells, 16,398 um²
   * - tf_qm_queue
     - ``read_offset`` to ``qm_tenant_read`` (register read, port to port)
     - not run on its own
   * - tf_dmp_job
     - ``dma_rd_req_ready`` to the read address register ``rd_addr``
     - not run on its own
   * - tf_rr_job
     - ``cmd_cancel`` to ``job_start`` (port to port)
     - +596.2 ps, 8,425 cells, 1,053 um² (``doc/rate_recovery.rst``)
   * - tf_itc
     - ``crc_data`` through the CRC of ``tf_itc_crc`` to ``crc_pass``
     - +279.3 ps, 2,630 cells, 321.9 um² in the engine run
   * - tf_rr
     - ``rr_rd_ready``, which ``tf_rr_fill`` forms from ``fill_remaining``
       (register to output). The worst path between registers runs from the
       job geometry into ``want_count`` of ``tf_rr_window`` (+630.1 ps), and
       the worst hold path from the write words of the fill's stage c to the
       data pins of the banks.
     - not run again

The only data pins that fail hold are in tf_sch. They are the write-data
pins of its slot-job register file, driven straight from the ``cmd_job``
flops, whose clock-to-output delay at BC falls 1 ps short of the 50 ps hold
time of the macro. Hold repair will add a buffer on each, so no RTL change
was made and no exception was written. The same kind of path in tf_qm, from
the job descriptor flops of ``tf_qm_fetch`` to the head store, passes by
0.8 ps.

tf_dma, tf_out, tf_enc, tf_dmp, tf_map and the top with the engine as a black
box were not run on their own on this tree, and the whole-design run above
gives their figures as partitions. That run predates this release's changes
to the scheduler, the queue manager, the demap and rate-recovery job units
and the interleaver. tf_ilv and its write network were not synthesized again
after the stall in the start cycle was added, because tf_ilv_net alone took
118 minutes. Older
figures for some units, from earlier RTL, are in their own documents
(``doc/demapper.rst``, ``doc/encoder.rst``, ``doc/rate_recovery.rst`` and
``doc/map.rst``), and an earlier run of the whole unit, flattened, gave
+1,102.6 ps for tf_dma. They all had positive setup slack.

``syn/report_timing.tcl`` lists the data pins (path group ``core_clock``) and
the asynchronous set and reset pins (path group ``asynchronous``) apart, with
every failing endpoint of each. Removal fails by 5.8 ps on 711 reset pins in
tf_qm, 86 in tf_qm_queue, two in tf_dmp_job and one in tf_itc, because the
input delay of 20 ps on the reset input is short of the 25.8 ps removal time
of the flop and no reset tree exists yet. In tf_sch, tf_rr_job and tf_rr they
pass by 3.1 ps. That figure means nothing before the reset tree is built, so
it is left out of the table and no exception is written for it.

Area outliers
-------------

Before its head store was built, tf_qm had 167,907 cells, and 22,544 of its
30,255 flops held waiting jobs: 2,073 in each of the eight head FIFOs (three
descriptors of 516 bits and their pointers) and 5,960 in ``tf_qm_head`` (the
head descriptor and the 744-bit return slot of every queue). The three
descriptors behind each head now share one 32 x 512 register file (see the
queue manager document), which brings the unit to 107,917 cells and 18,551
flops (counted from the DFF cells of ``synth_stat.txt``). The head entry and
the return slot stay in flops, because the scheduler sees all eight heads at
once and loads the whole head word in the cycle of its pop. Moving them too
would save about 10,000 more flops but add a cycle to every dispatch.

tf_rr holds 54 fakeregfile_128x64, 16,913 um² of its 40,711 um². Each of
its two soft buffers has 27 banks of 128 words of 64 bits, and a word holds
eight rows of one column of one stream, so the fill reads and writes whole
words and the drain turns them into rows in a tile of flops (see the rate
recovery document). The byte-wide buffers before took 480 macros with seven
eighths of every word unused, and tf_rr took 154,412 um².

The macros of the rest of the design, counted with the hierarchy kept by the
same elaboration, are 366 per engine (198 interleaver, 72 in the MAP units,
48 fakeram_512x8 for LLR results and 48 fakeram_256x64 in the slot banks),
103 in tf_dma (98 fakeregfile_32x46, 5 fakeregfile_128x64), 17 in tf_sch and
one in tf_qm. These counts predate the move of the engine's hard decisions
onto macros, which adds 16 fakeregfile_64x64 to every engine.

tf_ilv
------

The interleaver's write network ``tf_ilv_net`` was slow in ABC. Each bank
has a FIFO of 32 entries of 38 bits, and any of the eight lanes could write
any entry, so every entry had its own eight-way priority multiplexer and
eight slot compares. That is 9,728 flops behind 77,776 multiplexers per
network in a generic ``synth -noabc`` of the module at the engine's
parameters, 97,286 generic cells in all, with a chain of eight multiplexers
in front of every flop.

The entries of one cycle always take consecutive slots, so the FIFO is now
written as eight interleaved columns, and each column takes at most one entry
per cycle from one lane multiplexer. The same generic run gives 61,606 cells
(29,136 multiplexers), and the write path from ``stall`` to an entry no
longer runs through a chain of eight multiplexers. Behaviour at the ports is unchanged. A
lockstep simulation of the old and the new module at four parameter sets
(the engine's, the table loader's, the formal harness's and an odd one)
compared every output for 200,000 random cycles with 1.5 million entries, and
``tf_ilv`` and ``ilv_formal`` pass.

Radix-4 MAP unit
----------------

The MAP unit now takes two trellis steps per cycle. Its recursion loop,
tf_map_acs, does the compare of the first step of a pair with its correction
lookup in stage 1 and the compare of the second step with both corrections in
stage 2, and the loop stages were timed on the synthesized netlist of
``make synth-unit UNIT=tf_map_acs UNIT_FILE_LIST="rtl/common.f rtl/map.f"``
with OpenSTA, reading the register-to-register paths.

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup slack
     - area
     - cells
   * - tf_map_acs, loop stage 1
     - +1,345 ps
     - 2,358.7 um² for the array
     - 19,681
   * - tf_map_acs, loop stage 2
     - +1,154 ps
     -
     -
   * - tf_map (``make synth-unit UNIT=tf_map``)
     - +1,106.5 ps
     - 16,798.0 um², budget 23,600 um²
     - 110,384

The radix-2 array of release 1.0, synthesized the same way, had 9,431 cells
and 1,147 um², so the radix-4 array is about twice its size. The tf_map
row is of the unit with its branch inputs and window buffer in
tf_map_buffer. At BC the worst hold slack of tf_map is -30.0 ps on 507 macro
write-data pins before hold repair, as in the other units with macros.

The whole radix-4 unit has 110,384 cells, and ``make pnr`` lays it out in
parts (see Layout below). The figures below are of an earlier layout of the
forward loop alone, the row ``tf_map_acs_alpha`` of the table, made with
the per-unit configuration that ``syn/pnr/config.mk`` replaced (the same
30 % utilization and 0.50 density, pins on M4 and M5 only, no hold margin)
by ``make pnr UNIT=tf_map_acs UNIT_FILE_LIST="rtl/common.f rtl/map.f"`` on
the same RTL of tf_map_acs. That row has not been run again with the
present configuration. The worst path of the run
is the port path from ``code`` to ``metrics`` under its input budget. The
worst register-to-register path is loop stage 2 (``g_second[8].larger0`` to
``metrics[123]``) with +814.1 ps at WC, so the loop that sets the clock of the
MAP unit meets 384 MHz after routing with about a third of the cycle to spare.

.. list-table::
   :header-rows: 1

   * - figure
     - WC
     - BC
   * - setup WNS, all paths
     - +53.5 ps
     - +709.9 ps
   * - setup WNS, register to register
     - +814.1 ps
     -
   * - hold WNS
     - +60.1 ps
     - +36.8 ps
   * - setup and hold TNS
     - 0
     - 0
   * - power
     - 17.0 mW
     - 27.5 mW

The core is 8,112.9 um² at 30.9 % utilization with 21,620 cells and no
macro, and the router left no DRC violation. Detailed routing peaked at
7.8 GB of memory, and the flow from the global route took 1 h 12 min on
four threads.

Radix-4 engine
--------------

The engine with its radix-4 MAP units was run in its own 17 partitions, one
at a time, with the rest of the design left out:

.. code-block:: text

   make synth SYNTH_JOBS=1 SYNTH_ONLY="tf_eng tf_ilv tf_itc tf_eng_result
     tf_map tf_ilv_net tf_ilv_net_1 tf_ilv_table tf_ram_1rw tf_ram_1rw_1
     tf_ram_1rw_2 tf_ram_1rw_3 tf_ram_1rw_4 tf_ram_1r1w_11 tf_ram_1r1w_12
     tf_ram_1r1w_13 tf_ram_1r1w_14"

The partition names are those that ``syn/hier_synth.py --list`` prints for
this tree. tf_ilv_net is the 16-lane write network of tf_ilv, and
tf_ilv_net_1 the 8-lane inverse network of the table loader (tf_ilv_load).
The script still
elaborates the whole design, and it sums every partition whose black boxes
have all finished, so the tf_eng row of ``build/syn/hier/partitions.txt``
holds one whole engine. The target then exits with an error, because the
other partitions were not run and there is no whole-design figure. The run
took 74 minutes of wall time with one core per partition on a shared
machine, with a peak of 1.6 GB. tf_ilv_net alone took 57 minutes, nearly all
of it in one ABC call on 387,663 gates.

The whole-design run above repeats these partitions on the committed tree
and gives 1,460,166 cells and 332,337.5 um² for one engine. The table below
is of the engine-only run and gives every part of one engine with the
instances it has there.
Cells, area and macros are those of all its instances together, and setup
and hold are the worst slack on a data pin in its own partitions.

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells
     - Area (um²)
     - Macros
     - WC setup worst (ps)
     - BC hold worst (ps)
   * - tf_map with its RAMs
     - 8
     - 885,432
     - 134,495.2
     - 128
     - +806.7
     - -30.0 (macro pins)
   * - tf_ilv with its RAMs
     - 1
     - 492,463
     - 139,959.0
     - 264
     - +154.8 (tf_ilv_table)
     - -30.0 (macro pins)
   * - of which tf_ilv_net (16 lanes)
     - 1
     - 313,139
     - 38,800.0
     - 0
     - +621.7
     - +50.1
   * - of which tf_ilv_table with its RAMs
     - 8
     - 110,080
     - 57,604.8
     - 160
     - +154.8
     - -30.0 (macro pins)
   * - slot banks (tf_ram_1rw, 192 x 70)
     - 32
     - 20,000
     - 36,480.0
     - 96
     - +1,541.2
     - -30.0 (macro pins)
   * - tf_eng_result with its RAMs
     - 1
     - 22,616
     - 16,499.8
     - 96
     - +458.3
     - -30.0 (macro pins)
   * - tf_itc
     - 1
     - 2,630
     - 321.9
     - 0
     - +279.3
     - +22.3
   * - tf_eng, own logic
     - 1
     - 37,340
     - 4,636.0
     - 0
     - +682.0
     - +15.7
   * - one engine
     -
     - 1,460,481
     - 332,392.0
     - 584
     - +154.8
     - -30.0

One engine takes 332,392.0 um² against the budget of 396,000 um² of
DR-R4-4, and one MAP unit 16,811.9 um² in its partition against 23,600 um².
The radix-2 engine of the whole-design run above had 226,548.6 um², so the
radix-4 engine is 1.47 times its size. The MAP units and the interleaver
take about 40 % of it each. tf_ilv_net alone has 28,704 flops (its 16 banks
of 48 entries of 37 bits and their pointers) and 12 % of the engine area.

The 584 macros are 200 fakeram_512x8, 112 fakeregfile_32x46, 96
fakeram7_128x64, 96 fakeram7_256x32, 32 fakeram_256x64, 32
fakeregfile_128x64 and 16 fakeregfile_64x64.

No data path of the engine fails setup at 384 MHz. The worst is the same
path as in the radix-2 run, from ``entry_hit`` in tf_ilv_table through the
merge of a table entry into the write data of a pi word RAM, timed against
the black-box budget (+154.8 ps, against +236.1 ps before). The tf_map
partition has +806.7 ps, from ``stall`` to the read enable of the boundary
RAM under the same budget, where ``make synth-unit UNIT=tf_map`` with the
RAMs inside gives +1,106.5 ps. Every data pin that fails hold (1,126
endpoints, the worst at -30.0 ps) is a macro pin inside a RAM wrapper
partition, fed from the wrapper's port, as in the whole-design run, and the
partitions without macros meet hold with +10.0 ps or more. Removal fails by
5.8 ps on four set pins (one in tf_map, two in tf_eng, one in tf_itc), for
the reason given under Unit results.

Layout
------

``make pnr`` lays out the design unit by unit, because the whole design has
about 6.9 million cells and one engine 1.46 million, far past the 40,000 at
which the requirements allow it. Every row of ``syn/pnr/units.tsv`` is one
layout of the stock flow, from synthesis through placement, clock tree,
routing and the final report, at the WC and BC corners. Every row reads the
same ``syn/pnr/config.mk`` (which includes the synthesis settings of
``syn/config.mk``) and the same ``syn/constraint.sdc``. ``make pnr
UNIT=<unit>`` runs one row. Without ``UNIT`` the target first checks with
``syn/pnr_units.py`` that the table has exactly one row for every parameter
set of every module it names, as the design instantiates them, then runs all
rows (``PNR_JOBS`` at a time, ``PNR_CORES`` threads each) and prints one
table. It fails unless every unit met.

A module named in the table is laid out on its own, and it is cut out of
every other unit. ``syn/pnr/cut.tcl`` runs in the flow's synthesis. It turns
every instance of a cut module into ports of the unit (``expose -evert``),
so each connection to the child gets the port budgets of the SDC, both the
maximum and the minimum delay, as it would at the ports of a whole unit. A
port bit that only passes a net from one cut or port to another holds no
logic of the unit, so it is dropped, and so is an input that then drives
nothing. Such a net is a wire of the level above. Each side of it is held
only to 70 % of the cycle, so the wire and the two sides together are timed
in no layout. The clock port is always kept.

The table names the units under the top, the engine's MAP unit, its ACS
arrays and LLR stage, the interleaver with its write networks and table
banks, the result buffers and the CRC checker, the DMA read and write sides,
the demapper lanes and trees, the encoder core, the queue slices and head
store, the scheduler's deficit store, the parts of the load path tf_rr, and
the two RAM wrappers, one row for each of their 21 sizes. tf_top, tf_eng,
tf_map and the other parents are laid out with their children cut, so their
own logic has a row too. Every unit is below 40,000 cells but three.
tf_rr_fill (about 114,000 generic cells of its own, mostly multiplexers) and
tf_sch (about 61,000) have no size parameter and are laid out whole. The
interleaver's 16-lane write network ``tf_ilv_net`` has 313,139 cells at the
engine's parameters and is laid out at a reduced size, with 2 of its 16
banks and every other parameter unchanged. Each bank is the same logic, so
every path of one bank is in the layout, but the AND of the sixteen bank
room flags that gives ``net_room`` shrinks to two inputs, and the lane
inputs reach two banks instead of sixteen.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``CORE_UTILIZATION``
     - 30 %, or a die side given in the row
   * - die side
     - for a unit with thousands of ports at its cuts, from the room its pins
       need (about 18 pins per um of edge on two layers, 2 tracks apart), and
       for every RAM wrapper with macros, from the macro area at 30 % and at
       least 60 um, because the macros are up to 42 um tall
   * - ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 1, 2 um
   * - ``PLACE_DENSITY``
     - 0.50
   * - ``TNS_END_PERCENT``
     - 100 (repair works on every failing endpoint)
   * - ``MACRO_PLACE_HALO``
     - 2 um on each side
   * - pin layers
     - M4 and M6 on the left and right edges, M5 and M7 on the top and bottom
   * - corners
     - WC and BC, each timed for setup and hold, and ``CORNER = WC`` for
       the steps that take one corner
   * - clock
     - 2,604 ps, inputs at 30 % of the cycle, outputs 30 % before the edge,
       minimum delays 20 ps and 0

The port budgets of ``syn/constraint.sdc`` refer to the clock pin of one
flop of the unit (``-reference_pin``). The neighbouring units hang on the
same clock tree, so a port launches behind the same tree latency as the
unit's own flops. Against the ideal edge, every input of the MAP unit failed
hold by up to 426 ps once its clock tree was built. Before the tree exists
the reference adds nothing.

Each run ends with ``syn/pnr_report.py``, which prints one table from the
run's own files into ``build/pnr/<unit>/summary.txt``. The stock final
report gives the worst slack over both corners only, so the script times
each corner again with openroad from ``6_final.odb``, ``6_final.sdc`` and
``6_final.spef``, with the libraries that the flow read for that corner
(``6_report.log``), and checks that the worst of the two equals the flow's
own final figure. It counts the signal nets with two or more pins and no
wire. The verdict is met only with setup and hold slack of at least 0 at WC
and at BC, no router DRC violation and no unrouted net. A missing report,
file or figure, corners other than WC and BC, a slack that is not a number,
or a unit without flops or outputs makes the script fail with a message that
names it. A unit whose row, cuts or flow settings changed starts again from
synthesis.

.. list-table::
   :header-rows: 1

   * - Row
     - Meaning
     - Source
   * - setup WNS, TNS
     - worst slack and sum of negative slacks of the setup checks, per corner
     - openroad on the final database and parasitics
   * - hold WNS, TNS
     - the same for hold, after the flow's hold repair
     - openroad on the final database and parasitics
   * - power
     - total power of each corner at the flow's default switching activity,
       so only a rough figure
     - ``report_power`` section of ``6_finish.rpt``
   * - router DRC count
     - violations left after detailed routing
     - ``detailedroute__route__drc_errors`` in ``5_2_route.json``
   * - unrouted nets
     - signal nets with two or more pins and no wire
     - openroad on the final database
   * - core area
     - area inside the core boundary
     - ``6_report.json``
   * - utilization
     - cell and macro area over core area
     - ``6_report.json``
   * - standard cells
     - every standard cell, with tap cells and the clock and repair buffers,
       without fill
     - ``6_report.json``
   * - macros
     - macro instances
     - ``6_report.json``

The units below finished a layout, with the hold-repair margin and buffer limit that each run used. The others did not finish one: tf_ram_1rw_192x70, tf_ram_1r1w_257x128, tf_ram_1r1w_744x8, tf_rr, tf_dma, tf_rr_harq, tf_rr_drain, tf_rr_window, tf_rr_fold, tf_rr_symbols, tf_rr_job, tf_map, tf_dmp, tf_rr_route, tf_eng_result, tf_map_acs_alpha, tf_ilv_table, tf_map_llr, tf_eng, tf_dmp_tree, tf_dma_read, tf_out, tf_sch_deficit, tf_rr_tile, tf_enc_core, tf_qm_head, tf_top, tf_qm, tf_enc, tf_ilv_net_8, tf_ilv, tf_dma_write, tf_ilv_net_16, tf_sch, tf_rr_fill.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - DRC
     - Cells, macros
     - Core (um²)
     - Hold repair
     - Verdict
   * - tf_ram_1rw_8x560
     - +1,481.2, +1,546.7
     - +68.7, +17.5
     - 0
     - 671, 2
     - 3,111.6
     - 20 ps
     - met
   * - tf_ram_1rw_14x560
     - +1,478.9, +1,543.1
     - +66.7, +16.6
     - 0
     - 581, 4
     - 2,369.8
     - 20 ps
     - met
   * - tf_ram_1r1w_32x19_forced
     - +1,452.6, +1,550.3
     - +61.3, +20.0
     - 0
     - 959, 1
     - 3,111.6
     - 20 ps
     - met
   * - tf_ram_1r1w_44x128
     - +1,390.9, +1,555.9
     - +49.5, +8.8
     - 0
     - 1,010, 1
     - 3,111.6
     - 10 ps
     - met
   * - tf_ram_1rw_17x560
     - +1,443.9, +1,523.4
     - +68.1, +15.1
     - 0
     - 786, 3
     - 3,544.4
     - 20 ps
     - met
   * - tf_ram_1r1w_54x32_forced
     - +1,424.5, +1,549.0
     - +49.4, +9.1
     - 0
     - 1,066, 1
     - 3,111.6
     - 10 ps
     - met
   * - tf_ram_1rw_56x140
     - +1,313.5, +1,551.7
     - +49.5, +8.8
     - 0
     - 920, 1
     - 2,428.0
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_64x128
     - +1,397.8, +1,553.2
     - +49.6, +9.0
     - 0
     - 1,318, 1
     - 4,325.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_64x140
     - +1,354.7, +1,546.9
     - +48.2, +15.8
     - 0
     - 1,521, 2
     - 4,325.9
     - 20 ps
     - met
   * - tf_ram_1r1w_64x256
     - +1,231.1, +1,547.6
     - +40.2, +19.0
     - 0
     - 1,905, 2
     - 7,353.4
     - 20 ps
     - met
   * - tf_ram_1r1w_208x74
     - +1,180.9, +1,506.3
     - +44.1, +6.9
     - 0
     - 3,172, 4
     - 7,353.4
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_208x32
     - +1,210.8, +1,534.9
     - +22.2, +11.4
     - 0
     - 2,431, 5
     - 3,111.6
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_256x35
     - +1,099.1, +1,464.9
     - +57.0, +10.2
     - 0
     - 3,919, 4
     - 4,325.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_256x36
     - +1,099.1, +1,464.9
     - +57.0, +10.2
     - 0
     - 3,919, 4
     - 4,325.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_257x32
     - +1,232.4, +1,539.0
     - +46.3, +11.4
     - 0
     - 3,185, 6
     - 4,325.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_288x32
     - +1,210.7, +1,546.4
     - +23.1, +10.0
     - 0
     - 2,828, 7
     - 4,325.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_512x32
     - +1,095.6, +1,416.8
     - +44.3, +10.1
     - 0
     - 6,121, 12
     - 7,353.4
     - 10 ps, 100 %
     - met
   * - tf_rr_pack
     - +174.0, +640.8
     - +32.0, +22.5
     - 0
     - 5,510, 0
     - 1,925.0
     - 10 ps, 100 %
     - met
   * - tf_rr_align
     - +473.5, +781.4
     - +35.7, +21.4
     - 0
     - 7,500, 0
     - 2,648.3
     - 10 ps, 100 %
     - met
   * - tf_itc
     - +78.6, +969.2
     - +21.2, +26.9
     - 0
     - 3,158, 0
     - 1,077.9
     - 10 ps, 100 %
     - met
   * - tf_ram_1r1w_20x128
     - +727.7, +1,274.3
     - +78.1, +45.5
     - 0
     - 14,379, 0
     - 6,443.4
     - 10 ps, 100 %
     - met
   * - tf_qm_queue
     - +360.4, +739.9
     - +25.8, +22.6
     - 0
     - 4,343, 0
     - 1,316.8
     - 10 ps, 100 %
     - met
   * - tf_map_acs_beta
     - +58.0, +669.5
     - +55.9, +33.1
     - 0
     - 26,464, 0
     - 9,829.5
     - 20 ps
     - met
   * - tf_dmp_metric
     - +326.3, +1,140.2
     - +72.1, +41.3
     - 0
     - 27,746, 0
     - 11,397.3
     - 0 ps
     - met


What was not run
----------------

The engine synthesized whole, as one unit, has no figure, and the
whole-design run above takes it in partitions instead. An earlier whole-engine run (``make synth-unit UNIT=tf_eng
UNIT_FILE_LIST="rtl/common.f rtl/eng.f"``) reached the final ABC pass after
23 minutes and was stopped after 77 minutes with 33 modules mapped. ABC spent about 11 minutes on
``tf_eng_result``, which then kept both hard-decision copies in 17,920 flops
behind wide read multiplexers, and up to 8 minutes on each interleaver module
(the largest, the write network, had 112,632 gates when given to ABC).

The hard decisions then sat in sixteen ``tf_ram_1r1w`` banks of 6 x 256
bits. Each was below the wrappers' 4,096-bit macro threshold and was built
from flops (24,576 bits in all), and ``tf_eng_result`` alone had 186,138 cells
and 34,466.4 um². Its banks now hold 19 words of 64 bits and are put on one
fakeregfile_64x64 each with ``FORCE_MACRO`` (see the engine document). The
run below took about 5 minutes of synthesis on the shared machine. Flops are
the DFF cells of ``synth_stat.txt``. Of the 2,249, 1,040 are the held read
data of the sixteen hard-decision macro wrappers and 176 those of the LLR
wrappers, so the hard decisions take 2,073.

.. list-table::
   :header-rows: 1

   * - tf_eng_result
     - figure
   * - target
     - ``make synth-unit UNIT=tf_eng_result UNIT_FILE_LIST="rtl/common.f
       rtl/eng.f"``
   * - cells
     - 19,375
   * - area
     - 14,383.7 um²
   * - flops
     - 2,249
   * - macros
     - 16 fakeregfile_64x64 (hard decisions), 48 fakeram_512x8 (LLRs)
   * - WC setup worst slack
     - +857.5 ps (result_valid to result_idle)
   * - BC hold worst slack, before hold repair
     - -30.0 ps, 384 endpoints, all write data pins of the LLR macros fed
       from ``result_llr``

The tf_rr unit run took about 55 minutes on a machine with a load of about
25.

The units of ``make pnr`` that did not finish a layout are listed under
Layout above.
