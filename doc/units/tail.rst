Tail units: pln_cpl, pln_intr, pln_mbox
=======================================

These units end every command. pln_cpl turns completion requests into CQ
entries in host memory, releases the context and raises a CQ event. pln_intr
keeps the MSI-X table and PBA and writes the messages. pln_mbox is the
firmware register slave. It holds the namespace table, queues the commands
that firmware owns and completes them on firmware's word.

pln_cpl
-------

Requests from the four sources (decode, ctx, err, mbox) meet in a round-robin
arbiter that takes one request a cycle, so the ready of a source is its grant
and no source waits for a CQ. The request then passes two stages:

- intake: the CQ is looked up from ``queue_if.sq_cqid`` and the CQE fields
  (sqid, cid, status, dw0 and ``dw0_detail``) are written to the record RAM
  at the context index;
- append: the context joins the tail of its CQ's pending list.

Each CQ has a head, a tail and a non-empty bit in flops, and the lists are
linked through a next-context RAM indexed by context. Both RAMs have one row
for every context of the build (NumIoCtx + NumAdmCtx), rounded up to a power
of two. That is 512 rows in the large build and 64 in the small one. The
next-context RAM is only as wide as a context index (9 and 6 bits). We round
up because 40 record rows would fall under the flop limit of
``pln_ram_1r1w`` and take about three times the area of the four register
file macros that 64 rows use.

A CQ is ready when its list is not empty and ``queue_if.cq_room`` is set. The
ready vector is picked by ``pln_group_pick`` (``rtl/common``): a snapshot, then a round-robin
arbiter per group of 8 CQs, then a round-robin arbiter over the groups. The
winner is registered and offered in the fourth cycle, so there is one offer
every fourth cycle. The offer is checked against the live ready vector,
``ctrl_if.run`` and the room for its CQE before the pop. The pop reads the
record and the next pointer, and the post is presented on the following cycle.
A full CQ drops out of the ready vector, so it stalls only its own list.

``post_rsp`` has no ready, so posts wait in a 4-entry FIFO for their responses
and the built CQEs wait in a second 4-entry FIFO for ``dma_if.cwr``. A pop is
made only while the two FIFOs together hold fewer than 4 entries. Up to 8 CQE
writes can wait for ``cdone``. Their error bits queue beside them in write
order, and the head entry then releases its context and, when IEN is set and
the write succeeded, sends ``intr_if.ev``. The release and the event are sent
independently, and the entry retires when both are done.

When the post response of a completion whose SCT or SC is not 0 arrives, its
context, SQID, CID, status and the phase tag of its slot go to the error log
of ``pln_err`` (``err_if.log_*``) from a register in the next cycle, with the
location code and failing block of ``dw0`` when ``dw0_detail`` is set. The log takes one entry every cycle, so this
port has no ready.

The CQE is built as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - DW0
     - ``dw0`` of the request, or 0 when ``dw0_detail`` is set
   * - DW1
     - ``dw1`` of the request
   * - SQHD
     - ``post_rsp_sqhd``
   * - SQID
     - ``sqid`` of the request, zero extended
   * - CID
     - ``cid`` of the request
   * - P
     - ``post_rsp_phase``
   * - SC, SCT, M, DNR
     - ``status`` of the request
   * - CRD
     - 0

Only ``pln_ctx`` sets ``dw1``, to bits 63:32 of the ALBA of a successful
Zone Append, and the other sources leave it 0. The record RAM holds it beside
``dw0``, so a record is 101 bits wide.

The unit sustains one CQE every 4 cycles when the posts, the DMA and the
release are not stalled.

Special cases:

- A ``cdone`` with an error pulses ``ctrl_if.cfs_cqe``. The context is still
  released, but no event is sent.
- While ``ctrl_if.run`` is low nothing is popped, and requests are still
  taken into the lists. A post already shown to pln_queue is kept until taken.
- A shown CQE write on ``dma_if.cwr`` can be withdrawn, and only by halt.
  While ``ctrl_if.halt`` is high, ``cwr_valid`` is low, the CQE
  FIFO drops one entry a cycle (a CQE already shown included), and pln_dma
  holds ``cwr_ready`` low. A CQE write that was shown and not taken leaves no
  state in pln_dma, so both ends agree that the CQE was never written. This
  keeps CQE writes inside the 8 cycles allowed after CC.EN is cleared, and
  also stops them under a fatal status. Outside halt, ``cwr_valid`` and the
  CQE are held until ``cwr_ready``.
