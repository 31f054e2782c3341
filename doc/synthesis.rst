Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to learn early whether the
RTL meets 533 MHz and the area budgets. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), and every RAM over 4,096 bits is
one of the platform's SRAM or register file macros. ``make synth`` runs both
builds and leaves the netlists and reports in ``build/syn/large`` and
``build/syn/small``. The commands and settings live in ``tools/``.

Every figure below was measured by ``make synth`` on commit ``b795033`` with
the uncommitted edits of ``pln_ctrl``, ``pln_mbox`` and ``pln_queue`` that were
in the tree at the time. The units are still changing, so the figures will
move by a few percent from run to run.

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
     - 13,727
     - 48.2%
     - 0
     - 14,833
     - 0
   * - ``pln_dma``
     - 3,447
     - 12.1%
     - 0
     - 3,470
     - 0
   * - ``pln_queue``
     - 2,067
     - 7.3%
     - 0
     - 2,177
     - 1,483
   * - ``pln_stage``
     - 2,018
     - 7.1%
     - 11,008
     - 2,020
     - 11,008
   * - ``pln_ctx``
     - 1,721
     - 6.0%
     - 3,035
     - 1,676
     - 16,321
   * - ``pln_decode``
     - 1,129
     - 4.0%
     - 0
     - 1,198
     - 0
   * - ``pln_cpl``
     - 941
     - 3.3%
     - 3,956
     - 1,785
     - 3,956
   * - ``pln_pi_engine``
     - 813
     - 2.9%
     - 0
     - 789
     - 0
   * - ``pln_intr``
     - 798
     - 2.8%
     - 0
     - 1,252
     - 742
   * - ``pln_pi`` without the engine
     - 536
     - 1.9%
     - 0
     - 529
     - 0
   * - ``pln_be``
     - 394
     - 1.4%
     - 0
     - 395
     - 0
   * - ``pln_fetch``
     - 338
     - 1.2%
     - 989
     - 508
     - 989
   * - ``pln_mbox``
     - 300
     - 1.1%
     - 0
     - 990
     - 0
   * - ``pln_bar``
     - 174
     - 0.6%
     - 0
     - 173
     - 0
   * - ``pln_ctrl``
     - 73
     - 0.3%
     - 0
     - 74
     - 0
   * - ``pln_top`` itself
     - 3
     - 0.0%
     - 0
     - 6
     - 0
   * - Total
     - 28,478
     - 100%
     - 18,987
     - 31,871
     - 34,498

.. list-table:: Area budgets, measured by ``make synth``
   :header-rows: 1

   * - Budget
     - Target
     - Measured
     - Result
   * - Standard-cell area, large over small
     - at most 1.6
     - 1.12
     - met
   * - ``pln_pi_engine`` share of the small build's standard-cell area
     - at most 10%
     - 2.9%
     - met

The whole of ``pln_pi`` with its engine is 4.7% of the small build.

The ratio stays low because the state that grows with the build (context
entries and context state) sits in macros, while the eight DMA channels, the
protection pipe and the DMA engine are the same in both builds.

``pln_xfer`` is almost half of the standard-cell area. Each of its eight
channels holds a PRP ring of 8 x 128 bits (104 of them used) and a segment FIFO
in flip-flops, because each array alone is under the 4,096-bit macro
threshold. In the small
build their flip-flops take 3,700 um2, with their read multiplexers on top.
The architecture plans the PRP prefetch as one RAM of 8 channels x 8 x 128
bits, which would map onto a register file macro.

Timing
------

Both builds miss 533 MHz, and the miss comes from one construct, the CRC of
the protection engine.

.. list-table:: Worst setup slack at 1,876 ps, measured by ``make synth``
   :header-rows: 1

   * - Build
     - Layout estimate
     - Ideal clock
   * - Large
     - -785 ps
     - -936 ps
   * - Small
     - -947 ps
     - -1,082 ps

The ten worst endpoints of each build are bits of the engine's first CRC
stage. In the large build they all start at ``s0_data[7]`` of ``pln_pi``. In
the small build nine start at the cover select ``s0_cover[2]`` and one at
``s0_data[6]``. They run through 55 to 63 cells.

.. list-table:: Ten worst paths at an ideal clock, measured by ``make synth``
   :header-rows: 1

   * - Small endpoint
     - Depth
     - Slack
     - Large endpoint
     - Depth
     - Slack
   * - ``u_engine/s1_part[7]``
     - 61
     - -1,082 ps
     - ``u_engine/s1_part[15]``
     - 57
     - -936 ps
   * - ``u_engine/s1_part[9]``
     - 63
     - -1,059 ps
     - ``u_engine/s1_part[11]``
     - 57
     - -923 ps
   * - ``u_engine/s1_part[15]``
     - 60
     - -1,057 ps
     - ``u_engine/s1_part[13]``
     - 56
     - -920 ps
   * - ``u_engine/s1_part[0]``
     - 61
     - -1,051 ps
     - ``u_engine/s1_part[0]``
     - 56
     - -897 ps
   * - ``u_engine/s1_part[11]``
     - 61
     - -1,033 ps
     - ``u_engine/s1_part[4]``
     - 56
     - -891 ps
   * - ``u_engine/s1_part[2]``
     - 60
     - -984 ps
     - ``u_engine/s1_part[7]``
     - 56
     - -890 ps
   * - ``u_engine/s1_part[3]``
     - 60
     - -978 ps
     - ``u_engine/s1_part[2]``
     - 56
     - -888 ps
   * - ``u_engine/s1_part[13]``
     - 60
     - -978 ps
     - ``u_engine/s1_part[9]``
     - 55
     - -883 ps
   * - ``u_engine/s1_part[4]``
     - 60
     - -977 ps
     - ``u_engine/s1_part[3]``
     - 56
     - -883 ps
   * - ``u_engine/s1_part[12]``
     - 59
     - -972 ps
     - ``u_engine/s1_part[12]``
     - 55
     - -867 ps

