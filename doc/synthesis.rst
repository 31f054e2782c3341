Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to learn early whether the
RTL meets 533 MHz and the area budgets. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), and every RAM over 4,096 bits is
one of the platform's SRAM or register file macros. ``make synth`` runs both
builds and leaves the netlists and reports in ``build/syn/large`` and
``build/syn/small``. The commands and settings live in ``tools/``.

Every figure below was measured by ``make synth`` on commit ``83881d4`` with
the uncommitted edits of ``pln_queue_adm``, the interrupt unit's pick and the DMA unit
that were in the tree at the time. The units are still changing, and the
figures move by a few percent from run to run. The slack of one path can
move by more than 100 ps between runs, so the worst paths of two runs of
nearly the same RTL are often different paths.

Setup
-----

- Each unit below ``pln_top`` stays a module of its own, and so does
  ``pln_pi_engine`` inside ``pln_pi``. Logic is not moved across these
  borders, so the area of each unit is its own.
- Macro area is listed apart and never counted in the standard-cell area.
- Registers keep the polarity of the RTL, so the netlists can be proved
  equivalent to it.
- Nets that reach eight or more register or macro pins get their buffer trees
  in synthesis. Without them the path reports show such nets as one small cell
  and nanoseconds late.

The constraints are in ``syn/constraints.sdc``. They hold no exceptions.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 1,876 ps (533 MHz)
   * - Input delay, all inputs but ``clk``
     - 375 ps late, 40 ps early
   * - Output delay, all outputs
     - 375 ps late, -20 ps early
   * - Input drive
     - BUFx2 of the RVT library
   * - Output load
     - 2 fF

``rst_n`` is synchronous, so it is timed as a data input like any other.

Synthesis gives two views of timing, and we quote both:

- The layout estimate adds wires from a rough placement, the clock tree and
  the buffers at the ports. Synthesis steers by this figure.
- The ideal-clock figure is static timing of the netlist with an ideal clock
  and wires by fan-out alone. It gives the ten worst paths and the worst path
  into each unit.

Neither replaces timing after layout.

Area
----

.. list-table:: Standard-cell and macro area in um2, measured by ``make synth``
   :header-rows: 1

   * - Unit
     - Small cells
     - Small share
     - Small macros
     - Large cells
     - Large macros
   * - ``pln_xfer``
     - 7,598
     - 34.5%
     - 788
     - 8,680
     - 788
   * - ``pln_dma``
     - 3,511
     - 16.0%
     - 0
     - 3,524
     - 0
   * - ``pln_queue``
     - 2,090
     - 9.5%
     - 0
     - 2,264
     - 1,483
   * - ``pln_stage``
     - 2,016
     - 9.2%
     - 11,008
     - 2,010
     - 11,008
   * - ``pln_ctx``
     - 1,730
     - 7.9%
     - 3,035
     - 1,691
     - 16,321
   * - ``pln_decode``
     - 1,140
     - 5.2%
     - 0
     - 1,197
     - 0
   * - ``pln_cpl``
     - 944
     - 4.3%
     - 3,956
     - 1,768
     - 3,956
   * - ``pln_intr``
     - 802
     - 3.6%
     - 0
     - 1,258
     - 742
   * - ``pln_pi`` without the engine
     - 521
     - 2.4%
     - 0
     - 521
     - 0
   * - ``pln_pi_engine``
     - 425
     - 1.9%
     - 0
     - 424
     - 0
   * - ``pln_be``
     - 382
     - 1.7%
     - 0
     - 382
     - 0
   * - ``pln_fetch``
     - 340
     - 1.5%
     - 989
     - 505
     - 989
   * - ``pln_mbox``
     - 260
     - 1.2%
     - 0
     - 969
     - 0
   * - ``pln_bar``
     - 171
     - 0.8%
     - 0
     - 177
     - 0
   * - ``pln_ctrl``
     - 74
     - 0.3%
     - 0
     - 73
     - 0
   * - ``pln_top`` itself
     - 3
     - 0.0%
     - 0
     - 5
     - 0
   * - Total
     - 22,006
     - 100%
     - 19,775
     - 25,447
     - 35,287

.. list-table:: Area budgets, measured by ``make synth``
   :header-rows: 1

   * - Budget
     - Target
     - Measured
     - Result
   * - Standard-cell area, large over small
     - at most 1.6
     - 1.16
     - met
   * - ``pln_pi_engine`` share of the small build's standard-cell area
     - at most 10%
     - 1.9%
     - met

The whole of ``pln_pi`` with its engine is 4.3% of the small build.

The ratio stays low because the state that grows with the build (context
entries and context state) sits in macros, while the eight DMA channels, the
protection pipe and the DMA engine are the same in both builds.

