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

Hierarchical synthesis
----------------------

Synthesis keeps every module above 1,000 NAND2 equivalents as a module of its
own (``SYNTH_HIERARCHICAL`` and ``SYNTH_MINIMUM_KEEP_SIZE`` in
``syn/config.mk``) and flattens the smaller ones into their parents. We need
this because the gates are always mapped by one ABC pass at the end of the
flow. The ``-noabc`` option removes ABC from the coarse ``synth`` step only.
On a flattened engine that last pass was still running after 40 minutes.
With the hierarchy kept it maps one module at a time, and a module too large
for it shows up by name in the log. The
slang frontend gives every instance a module of its own, so the eight MAP units
of an engine are still mapped eight times.

``synth`` first runs the engine alone, then runs the top with ``tf_eng`` as a
black box, so the four engines are mapped once. The flow's size rule cannot
price a black box, so the top run keeps every module. Before the top netlist
is loaded for timing, an empty ``tf_eng`` with the engine's ports is added to
it. A path that enters or leaves an engine is therefore timed only in the
engine run, against the port budgets, and the top run reports no path through
an engine. ``syn/unit_stats.py`` adds the engine's statistics to the top's,
once for each engine instance.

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

Unit results
------------

The figures in this section were measured before synthesis kept the
hierarchy and before the tile charge, with the whole unit flattened and the
macro of least footprint. The tf_ilv row therefore still shows the 288
fakeram_64x20 of the extrinsic memory. Every figure was measured with
``NUM_CORES=2 make synth-unit UNIT=<unit> UNIT_FILE_LIST=<lists>``, with the
lists given in the table. A unit whose own
list does not hold the shared RAM and FIFO files gets ``rtl/common.f`` added.
``tf_ilv`` and ``tf_itc`` have no list of their own, so a list was written
for each that names ``rtl/common.f`` and the unit's files (``rtl/eng/tf_ilv_net.v``,
``tf_ilv_qpp.v``, ``tf_ilv_load.v`` and ``tf_ilv.v`` for the interleaver,
``rtl/eng/tf_itc_crc.v`` and ``tf_itc.v`` for the iteration control).

.. list-table::
   :header-rows: 1

   * - Unit
     - File lists
     - Cells
     - Area (um²)
     - Macros
     - WC setup worst (ps)
     - Failing setup endpoints
     - BC hold worst (ps)
   * - tf_dma
     - ``rtl/dma.f rtl/common.f``
     - 78,343
     - 22,323
     - 98 fakeregfile_32x46, 5 fakeregfile_128x64
     - +1,102.6
     - 0
     - -30.0 (2,304 endpoints)
   * - tf_qm
     - ``rtl/qm.f rtl/common.f``
     - 108,119 (167,907 with the head FIFOs in flops)
     - 16,398 (23,537)
     - 1 fakeregfile_128x64, 12 fakeregfile_32x46
     - +354.3 (+869.3)
     - 0
     - not measured (-1.6, 32 endpoints)
   * - tf_ilv
     - ``rtl/common.f`` and the four ``tf_ilv`` files
     - 328,208
     - 97,113
     - 288 fakeram_64x20, 102 fakeram_512x8, 16 fakeram_256x128
     - +661.6
     - 0
     - +4.5
   * - tf_itc
     - ``rtl/common.f`` and the two ``tf_itc`` files
     - 2,404
     - 300
     - none
     - +283.4
     - 0
     - +20.5

Total negative slack at WC is zero for every unit. The cell count comes from
the synthesis statistics and includes the macros. The area is the one that
``synth-unit`` writes with the netlist.

Hold is taken before hold repair and counts data pins only (flop D pins, macro
inputs and outputs). The asynchronous set and reset pins fail removal by
5.8 ps in every unit (36 pins in tf_dma, 711 in tf_qm, one in tf_ilv and one
in tf_itc). That figure is meaningless before the reset tree is built, so it
is left out of the table.

The summary that ``synth-unit`` prints lists at most 50 paths per path group
and mixes the reset pins with the data pins, so its count of failing
endpoints can be too low or too high. The endpoint counts, the hold worst on
data pins and the register-to-register figures below were therefore taken
from the same netlist by a second OpenSTA pass that lists every endpoint with
the same corners and constraints. The setup worst slacks agree with the
target's summary.

In the path tables, the bits of one bus that share a path are given as one
row under the worst bit.

