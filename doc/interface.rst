Toile-FEC interface specification
=================================

Toile-FEC is a turbo codec shared by eight host queues. Software writes
descriptors into a ring in system memory, rings the doorbell of the queue,
and receives a completion record and an interrupt for each descriptor. Data
moves through one AXI4 256-bit master, and the registers sit behind one
AXI4-Lite 32-bit slave. The block runs on one clock.

The RTL, the reference model and the tests follow this specification, which
defines the behaviour at the ports and the computations bit-exactly. Where a
value or an order is left free, the text says so.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - the only clock, 384 MHz target
   * - rst_n
     - in
     - 1
     - asynchronous active-low reset, also ARESETn of both AXI interfaces
   * - s_axil_awvalid, s_axil_awready, s_axil_awaddr, s_axil_awprot
     - in, out, in, in
     - 1, 1, 16, 3
     - AXI4-Lite write address
   * - s_axil_wvalid, s_axil_wready, s_axil_wdata, s_axil_wstrb
     - in, out, in, in
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - s_axil_bvalid, s_axil_bready, s_axil_bresp
     - out, in, out
     - 1, 1, 2
     - AXI4-Lite write response
   * - s_axil_arvalid, s_axil_arready, s_axil_araddr, s_axil_arprot
     - in, out, in, in
     - 1, 1, 16, 3
     - AXI4-Lite read address
   * - s_axil_rvalid, s_axil_rready, s_axil_rdata, s_axil_rresp
     - out, in, out, out
     - 1, 1, 32, 2
     - AXI4-Lite read data
   * - m_axi_awvalid, m_axi_awready, m_axi_awid, m_axi_awaddr, m_axi_awlen,
       m_axi_awsize, m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot
     - out, in, out ...
     - 1, 1, 4, 40, 8, 3, 2, 1, 4, 3
     - AXI4 write address
   * - m_axi_wvalid, m_axi_wready, m_axi_wdata, m_axi_wstrb, m_axi_wlast
     - out, in, out, out, out
     - 1, 1, 256, 32, 1
     - AXI4 write data
   * - m_axi_bvalid, m_axi_bready, m_axi_bid, m_axi_bresp
     - in, out, in, in
     - 1, 1, 4, 2
     - AXI4 write response
   * - m_axi_arvalid, m_axi_arready, m_axi_arid, m_axi_araddr, m_axi_arlen,
       m_axi_arsize, m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot
     - out, in, out ...
     - 1, 1, 4, 40, 8, 3, 2, 1, 4, 3
     - AXI4 read address
   * - m_axi_rvalid, m_axi_rready, m_axi_rid, m_axi_rdata, m_axi_rresp,
       m_axi_rlast
     - in, out, in, in, in, in
     - 1, 1, 4, 256, 2, 1
     - AXI4 read data
   * - m_axi_awuser, m_axi_aruser
     - out
     - 3, 3
     - queue that issued the request, for a system MMU or monitor
   * - irq
     - out
     - 8
     - level interrupt of each queue

The master issues INCR bursts (AWBURST and ARBURST 1) of 1 to 16 full
32-byte beats (size 5) that do not cross a 4 KB boundary, with lock 0, cache
0011 and prot 000. At most 16 read and 8 write bursts are outstanding. The
write data of a burst follows its address, and AW is issued only when all
beats of the burst are buffered, so W does not stall for lack of data. RREADY
and BREADY are held high once the block has left reset, except during the unit
reset of a block soft reset, when no response is outstanding.

Each internal client of the master has its own AXI ID:

.. list-table::
   :header-rows: 1

   * - ID
     - client
     - traffic
   * - 0
     - queue manager
     - descriptor fetches, completion records
   * - 1
     - load path
     - decode input (LLRs or symbols), HARQ input, HARQ output
   * - 2
     - output
     - hard decisions, LLR export
   * - 3
     - encoder
     - encoder input, interleaver table, encoder output
   * - 4 to 7
     - table loaders of engines 0 to 3
     - interleaver tables of decode jobs
   * - 8
     - demapper
     - symbols and LLRs of demap jobs

The bursts of one ID are issued in the order of the requests of that client,
and the block relies on AXI returning the R beats and B responses of one ID in
issue order. Read data of different IDs may be interleaved beat by beat, and
responses of different IDs may come back in any order. The order in which the
bursts of different IDs are issued is free, and so is the order between the
read and the write channel, even for one ID. The block does not read memory
that it has written, except where a later job reads the output of an earlier
one (see Ordering).

Registers
---------

The register space has nine 4 KB pages. Page 0 is privileged (for the
hypervisor) and page q + 1 belongs to queue q (for the tenant). The block
ignores AWPROT, ARPROT and address bits 1:0, so the system interconnect must
keep tenants off page 0 and off the pages of other tenants. Registers are 32
bits wide, accesses are single 32-bit words, and byte strobes apply to
writes. A read of an undefined address returns 0 and a write to it is
ignored, both with OKAY. Bits outside the fields of a register read 0. A
field is stored as written even where a value acts as another (a CRC length
above 24, an in-flight cap of 0).

.. list-table::
   :header-rows: 1

   * - access
     - meaning
   * - RW
     - read and write
   * - RO
     - read only, and a write is ignored with OKAY
   * - W1C
     - write one to clear
   * - W1S
     - write one to start, reads back as busy
   * - WC
     - read and write, writes checked

The slave takes one write and one read at a time, and the two sides run
independently. A write is applied in the cycle after the later of its AW and W
handshakes (or after the B handshake of the previous write, when the master
takes that response later), and its response follows, so a read issued after
the B handshake always sees the write. A read samples its register in the cycle
after its AR handshake. It therefore returns the value before a write whose
later handshake is in the same cycle as the AR handshake or after it, and the
value after a write applied before that cycle. Values that the block changes
itself (DESC_HEAD, CPL_TAIL, IRQ_STATUS, QSTATUS and the counters) are read as
they stand in that sampling cycle.

A write of a WC register gets SLVERR and leaves the value unchanged when the
condition in its description fails. During a block soft reset, all writes
except those to CTRL get SLVERR and are dropped (see Drain, queue reset and
soft reset).

Privileged page
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x54460001
     - block identifier and version
   * - 0x004
     - CONFIG
     - RO
     - 0x04600884
     - engines (3:0), MAP units per engine (7:4), queues (11:8), largest
       K / 8 (27:16)
   * - 0x008
     - CTRL
     - W1S
     - 0
     - bit 0 SOFT_RESET
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 soft reset busy
   * - 0x010
     - DRR_QUANTUM
     - RW
     - 64
     - bits 15:0, engine cycles per weight unit and round (0 acts as 1)
   * - 0x014
     - HALF_ITER_COST
     - RW
     - 65
     - bits 7:0, the fixed cost C per half-iteration in engine cycles
   * - 0x018
     - CORRECTION_CLAMP
     - RW
     - 4096
     - bits 15:0, largest size of a completion correction of the deficit

