Front units: pln_bar, pln_ctrl, pln_queue
==========================================

These three units turn host register writes into controller state. pln_bar
terminates the BAR0 AXI4-Lite slave and holds the controller registers,
pln_ctrl sequences enable, reset, shutdown and fatal status, and pln_queue
keeps the state of every SQ and CQ.

pln_bar
-------

The bus handshake is done by ``pln_axil_slave`` (``rtl/common``), which
pln_mbox uses as well, so pln_bar keeps only the decode and its side effects.
The write and read channels are independent, and each holds one transaction.
AW and W are captured into their own registers in any order, and the write is
decoded once both are held. AWREADY and WREADY stay low until the B handshake,
so a second write waits on the bus. ARREADY stays low until the R handshake in
the same way. Every response is OKAY.

Each ready is a flop, loaded with whether its holding register will be empty
in the next cycle. Reset clears the flops, so the readies are low from the
first edge that samples ``rst_n`` low up to the edge after it rises, and no
port path runs from ``rst_n`` to a ready.

The slave offers the held write to the unit on ``wr_valid`` with ``wr_addr``,
``wr_data`` and ``wr_strb``, and raises BVALID in the cycle after the unit
answers with ``wr_ready``. A held read goes out on ``rd_valid`` with
``rd_addr``. The slave registers ``rd_data`` when ``rd_ready`` is high and
raises RVALID in the next cycle. Both requests are held until answered.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``wr_valid``, ``wr_ready``
     - out, in
     - write held on both channels and not yet answered
   * - ``wr_addr``, ``wr_data``, ``wr_strb``
     - out
     - dword address (bits [13:2]), data and byte enables of that write
   * - ``rd_valid``, ``rd_ready``
     - out, in
     - read held and not yet answered
   * - ``rd_addr``, ``rd_data``
     - out, in
     - dword address of the read, and its data in the ``rd_ready`` cycle

.. list-table::
   :header-rows: 1

   * - Offset
     - Write
     - Read, cycles from the AR handshake to RVALID
   * - 0x0000 to 0x0FFF
     - registers, with byte enables, B on the next cycle
     - 2
   * - 0x1000 to 0x13FF
     - doorbell when WSTRB is 1111b, B after ``db_ready``
     - 2, data 0
   * - 0x1400 to 0x1FFF
     - ignored
     - 2, data 0
   * - 0x2000 to 0x3FFF
     - ``win_*`` request, B after ``win_ready``
     - after ``win_rvalid``

The MSI-X window has one request channel for reads and writes. When both sides
want it in the same cycle, the side that did not go last is served, and the
request is held until ``win_ready``. Address bits [1:0] are ignored everywhere.
The window address is copied into a register at the grant, so ``win_addr``
comes from a flop rather than from the read or write select. This adds no
cycle, because the slave holds both addresses until the request is answered.

CC, AQA, ASQ and ACQ are reset by ``rst_n`` only, so a controller reset keeps
them. Reserved bits of CC and AQA read 0, and ASQ and ACQ bits [11:0] are never
stored. CSTS is built from ``bar_if.csts`` at the read.

pln_ctrl
--------

pln_ctrl is one state machine for the controller and a second one for
shutdown.

.. list-table::
   :header-rows: 1

   * - State
     - Outputs
     - Leaves when
   * - PEER_DROP (after ``rst_n``)
     - ``m_axi_flush_req``, ``m_msix_flush_req``, ``abort_req``, halt
     - every acknowledgement was seen (each request drops on its own ack)
   * - PEER_WAIT
     - halt
     - all three acknowledgements are low
   * - INIT, INIT_GAP, INIT_WAIT
     - ``init_req`` pulse in INIT, halt
     - every ``*_init_done`` is high
   * - OFF
     -
     - CC.EN is 1
   * - RUN
     - run, RDY, ``fetch_en`` unless CFS or a shutdown
     - CC.EN is 0
   * - FAILED (bad CC at enable)
     - CFS
     - CC.EN is 0
   * - DRAIN (controller reset)
     - halt, ``abort_req``
     - every idle input except ``io_idle``, ``abort_ack`` and ``fw_reset_ack``

A controller reset goes DRAIN, INIT, INIT_GAP, INIT_WAIT and back to OFF, and
clears RDY, CFS and SHST when the last ``init_done`` arrives. INIT_GAP gives the
units a cycle to drop ``init_done`` before it is sampled.

Notes for verification:

- CC.EN is sampled as a level in OFF. A write of EN = 1 during a reset is
  acted on when the reset finishes.
- ``adm_load`` and RDY come 2 cycles after the CC write is decoded. ``asqs``,
  ``acqs``, ``asq``, ``acq``, ``mps`` and ``ams`` are registered in the same
  cycle and then hold until the next enable.