Area outliers
-------------

tf_qm has more cells than any unit but tf_ilv, and most of them hold jobs
that wait for the scheduler. A plain ``synth -noabc`` of tf_qm without a
cell library, with every module kept, gives the generic gate counts below.
The mapped run has about 1.9 cells for every generic gate.

.. list-table::
   :header-rows: 1

   * - Module
     - Generic gates
     - What dominates
   * - tf_qm_head and its eight FIFOs
     - 41,642 (50 %)
     - four 516-bit descriptors per queue in flops (16,512 flops), the
       744-bit return slot of every queue (5,952 flops) and the 744-bit head
       multiplexers
   * - tf_qm_regs
     - 24,930 (30 %)
     - the registers of eight queues (160-bit column permutation, four 35-bit
       window addresses and the ring registers of each), their byte merges and
       read multiplexers, and 32 counter HI latches of 32 bits
   * - tf_qm_fetch
     - 12,457 (15 %)
     - fetch sizing per queue and beat assembly
   * - tf_qm_cpl and the rest
     - 4,956 (6 %)
     - completion requests, the record writer, the descriptor check and the
       AXI4-Lite slave

The table above shows the head FIFOs in flops, when 22,500 of the 30,000
flops in tf_qm held waiting jobs. The descriptors behind each queue's head now
share one 32 x 512 register file (see the queue manager document), and only
the head descriptor and the return slot of each queue stay in flops, because
the scheduler sees all eight heads at once. The tf_qm row gives the figures
of ``TMPDIR=/tmp NUM_CORES=2 make synth-unit UNIT=tf_qm
UNIT_FILE_LIST="rtl/qm.f rtl/common.f"`` with the current flow (hierarchy
kept, tile charge) after the change, and in parentheses the same run before
it, except for the hold column, whose old figure is the earlier flattened run.
Cells fell from 167,907 to 108,119 and flops from 30,255 to 18,552 (counted
from the DFF cells of ``synth_stat.txt``). The 12 fakeregfile_32x46 tiles
are the new store, and ``make elab-macros`` now counts 2,149 macros in
tf_top instead of 2,137. The worst setup path is now the refill read behind
an abort (``end_valid`` through the completion request choice to the
store's read address), with 354.3 ps of slack. Hold on data pins was not
measured for this run, because the second OpenSTA pass that lists every
endpoint was not repeated. The register file was split along its functions
(``tf_qm_regs`` and one ``tf_qm_queue`` per queue) and keeps its logic.

tf_ilv had 406 macros per engine, 1,624 for the block. The extrinsic memory
took 288 of them as fakeram_64x20, which the tile charge replaces by 80
fakeram7_256x32. An engine's interleaver now has 198 macros: 80 for the
extrinsic memory, 96 fakeram_512x8 for the pi^-1 tables, 16 fakeram_256x128
for pi and 6 fakeram_512x8 for the QPP positions. ``make elab-macros`` counts
2,065 macros in tf_top against 2,897 before the charge. The split by unit
below was counted from the same elaboration with the hierarchy kept.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Of which
   * - tf_eng, each of four
     - 366
     - 198 interleaver, 72 in the MAP units (5 fakeregfile_64x64 and 4
       fakeregfile_128x64 each), 48 fakeram_512x8 for LLR results, 48
       fakeram_256x64 in the slot banks
   * - tf_rr
     - 480
     - two buffers of 48 banks (8 bits by 562 words), each bank on 5
       fakeregfile_128x64 of which 8 of 64 bits are used
   * - tf_dma
     - 103
     - 98 fakeregfile_32x46, 5 fakeregfile_128x64
   * - tf_sch, tf_qm
     - 17, 1
     - register files

The engines hold 1,464 of the macros, and tf_rr is the next outlier. Its
banks have a read and a write port, and the platform has no narrow register
file, so every 8-bit bank wastes seven eighths of its macros. Fewer macros in
the engines need a change of the memory organization, for example both sets
of a pi^-1 bank in one wider RAM, which the single-port macros only allow if
the loader never writes one set while the other is read.

tf_dma
------

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Logic
   * - ``rd_ready[1]``
     - ``u_read.g_client[1].u_rbuf.rbuf_filled[7]``
     - 1,102.6
     - read advance decode, fill count add and subtract
   * - ``wr_valid[6]``
     - ``u_write.g_client[6].u_wbuf.buffer_unclaimed[5]``
     - 1,175.9
     - store decode, unclaimed count add and subtract
   * - ``rd_ready[3]``
     - ``u_read.g_client[3].u_rbuf.rbuf_beat[11]``
     - 1,205.6
     - read advance decode, beat pointer
   * - ``wr_valid[6]``
     - ``u_write.g_client[6].u_wbuf.wbuf_held[2]``
     - 1,221.7
     - store decode, held count
   * - ``rd_ready[6]``
     - ``u_read.g_client[6].u_rbuf.buffer_free[5]``
     - 1,226.3
     - read advance decode, free count add and subtract

The worst paths all start at a client's ready or valid input and end in the
counters of its buffer. The decode of ``rd_ready`` drives 11 to 15 loads
through one INVx1, which alone costs 200 to 250 ps because no cell is resized
before placement. The worst register-to-register path (``split_remaining`` to
``split_addr`` in ``tf_dma_split``) has 1,596.6 ps of slack.

All 2,304 hold failures are ``wr_data`` and ``wr_strb`` inputs that go
straight to the write data pins of the ``tf_dma_wbuf`` register files. The
input delay of 20 ps is short of the 50 ps hold time of the macro, so the
failure is 30 ps on every bit. Hold repair will buffer these pins, and no RTL
change is needed. Flop hold is met with 22.3 ps to spare.

tf_qm
-----

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Logic
   * - ``sch_return_job[4]``
     - ``sch_return_ready`` (output)
     - 869.3
     - select of ``qm_return_slot_valid`` by queue, input to output
   * - ``dma_queue_busy[6]``
     - ``u_fetch.qm_head[14]``
     - 1,181.7
     - queue idle, fetch head update
   * - ``dma_queue_busy[1]``
     - ``u_regs.g_queue[1].qm_chead[10]``
     - 1,185.9
     - queue idle, completion head update
   * - ``dma_queue_busy[1]``
     - ``u_regs.g_queue[1].qm_dtail[10]``
     - 1,187.3
     - queue idle, descriptor tail update
   * - ``dma_queue_busy[1]``
     - ``u_cpl.cpl_tail[22]``
     - 1,213.0
     - queue idle, completion tail

The only path with less than 1 ns of slack is the combinational ready that
``tf_qm_head`` returns to the scheduler. It costs 172 ps of logic and is
limited by the 30 % input and output budgets at both ends. The worst
register-to-register path (``table_write_handle`` to ``qm_rd_req_addr`` in
``tf_qm_fetch``) has 1,474.2 ps of slack.

The 32 hold failures are the descriptor bits ``u_fetch.qm_s1_desc[191:160]``
that write the ``u_cpl.u_job_table`` register file with no logic in between.
They fail by 1.6 ps with ideal clocks, which hold repair will cover.

tf_ilv
------

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Logic
   * - ``stall``
     - ``u_net.g_bank[2].fifo_entry[28][17]``
     - 661.6
     - write network bank select and FIFO entry write mux
   * - ``stall``
     - ``u_net.g_bank[5].entry_count[5]``
     - 765.5
     - write network FIFO count
   * - ``u_net.g_bank[5].read_pointer[1]``
     - ``g_unit[5].g_copy[0].u_memory`` (``wd_in[10]``)
     - 777.1
     - FIFO read mux into the extrinsic memory write data
   * - ``stall``
     - ``u_net.g_bank[5].write_pointer[4]``
     - 850.8
     - write network FIFO write pointer
   * - ``ilv_decoder``
     - ``ilv_stall_request`` (output)
     - 876.5
     - stall request, input to output

The interleaver is limited by the write network in ``tf_ilv_net``.
``stall`` gates the lane valids, and then each bank counts the earlier hits
of the eight lanes one after the other to place every lane's entry behind its
write pointer, and decodes that slot onto 32 FIFO entries. About 28 cells lie
between the input and the entry. If margin is needed later, the lane count can
be built as a parallel prefix sum.

The extrinsic memory of each MAP unit (17 bits by 1,120 words, two copies) is
tiled onto 18 fakeram_64x20 macros per copy, which gives 288 of the 406
macros. Hold on data pins is met by 4.5 ps.

tf_itc
------

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Logic
   * - ``crc_data[0]``
     - ``u_crc.crc_pass``
     - 283.4
     - 16 serial CRC steps, 24-bit zero compare
   * - ``crc_data[0]``
     - ``u_crc.crc_register[7]``
     - 301.2
     - 16 serial CRC steps
   * - ``job_crc_length[0]``
     - ``u_crc.crc_poly_aligned[20]``
     - 1,260.8
     - length subtract, mask and shift of the polynomial
   * - ``job_half_cap[2]``
     - ``itc_end_cycles[21]``
     - 1,344.7
     - end cycle count
   * - ``job_half_cap[1]``
     - ``itc_half[4]``
     - 1,356.4
     - half-iteration count

``tf_itc`` has the least margin of the units run. The CRC takes 16 bits per
cycle with a polynomial held in a register, so the 16 steps cannot be folded
into constant XOR trees, and the verdict adds a 24-bit compare behind them.
In the engine ``crc_data`` comes from the read register of a hard-decision
bank through a 16-way lane multiplexer, the bank mask and an OR of eight
banks, a few gates that stay well inside the 30 % input budget. If the path ever needs more room, we
can register ``crc_next`` and compare it for ``crc_pass`` one cycle later,
which removes the compare from the path.

What was not run
----------------

The engine run (``NUM_CORES=2 make synth-unit UNIT=tf_eng
UNIT_FILE_LIST="rtl/common.f rtl/eng.f"``) with the hierarchy kept reached
the final ABC pass after 23 minutes and then mapped one kept module at a time.
It was started before the tile charge and the split of ``tf_ilv_load``, so it
still holds the footprint-only macros. ABC spent about 11 minutes on
``tf_eng_result``, which keeps both hard-decision copies in 17,920 flops, each
bit with its own write decode from the eight banks, and reads them through a
35-way multiplexer of 256 bits and a 560-way multiplexer of 16 bits. The
interleaver's modules took up to 8 minutes each (the largest had 112,632
gates when given to ABC). The run was stopped after 77 minutes, on a machine
shared by eight builds, with 33 modules mapped and the MAP units still in
progress, so there is still no engine figure.