Queue q has a block of registers at 0x100 + 0x100 q on the privileged page.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00, 0x04
     - WIN_BASE_LO, _HI
     - WC
     - 0
     - window base address bits 31:5 (bits 4:0 read 0) and 39:32
   * - 0x08, 0x0C
     - WIN_LIMIT_LO, _HI
     - WC
     - 0
     - window limit (first address above the window), same layout
   * - 0x10, 0x14
     - HARQ_BASE_LO, _HI
     - WC
     - 0
     - HARQ partition base, same layout
   * - 0x18, 0x1C
     - HARQ_LIMIT_LO, _HI
     - WC
     - 0
     - HARQ partition limit, same layout
   * - 0x20
     - SCHED
     - RW
     - 0x00000801
     - weight (7:0, 0 acts as 1), in-flight cap (11:8, 1 to 8, 0 acts as
       1), latency class (16)
   * - 0x24
     - DECODE
     - RW
     - 0x00001026
     - iteration cap (3:0, 1 to 15, 0 acts as 1), correction mode (5:4),
       extrinsic scale (12:8)
   * - 0x28
     - CRC_POLY
     - RW
     - 0
     - polynomial without its leading term (23:0)
   * - 0x2C
     - CRC_LENGTH
     - RW
     - 0
     - CRC length L (4:0, 0 to 24, 0 disables, values above 24 act as 24)
   * - 0x30
     - CRC_INIT
     - RW
     - 0
     - initial CRC register (23:0)
   * - 0x40 to 0x5C
     - COLPERM0 to COLPERM7
     - RW
     - identity
     - column permutation, entry 4n + i in bits 8i + 4:8i of COLPERMn
       (entry j = j after reset), must hold a permutation of 0 to 31 whenever
       a job of the queue is dispatched

The window and HARQ registers (WC) accept a write only while the queue is
disabled and has no job in flight (QSTATUS idle is 1). An access of the queue
is inside its window when ``base <= address`` and ``address + length <=
limit``, so a limit of 0 allows nothing. The window and HARQ partitions of
different queues are not checked against each other. Where the hypervisor lets
them overlap, the queues share that memory and the order of their accesses to
it is free.

The other privileged registers can change at any time. DECODE, CRC_POLY,
CRC_LENGTH, CRC_INIT and COLPERM are copied into a job when it is dispatched,
so a change affects later jobs only. A job dispatched in the cycle that the
write is applied takes the old value. Because COLPERM is written one register
at a time, software rewrites it only while no job of the queue waits for
dispatch (the queue disabled and QSTATUS idle 1), or so that every write
leaves a permutation of 0 to 31. A job dispatched with any other table
completes once with an undefined result and affects no other job. SCHED and
the three global registers are
read by the scheduler directly, so a change applies to its next decision.
HALF_ITER_COST is used when a job is charged at dispatch, and CORRECTION_CLAMP
when its charge is corrected at completion, so a job can be charged and
corrected under different values.

Tenant page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000, 0x004
     - DESC_BASE_LO, _HI
     - WC
     - 0
     - descriptor ring base bits 31:6 (5:0 read 0) and 39:32
   * - 0x008
     - DESC_SIZE
     - WC
     - 0
     - log2 of the ring's entries (3:0, 1 to 12)
   * - 0x00C
     - DESC_TAIL
     - RW
     - 0
     - doorbell, index of the next free entry (11:0, masked to the size)
   * - 0x010
     - DESC_HEAD
     - RO
     - 0
     - index of the next entry to fetch
   * - 0x014, 0x018
     - CPL_BASE_LO, _HI
     - WC
     - 0
     - completion ring base bits 31:5 and 39:32
   * - 0x01C
     - CPL_SIZE
     - WC
     - 0
     - log2 of the ring's entries (3:0, 1 to 12)
   * - 0x020
     - CPL_TAIL
     - RO
     - 0
     - index of the next record the block writes
   * - 0x024
     - CPL_HEAD
     - RW
     - 0
     - index of the next record software reads (11:0, masked)
   * - 0x028
     - IRQ_ENABLE
     - RW
     - 0
     - completion (0), error (1), done (2)
   * - 0x02C
     - IRQ_STATUS
     - W1C
     - 0
     - same bits
   * - 0x030
     - QCTRL
     - RW, W1S
     - 0
     - enable (0, RW), drain (1, W1S, reads 1 while the drain runs), reset
       (2, W1S, reads 1 while the reset runs)
   * - 0x034
     - QSTATUS
     - RO
     - 0x10
     - enabled (0), drain done (1), reset busy (2), error (3), idle (4),
       reset done (5), error cause (9:8), jobs in flight (19:16)
   * - 0x040, 0x044
     - STAT_JOBS_LO, _HI
     - RO
     - 0
     - jobs ended, bits 31:0 and 63:32
   * - 0x048, 0x04C
     - STAT_ITERS_LO, _HI
     - RO
     - 0
     - half-iterations reported, same layout
   * - 0x050, 0x054
     - STAT_CRC_FAIL_LO, _HI
     - RO
     - 0
     - jobs ended with CRC_FAIL, same layout
   * - 0x058, 0x05C
     - STAT_CYCLES_LO, _HI
     - RO
     - 0
     - engine cycles, same layout

The statistics count the dispatched jobs of the queue as they end, whatever
their operation. STAT_JOBS counts these jobs and STAT_CRC_FAIL those that end
with CRC_FAIL. STAT_ITERS and STAT_CYCLES add the half-iterations and cycles
fields of each counted job's record (for encode and demap jobs, the cycles of
their unit), so a job that ends with an error adds 0 to both. Jobs completed without dispatch (BAD_DESCRIPTOR, or aborted
while still queued) are not counted.

.. list-table::
   :header-rows: 1

   * - QSTATUS error cause
     - code
     - set when
   * - none
     - 0
     - the queue is not in error
   * - descriptor ring
     - 1
     - a descriptor fetch would leave the window
   * - completion ring
     - 2
     - a completion record write would leave the window
   * - bus
     - 3
     - a descriptor fetch or record write got SLVERR or DECERR

The ring registers (WC) accept a write only while the queue is disabled and
has no job in flight (QSTATUS idle is 1), as the window registers do. The
records of a queue's jobs therefore always go to the ring that was set when
the jobs were fetched. A queue with a ring size of 0 does not fetch, and sizes
13 to 15 act as 12.
DESC_TAIL and CPL_HEAD read back masked to the ring size. QSTATUS jobs in
flight counts the jobs fetched and not yet completed, at most 15, which is also
the most jobs a queue can hold at once.

The interrupt line of queue q is ``|(IRQ_STATUS & IRQ_ENABLE)`` taken through
one flop, so it follows a change of either register one cycle later. When the
block sets an IRQ_STATUS bit in the cycle that a W1C write clears it, the bit
stays set, so no event is lost.

A read of a counter's LO half returns its low 32 bits and latches the high 32
bits of the same value. A read of the HI half returns that latch, so software
reads LO and then HI to get one consistent 64-bit value. Each counter of each
queue has a latch of its own, which is 0 after reset and is cleared with the
counters of the queue by a queue reset. The end of a job updates all four
counters of its queue in one cycle, before its completion record is written,
so counters read after a record has been seen include that job.

Descriptors
-----------

