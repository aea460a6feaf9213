Unit timing at synthesis
========================

The block runs on one 384 MHz clock (2,604 ps). We check each unit on its own
with the ``synth-unit`` target, which synthesizes the unit on ASAP7 with the
slang frontend and ``-noabc``, then loads the netlist in OpenSTA and reports
setup at the WC corner and hold at the BC corner. The RAM wrappers are built
with ``TF_ASAP7_MACROS``, so every array above 4,096 bits is tiled onto ASAP7
macros and smaller arrays stay as flops. Inputs arrive 30 % into the cycle and
outputs must leave 30 % before the next edge, as set in
``syn/constraint.sdc``.

The netlist has not been placed. Clocks are ideal, there is no wire load and
no reset tree, so the figures are an early check of logic depth and nothing
more. Every unit below meets setup at 384 MHz.

Results
-------

Every figure was measured with ``NUM_CORES=2 make synth-unit UNIT=<unit>
UNIT_FILE_LIST=<lists>``, with the lists given in the table. A unit whose own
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
     - 159,049
     - 22,760
     - 1 fakeregfile_128x64
     - +869.3
     - 0
     - -1.6 (32 endpoints)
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
In the engine ``crc_data`` comes from a register in ``tf_eng_result``, so the
30 % input budget is pessimistic there. If the path ever needs more room, we
can register ``crc_next`` and compare it for ``crc_pass`` one cycle later,
which removes the compare from the path.

What was not run
----------------

``tf_eng`` elaborates with ``rtl/eng.f`` and ``rtl/common.f``, but its
synthesis (``NUM_CORES=2 make synth-unit UNIT=tf_eng UNIT_FILE_LIST="rtl/eng.f
rtl/common.f"``) was stopped after 25 minutes, about ten minutes into the
final technology mapping. It wrote no netlist, so there is no engine figure.
The engine holds the interleaver, whose own run took 39 minutes, so a full
engine run needs a slot of well over an hour.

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
     - +859 ps
     - result_valid to result_idle
   * - tf_eng_slots
     - +1,251 ps
     - load_slot to the macro address

No unit was placed, so there is no figure after clock tree synthesis, hold
repair or routing.