- ``cpl_idle`` is high when no request is in the intake or append stage and
  no pop, post, CQE or CQE write is in flight. Contexts still waiting in the
  lists are not counted, because ``init_req`` clears the lists and pln_ctx
  frees the contexts on its own.
- ``init_req`` clears the lists, the FIFOs and the pick. ``cpl_init_done``
  drops for one cycle and is set again on the second cycle after the pulse.
  The RAMs need no clearing, because a word is written before it is read.

The bound checker (``pln_cpl_chk``) covers the handshakes of post, CQE write
(held until taken, withdrawn and dropped only under halt), release and
event, the reserved FIFO room, the in-order ``cdone`` and the pop
of a non-empty list. It also checks that every request carries a context
below NumIoCtx + NumAdmCtx and every offer a CQ below NumIoq + 1. The RAMs
hold no other contexts, and the list flops are read through copies padded
with zeros to a power of two, so a CQ index past the last CQ would read an
empty list.

pln_intr
--------

The vector table holds NumVec entries. Message address and data are kept in a
96-bit RAM with a bit write mask, and the mask bits are kept in flops because
the sender needs all of them every cycle.

.. list-table::
   :header-rows: 1

   * - Window offset
     - Content
     - Reset
   * - 0x000 + 16n
     - message address [31:0], bits [1:0] read 0
     - 0
   * - 0x004 + 16n
     - message address [63:32]
     - 0
   * - 0x008 + 16n
     - message data
     - 0
   * - 0x00C + 16n
     - vector control, bit 0 is the mask, other bits read 0
     - 1 (masked)
   * - 0x1000 + 4w
     - PBA bits 32w to 32w+31, read only
     - 0

Offsets are from BAR0 0x2000. Other offsets inside the window read 0 and
ignore writes. Writes take ``win_wstrb``. Reads return ``win_rvalid`` two
cycles after ``win_ready`` and one window access is handled at a time. The
table is PCI function state, so only ``rst_n`` resets it. After ``rst_n`` the
RAM is cleared one entry a cycle, and the window is not ready until the walk
ends.

Each vector has a pending bit. A CQ event sets it, unless the event is held
for coalescing. A vector is deliverable when ``cfg_msix_en`` is high,
``cfg_msix_fmask`` is low and its mask bit is clear. The two ports are
registered at the input, so the pick and the arm check see a change one cycle
later. Deliverable pending vectors are picked round robin by
``pln_group_pick``, the same two-stage pick with a registered offer that
pln_cpl uses, so one offer every fourth cycle. The pick clears the pending bit and
reads the table entry. On the next cycle the vector is checked again,
including a mask write in that same cycle, and only then are AWVALID and
WVALID raised together (WSTRB 1111b). If the check fails the pending bit is
set again. One message is in flight at a time, from the pick until the B
handshake. The B response code is ignored.

We derive the following rules for the specification:

- Events of one vector that arrive while its bit is pending give one message.
  An event during a message of the same vector gives a second message.
- A table write that masks a vector takes effect for every message whose
  AWVALID has not been raised. A message with AWVALID raised completes.
- A PBA bit reads 1 when the vector has a pending event and is not
  deliverable (masked, function masked or MSI-X disabled). Once the vector
  becomes deliverable, one message is sent and the bit reads 0.
- ``init_req`` clears the pending bits, held coalescing counts and the CD
  bits. It does not touch the table or the mask bits.
- No message is started while ``ctrl_if.halt`` is high. ``intr_idle`` is high
  when no message is picked or in flight.

Feature 09h is served on the ``ivc`` port. A request is answered on the next
cycle. ``ivc_rsp_ok`` is high when the vector is below NumVec, and
``ivc_rsp_cd`` returns the CD bit (the written value for a write). A write to
a vector out of range changes nothing.

Interrupt coalescing (feature 08h) is active when both THR and TIME are not
zero, since a TIME of 0 means no delay. Events of the admin CQ
(``ev_admin``) and of vectors with CD set go straight to pending. Other
events are counted per vector, and the vector becomes pending on the event
that makes the count THR+1, or on the tick when the time since the first held
event reaches TIME. The tick is a free-running count of CoalTick cycles, so
the delay is between TIME-1 and TIME periods of 100 us. Held events are let go
at once when coalescing is turned off for their vector.

