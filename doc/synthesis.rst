Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to check the area budgets
and the 533 MHz clock before layout. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), less the cells that the platform
bars from its own flow. Every RAM over 4,096 bits is one of the platform's
SRAM or register file macros, whose models are in ``rtl/macros``.
``make synth`` runs both builds and writes the netlist and reports of each
to ``build/syn/large`` and ``build/syn/small``. The figures that this note
quotes are collected in ``summary.txt`` there. The commands and settings of
synthesis are in ``tools/``.

Setup
-----

- Each unit below ``pln_top`` is kept as a module of its own, and so is
  ``pln_pi_engine`` inside ``pln_pi``. Logic is not moved across these
  borders, so the area of each unit is its own.
- Registers keep the polarity of the RTL, which the equivalence proofs of
  layout need.
- Nets that reach eight or more register or macro pins get their buffer
  trees in synthesis and keep them. Without the trees the path reports show
  such a net as one small cell that arrives nanoseconds late.
- The parameters of a build are those of its file list (``rtl/pln_large.f``
  or ``rtl/pln_small.f``).

The constraints are in ``syn/constraints.sdc`` and are shared with layout.
They hold no timing exceptions.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 1,876 ps (533 MHz)
   * - Input delay, every input but ``clk``
     - 375 ps late, 30 ps early
   * - Output delay, every output
     - 375 ps late, -20 ps early
   * - Input drive
     - BUFx2 of the RVT library
   * - Output load
     - 2 fF

The late side of a port takes a fifth of the period. The early side of
every port and the late side of the inputs are counted from the clock at a
state register of ``u_ctrl``, because the neighbours of the block see the
clock after a tree like our own, and the late side of the outputs from the
ideal edge. Synthesis has no clock tree, so that pin sees the ideal edge
and only the late side matters there. ``rst_n`` is synchronous and is timed
as a data input like any other.

Timing views
------------

Synthesis gives two views of setup timing at 1,876 ps, and we quote both:

- The layout estimate adds wires from a rough placement, the clock tree and
  the buffers at the ports. Synthesis steers by this figure and trades the
  time it leaves spare for area.
- The ideal-clock figure is static timing of the netlist with an ideal clock
  and wires by fan-out alone. It gives the ten worst endpoints and the worst
  path into each unit.

Neither replaces timing after layout, which is the sign-off figure (see the
layout notes). Synthesis writes the same netlist for the same sources, but
an edit in one unit can move the slack of paths in units that did not change
by tens of ps in either view.

Counting rules
--------------

- The standard-cell area of a unit is the Liberty area of the cells below
  its instance (``u_<unit>``). The cells below ``u_pi/u_engine`` count to
  ``pln_pi_engine`` and not to ``pln_pi``. Cells outside every unit count to
  ``pln_top`` itself.
- Macro area is listed apart and is never counted in the standard-cell area.
- The cell ratio is the large build's standard-cell area over the small
  build's, macros excluded. It must be at most 1.6.
- The engine share is the standard-cell area of ``pln_pi_engine`` over the
  standard-cell area of the whole small build. It must be at most 10%.
- The clock is met in a view when the worst setup slack of that view is at
  least 0 ps.
- The depth of a path counts the cells after the launching register or port.

Figures
-------

The figures of this section were measured by ``make synth`` on commit
``565f071``, the RTL with Zone Append and the port-level mends of the
transfer unit, the DMA engine and the mailbox. The small build's run is the
synthesis step of ``make pnr`` on the same commit. The tables are filled from
``summary.txt`` of the two builds, and the worst path by the layout estimate
from ``estimate.txt``. Release 1.0 (commit ``ed84a53``) gave a protection
engine of 422 um2 (1.6% of the small build), a small build of 27,053 um2 and
a large build of 28,699 um2, with slacks of 6.2 and 7.1 ps (small) and 46.4
and 92.4 ps (large) by the layout estimate and at an ideal clock. The RTL
with Dataset Management alone (commit ``f172356``) gave 29,248 um2 (small)
and 31,319 um2 (large), and the RTL with Zone Append before the mends
(commit ``76e6d8b``) 33,705 um2 (small) and 33,433 um2 (large).