A descriptor is 64 bytes, sixteen little-endian 32-bit words.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 1:0
     - operation: 0 decode, 1 encode, 2 demap
   * - 0
     - 2
     - code: 0 LTE-Advanced 8-state, 1 CCSDS 16-state
   * - 0
     - 3
     - interleaver: 0 QPP, 1 table
   * - 0
     - 4
     - table reuse allowed
   * - 0
     - 6:5
     - input format: 0 circular buffer, 1 natural order, 2 I/Q symbols
   * - 0
     - 10:8
     - modulation, bits per dimension minus one (0 QPSK to 4 1024-QAM)
   * - 0
     - 12:11
     - HARQ mode: 0 none, 1 combine, 2 store
   * - 0
     - 13
     - export a-posteriori LLRs
   * - 0
     - 15:14
     - early termination: 0 off, 1 CRC, 2 stability, 3 both
   * - 0
     - 19:16
     - iteration cap, 0 for the queue's, used only when lower
   * - 1
     - 13:0, 29:16
     - K, filler count F
   * - 2
     - 19:0
     - E
   * - 3
     - 14:0
     - k0
   * - 4
     - 13:0, 29:16
     - f1, f2
   * - 5
     - 31:0
     - software tag
   * - 6, 7
     - 31:5, 7:0
     - input address
   * - 8, 9
     - 31:5, 7:0
     - output address
   * - 10, 11
     - 31:5, 7:0
     - LLR export address
   * - 12, 13
     - 31:5, 7:0
     - interleaver table address
   * - 14
     - 23:5
     - HARQ input offset
   * - 15
     - 23:5
     - HARQ output offset

Unused bits must be 0. tf_qm checks each descriptor after fetching it, and
one that fails any rule below completes with status BAD_DESCRIPTOR without
being dispatched:

* The operation, the format and the HARQ mode are each 0, 1 or 2, and all
  unused bits are 0 (which makes each address 32-byte aligned).
* K is a multiple of 8 from 40 to 8,960, and F < K.
* For format 0, and for an encode job of any format, 1 <= E < 2^20 and
  k0 < Ncb.
* For QPP, f1 is odd and f2 is even, both below K.
* For format 2, the modulation field is 0 to 4, E is a multiple of 2 b (the
  job reads E / 2b symbols), and a demap job has HARQ mode 0.
* For HARQ mode combine, the input and output offsets differ.
* An encode job with format 2 is refused, and so is a demap job with any
  other format.

The rules apply to all operations, so a demap job also carries a valid K.

Window and HARQ checks are made later, by tf_dma, and end the job with status
WINDOW or HARQ.

Completions
-----------

A completion record is 32 bytes, eight little-endian words.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 3:0
     - status
   * - 0
     - 10:8
     - queue
   * - 0
     - 20:16
     - half-iterations of the delivered result (0 when not decoded)
   * - 0
     - 31
     - phase, 1 on the first pass through the ring, inverted on every wrap
   * - 1
     - 31:0
     - software tag
   * - 2
     - 11:0
     - index of the descriptor in its ring
   * - 3
     - 31:0
     - cycles of the job on its engine, encoder or demap job unit (0 when not
       run to its end). A decode job with results also counts the cycles in
       which the next job of its engine waited for those results to be read,
       and that job does not
   * - 4 to 7
     - 
     - 0

Bits of a record that no field uses are 0.

.. list-table::
   :header-rows: 1

   * - status
     - code
     - given when
   * - OK
     - 0
     - the job finished, and the CRC passed or was not used
   * - CRC_FAIL
     - 1
     - the CRC was used and the delivered decisions fail it
   * - BAD_DESCRIPTOR
     - 2
     - the descriptor failed a check of tf_qm
   * - TABLE
     - 3
     - an interleaver table or QPP pair is not a permutation of 0 ... K - 1
   * - WINDOW
     - 4
     - an access of the job would leave the queue's window
   * - HARQ
     - 5
     - an access of the job would leave the queue's HARQ partition
   * - BUS
     - 6
     - a read or write of the job got SLVERR or DECERR
   * - ABORTED
     - 7
     - the queue was reset (or the block soft-reset) while the job was
       fetched and not yet complete

A job that ends with any status but OK or CRC_FAIL writes no further output,
and its record reports 0 half-iterations and 0 engine cycles.
Output already written stays in memory and is not valid.

Queue operation
---------------

Software fills the ring registers of the tenant page, sets QCTRL enable and
writes DESC_TAIL. The ring is empty when DESC_HEAD equals DESC_TAIL, and
software posts at most size - 1 descriptors. tf_qm fetches descriptors in
ring order while the queue is enabled and not in error. It fetches only while
the completion ring can take a record for each job fetched and not yet
completed, so a job does not wait for space in the completion ring. That
space is ``size - 1 - ((CPL_TAIL - CPL_HEAD) mod size)``.

DESC_HEAD passes a descriptor only once its data has arrived, so software may
reuse an entry as soon as DESC_HEAD has passed it. Descriptors of a fetch that
fails get no completion, and DESC_HEAD stays at the first of them.

Jobs of one queue are dispatched in ring order and can complete in any order.
A refused descriptor can complete before valid jobs fetched ahead of it. A
fetch whose range crosses the window limit fails as a whole.
The completion record of a job is written only after all writes of its output
(hard decisions, LLR export, HARQ output) have their write responses. CPL_TAIL
advances past a record, and IRQ_STATUS bit 0 is set, only after the write
response of the record itself. The phase bit of a record is 1 during the first pass
through the ring after the pointers were last cleared, and inverts on every
wrap.

A fetch or completion write that would leave the window, or that gets an
error response, puts the queue into error (QSTATUS error, with cause 1 for
the descriptor ring, 2 for the completion ring and 3 for a bus error) and sets
IRQ_STATUS bit 1. The first cause is kept until the error is cleared, and
when a fetch error and a record write error arrive in the same cycle the
cause of the fetch is kept. A queue in error fetches nothing.
Its jobs already fetched finish, and records that cannot be written are
dropped. Only a queue reset leaves the error state. Setting enable in error is
stored but does not restart fetching.

Reset
-----

While ``rst_n`` is low and for at least the two cycles after it rises (the
reset synchronizer), every ready and valid output is low and no transfer is
accepted. The AXI4-Lite readies rise only when the registers have left reset,
no later than the eighth cycle after the release. A transfer offered in the
first cycle after the release is held by its master and accepted once the ready
rises. Every register, queue, job and counter takes its reset value. The block
expects no response from before the reset, because the interconnect and the
memory are reset together with it, as AXI requires.

Drain, queue reset and soft reset
---------------------------------

Writing QCTRL drain stops fetching and clears enable. When the queue has no
job in flight, QSTATUS drain done and IRQ_STATUS bit 2 are set. Clearing
enable alone also stops fetching but reports nothing. Setting enable (a write
of 1 while it is 0) clears drain done and reset done, and during a drain it
also cancels the drain. This holds in the cycle that the drain finishes as
well, in which case IRQ_STATUS bit 2 is still set. While a queue reset runs, every write to QCTRL is ignored with
OKAY.

One QCTRL write acts on one bit only. Reset takes precedence over drain and
drain over enable, so a write of 0x6 starts a reset and a write of 0x3 starts
a drain and leaves the queue disabled. A reset written during a drain cancels
the drain and clears drain done, and only the reset reports its end.