- CC is accepted when CSS is 000b, MPS is 0 and AMS is 000b or 001b.
- ``cfs_fetch`` and ``cfs_cqe`` set CFS only in RUN. CFS also raises halt, so
  the units stop CQE writes and messages until the host clears CC.EN.
- SHN written non-zero in RUN sets SHST to 01b and stops fetching until the
  next controller reset. ``flush_req`` pulses once ``io_idle`` is high, and
  ``flush_done`` sets SHST to 10b. SHN back to 00b sets SHST to 00b at once. A
  flush already sent is still waited for, and its ``flush_done`` then leaves
  SHST at 00b.
- ``shutdown`` rises in the cycle after the accepted SHN write, together with
  SHST 01b, and stays high when SHN returns to 00b. It falls with RDY at the
  end of the next controller reset. ``fetch_en`` is low whenever it is high.
- ``fw_reset_ack``, ``abort_ack`` and the idle inputs are sampled as levels in
  DRAIN. The reset goes on in the first cycle in which all of them are high.

pln_queue
---------

Queue state is held in two ``pln_ram_1r1w`` arrays of ``NumIoq`` + 1 rows, one
for SQs and one for CQs. Writes use the bit mask, so an operation writes only
the fields it changes.

.. list-table::
   :header-rows: 1

   * - Row
     - Fields
   * - SQ (113 bits)
     - base [63:12], size (zero based), tail, head, fetch pointer, commands in
       flight (13 bits)
   * - CQ (97 bits)
     - base [63:12], size (zero based), tail, head, phase, vector, IEN

Flops hold what is needed every cycle: SQ valid, deleting, drained, entries
pending (fetch pointer behind the tail), priority and CQ id, CQ valid, room,
post in the pipeline, and the 12-bit credit of every CQ.

Queue ids come from doorbell offsets and commands, so they can name a queue
past ``NumIoq``. The flops are read by id through copies padded with zeros to
a power of two, and such an id reads as a queue that does not exist.

The unit is split into modules along the pipeline. ``pln_queue`` holds what
precedes the state reads and connects the rest.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``pln_queue``
     - admin load, fdone, claim and post slots, round robin, pipeline registers
   * - ``pln_queue_rows``
     - SQ and CQ arrays, row registers, masked writes in P3
   * - ``pln_queue_db``
     - doorbell slot, register and value checks, ``dberr_*``
   * - ``pln_queue_flow``
     - claim, fdone and post arithmetic, CQ credits, ``grant_*`` and
       ``post_rsp_*``
   * - ``pln_queue_flags``
     - per-queue flops, ``sq_ready``, ``cq_room`` with held posts
   * - ``pln_queue_adm``
     - Create and Delete I/O queue checks and sequence
   * - ``pln_queue_pkg``
     - operation and row types, ring helpers

Every request passes one five-stage pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - round robin over six sources (admin load, queue administration,
       doorbell, fdone, post, claim)
   * - R
     - picked operation registered, RAM read
   * - P1
     - RAM output
   * - P2
     - row registered, ring distances and wrap increments computed
   * - P3
     - claim size, RAM write, flop and credit updates
   * - P4
     - ``grant_*``, ``post_rsp_*`` and ``dberr_*`` registered

A source is held back while an operation on the same SQ row or CQ row is in R
to P3, so a row is written before it is read again. The RAM read enables come
from the R register rather than from the pick, to keep the row compares and
the round robin off them. Requests on other queues
issue back to back. The credit of the operation's CQ is read in P2 and
written in P3. A claim is not held back by a doorbell or post of its CQ, so
the value written by the operation in P3 is forwarded to the P2 read when the
CQ matches (the admin load forwards its new CQ 0 credit and zero).

The doorbell and fdone inputs have one-entry slots that free at issue, and
``fdone_moved`` pulses when the fdone is issued. Any later post of that SQ
waits on the row until the update is written, so it reads the new head. A claim
or a post occupies its port until it reaches P3, so ``claim_ready`` and
``post_ready`` are low for 6 cycles per request. ``grant_valid`` follows the
claim handshake by 6 cycles at the least, and ``post_rsp_valid`` follows the
post handshake in the same way.

``cq_room`` of a CQ is low from the post handshake until that post reaches P3,
because the room flag is only updated there. Without this, pln_cpl could show
a second post for the last free slot, and it would wait for a head doorbell.
With it, a post that is shown while its CQ has room is taken once the port is
free. ``post_ready`` does not depend on ``run`` or ``halt``, which matters in a
reset drain, where pln_cpl keeps a shown post until it is taken and head
doorbells are dropped.

Operations:

- SQ tail doorbell: the tail is written when it is below the size. Dropped
  without an error while the SQ is being deleted.
- CQ head doorbell: valid when the new head is below the size and its ring
  distance from the old head is no more than the distance from the old head to
  the tail. The credit grows by that distance and room is recomputed.