.. list-table:: Standard-cell and macro area per unit in um2, ``make synth``, commit ``565f071``
   :header-rows: 1

   * - Unit
     - Small cells
     - Small share
     - Small macros
     - Large cells
     - Large macros
   * - ``pln_xfer``
     - 10,673
     - 31.5%
     - 871
     - 10,735
     - 953
   * - ``pln_ctx``
     - 4,416
     - 13.1%
     - 3,117
     - 1,115
     - 18,779
   * - ``pln_dma``
     - 3,658
     - 10.8%
     - 0
     - 3,701
     - 0
   * - ``pln_err``
     - 2,311
     - 6.8%
     - 0
     - 3,242
     - 0
   * - ``pln_stage``
     - 2,190
     - 6.5%
     - 11,008
     - 2,198
     - 11,008
   * - ``pln_queue``
     - 2,144
     - 6.3%
     - 0
     - 2,332
     - 1,483
   * - ``pln_mbox``
     - 1,655
     - 4.9%
     - 0
     - 2,067
     - 1,483
   * - ``pln_cpl``
     - 1,285
     - 3.8%
     - 459
     - 2,007
     - 3,520
   * - ``pln_decode``
     - 1,270
     - 3.8%
     - 0
     - 1,330
     - 0
   * - ``pln_intr``
     - 800
     - 2.4%
     - 0
     - 1,248
     - 742
   * - ``pln_pi`` without the engine
     - 990
     - 2.9%
     - 0
     - 1,050
     - 0
   * - ``pln_pi_engine``
     - 1,366
     - 4.0%
     - 0
     - 1,310
     - 0
   * - ``pln_be``
     - 479
     - 1.4%
     - 0
     - 478
     - 0
   * - ``pln_fetch``
     - 348
     - 1.0%
     - 989
     - 517
     - 989
   * - ``pln_bar``
     - 178
     - 0.5%
     - 0
     - 178
     - 0
   * - ``pln_ctrl``
     - 73
     - 0.2%
     - 0
     - 74
     - 0
   * - ``pln_top`` itself
     - 4
     - 0.0%
     - 0
     - 6
     - 0

.. list-table:: Totals and targets, ``make synth``, commit ``565f071``
   :header-rows: 1

   * - Figure
     - Large
     - Small
     - Target
     - Result
   * - Standard-cell area
     - 33,586 um2
     - 33,840 um2
     -
     -
   * - Macro area
     - 38,957 um2
     - 16,443 um2
     -
     -
   * - Cell ratio, large over small
     - 0.99
     -
     - at most 1.6
     - met
   * - Engine share of the small build
     -
     - 4.0%
     - at most 10%
     - met
   * - ``pln_xfer`` cells in the small build
     -
     - 10,673 um2
     - at most 7,000 um2 (goal of the walk engine)
     - missed

.. list-table:: Worst setup slack at 1,876 ps, ``make synth``, commit ``565f071``
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Slack by the layout estimate
     - 3.2 ps (met)
     - 4.1 ps (met)
   * - Worst path by the layout estimate
     - ``rd_chan`` of the walk engine to its ``c_page``
     - ``rd_chan`` of the walk engine to its ``c_page``
   * - Slack at an ideal clock
     - -32.4 ps (missed)
     - 10.5 ps (met)
   * - Worst path at an ideal clock, depth
     - ``plan_chan`` to ``pl_page`` of the walk engine's list planner, 30
     - ``rst_n`` to ``pl_left`` of the walk engine's list planner, 8
   * - Protection engine at an ideal clock
     - 149.7 ps (``s1_side`` to the CRC-64 register)
     - 108.4 ps (``s1_side`` to the CRC-64 register)

The large build misses the ideal-clock view by 32.4 ps on the list planner
of the walk engine, a path that the mends did not change. A run of the same
sources one commit earlier, which differed in one line of the DMA slice, met
that view by 25.1 ps. On commit ``76e6d8b`` the view missed by 61.0 ps on
``rst_n`` into the deletion flags of ``pln_queue``, and before that it failed
on a different unchanged path after each of the last edits: -24.1 ps on the
mailbox read data (now registered), -10.6 ps on the completion queue of the
context state merge (now formed at the queue's output), and on commit
``f172356`` -9.5 ps in the walk engine's write stage (now taken from the cut
stage compares). The small build meets both views. Zone Append adds about
4,450 um2 of cells to the small build: the allocation records and ALBA of
every context in ``pln_ctx`` (flops in the small build, macros in the large
one), the allocated bit, remap base and remapped tag of each DMA channel in
``pln_xfer``, the remapped tag through the block pipe, and the zone and ZASL
registers of ``pln_mbox``.