Writing QCTRL reset stops fetching, clears enable and sets reset busy. Each
job of the queue that was fetched (or whose fetch was issued) and has not
completed is aborted wherever it is, and completes exactly once with status
ABORTED. A job that reaches its end first completes with its own status. An
aborted job starts no new read or write request inside the block once its
unit sees the reset, a few cycles after the write. The AXI4 bursts of what it
had already requested are still issued, their read data is dropped, and a
decoding job stops at the end of its current half-iteration.
When all jobs of the queue have completed and all AXI transactions of the
queue have their responses, the error, drain done, in-flight count,
statistics and table tags of the queue return to their reset values. The
ring base and size registers, IRQ_ENABLE, IRQ_STATUS bits 0 and 1 and the
privileged registers keep their values. Reset busy then clears, and QSTATUS reset done and IRQ_STATUS
bit 2 are set.

DESC_HEAD and CPL_TAIL keep their final values after the reset, so software
can read which descriptors were fetched (up to DESC_HEAD) and find every
record written (up to CPL_TAIL). Descriptors from DESC_HEAD to DESC_TAIL were
discarded and were never fetched. The four ring pointers are cleared to 0, and
the phase restarts at 1, when software next writes enable to 1. A doorbell
(DESC_TAIL) or CPL_HEAD written during the reset or after it, before that
enable, is accepted with OKAY and then cleared by it, so software rings the
doorbell after enabling the queue. After ``rst_n`` or a soft reset the
pointers are already 0, and a tail written before the first enable is kept.

Writing CTRL soft reset resets all queues as above, at once, and then
returns the registers and the units to their reset values, as ``rst_n`` does.
All AXI4 transactions of the block have their responses before the units are
reset, because the queues must be idle first. STATUS soft reset busy is 1
from the write until the units have left reset, and a write of CTRL meanwhile
has no effect and gets OKAY. The busy flag, the soft reset sequencer and the
AXI4-Lite slave run on ``rst_n`` alone, outside the unit reset
(``top_unit_rst_n`` in tf_top). Every STATUS read whose AR handshake comes
after the B handshake of the CTRL write returns busy = 1 until the units have
left reset, that is until the first cycle in which ``top_unit_rst_n`` is high
again, and busy = 0 from then on. The slave finishes every transfer that it
has taken before the unit reset is asserted, that is it applies the write or
samples the read, and takes none while the units are in reset. Responses
still waiting for the master can be taken during the unit reset. A transfer
offered meanwhile, or in the cycles just before the reset in which the slave
finishes the transfers it holds, is held by its master and taken once the
units have left reset. A read is therefore answered with the value before or
after the reset, never with 0 because of it, and a write taken after a STATUS
read of busy = 0 whose AR handshake came after the B handshake of the CTRL
write is not refused because of the soft reset.

The other queues run on unaffected during a drain or a queue reset.

Scheduling
----------

A queue is eligible when its next fetched job is valid, its dispatched and not
yet completed jobs are fewer than its cap, and a resource of the job's kind is
free. Decode jobs run on the two slots of each engine (the one decoding and the
one preloaded).

Queues with the latency-class flag are served first, in round-robin order
between them. Their job takes a free engine slot, or else preempts the
preloaded job of the engine whose running job has the fewest estimated
remaining cycles, when that preloaded job has not started decoding, is not
latency class, and its engine has not yet had a preemption during its running
job. A preempted job returns to the head of its queue with its settings, its
charge is refunded, and it is loaded again from the start later. It completes
once. A latency-class job that becomes eligible while a decision is
pending is served after that decision, which can wait until the load path
takes its command.

Other queues are served by deficit round robin, and each queue has a signed
deficit counter D. A job is charged when it is dispatched:

.. list-table::
   :header-rows: 1

   * - job
     - charge
   * - decode engine estimate, K above 1,024
     - ``(H + p floor(H / 2)) (floor(K / 16) + C)``
   * - decode engine estimate, K up to 1,024 (sub-blocks run as one segment)
     - ``(H + p floor(H / 2)) (K / 8 + C)``
   * - decode load-path estimate, formats 0 and 2
     - ``ceil(E / 16) + 256``
   * - encode
     - ``ceil(K / 8) + ceil(E / 8)``, the cycles of its unit
   * - demap
     - the symbol count, the cycles of its unit

H is the half-iteration cap of the job and C the HALF_ITER_COST register. p is
1 for a QPP job whose K / 8 is odd, because its interleaved half-iterations run
at half rate, and 0 otherwise (table mode or K / 8 even). A decode job whose
input is rate-recovered from a circular buffer (format 0, or format 2 after the
demapper) is charged the larger of its two estimates, with E from descriptor
word 2, and any other decode job its engine estimate. At
completion D is corrected by ``estimate - actual``, clamped to
CORRECTION_CLAMP, with actual the cycles that the job held its engine or unit,
whatever its status. For a job that ends OK or CRC_FAIL actual equals the
cycles field of its completion record. For any other status the record gives
0 cycles, while actual still counts the cycles the job ran before it ended. A
job that ends before it runs therefore gets nearly all its charge back, up to
the clamp. The eligible queue with positive D that comes next in round-robin
order after the last one served is dispatched. When queues are eligible and
none has a positive D, each eligible queue adds
``weight * DRR_QUANTUM * 2^s``, with s the smallest value from 0 to 15 that
makes at least one of them positive. A queue with no
fetched job has a positive D cleared to 0, while a negative D is kept and
repaid by later refills. D saturates at the bounds of a 24-bit signed
counter. The largest charge, the clamp and the cap keep it well inside these
bounds.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - AXI4-Lite read and write of one register
     - the read returns the value before the write when its AR handshake is
       no later than the later of the write's last handshake and the B
       handshake of the previous write, else the new value
   * - two writes to one register
     - applied in the order their responses are given (one write at a time)
   * - a block update and a W1C write of one IRQ_STATUS bit in one cycle
     - the bit stays set
   * - a register read and a counter update
     - the read returns the value before or after the update, and a LO read
       latches the HI half of the same value
   * - reset, drain and enable in one QCTRL write
     - reset wins over drain and drain over enable
   * - enable written in the cycle that a drain finishes
     - the enable is applied and IRQ_STATUS bit 2 is set
   * - a doorbell during a descriptor fetch
     - the fetch completes, and the new tail is seen by the next fetch
   * - a doorbell during a queue reset or before the next enable
     - the tail is stored and then cleared by the enable
   * - a fetch error and a record write error of one queue in one cycle
     - the error cause is that of the fetch (1 or 3)
   * - descriptor fetches of two queues
     - order free, with at most one fetch of each queue outstanding
   * - completions of one queue
     - written in the order the jobs end, each record complete before
       CPL_TAIL passes it
   * - completions of two queues
     - order free
   * - job output (hard decisions, LLR export, HARQ output) and its completion
     - the completion is written after every output write response
   * - completion and interrupt
     - the interrupt is set after the completion's write response
   * - AXI bursts of different IDs, and reads against writes
     - order free, and so is the interleaving of R beats of different IDs
   * - AXI bursts of one ID
     - issued in request order, responses expected in issue order
   * - a job reading or writing memory that another job of any queue
       writes (HARQ output used as the next HARQ input, overlapping buffers
       or partitions)
     - order free, and each byte holds old or new data, so software posts
       the second job only after the completion of the first
   * - a job whose input and output areas overlap
     - order free, the output is not defined
   * - preemption and load
     - the preempted load is abandoned, its outstanding reads are drained and
       dropped, and its reload is an exact repeat
   * - window or ring register write and a job in flight
     - the write gets SLVERR, so a request is checked against a window, and
       a record is written to a ring, that cannot change under it
   * - DECODE, CRC or COLPERM write and the dispatch of a job
     - a job dispatched in the cycle of the write takes the old value
   * - queue reset and a job at its end
     - the job completes exactly once, with ABORTED or with its own status
   * - queue reset or drain of one queue and traffic of another
     - the other queue runs on unaffected
   * - soft reset and AXI4 traffic
     - every outstanding transaction gets its response before the units
       are reset
   * - soft reset and AXI4-Lite traffic
     - writes other than to CTRL get SLVERR and are dropped, taken reads are
       answered with the old value or the new one, and STATUS reads busy = 1
       from the B handshake of the CTRL write until the units have left reset
   * - table reload and reuse on another engine
     - a dispatched job with reuse clear invalidates matching table tags in
       all engines, so a later reuse does not pick up an old table