``pln_xfer`` is a third of the standard-cell area. The PRP rings and the
segment FIFOs of its eight channels are each one RAM shared by the channels,
and both map onto register file macros (788 um2 in all).

Timing
------

Both builds meet 533 MHz by the layout estimate and miss it at an ideal
clock.

.. list-table:: Worst setup slack at 1,876 ps, measured by ``make synth``
   :header-rows: 1

   * - Build
     - Layout estimate
     - Ideal clock
   * - Large
     - 0.1 ps
     - -82 ps
   * - Small
     - 13.7 ps
     - -151 ps

The worst path of the layout estimate is the same construct in both builds.
It runs in ``pln_xfer`` from ``rsv_cnt`` of one channel through the
scheduler's job pick to the order FIFO (``u_sched.u_ord_fifo.count``) in the
large build and to the job slice (``u_sched.u_job_skid``) in the small one.

In the small build the ten worst endpoints at an ideal clock all start at the
read pointer of the order FIFO of ``pln_fetch``. In the large build they are
bits of the request snapshot of the interrupt unit's pick, reached from the ``rst_n``
port through six cells.

.. list-table:: Ten worst paths at an ideal clock, measured by ``make synth``
   :header-rows: 1

   * - Small endpoint
     - Depth
     - Slack
     - Large endpoint
     - Depth
     - Slack
   * - ``u_fetch/u_order_fifo.count[2]``
     - 21
     - -151 ps
     - ``u_intr/u_pick.snap[11]``
     - 6
     - -82 ps
   * - ``u_fetch/u_order_fifo.count[1]``
     - 18
     - -124 ps
     - ``u_intr/u_pick.snap[27]``
     - 6
     - -82 ps
   * - ``u_fetch/u_order_fifo.count[0]``
     - 19
     - -94 ps
     - ``u_intr/u_pick.snap[37]``
     - 6
     - -82 ps
   * - ``u_fetch/out_sqid[0]``
     - 17
     - -13 ps
     - ``u_intr/u_pick.snap[41]``
     - 6
     - -82 ps
   * - ``u_fetch/out_sqid[6]``
     - 17
     - -13 ps
     - ``u_intr/u_pick.snap[43]``
     - 6
     - -82 ps
   * - ``u_fetch/u_order_fifo.rd_ptr[1]``
     - 17
     - -7 ps
     - ``u_intr/u_pick.snap[45]``
     - 6
     - -82 ps
   * - ``u_fetch/u_order_fifo.rd_ptr[0]``
     - 17
     - 0 ps
     - ``u_intr/u_pick.snap[53]``
     - 6
     - -82 ps
   * - ``u_fetch/out_sqid[4]``
     - 16
     - 1 ps
     - ``u_intr/u_pick.snap[61]``
     - 6
     - -82 ps
   * - ``u_fetch/out_sqid[5]``
     - 16
     - 1 ps
     - ``u_intr/u_pick.snap[51]``
     - 6
     - -78 ps
   * - ``u_fetch/out_sqid[2]``
     - 16
     - 3 ps
     - ``u_intr/u_pick.snap[60]``
     - 6
     - -78 ps

Depth counts the cells after the launching register or port.

The protection engine meets the clock with 496 ps (small) and 363 ps (large)
to spare.

Paths near the clock
--------------------

The table lists every unit whose worst path misses at an ideal clock in either
build. The layout estimate meets all of them, so they are paths to watch after
layout rather than firm failures.

.. list-table:: Worst path into each unit at an ideal clock
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - Path (start to end, cells)
     - Construct
   * - ``pln_fetch``
     - 13 ps
     - -151 ps
     - ``u_order_fifo.rd_ptr`` to ``u_order_fifo.count``, 21
     - The head tag of the order FIFO selects ``tag_sent``, ``tag_err`` and
       ``tag_rx_done`` of that tag, the send or drop decision follows, and the
       pop updates the FIFO in the same cycle.
   * - ``pln_intr``
     - -82 ps
     - 478 ps
     - ``rst_n`` to ``u_pick.snap``, 6
     - The port's input delay and its buffer tree to the cleared snapshot
       flops. Another run of the same ``pln_intr`` RTL met this path with
       187 ps.
   * - ``pln_queue``
     - -71 ps
     - 75 ps
     - ``db_qid`` to the read enable of ``u_cq_ram``, 30
     - The arbiter checks each source's rows against the pipeline
       (``row_busy``), picks one, and the picked operation's kind and ``ok``
       bit drive the SQ and CQ RAM read enables in the same cycle.
   * - ``pln_xfer``
     - -66 ps
     - 40 ps
     - ``g_chan[2].job_cnt`` to ``g_chan[6].job_cnt``, 36
     - The scheduler's job pick over the eight channels and the take back to
       the channel counters in one cycle.