Walk engine, before and after
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk engine replaced the sixteen per-channel PRP and SGL walkers of
``pln_xfer``. ``make synth`` on commit ``69b083d``, the last RTL with the
per-channel walkers, and on the release commit ``ed84a53`` gave these figures.
Flops are the flip-flop cells inside ``pln_xfer`` in the netlist, counted by
cell type. The register file macros of the unit are not counted.

.. list-table:: ``make synth``, before (``69b083d``) and after (``ed84a53``)
   :header-rows: 1

   * - Figure
     - Large before
     - Large after
     - Small before
     - Small after
   * - ``pln_xfer`` standard-cell area
     - 13,894 um2
     - 8,834 um2
     - 13,878 um2
     - 8,751 um2
   * - ``pln_xfer`` flops
     - 20,723
     - 13,947
     - 20,710
     - 13,934
   * - Whole build, standard-cell area
     - 33,727 um2
     - 28,699 um2
     - 32,251 um2
     - 27,053 um2
   * - Cell ratio, large over small
     - 1.05
     - 1.06
     -
     -
   * - Slack by the layout estimate
     - 7.5 ps
     - 46.4 ps
     - 3.6 ps
     - 6.2 ps
   * - Slack at an ideal clock
     - -11.0 ps
     - 92.4 ps
     - 38.7 ps
     - 7.1 ps

The miss of the large build at an ideal clock before the change was in the
write lane select of ``pln_dma``, which the release also changed. The goal
of at most 7,000 um2 for ``pln_xfer`` in the small build is not met. Most
of the engine's area is per-channel state (see Area notes).

Design notes for timing
-----------------------

These choices in the RTL were made for the clock. Each keeps the behaviour
at the unit's ports, and an item that adds a cycle says so.

- The scheduler of ``pln_xfer`` picks jobs from the requests of the cycle
  before, and so do the segment write and ring read ports of the walk
  engine. The engine's segment pipeline picks from registered requests and
  keeps a channel out of the pick until its row is written back (see
  ``doc/units/xfer.rst``).
- The walk engine sorts list beats with compares on each channel's own
  counts and selects only the results by the returning channel, forms the
  next page number beside the cut as two halves, steps a descriptor length
  in its low 13 bits with the high bits less one formed a stage early, and
  stages the MPTR length product over two cycles.
- A channel of ``pln_xfer`` keeps its block count plus one in a register, to
  keep a 16-bit carry chain off the cancel request.
- A channel of ``pln_xfer`` registers whether its issue count differs from
  its reservation count (``iss_room``) and drives ``iss_ok`` from that bit.
  The compare is formed from the counters for a reservation alone and for a
  block issue alone, and the two grants, which arrive late from staging and
  from the read arbiter of the scheduler, only select the result.
- The pipeline of ``pln_queue`` registers its pick before the SQ and CQ RAM
  reads and selects its operation by an AND-OR over the one-hot grant, which
  keeps the grant encoder off the P0 path. The registered pick adds a cycle,
  which ``doc/units/front.rst`` gives.
- In P3 of ``pln_queue`` the pending and drained bits of a claim come from
  the claim size against the entries available. A claim reaches the tail
  exactly when it takes every available entry, so ``sq_pend`` does not wait
  for the fetch pointer adder and its compare with the tail.
- In P3 of ``pln_queue`` a claim is taken from the credit in its low three
  bits only, because the claim size is at most 7 and settles late. The high
  bits less one are formed from the register beside it, and the borrow
  selects them, so no carry chain follows the claim size.
- ``pln_fetch`` moves the oldest issued tag into a head register and decides
  per tag, which adds a cycle (``doc/units/cmd.rst``). It holds the receive and send counts of a
  free tag at zero instead of clearing them at issue, because ``frd_ready``
  arrives late. Only the busy bit waits for it.
- The read split engine of ``pln_dma`` registers whether the next read ends
  the request, for both read size limits, so ``frd_ready`` does not wait for
  the position compare.
- The read split engine of ``pln_dma`` steps the low half of each client's
  page number as two quarters side by side, and the carry of the lower
  quarter selects the upper one, because the fetch address arrives late.
- ``pln_fifo_ram`` steps its write pointer from the register and lets the
  late push select it, which keeps the push off the carry chain. This
  serves the I/O context free list of ``pln_ctx``.