Fixed-point conventions
-----------------------

Every soft value is a two's complement integer with four fractional bits, so
the integer 24 stands for 1.5. Channel LLRs are 8 bits, extrinsic values 9 bits
and state metrics 13 bits.

An LLR is ``ln(P(b = 0) / P(b = 1))``. A positive LLR favours bit 0, and a hard
decision is 1 when the a-posteriori LLR is negative and 0 otherwise.

``sat(x, m)`` clamps x to the symmetric range [-m, m]. Channel LLRs use
m = 127 and extrinsic values m = 255, so the codes -128 and -256 do not occur
after a saturation. ``x >> n`` on a signed value is an arithmetic shift
(rounding towards minus infinity).

Max* and its corrections
------------------------

``max*(a, b) = max(a, b) + f(|a - b|)``, where the correction ``f`` of the
correction mode of the queue is applied to the integer difference
``x = |a - b|``:

.. list-table::
   :header-rows: 1

   * - mode
     - code
     - f(x)
   * - max-log
     - 0
     - 0
   * - constant
     - 1
     - 8 for x <= 24, else 0
   * - best fit
     - 2
     - 10 - (x >> 2) - (x >> 4) for x <= 22, 4 - (x >> 4) for
       23 <= x <= 57, and 0 for x >= 58

The constant correction is C = 1/2 below T = 1.5. The best fit is the
two-segment linear fit of the Jacobian logarithm with c1 = 0.6250,
m1 = -0.3125, c2 = 0.2500, m2 = -0.0625, x1 = 1.3750 and x2 = 3.6250 (in the
reference thesis on the Jacobian logarithm in turbo decoding and soft
demapping, the chapter on the correction function). The slopes become the
shifts above. A difference of x1 (22) takes the first segment, and one of
x2 (58) takes no correction. Code 3 is reserved and behaves as best fit.

Constituent codes
-----------------

Both codes are recursive systematic convolutional codes of rate 1/2. Their
generators are given in octal with the most significant bit as the D^0
coefficient.

.. list-table::
   :header-rows: 1

   * - code
     - descriptor value
     - memory
     - feedback g0
     - parity g1
   * - LTE-Advanced
     - 0
     - 3
     - 13 (1 + D^2 + D^3)
     - 15 (1 + D + D^3)
   * - CCSDS
     - 1
     - 4
     - 23 (1 + D^3 + D^4)
     - 33 (1 + D + D^3 + D^4)

The encoder holds register cells d1 (newest) to dn, n being the memory. For
input bit u, the feedback bit is ``a = u ^ XOR(dj for all j with g0_j = 1)``,
the parity is ``p = a ^ XOR(dj for all j with g1_j = 1)``, and the cells
shift to ``(a, d1, ..., dn-1)``. The state number is
``s = d1 + 2 d2 + 4 d3 + 8 d4``, so the next state is ``((s << 1) | a) mod 2^n``.
Both encoders start in state 0.

Termination takes n further steps per encoder with ``u`` chosen so that
``a = 0``, which returns the register to state 0. The tail steps produce
systematic bits x_K ... x_K+n-1 and parity bits z_K ... z_K+n-1 for encoder 1
and x'_K ... and z'_K ... for encoder 2.

Code block streams
------------------

A code block of K information bits (K a multiple of 8 from 40 to 8,960) is
carried as three streams d0, d1 and d2 of K + 4 entries. For k < K they hold
the systematic bit x_k, the parity z_k of encoder 1 and the parity z'_k of
encoder 2, whose input is the interleaved sequence c'_i = c_pi(i).

The last four entries of each stream hold the tails:

.. list-table::
   :header-rows: 1

   * - entry
     - LTE-Advanced d0, d1, d2
     - CCSDS d0, d1, d2
   * - K
     - x_K, z_K, x_K+1
     - x_K, z_K, z'_K
   * - K + 1
     - z_K+1, x_K+2, z_K+2
     - x_K+1, z_K+1, z'_K+1
   * - K + 2
     - x'_K, z'_K, x'_K+1
     - x_K+2, z_K+2, z'_K+2
   * - K + 3
     - z'_K+1, x'_K+2, z'_K+2
     - x_K+3, z_K+3, z'_K+3

The LTE-Advanced layout is the usual multiplexing of its twelve tail bits. The
CCSDS layout sends encoder 2's tail parity only, so decoder 2 takes its
systematic tail LLRs as 0.

Decoder
-------

A decode job runs half-iterations h = 1, 2, 3 ... up to its cap H. Odd
half-iterations run constituent decoder 1 over natural positions. Even
half-iterations run decoder 2 over interleaved positions i, whose systematic
input is the channel LLR at natural position pi(i). Each half-iteration
produces K extrinsic values, K a-posteriori LLRs and K hard decisions. The
results of decoder 2 are placed at natural position pi(i).

Inputs of a half-iteration
~~~~~~~~~~~~~~~~~~~~~~~~~~

For trellis step t (0 <= t < K) of the running decoder:

* ``Ls_t`` is the systematic channel LLR (d0 at position t for decoder 1,
  d0 at position pi(t) for decoder 2).
* ``Lp_t`` is the parity LLR (d1 at t for decoder 1, d2 at t for decoder 2).
* ``La_t`` is the a-priori value: 0 in half-iteration 1, otherwise the scaled
  extrinsic that the previous half-iteration produced for the same
  information bit.
* ``A_t = Ls_t + La_t`` (10 bits) and ``B_t = Lp_t``.

Branch metrics
~~~~~~~~~~~~~~

The branch of step t with input bit u and parity bit p has the metric

``gamma_t(u, p) = (u == 0 ? A_t : 0) + (p == 0 ? B_t : 0)``

which differs from the symmetric form ``((1 - 2u) A + (1 - 2p) B) / 2`` by a
constant per step, so it gives the same LLRs. The LLR stage uses the parity
part alone, ``gp_t(p) = (p == 0 ? B_t : 0)``.

State metrics and modulo arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

