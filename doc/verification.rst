Verification
============

The RTL is checked three ways. Simulation tests are registered in the
``tests.list`` files under ``dv/`` and run by ``make test``. Every unit has a
bound checker in ``dv/checkers`` whose concurrent assertions run in every
simulation that contains the unit. SymbiYosys proofs under ``dv/formal`` run
by ``make formal``, which is part of ``make ci``.

Formal proofs
-------------

Each proof is a harness that instantiates one unit at small sizes, drives its
inputs freely within the protocol of its neighbours and checks the unit's
ordering, ownership and loss rules. Yosys reads the harness through
``read_slang``, which takes immediate assertions but not sequences, so the
harness writes every rule as a plain assertion over its own bookkeeping. The
same rule is written again as a concurrent assertion in the unit's checker
(``tf_fifo_chk``, ``tf_sch_chk``, ``tf_qm_cpl_chk``), so every simulation
checks it at the block's sizes too.

``make formal`` runs every ``.sby`` file under ``dv/formal`` with two proofs
at a time and prints one line per proof with its engine, its bound and its run
time. It fails when a proof fails, when it does not finish within
``FORMAL_TIMEOUT`` (900 s) or when a tool is missing, because an undecided
proof is not a pass. A bounded proof (``bmc``) covers every trace from reset up
to its depth and nothing beyond it. An unbounded one (``abc pdr`` or
k-induction) covers every reachable state.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and sizes
     - rules
     - engine, bound
   * - fifo
     - tf_fifo, 8 bits wide, depths 1, 3 and 4, free pushes, pops and clears
     - every pushed word is popped once, in push order, and the count and both
       flags follow a reference queue of the same depth
     - abc pdr, unbounded
   * - ilv
     - tf_ilv_net, 3 lanes, 2 banks, FIFO depth 4
     - a solver-chosen entry is written once, at the pop its order predicts,
       with its data, and no FIFO overflows (doc/interleaver.rst)
     - smtbmc, k-induction at depth 4
   * - sch
     - tf_sch at 2 queues and one engine (two slots), decode jobs only, with
       the encoder and the demap job unit busy
     - progress and the deficit floor as below, dispatch into an empty slot
       only, one pop per cycle, and ownership: a popped job reaches its slot
       before the next pop, the job dispatched is the job popped, no job is in
       two slots, and the job that goes back to its queue is the cancelled one
     - abc bmc3, depth 23
   * - cpl
     - tf_qm_cpl with jobs of queues 0 and 1, entries 0 to 7, rings of 1 to
       8 slots, free requests, DMA stalls and responses
     - a handle is freed once and only while the writer owns it, every owned
       handle is in a FIFO or a stage, completions of a queue go to
       consecutive ring slots, a response frees a handle of the queue of the
       oldest open write, and CPL_TAIL covers exactly the slots answered OK
     - abc bmc3, depth 12

The scheduler proof is bounded because its progress rule counts to 16 and its
deficits are 24-bit sums, and PDR did not close the ownership rules alone
within 15 minutes. A head can first be seen in cycle 2 after reset, and a
pop needs a registered view, a decision and a fire, so the first pop comes in
cycle 4 and a violation of the progress rule needs at least 18 cycles. The
depth of 23 catches every stall of 16 counted cycles that starts within five
cycles of the first head, which covers the first jobs of both queues. Stalls that need many refills first, and the deficit floor, which
23 cycles cannot reach, are covered by the sch_mixed simulations with the
same assertions in ``tf_sch_chk``. The harness keeps the weights to 1 or 3,
the quantum to 64 or 256 and end reports below 2^17 cycles, which keeps the
refill compares small enough for the solver. Job handles are unique in the
harness because a queue's entry counter does not wrap within 23 cycles.

The completion writer proof is bounded too. Its rules compare counts kept by
the harness with the writer's own pointers and FIFO counts, and the solver
slows sharply past 12 cycles, so the depth is 12. In 12 cycles from reset up
to four writes are open at once, in both queues, and rings of up to four
slots wrap. A full outstanding FIFO of eight writes and the wrap of an
eight-slot ring are not reached, and are left to the completion ring tests
(top_cpl_ring_full) with the same rules in ``tf_qm_cpl_chk``.

A failed assertion from ``abc pdr`` comes without a trace. To see one, run
the harness with ``mode bmc`` and the ``smtbmc`` engine, which writes a VCD
under ``build/formal/<proof>``.