- The W stage of ``pln_dma`` registers the first and last flags and the
  lanes of the coming beat beside the beat counter, with the rotation and
  the lanes taken from the host stream. The rotation drives more than 250
  select pins, so it is kept as one-hot selects of two byte rotators in a
  row, with a copy for every four output lanes. The read realigner takes the
  return slice in front of it into its own module, and the slice registers
  the carry count and the rotation as a beat enters its head.
- ``pln_stage`` advances a write cursor from the channel's own page and beat
  rather than from the page that the writer port selected. The staging
  reader walks the pages of a write block that was never started and frees
  them without a bank read. Its stream position registers (``act_chan``,
  ``act_page``, ``act_beat``, ``act_left``) have no reset, which keeps
  ``rst_n`` off the page walk. They are read only while ``act`` is set.
- ``pln_cpl`` compares the two ends of every completion list in parallel
  and selects one flag by the offer's or the append's CQ, so no context
  index is selected ahead of a compare. When a pop and an append meet on
  one list, the flag is read at the append's registered CQ. Its completion
  list RAMs have one row for every context of the build, rounded up to a
  power of two (512 rows large, 64 small).
- ``pln_group_pick`` resets only its phase and valid bits, which keeps
  ``rst_n`` and its clear (``clr``) off the 72-bit snapshots of the
  interrupt and completion picks.
- The write queue of ``pln_stage`` for backend beats stores the beat in its
  free slot whenever it has room, not only at a push. The late ready and
  channel of the backend then reach only the queue pointers, and not the
  enables of the stored beats. The head of the empty queue is never read.
- ``pln_bar`` registers the MSI-X window address at the grant, and
  ``pln_intr`` compares a mask write with the armed vector instead of
  reading the armed vector's bit out of the next mask. A mask written in the
  cycle a message is armed still returns the event to its pending bit.
- The coalescing age of each ``pln_intr`` vector has no reset and is
  cleared while the vector holds no event. It is read only while events are
  held. This keeps ``rst_n``, which arrives late through its buffer tree,
  out of the enable logic of the age.
- ``pln_err`` keeps a doorbell count and a decode count per SQ, each with
  one adder, because a single count with a three-input add did not fit the
  cycle. The error log port is registered rather than driven from the post
  response.
- Arrays whose depth is not a power of two are read through copies padded
  to a power of two. A padded row copies a real row, so the mux levels that
  it adds choose between equal words and drop out. Flags read by a queue,
  CQ or vector index are padded with zeros instead, and an id past the last
  queue reads as a queue that does not exist.
- The reference tags of a DMA channel (the expected one and the remapped
  one of Zone Append) step their low 16 bits per block. When those wrap,
  the high part takes a copy stepped a cycle earlier, and no job is taken
  in the cycle after a tag is written, which a checker asserts. The remap
  base is added in 16-bit parts with the upper parts ready for either
  carry, and registered before it is written into a channel.
- The context state merge queues the merged fields of a completion and forms
  its status, DW0 and DW1 at the queue's output, which keeps the ALBA select
  off the merge.
- The range check of Deallocate lists compares SLBA + length + ~NSZE with
  2^64 as a carry-save sum split over its two stages, and ``pln_pi`` reads
  NSZE with a list's first beat. The walk engine takes the borrow of a
  descriptor's length from the cut stage compares.
- Namespace words of the mailbox are registered on their way to the read
  data, like the entry, region and error log words.

Area notes
----------

The cell ratio stays low because the state that grows with the build
(context entries and context state) sits in macros, while the eight DMA
channels, the protection pipe and the DMA engine are the same in both
builds.

``pln_xfer`` is the largest unit. One walk engine serves its eight DMA
channels, with each channel's walk state as a row of flops. The list rings
and the segment queues of the channels are each one RAM shared by the
channels, on register file macros. Most of what is left in the engine is
per-channel state: the current and next descriptors, the list and metadata
page numbers, and the held qword of a segment that starts on an odd qword.

The I/O context free list of ``pln_ctx`` and the channel wait queue of
``pln_xfer`` use ``pln_fifo_ram``, which packs four entries to a word of a
register file macro. This saves standard cells in the large build. The
small build's FIFOs hold 32 entries and gain little from it.

Most of the area of ``pln_err`` in the large build is the two per-SQ counts
of entries rung and taken by decode (65 entries of 12 bits each).