State metrics are 13-bit values that wrap modulo 2^13. The max* of two state
metrics is taken on their wrapped difference: ``d = (a - b) mod 2^13`` read as a
signed 13-bit value, the larger operand is a when ``d >= 0``, the correction is
``f(|d|)``, and the sum is again taken modulo 2^13. This is exact because the
metrics of one recursion never spread by 2^12 or more (the largest branch
spread is 510 per step, four steps reach every state, and the initial spread
is at most 1,024).

The forward recursion is, for each next state s' of the code,

``alpha_t+1(s') = max*(alpha_t(s0) + gamma_t(s0 -> s'), alpha_t(s1) + gamma_t(s1 -> s'))``

where s0 and s1 are the two predecessors of s' (the one whose oldest cell dn
is 0 is s0). The backward recursion is, for each state s,

``beta_t(s) = max*(beta_t+1(next(s, 0)) + gamma_t(s, u = 0), beta_t+1(next(s, 1)) + gamma_t(s, u = 1))``

Operand order does not change the result.

Initial vectors are one of three kinds:

* uniform, with all states at 0,
* known state, with state 0 at 0 and the other states at -1,024 (8,192 - 1,024
  as a wrapped value),
* stored, a vector saved by the previous half-iteration of the same decoder.

Sub-blocks, segments and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The K steps are split into eight sub-blocks of M = K / 8 steps, one per MAP
unit. Sub-block j covers steps jM to (j + 1)M - 1. When M is above 128, the
sub-block is split into two segments: the first has ``ceil(M/2)`` steps and
the second ``floor(M/2)``. Each segment is cut into windows of W = 32 steps
from its start, and its last window can be shorter. When M is 128 or less
(K up to 1,024), the sub-block is a single segment, cut into windows of 64
steps in the same way. Segments are numbered in time order over the block.

Inside a segment the forward recursion runs continuously from the segment
start. The backward recursion runs separately over each window, from the
window end to the window start. Let b(w) be the time at which window w ends
(the start of the next window, or the segment end):

* alpha at the start of segment 0 is the known state.
* alpha at the start of any other segment is uniform in half-iterations 1 and
  2, and otherwise the alpha vector that the same decoder computed at that time
  in its previous half-iteration (the end of the preceding segment).
* beta at time K (the end of the block) is the tail vector below.
* beta at any other window end b is uniform in half-iterations 1 and 2, and
  otherwise the beta vector that the same decoder computed at time b in its
  previous half-iteration (the start of the following window).

Stored vectors are kept as raw 13-bit wrapped values. At K = 8,960 each
decoder stores 16 segments x 18 windows of beta plus 16 alpha vectors, 304 in
all.

Radix-4 steps
~~~~~~~~~~~~~

The MAP units take the recursions two steps at a time. A radix-4 step moves a
vector from time k to time k + 2 in one pass. For a forward state s'' with the
one-step predecessors a = prev(s'', 0) and b = prev(s'', 1), where prev(x, o)
is the predecessor of x whose oldest cell is o, the four candidates are

``c0 = alpha_k(prev(a, 0)) + gamma_k(prev(a, 0) -> a) + gamma_k+1(a -> s'')``

``c1 = alpha_k(prev(a, 1)) + gamma_k(prev(a, 1) -> a) + gamma_k+1(a -> s'')``

and c2, c3 in the same way through b. The backward candidates of a state s
with the successors a = next(s, 0) and b = next(s, 1) are

``c0 = beta_k+2(next(a, 0)) + gamma_k(s, u = 0) + gamma_k+1(a, u = 0)``

``c1 = beta_k+2(next(a, 1)) + gamma_k(s, u = 0) + gamma_k+1(a, u = 1)``

and c2, c3 in the same way through b with u = 1 at step k. The new metric is
``max*(max*(c0, c1), max*(c2, c3))``, every max* wrapped as above and with the
correction of the queue. The candidates of each level-1 max* share their
intermediate state. Because the correction depends only on the difference of
its operands, ``max*(x + c, y + c) = max*(x, y) + c`` holds exactly, and the
level-1 result is the radix-2 metric of the intermediate state plus the
second branch metric. A radix-4 step therefore gives exactly the vector of two
radix-2 steps above, modulo 2^13, and every compare of its tree is one of the
radix-2 compares. The intermediate vectors alpha_k+1 and beta_k+1 are formed
by a radix-2 step beside the recursion, and the LLR stage runs once for each
of the two steps. Every extrinsic value, a-posteriori LLR, hard decision and
stored vector is the one that the radix-2 recursions give.

The steps of a window are paired from the start of each recursion. The
backward recursion pairs (e - 2, e - 1), (e - 4, e - 3) and so on from the
window end e, and the forward recursion pairs (s, s + 1), (s + 2, s + 3) and
so on from the window start s. Only the last window of a segment can have an
odd length L. Its first step s is then the last, single step of the backward
recursion, and its last step e - 1 the last, single step of the forward one.
For example, K = 40 has M = 5 and one window of five steps: beta takes
(3, 4), (1, 2) and then 0 alone, and alpha takes (0, 1), (2, 3) and then 4
alone. A single step is a radix-2 step. The pairing decides only the timing,
never a value.

The wrapped compare of a max* is exact while the true difference of its
operands stays below 2^12. The level-2 compare sees the same difference as a
radix-2 compare, but the hardware may form it from candidate differences, so
we also bound the spread of the four candidates of a state (the largest minus
the smallest, on true values). Let D = 511 be the largest spread of the branch
metrics of one step (``|A| + |B|`` with ``|A| <= 383`` and ``|B| <= 128``),
f0 = 10 the largest correction and n the memory of the code. A radix-2 step
widens the spread of a vector by at most D + f0. After n steps every state is
reached from every state by exactly one path, so the metrics then differ by at
most n (D + f0) whatever the initial vector was. The candidates add two more
steps of at most D each, which gives (n + 2) D + n f0 in the steady state:
2,585 for the 8-state code and 3,106 for the 16-state code.

A source vector d < n steps after an initial vector of spread S0 gives
S0 + (d + 2) D + d f0. The known state has S0 = 1,024, and alpha pairs start
at a segment start, so d is 0 or 2, which gives 3,088. The tail vector needs
no max* and has S0 <= 256 n, because La is 0 in the tail steps. A last window
of the block can be shorter than n (K = 536 has one of 3 steps), and the
next half-iteration runs the window before it from its stored start vector,
so any d below n occurs there: 2,832 for the 8-state code and 3,609 for the
16-state code. A uniform vector gives less, and a stored vector continues one
of these recursions. The bound is therefore 3,088 for the 8-state and 3,609
for the 16-state code, and with the level-1 corrections no compare sees more
than 3,619, below 4,096. The largest spread that the model's searches find
(test ``model_spread``) is 1,917 and 2,173.

Tails
~~~~~

The tail vector is computed once per job and decoder from the tail LLRs. It
starts from the known state at time K + n and runs n tail steps backwards. A
tail step has one branch per state, the one with a = 0:

``beta_t(s) = beta_t+1((s << 1) mod 2^n) + gamma_t(u_s, p_s)``