Depth counts the cells after the launching register.

The engine computes ``part`` with ``crc_beat``, which shifts the 128 data bits
into the CRC one bit at a time. Synthesis keeps that loop as a chain of XOR
gates instead of a tree. ``crc_zeros`` in the second stage has the same form.
Each CRC bit should be written as the XOR reduction of the data under a
constant mask (``^(shifted & Mask[k])``), with the 16 masks computed by a
constant function at elaboration, and likewise for the zero extension. That
form is about seven XOR levels deep.

As a check we let synthesis rebuild hand-written XOR chains as trees (the
``SYN_REBUILD`` setting of the synthesis make include). ``make synth`` then
met the layout estimate in both builds, with 30 ps to spare in the large build
and 8 ps in the small one. The engine path fell to 12 or 13 cells with about
400 ps to spare, and the standard-cell area fell by 1.3%. The worst path of
the layout estimate then runs in ``pln_dma`` from the read pointer of the
return FIFO in ``u_rd_track`` to the output skid buffer of ``u_rd_align``.
We keep that setting off, so the figures above show the RTL as written.

Paths near the clock
--------------------

While one path is out of reach, synthesis stops spending area on paths that
miss by less, so the other negative slacks of the default run overstate those
paths. The table therefore comes from the run with the XOR chains rebuilt
(``make synth`` with ``SYN_REBUILD`` set). It lists every unit whose worst
path still misses at an ideal clock. The layout estimate meets all of them, so
they are paths to watch after layout rather than firm failures.

.. list-table:: Worst path into each unit at an ideal clock, CRC rebuilt
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - Path (start to end, cells)
     - Construct
   * - ``pln_ctx``
     - -371 ps
     - 41 ps
     - ``u_state.s2_ev`` to ``u_state.u_out_fifo``, 28
     - Stage 2 of ``pln_ctx_state`` does the forward compare against
       ``hist1`` and ``hist2``, the first-failing-block compare with
       ``status_rank`` and the completion test in one cycle.
   * - ``pln_decode``
     - -251 ps
     - 220 ps
     - ``s1_sqe`` to ``u_range.end_lo``, 28
     - ``{carry, end_lo} = slba[31:0] + nlb`` in one stage straight from
       ``s1_sqe``. A 16-bit add with the upper half incremented apart
       (carry select) shortens it.
   * - ``pln_intr``
     - -223 ps
     - 179 ps
     - ``cfg_msix_fmask`` to the group arbiter mask, 19
     - The ``cfg_msix_fmask`` port enters the arbitration without a register.
   * - ``pln_cpl``
     - -114 ps
     - 140 ps
     - ``u_pick.held_valid`` to ``head``, 30
     - ``pop_cq`` from the pick selects ``head[pop_cq]`` and ``tail[pop_cq]``
       (65-way in the large build), ``pop_last`` compares them, and the
       result decides the ``nonempty`` and ``head`` writes in the same cycle.
   * - ``pln_xfer``
     - -106 ps
     - -119 ps
     - ``u_prp.r_left`` to ``u_prp.r_left``, 37 to 39
     - ``r_left_mid = r_left - lo_entry``, then ``r_left_mid > 1`` and a second
       decrement in ``pln_xfer_prp``. Both decrements can be computed from
       ``r_left`` in parallel.
   * - ``pln_queue``
     - -103 ps
     - 53 ps
     - ``p3_op`` to ``sq_del_done``, 33
     - Stage 3 reads ``credit[row(p3_op.cq)]`` through a 65-way multiplexer
       and takes ``min3`` of it before the writes.
   * - ``pln_dma``
     - -92 ps
     - 0 ps
     - ``cfg_mrrs`` to ``u_rd_issue.u_ar_skid``, 18 to 20
     - ``pln_dma_rd_issue`` derives the read boundary from the ``cfg_mrrs``
       port in the same cycle as the split. The limit should be decoded into
       a register first. The same port reaches ``tag_beats`` of ``pln_fetch``
       with 20 ps to spare.

``pln_bar`` drives ``s_bar_awready``, ``s_bar_wready`` and ``s_bar_arready``
from ``rst_n`` through logic, so these ports have a path from input to output
that uses both port budgets. In the default runs it missed the layout estimate
by 79 ps (small) and 126 ps (large), part of which is the relaxation described
above. Registered ready signals remove that path.