Since then the hard decisions of ``tf_eng_result`` sit in sixteen
``tf_ram_1r1w`` banks of 6 x 256 bits, written by read-modify-write, so the
per-bit write decode and the wide read multiplexers are gone. Each bank is
below the wrappers' 4,096-bit macro threshold and is still built from flops
(24,576 bits in all, against 17,920 before, because the beats at sub-block
boundaries are kept in both banks). A new engine run on that tree, with the
same target and ``NUM_CORES=2``, was stopped by signal 9 after 57 minutes
(3.8 GB peak, 10 minutes of CPU time on a machine shared by eight builds),
still in the optimization after technology mapping and before ABC, so there
is still no engine figure.

``tf_eng_result`` on its own (``NUM_CORES=1 make synth-unit
UNIT=tf_eng_result UNIT_FILE_LIST="rtl/common.f rtl/eng.f"``) now goes
through synthesis and ABC in 20 minutes on the shared machine, with every
bank mapped as its own module of 8,352 cells.

.. list-table::
   :header-rows: 1

   * - tf_eng_result
     - figure
   * - cells
     - 186,138
   * - area
     - 34,466.4 um2
   * - macros
     - 48 fakeram_512x8 (the LLR banks)
   * - WC setup worst slack
     - +857.5 ps (result_valid to result_idle)
   * - BC hold worst slack, before hold repair
     - -30.0 ps, 50 endpoints

The top half of ``make synth`` (``NUM_CORES=1 make synth-top``) was started
on the tree before ``tf_enc``, ``tf_dmp`` and the end merge joined tf_top. It
reached the ABC pass after 23 minutes and was stopped after 37 minutes with
137 of its modules mapped, so there is no whole-design figure yet.

The parts of the engine were synthesized on their own instead, with the same
target and ``UNIT`` set to each module. Together with tf_ilv and tf_itc above
they cover everything in tf_eng except its sequencing glue.

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup worst slack
     - worst path
   * - tf_map
     - +1,275 ps
     - boundary RAM read data through the init multiplexer into ACS stage 1
   * - tf_eng_result
     - +857.5 ps
     - result_valid to result_idle
   * - tf_eng_slots
     - +1,251 ps
     - load_slot to the macro address

No unit was placed, so there is no figure after clock tree synthesis, hold
repair or routing.