with ``u_s`` the input bit that makes ``a = 0`` in state s and ``p_s`` the
parity of that branch. The tail's ``A`` is its systematic LLR (La is 0) and
its ``B`` its parity LLR, taken from the stream entries of the table above
(0 for CCSDS decoder 2's systematic tail). Tail steps use no max*. For the
8-state code, states 8 to 15 of the tail vector hold 0 and are never used.

LLR stage
~~~~~~~~~

For step t the stage first takes both vectors relative to state 0,
``ar(s) = (alpha_t(s) - alpha_t(0)) mod 2^13`` and
``br(s) = (beta_t+1(s) - beta_t+1(0)) mod 2^13``, each read as a signed 13-bit
value. From here on the arithmetic is 15-bit signed and does not wrap.

For u in {0, 1} and each state s of the code, the candidate is

``c_u(s) = ar(s) + gp_t(p(s, u)) + br(next(s, u))``

Each set of candidates is reduced by max* in a balanced tree in state order:
level 1 combines states (0, 1), (2, 3) ..., level 2 combines those results in
pairs, and so on, to one value ``m_u`` after three levels (8 states) or four
levels (16 states). The max* here is the ordinary signed one with the
correction of the queue.

The raw extrinsic is ``e_t = m_0 - m_1`` (16 bits signed). The a-posteriori
LLR is ``L_t = e_t + A_t``, and the hard decision is 1 when ``L_t < 0``.

Extrinsic scale
~~~~~~~~~~~~~~~

The scale s of the queue is a 5-bit unsigned value with four fractional bits (16
is 1.0). The stored extrinsic is ``sat((e_t * s + 8) >> 4, 255)``, so products
are rounded half up. It becomes La of the other decoder at the same
information bit in the next half-iteration.

Exported LLRs
~~~~~~~~~~~~~

The a-posteriori LLR export writes ``sat(L_t, 127)`` as one signed byte per
information bit, in natural order.

Interleavers
------------

In QPP mode ``pi(i) = (f1 i + f2 i^2) mod K``. The descriptor gives f1 and
f2. tf_qm accepts only odd f1 and even f2, both below K. A pair that passes
this check but is not a permutation of 0 ... K-1 (f1 = 3 at K = 6,144, for
example) is found by the engine while it builds the QPP table in
half-iteration 1, before any early-termination verdict. The job then
completes with status TABLE at the end of half-iteration 1, whatever its
early-termination mode, also when its CRC would pass there, and no output,
LLR export or HARQ write of it is issued.

In table mode the descriptor gives the address of a table of K 16-bit
little-endian entries, pi(0) first. An entry of K or more, or a repeated
entry, ends the job with status TABLE before its first half-iteration, and no
output, LLR export or HARQ write of it is issued.

Each engine holds two table sets tagged with queue, table address and K. A
job whose descriptor sets the reuse flag skips the load when a set of the
engine it runs on carries its tag. When a job with reuse clear is dispatched,
the sets with a matching tag are invalidated in all engines (a running job
keeps the set that it uses until it ends, but no later job matches its tag). A queue reset invalidates
all sets tagged with that queue.

Early termination and the iteration cap
---------------------------------------

The half-iteration cap is ``H = 2 c``, where c is the descriptor's iteration
cap when it is not zero, else the cap of the queue. The descriptor value is
used only when it is lower than the acting cap of the queue, so with a DECODE
cap of 0 all jobs of the queue have ``H = 2``.

The CRC check runs over the K hard decisions of a half-iteration in natural
order, with the polynomial g of the queue (the L low coefficients, x^L
implied), its length L (1 to 24) and its initial value. The register r of L
bits starts at the initial value, and for each bit b: ``fb = r[L-1] ^ b``, ``r = (r << 1) mod 2^L``,
and r ^= g when fb is 1. The check passes when r is 0 after the last bit. A
length of 0 disables the CRC.

Stability passes at half-iteration h >= 3 when its hard decisions equal those
of half-iteration h - 2.

.. list-table::
   :header-rows: 1

   * - early termination
     - code
     - a half-iteration passes when
   * - off
     - 0
     - never
   * - CRC
     - 1
     - the CRC passes
   * - stability
     - 2
     - the decisions are stable
   * - both
     - 3
     - the CRC passes and the decisions are stable

The job stops at the first passing half-iteration, or after half-iteration H.
The delivered result (hard decisions, LLR export, half-iteration count) is the
one of the stopping half-iteration. The status is CRC_FAIL when the CRC is
enabled (mode 1 or 3 with L > 0) and the delivered decisions fail it, and OK
otherwise. An early-termination mode that uses the CRC with L = 0 behaves as
if the CRC never passes.

Rate recovery and HARQ
----------------------

A decode job's input is either an LLR circular buffer (format 0), LLRs in
natural order (format 1) or I/Q symbols (format 2, demapped first into a
circular buffer). Its output to the engine is the three streams d0, d1 and d2
of K + 4 signed 8-bit LLRs.

Circular buffer
~~~~~~~~~~~~~~~

Each stream is written row by row into a matrix of 32 columns and
``R = ceil((K + 4) / 32)`` rows, ``KP = 32 R`` entries, after
``ND = KP - (K + 4)`` leading dummy entries, so ``y(ND + k) = d(k)``. The
column permutation P of the queue (32 entries of 5 bits) gives the read
order:

* streams 0 and 1: ``v(j) = y(P[j div R] + 32 (j mod R))``,
* stream 2: ``v(j) = y((P[j div R] + 32 (j mod R) + 1) mod KP)``.

The circular buffer w has ``Ncb = 3 KP`` entries: ``w(j) = v0(j)`` for
j < KP, then ``w(KP + 2j) = v1(j)`` and ``w(KP + 2j + 1) = v2(j)``.

A position of w is null when it holds a dummy entry of any stream, or a filler
entry, which is d0(k) or d1(k) for k below the descriptor's filler count F
(F < K). The received LLRs e(0) ... e(E-1) fill the non-null positions of w in
order, starting at position k0 of the descriptor (0 <= k0 < Ncb) and wrapping
from Ncb - 1 to 0. E can exceed the number of non-null positions, in which
case positions repeat.

With symbol input, E / 2b symbols are read and demapped, and their LLRs are
e(0) ... e(E-1) in the demapper's output order. The descriptor check bounds
neither E nor k0 for format 2. A k0 of Ncb or more starts the fill at position
0, as the wrap from Ncb - 1 would, and E = 0 reads nothing and adds nothing.

Combining
~~~~~~~~~

The soft buffer b has Ncb signed 8-bit entries. It starts as the HARQ input
(HARQ mode combine) or as zeros (modes none and store), and null positions
start at 0 in all modes. Then, for m = 0, 1 ... E - 1 in this order,
``b(p(m)) = sat(b(p(m)) + e(m), 127)``, p(m) being the position that e(m)
fills. Because the adds saturate, this order is part of the result.

The streams given to the engine are read back through the same permutation,
with one exception: d0(k) and d1(k) for k < F are +127 (filler bits are known
zeros).

In HARQ modes combine and store, the Ncb bytes of b (null positions as 0) are
written to the HARQ output offset after the last add. They are valid once the
job completes with status OK or CRC_FAIL, and the job's completion waits for
their write responses. A QPP job whose pair is not a permutation writes no
HARQ output at all, so the output area keeps its old contents when such a job
ends with TABLE. The same holds for a table-mode job whose table is not a
permutation (TABLE) or cannot be read (WINDOW or BUS). A job must not write
its own HARQ input, so the input and output offsets must differ when the
mode is combine (checked with the descriptor).

Natural order input
~~~~~~~~~~~~~~~~~~~

Format 1 has ``3 (K + 4)`` bytes, entry n (0 <= n < K + 4) holding d0(n),
d1(n) and d2(n) at bytes 3n, 3n + 1 and 3n + 2. E and k0 are ignored. Every
byte goes through one saturating add onto the HARQ input or onto 0, so a
received -128 reaches the engine as -127. HARQ combining works on the same
layout, and the filler rule applies to the engine input only.

Memory layout
~~~~~~~~~~~~~

Every address of a descriptor is 32-byte aligned. Every read covers whole
32-byte beats, and a read of n bytes at address a touches
``[a, a + 32 ceil(n / 32))``. Writes use byte strobes and touch only the
bytes that they write. Byte b of a beat is bits ``[8b +: 8]``.

.. list-table::
   :header-rows: 1

   * - data
     - size in bytes
     - region
   * - circular buffer input
     - E
     - window, at the input address
   * - natural order input
     - 3 (K + 4)
     - window, at the input address
   * - I/Q symbol input
     - 8 per symbol
     - window, at the input address
   * - interleaver table
     - 2 K
     - window, at the table address
   * - HARQ input and output
     - Ncb (3 (K + 4) for format 1)
     - HARQ partition, at HARQ base + offset
   * - hard decisions
     - K / 8, bit k at bit (k mod 8) of byte k div 8
     - window, at the output address
   * - LLR export
     - K, one signed byte per bit
     - window, at the LLR address
   * - encoder input
     - K / 8, packed as the hard decisions
     - window, at the input address
   * - encoder output
     - ceil(E / 8), bit m at bit (m mod 8) of byte m div 8
     - window, at the output address
   * - demapper output
     - 2 x bits per dimension per symbol, one signed byte per bit
     - window, at the output address

Demapper
--------

A symbol is 8 bytes: I (bits 15:0), Q (bits 31:16), and an unsigned scale s
(bits 47:32), all little-endian, with bits 63:48 unused. I, Q and s each have
eight fractional bits, and I and Q are two's complement. They are measured in
units where the PAM levels of each dimension are the odd integers ``a_j = 2j -
(2^b - 1)``, j = 0 ... 2^b - 1, for b bits per dimension (b = 1 to 5, QPSK to
1024-QAM, given by the modulation field of the descriptor as b - 1). s is the
channel's ``1 / (2 sigma^2)`` in the same units.

Per dimension with received value r, the demapper forms
``t = (s * r) >> 8`` and, for every level, the metric
``m_j = (2 a_j t - a_j^2 s) >> 4`` (four fractional bits). The level of index j
carries the Gray label ``g = j ^ (j >> 1)``, whose bit b - 1 goes first in the
output.

The metrics are folded by max* in a segment tree over j (pairs (0, 1),
(2, 3) ..., then pairs of those). For label bit i, bit i of g is constant on
aligned blocks of 2^i levels, so each side's max* is the balanced-tree max*
(in increasing block order) of the tree nodes of the blocks whose label bit i
is 0, respectively 1. The output LLR of bit i is ``sat(M0 - M1, 127)``. The
max* uses the queue's correction mode on 32-bit signed values.

Compared with the exact LLR (natural logarithms in place of max*), an output
that is not saturated differs by at most ``2 (b - 1) e + 2 ((2^b - 1) / 128 +
1 / 16)`` in LLR units. Here e is the largest error of one integer max*
against ``max + ln(1 + exp(-|a - b|))`` on the grid of four fractional bits:
0.694 for max-log, 0.299 for constant (at x = T) and 0.108 for best fit. Each
side of an output passes through b - 1 max* levels and the errors of the two
sides can add. The second term covers the truncation of t and of the metrics.

Demap jobs write the LLRs, I bits before Q bits for every symbol, to the output
address. Decode jobs with symbol input feed them to rate recovery as e(m).

The demapper is shared by demap jobs and by the loads of decode jobs with
symbol input. A demap job gives it up at least every 1,024 symbols, and a
waiting load then takes it, so the load waits at most 256 cycles at four
symbols per cycle. Its reads can also queue behind at most 16 read bursts of 16
beats of the demap job (256 cycles), and its writes behind 8 write bursts (128
cycles). With the demapper and DMA pipelines added and the sum rounded up, a
decode job with symbol input completes at most 1,024 cycles later beside
back-to-back demap jobs than on an otherwise idle block. A 16-QAM demap job of
at least 24,000 symbols sustains at least 3.8 symbols per cycle from its first
read to its last write response when reads are answered in 100 cycles. Its
time is a quarter cycle per symbol plus a fixed cost of about 250 cycles and
about 2 cycles for every 1,024 symbols, so a job of 16,000 symbols reaches
about 3.75 symbols per cycle.

Encoder
-------

An encode job reads K information bits, sets the first F to 0 (filler),
encodes both constituent codes with termination, builds d0, d1 and d2 as in
the stream table, and reads E bits from the circular buffer starting at k0,
skipping null positions (dummy and filler), wrapping as rate recovery does. The
E bits are written packed, and the last byte is padded with zeros. The input
format field does not change the output of an encode job. An interleaver table
that is not a permutation, or a QPP pair that is not one, ends an encode job
with status TABLE.

The engine cycles of an encode job are counted from taking the job to
offering its end. Let L_r be the cycles from the AR handshake of the job's
first read to its first R beat, and L_w those from the last W beat of its
last write to that write's B handshake, both seen at the AXI4 ports. Let N be
the number of chunks that the rate matcher walks, from the
chunk that holds position k0 to the chunk that yields output bit E - 1 (the
chunks are defined in the encoder design note), and D = 40 the cycles that
the block itself adds between the encoder and the ports (the read request and
its first beat through tf_dma, and the last write burst, which is issued only
once all its beats are buffered, with its response). When the ports take all
requests and beats without a stall apart from these latencies, a job that
ends OK takes at most

* ``max(ceil(K / 256) + K / 8 + L_r, 230) + N + 28 + L_w + D`` cycles with a
  QPP interleaver, where 230 bounds the time to the permutation verdict, which
  all writes wait for, and
* ``ceil(K / 256) + K / 8 + ceil(K / 64) + N + 28 + L_r + L_w + D`` cycles
  with a table, provided the table arrives at one beat every two cycles or
  faster and the table check is idle when the job is taken (after a reset, or
  after a table job that ended early, it first clears its bitmaps for 140
  cycles).

Without filler bits (F = 0), N is at most ``ceil(E / 8) + 2``. For example, a
QPP job with K = 6,144, F = 0, k0 = 0 and E = 18,444 (one whole lap) walks
N = 416 + 800 = 1,216 chunks, so it takes at most
``24 + 768 + 1,216 + 28 + 40 = 2,076`` cycles plus L_r and L_w, against
the scheduler's charge of 3,074. The encoder alone, with L_r and L_w taken at
its own DMA client port and without D, takes at most 2,036 cycles plus them.