Note that the ``decode_if.coal_time`` comment reads "zero disables the
timer", while this unit treats TIME 0 as no coalescing.

pln_mbox
--------

pln_mbox serves the firmware port. Commands that decode forwards wait in a
queue until firmware pops them, firmware completes them through the
completion registers, and it moves their data with transfer jobs that
pln_xfer runs on a DMA channel. The register map and every rule that
firmware sees are in the interface specification (Firmware mailbox). This
section covers how the unit is built.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``pln_mbox``
     - ``rtl/mbox/pln_mbox.sv``
     - register slave, decode, read sequencer, interrupt, region window,
       error unit access
   * - ``pln_mbox_fwd``
     - ``rtl/mbox/pln_mbox_fwd.sv``
     - forward queue, head register, held set, completion records
   * - ``pln_mbox_cpl``
     - ``rtl/mbox/pln_mbox_cpl.sv``
     - CPL_STATUS checks and the completion slice to ``cpl_if.mbx``
   * - ``pln_mbox_xfer``
     - ``rtl/mbox/pln_mbox_xfer.sv``
     - transfer registers, start checks and the job to ``pln_xfer``
   * - ``pln_mbox_rst``
     - ``rtl/mbox/pln_mbox_rst.sv``
     - enable epoch, reset cause and the acknowledgement wait
   * - ``pln_mbox_ns``
     - ``rtl/mbox/pln_mbox_ns.sv``
     - namespace table

Register slave
~~~~~~~~~~~~~~

The slave is the same ``pln_axil_slave`` as BAR0, with one write and one
read in flight and every response OKAY. Plain registers answer in the first
cycle. These accesses hold the slave's ready until they are done:

- a CPL_STATUS write, until the completion is in its slice or dropped, and
  while a transfer is busy
- a FWD_POP write, while the next head is being read from the ring
- an AER_EVENT write, until ``err_if.fw_ev_ready``
- a DATA write, until the staging window takes it
- reads of FWD_SQE, DATA and ERROR_LOG, which go through a three-state read
  sequencer. It issues one request (``ctx_if.mrd``, ``stage_if.mb`` or
  ``err_if.fw_log_rd``), keeps the returned word and then answers.
- a FWD_HEAD read, while the head is being loaded.

A read that was offered to the staging window keeps it until taken, so a
DATA write that arrives meanwhile waits behind it.

Forward queue
~~~~~~~~~~~~~

The queue is a ring of ``NumIoCtx`` + ``NumAdmCtx`` entries of SQ identifier
and context in a ``pln_ram_1r1w``. A context is in the queue at most once, so
the ring never overflows, ``fwd_ready`` is high except in the cycle of
``init_req``, and decode never waits on it. The head entry is read into a
register once it was written in an earlier cycle, two cycles after a pop or
after the first push into an empty queue.

A second ``pln_ram_1r1w`` holds the SQ identifier and CID of each context,
written at the push and read for the completion. The held set is one flop per
context, set by a pop and cleared when a completion is accepted. ``init_req``
clears it in one cycle, so no RAM sweep is needed after a reset.

Completion
~~~~~~~~~~

A CPL_STATUS write is checked in one cycle: the tag is below the context
count and in the held set, CPL_TAG.EPOCH equals EPOCH, ``run`` is high and
``halt`` low, and no transfer is busy. A good write clears the held bit and
reads the record. The next cycle registers the completion request, and it
enters a ``pln_skid`` toward ``cpl_if.mbx``. A bad write is acknowledged at
once and sets IRQ_STATUS.DROP. ``init_req`` empties the slice and returns
the checker to its idle state, so a completion never outlives a controller
reset.

Transfers
~~~~~~~~~

An accepted XFER_CTRL write copies tag, offset, length and buffer length into
job registers, so later register writes do not change a running job.
``mbox_if.xjob`` stays valid until ``pln_xfer`` takes it. When ``halt`` rises
before that, the job is withdrawn and ends with ERROR. A taken job ends with
``mbox_if.xres_valid``, or, when a controller reset drained it, at
``init_req`` with ERROR. A result in the cycle of ``init_req`` is ignored,
and ``pln_xfer`` presents none after it, so a job still busy at ``init_req``
always ends with ERROR set. The transfer side of ``pln_xfer`` and staging is
described in the transfer engine and data path notes.