- Claim: n = min(``claim_max``, entries up to the tail, entries up to the end
  of the ring, credit of the SQ's CQ). The fetch pointer and the in-flight
  count grow by n and the credit falls by n. A claim of an SQ that does not
  exist gets n = 0.
- fdone: the head moves by n with wrap.
- Post: slot = tail, address = base + 16 x tail, phase as stored, SQ head of
  ``post_sqid``. The tail moves on, the phase flips when it wraps to 0, and
  the SQ's in-flight count falls by 1.

Doorbells are acted on only while ``run`` is high. The doorbell part drives
two event ports of ``pln_err_if``, each a one-cycle pulse from P3:

- ``dberr_*`` for each rejected doorbell, with the queue, a CQ bit and a bit
  that tells a bad value (1) from a bad register (0),
- ``sqdb_*`` for each accepted SQ tail doorbell, with the number of entries it
  adds (the ring distance from the old tail to the new one).

``sq_live`` is the created bit of each SQ without its deleting bit.

The credit of a CQ carries a sign bit. Outstanding AERs (``aer_out``) are lent
back to the admin CQ, so a claim of the admin SQ may take up to its credit
plus ``aer_out`` (``adm_limit``), and the admin CQ's credit can then fall as
low as -4. It returns to its usual value when the AERs complete.

``sq_ready`` is registered, so it falls one cycle after the claim that
emptied an SQ or the last credit. A claim in that cycle gets n = 0.

Queue administration
~~~~~~~~~~~~~~~~~~~~

pln_queue_adm takes one ``qop`` at a time. It checks the request two cycles
after the handshake, in the order of the interface specification, and sends a
failure straight to ``qop_done``. The checks work on a copy of the queue id
taken in the cycle between, because the compare against the CQ of every SQ
would otherwise load the id that the pipeline's arbiter also uses. A success goes through the pipeline as an update (new CQ row with
credit = QSIZE and room, new SQ row, CQ invalid).
Delete I/O SQ first marks the SQ deleting. The SQ is drained when its fetch
pointer equals its tail and no claimed command is waiting for its post, which
is checked at the mark and after every claim and post of that SQ. A second
pass then makes the SQ invalid, and ``qop_done`` follows.

A shutdown stops the fetch that a drain may still need, so a Delete I/O SQ
cannot wait through it:

- While ``shutdown`` is high, a Delete waiting for its drain takes its second
  pass as an unmark instead. The SQ stays valid and is no longer deleting, and
  the Delete completes with Command Sequence Error (0h/0Ch). Entries that were
  not fetched stay in the SQ, and the tail is the one written before the
  Delete, because tail doorbells were dropped while it was deleting.
- A Delete that arrives during a shutdown is marked as usual. If the mark finds
  the SQ drained, the Delete completes with success and the SQ is released.
  Otherwise it is unmarked at once and completes with Command Sequence Error.
- When the drain and the shutdown are seen in the same cycle, the drain wins
  and the Delete succeeds.

At most one Delete waits at a time, because the sequence takes one ``qop`` at
a time. The unmark passes the pipeline like any SQ update, so claims issued
before it still get ``grant_deleting`` and claims after it do not.

``adm_load`` writes row 0 of both arrays (CQ 0 phase 1, vector 0, IEN 1),
makes all I/O queues invalid and sets the CQ 0 credit to ACQS. ``init_req``
clears every flop, slot and the pipeline. The arrays are not cleared, because
a row is always written whole before its queue becomes valid.
``queue_init_done`` rises 2 cycles after ``init_req``.

Timing
~~~~~~

The longest paths are the P0 arbitration (slot validity lookups, row
comparisons against three stages, the round robin and the RAM address mux) and
the P3 claim size (minimum, subtraction, credit write and the forward to P2).
The credit read in P2 is an AND-OR over a one-hot CQ select that is decoded in
P1, so the P2 op register keeps a small load for the P0 row compares.
Addresses are split so that P2 adds the 12-bit part above bit 12 and P4 adds
the carry into bits [63:24].

Checkers
--------

- pln_axil_slave_chk (both slaves): ready low from the edge after a reset
  sample up to the edge after the release, AW, W and AR held with a stable
  payload until taken, B and R held until taken with R data stable, OKAY
  responses, one write and one read in flight with exactly one response each,
  and the ``wr_*`` and ``rd_*`` requests held until answered.
- pln_bar_chk: doorbell and window requests held until taken, and no strobes
  on window reads.
- pln_ctrl_chk: pulses, run only with RDY, ``fetch_en`` only while running and
  not fatal and not shut down, ``shutdown`` falls only while halted,
  ``init_req`` only while halted, SHST never 11b.
- pln_queue_chk: input handshakes, one grant per claim and one response per
  post and qop, the fetch pointer never passes the tail, no claim above the
  credit, no credit above the CQ size minus one, no post to a full CQ,
  ``sq_ready`` only for valid SQs, room kept for a shown post that waits,
  Command Sequence Error only during a shutdown, and the forwarded P3 credit
  equal to the stored one.