Reset handshake
~~~~~~~~~~~~~~~

EPOCH counts ``ctrl_if.adm_load``. A falling ``run`` sets RESET_CAUSE.EN and,
when IRQ_ENABLE.RESET is set, starts the acknowledgement wait, a counter of
``AckWait`` cycles (65,536). ``fw_reset_ack`` is low from the edge where
``run`` falls until RESET_ACK or the end of the count, and pln_ctrl holds its
drain until then. A rising ``ctrl_if.shutdown`` sets RESET_CAUSE.SHN. The
acknowledgement does not wait for a running transfer, because the drain
already waits for ``xfer_idle`` and ``dma_idle``.

Namespace table
~~~~~~~~~~~~~~~

``pln_mbox_ns`` holds NSZE, the FMT word and the 48-bit LBSTM of each
namespace in flops. The LBSTM pair of namespace n sits at 0x800 + 8n, apart
from the 16-byte namespace rows, so that every released offset is unchanged.
NSZE and LBSTM writes are always taken under the byte enables. A FMT write is
first merged with the stored word under its byte enables and then taken or
ignored whole. It is ignored when any of these holds:

- MS is neither 0 nor a multiple of 4 from 8 to 64;
- PIT is not 0 and MS is below the PI size (``pi_field_bytes`` of the
  package, 8 bytes for PIF 00b and 16 for PIF 10b);
- PIF is 01b or 11b;
- PIF is 00b and STS is not 0;
- PIF is 10b and STS is above 48;
- PIF is 10b and the data size is 512 bytes (``lba4k`` clear).

Every stored field reads back as written. ``mbox_if.ns_fmt`` gives ``pi64``
for PIF 10b, STS in 6 bits and the whole LBSTM. The units that use them apply
the PIT 0 rule and take only the low STS bits of the mask.

The ZONE word at offset 0xC of each row holds ZONED (bit 0) and ZSE (bits
13:8). It is merged under the byte enables like FMT and ignored whole when
the result has ZONED set and ZSE outside 4 to 48. With ZONED clear the ZSE
is kept for reads only, and ``ns_fmt`` shows ZSE 0, so ``zone_mask`` of such
a namespace is empty. Rows at or above NumNs read 0 and ignore writes, as
the other words of the row do.

ZASL sits in ``pln_mbox`` at 0x020, three bits merged under the byte enable.
A merged value above 5 is ignored, and ``mbox_if.zasl`` carries the register
to decode. Like the namespace table, both are reset by ``rst_n`` alone and
are kept over a controller reset.

Assertions
~~~~~~~~~~

``pln_mbox_chk`` keeps a queued, held and completion-sent set per tag and
checks that a push brings a context in no set and below the context count,
that the queue count matches the queued set, that a pop takes a queued head,
that a completion is accepted only for a held context, that every request on
``cpl_if.mbx`` is for a context whose completion was accepted and not yet
sent, which gives exactly one completion per forwarded context, and that a
transfer job is offered only for a held context while the controller runs,
that a transfer result comes only for a taken job, and that a job still busy
at ``init_req`` ends in the next cycle with ERROR set.
It also holds the completion, the job, the staging window, the entry read
and the event injection stable until taken. For the namespace table it
applies the FMT write rules to every FMT write on its own, and checks that an
ignored write leaves the row unchanged, that a taken write sets every field
and leaves NSZE and LBSTM alone, and that no row ever holds a format that the
rules refuse. The ZONE word and ZASL get the same treatment: each write is
checked against its own rule, only a write changes either, no row holds an
illegal zone word, ``ns_fmt`` shows ZONED and ZSE as stored (ZSE 0 when not
zoned), rows past NumNs stay 0, and ZASL never exceeds 5. The staging
checker adds that a
transfer writes only region pages and only after a transfer start since the
last ``init_req``, and that region reads free no page.

C header
--------

``sw/pln_regs.h`` gives the offsets and fields of BAR0 (controller registers,
doorbells, MSI-X table and PBA) and of the mailbox registers above, including
the FMT fields PIF and STS, the PIF codes with their PI sizes, the LBSTM
offsets, the ZONE word with its ZSE limits and ZASL.
