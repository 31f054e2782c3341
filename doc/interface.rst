Placid-NVMe interface specification
===================================

Placid-NVMe is the NVMe I/O controller front end of a DRAM-less SSD
controller. It sits between a PCIe Gen4 x4 endpoint and the flash translation
backend. The host sees an NVMe controller behind BAR0. The block fetches
submission queue entries from host memory, moves data between host memory and
the backend at 16 bytes a cycle, applies end-to-end protection information on
the way, and posts completions with MSI-X messages. Commands that the hardware
does not own go to firmware through a mailbox.

This document specifies everything that is seen at the ports and registers.
We follow the NVMe Base Specification (revision 1.3), AMBA AXI4 and the PCI
Express MSI-X capability where this text is silent. Zoned namespaces and the
Zone Append command follow the NVM Express Zoned Namespace Command Set
Specification (revision 1.1), cited below as the Zoned Namespace
specification.

Builds
------

Both builds come from one RTL with parameters on ``pln_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``NumIoq``
     - 64
     - 8
     - I/O queue pairs (queue identifiers 1 to ``NumIoq``), plus the admin pair
   * - ``NumIoCtx``
     - 256
     - 32
     - I/O commands in flight
   * - ``NumAdmCtx``
     - 8
     - 8
     - admin commands in flight, a separate pool
   * - ``NumVec``
     - 65
     - 9
     - MSI-X vectors
   * - ``NumNs``
     - 16
     - 4
     - namespaces (NSID 1 to ``NumNs``)
   * - ``CoalTick``
     - 53300
     - 53300
     - clock cycles in 100 us, the unit of the coalescing time

The RTL also elaborates with 1 or 2 I/O queues, 4 I/O contexts and 2 admin
contexts, which is the size used for the formal proofs.

Clock and reset
---------------

There is one clock, ``clk``, at 533 MHz, and one synchronous active-low reset,
``rst_n``. At every clock edge that samples ``rst_n`` low after the first one,
and in the first cycle after it rises, every valid and ready output of the
block is low. The first access after that cycle is accepted as normal.

``rst_n`` resets the block alone. Its peers keep whatever they had in flight,
so the block asks each of them to drop old traffic before it starts new
traffic:

- ``m_axi_flush_req`` rises in the first cycle after reset. The bridge drops
  every transaction of this master that is still open, including any write
  burst whose data was not finished, and then raises ``m_axi_flush_ack``. The
  block issues no AR or AW until it has seen the acknowledgement, and then
  drops the request. Responses that arrive for transactions from before the
  reset are a protocol violation once the acknowledgement is given.
- ``m_msix_flush_req`` and ``m_msix_flush_ack`` do the same on the MSI-X port.
- ``be_abort_req`` rises after reset in the same way, and the backend answers
  with ``be_abort_ack`` once it has dropped every command (see `Backend
  interface`_).
- The two AXI4-Lite slaves (``s_bar``, ``s_fw``) lose a transaction that is in
  flight when ``rst_n`` falls. Their masters must be reset with the block or
  must not access it during the reset.

CSTS.RDY is 0 after reset, and a write of CC.EN = 1 is acted on only after the
three acknowledgements and the internal state clearing (at most 600 cycles in
the large build, not counting the peers' answers). Until then CC reads back as
written and CSTS.RDY stays 0.

Ports
-----

All ports are synchronous to ``clk``. Widths that name package constants are
the same in both builds: ``AxiIdW`` is 11, ``CtxW`` is 9, ``NsW`` is 4,
``BlkW`` is 16.

BAR0 slave
~~~~~~~~~~

AXI4-Lite slave with 32-bit data and a 14-bit byte address, carrying the
endpoint's memory requests to BAR0.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_bar_awvalid``, ``s_bar_awready``, ``s_bar_awaddr``
     - in, out, in
     - 1, 1, 14
     - write address
   * - ``s_bar_wvalid``, ``s_bar_wready``, ``s_bar_wdata``, ``s_bar_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - write data
   * - ``s_bar_bvalid``, ``s_bar_bready``, ``s_bar_bresp``
     - out, in, out
     - 1, 1, 2
     - write response, always OKAY
   * - ``s_bar_arvalid``, ``s_bar_arready``, ``s_bar_araddr``
     - in, out, in
     - 1, 1, 14
     - read address
   * - ``s_bar_rvalid``, ``s_bar_rready``, ``s_bar_rdata``, ``s_bar_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - read data, always OKAY

One write and one read are handled at a time. AW and W may arrive in either
order. Addresses are dword aligned; the two low address bits are ignored.

Host memory master
~~~~~~~~~~~~~~~~~~

AXI4 master with a 64-bit address and 128-bit data, to host memory through the
endpoint's bridge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 11, 64, 8, 3, 2
     - write address
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out, in, out, out, out
     - 1, 1, 128, 16, 1
     - write data
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid``, ``m_axi_bresp``
     - in, out, in, in
     - 1, 1, 11, 2
     - write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 11, 64, 8, 3, 2
     - read address
   * - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in, out, in, in, in, in
     - 1, 1, 11, 128, 2, 1
     - read data
   * - ``m_axi_flush_req``, ``m_axi_flush_ack``
     - out, in
     - 1, 1
     - drop old transactions after ``rst_n`` (level handshake)

The AXI4 signals that are absent (lock, cache, protection, QoS, region, user)
take their default values.

MSI-X master
~~~~~~~~~~~~

AXI4 write channels with a 64-bit address and 32-bit data. Every MSI-X message
is one single-beat write of 4 bytes (AWLEN 0, AWSIZE 2, INCR, WLAST 1 are
implied and have no port).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_msix_awvalid``, ``m_msix_awready``, ``m_msix_awaddr``
     - out, in, out
     - 1, 1, 64
     - message address
   * - ``m_msix_wvalid``, ``m_msix_wready``, ``m_msix_wdata``, ``m_msix_wstrb``
     - out, in, out, out
     - 1, 1, 32, 4
     - message data, WSTRB always 1111b
   * - ``m_msix_bvalid``, ``m_msix_bready``, ``m_msix_bresp``
     - in, out, in
     - 1, 1, 2
     - response (an error response is ignored)
   * - ``m_msix_flush_req``, ``m_msix_flush_ack``
     - out, in
     - 1, 1
     - drop old messages after ``rst_n``

Configuration inputs
~~~~~~~~~~~~~~~~~~~~

Levels from the PCIe core. They may change only while the controller is
disabled (CSTS.RDY 0), except the two MSI-X bits, which may change at any time.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``cfg_mps``
     - 3
     - Device Control Max_Payload_Size: 0 is 128 bytes, 5 is 4,096 bytes
   * - ``cfg_mrrs``
     - 3
     - Device Control Max_Read_Request_Size, same encoding
   * - ``cfg_msix_en``
     - 1
     - MSI-X Enable of the MSI-X capability
   * - ``cfg_msix_fmask``
     - 1
     - Function Mask of the MSI-X capability

Backend ports
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``be_desc_valid``, ``be_desc_ready``
     - out, in
     - 1, 1
     - descriptor handshake
   * - ``be_desc_op``
     - out
     - 4
     - operation (table below)
   * - ``be_desc_tag``
     - out
     - 9
     - command tag
   * - ``be_desc_ns``
     - out
     - 4
     - namespace, NSID minus one
   * - ``be_desc_slba``, ``be_desc_nlb``
     - out
     - 64, 16
     - starting LBA and number of blocks minus one (NR for a Deallocate)
   * - ``be_desc_fua``
     - out
     - 1
     - Force Unit Access
   * - ``be_desc_pract``, ``be_desc_prchk``
     - out
     - 1, 3
     - PRINFO of the command
   * - ``be_desc_srtag``, ``be_desc_lbat``, ``be_desc_lbatm``
     - out
     - 48, 16, 16
     - protection tags of the command: the tag field (storage tag and initial
       reference tag, CDW14 alone for the 16-bit guard format), LBAT, LBATM
   * - ``be_desc_pif``, ``be_desc_sts``
     - out
     - 2, 6
     - PI format of the namespace (00b 16-bit guard, 10b 64-bit guard) and its
       STS, both 0 without PI
   * - ``be_wr_valid``, ``be_wr_ready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``be_wr_tag``, ``be_wr_data``, ``be_wr_last``, ``be_wr_err``
     - out
     - 9, 128, 1, 1
     - write data beat, last beat of a block, block failed
   * - ``be_credit_valid``, ``be_credit_tag``
     - out
     - 1, 9
     - one read block granted to the tag (no backpressure)
   * - ``be_rd_valid``, ``be_rd_ready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``be_rd_tag``, ``be_rd_data``, ``be_rd_last``
     - in
     - 9, 128, 1
     - read data beat, last beat of a block
   * - ``be_status_valid``, ``be_status_ready``
     - in, out
     - 1, 1
     - media status handshake
   * - ``be_status_tag``, ``be_status_code``, ``be_status_blk``
     - in
     - 9, 4, 16
     - tag, status code, first failing block
   * - ``be_alloc_valid``, ``be_alloc_ready``
     - in, out
     - 1, 1
     - allocation answer handshake (see `Allocation`_)
   * - ``be_alloc_tag``, ``be_alloc_lba``, ``be_alloc_code``
     - in
     - 9, 64, 4
     - tag of the Append, its assigned LBA (ALBA), status code
   * - ``be_abort_req``, ``be_abort_ack``
     - out, in
     - 1, 1
     - quiesce the backend (level handshake)

Firmware mailbox
~~~~~~~~~~~~~~~~

``s_fw_*`` is an AXI4-Lite slave with 32-bit data and a 14-bit address, with
the same ports and rules as ``s_bar_*``. ``fw_irq`` is a level interrupt to
the firmware CPU.

BAR0 registers
--------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Reset
     - Notes
   * - 0x000
     - CAP (low)
     - RO
     - 1403_0FFFh
     - MQES 0FFFh, CQR 1, AMS 01b, TO 14h
   * - 0x004
     - CAP (high)
     - RO
     - 0000_0020h
     - DSTRD 0, NSSRS 0, CSS bit 0 (NVM command set), MPSMIN 0, MPSMAX 0
   * - 0x008
     - VS
     - RO
     - 0001_0300h
     - NVMe 1.3
   * - 0x00C
     - INTMS
     - RO
     - 0
     - MSI-X only, writes are ignored
   * - 0x010
     - INTMC
     - RO
     - 0
     - MSI-X only, writes are ignored
   * - 0x014
     - CC
     - RW
     - 0
     - EN [0], CSS [6:4], MPS [10:7], AMS [13:11], SHN [15:14], IOSQES [19:16], IOCQES [23:20]
   * - 0x01C
     - CSTS
     - RO
     - 0
     - RDY [0], CFS [1], SHST [3:2]
   * - 0x020
     - NSSR
     - RO
     - 0
     - not supported, writes are ignored
   * - 0x024
     - AQA
     - RW
     - 0
     - ASQS [11:0], ACQS [27:16], both zero based
   * - 0x028, 0x02C
     - ASQ
     - RW
     - 0
     - bits [11:0] read 0
   * - 0x030, 0x034
     - ACQ
     - RW
     - 0
     - bits [11:0] read 0
   * - 0x1000 + 8y
     - SQ y tail doorbell
     - WO
     - n/a
     - reads return 0
   * - 0x1004 + 8y
     - CQ y head doorbell
     - WO
     - n/a
     - reads return 0
   * - 0x2000 + 16v
     - MSI-X table entry v
     - RW
     - see `MSI-X`_
     -
   * - 0x3000 + 4(v/32)
     - MSI-X PBA
     - RO
     - 0
     -

Register writes take the byte enables. Bits that are not listed read 0 and
ignore writes, and so do the unmapped offsets below 0x1000 and from 0x1400 to
0x1FFF. Every access gets an OKAY response. The 64-bit registers are accessed
as two dwords in either order.

CC fields other than EN and SHN are stored when written and take effect when
EN goes from 0 to 1. CC.IOSQES and CC.IOCQES are stored and not checked.

A doorbell is a write with all four byte enables set. A write with fewer
byte enables to a doorbell offset is ignored. Doorbell identifiers y from 0 to
127 decode to doorbells. A write to the doorbell of a queue that does not
exist, or while CSTS.RDY is 0, is ignored.

Controller operation
--------------------

Enable
~~~~~~

When CC.EN goes from 0 to 1, the controller checks CC. A CSS other than 000b,
an MPS other than 0 (4 KiB) or an AMS other than 000b (round robin) or 001b
(weighted round robin with urgent priority class) sets CSTS.CFS and the
controller stays not ready. Otherwise it loads the admin queue pair from AQA,
ASQ and ACQ (CQ 0 uses vector 0 with interrupts enabled) and sets CSTS.RDY.
CSTS.RDY rises at most 20 cycles after the write of CC.EN.

Controller reset
~~~~~~~~~~~~~~~~

When CC.EN goes from 1 to 0 the controller resets itself. In order:

1. Fetching stops, and no new request (fetch, data or list read, data or CQE
   write, MSI-X message) is presented on ``m_axi`` or ``m_msix`` later than 8
   cycles after the later of the AW and W handshakes of the CC write. A
   request presented before then is held until it is taken.
2. ``be_abort_req`` rises, and the firmware is told through the reset cause
   (see `Reset handshake`_).
3. Every AXI transaction that was issued completes (a write burst that has
   started finishes, with WSTRB low on beats whose data was not ready), the
   backend raises ``be_abort_ack``, and the firmware acknowledges the reset
   cause or its wait runs out (see `Reset handshake`_).
4. Queue state, contexts, staging and pending interrupts are cleared. The
   MSI-X table keeps its contents, because it belongs to the PCI function.
5. CSTS.RDY, CSTS.CFS and CSTS.SHST fall.

On an idle controller the reset takes at most 1,000 cycles in the large build,
not counting the time the backend and the firmware take to answer. The host
polls CSTS until RDY and CFS are both 0.

Commands in flight get no completion. Doorbell writes during the reset are
accepted on the bus and ignored. A write of CC.EN = 1 while CSTS.RDY is still 1
is stored, and CC reads back as written. It is acted on once the reset has
finished. CSTS.RDY falls at step 5 as usual, and the controller then enables
as described under `Enable`_, with AQA, ASQ and ACQ as they are at that time.
CSTS.RDY rises again at most 20 cycles after it fell, so a host that polls
CSTS may never read RDY as 0.

Once CSTS.RDY reads 0, no fetch, data transfer, CQE write or MSI-X message of
the controller is still open, so the host may rewrite its queues and buffers
at once.

Shutdown
~~~~~~~~

When CC.SHN is written as 01b or 10b while CSTS.RDY is 1, CSTS.SHST becomes
01b and fetching stops: no batch is claimed later than two cycles after the
CC write is taken. The batches claimed before then are still read and run to
completion. The reads of at most four of them are first presented on
``m_axi`` after that cycle: up to two not yet issued, which are issued once
contexts are free, and up to two issued but held behind other reads for the
AR channel. Commands that were already fetched run to completion,
except Asynchronous Event Requests, which stay outstanding. Armed aborts
complete as not aborted. A Delete I/O SQ that is still waiting for its queue to
drain completes with Command Sequence Error (0h/0Ch, DNR set) and leaves the
SQ in place. Once no
other command is in flight, a flush-all descriptor goes to the backend, and
CSTS.SHST becomes 10b when its status returns. Writing CC.SHN as 00b sets SHST
back to 00b. Fetching resumes only after a controller reset.

Controller fatal status
~~~~~~~~~~~~~~~~~~~~~~~

An error response to an SQ entry fetch or to a CQE write sets CSTS.CFS. The
controller then stops fetching and stops posting completions, and the host
must reset it. The entries of a failed fetch are dropped. A CQE whose write
failed sends no MSI-X message.

Queues
------

Queue limits
~~~~~~~~~~~~

- Queues are physically contiguous (CAP.CQR 1). The base address must be 4 KiB
  aligned.
- A queue has 2 to 4,096 entries (CAP.MQES 0FFFh). SQ entries are 64 bytes and
  CQ entries 16 bytes.
- The memory page size is 4 KiB (CAP.MPSMIN and MPSMAX 0).
- Any number of SQs may share a CQ.

Doorbell checks
~~~~~~~~~~~~~~~

A doorbell write to a queue that does not exist is an invalid doorbell
register. An SQ tail of the queue size or more, a CQ head of the queue size or
more, or a CQ head that does not lie between the current head and the last
posted entry is an invalid doorbell value. Either error ignores the write,
adds an entry to the error log and raises an asynchronous event of type Error
Status (information 00h for an invalid register and 01h for an invalid value),
as given in `Asynchronous Event Request`_. A doorbell write while the
controller is not ready, or an SQ tail doorbell of an SQ that is being
deleted, is dropped with neither.

SQ head reporting
~~~~~~~~~~~~~~~~~

Each SQ has a fetch pointer and a head. The fetch pointer moves when a fetch is
issued. The head moves past a group of entries only after all of their data
has returned. Every CQE reports the head of its SQ at the time the CQE is
built, so the host may reuse exactly the slots before that head.

The head in a CQE has passed the command's own entry. This holds also for a
command that completes at decode while later entries of the same read are
still on their way. Otherwise a host whose other commands of that read stay
outstanding, such as Asynchronous Event Requests, could find its SQ full
with no later CQE to move the head.

Fetch eligibility and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An SQ is fetched only while its CQ has a free entry for every command already
fetched from SQs of that CQ and not yet completed, plus the new batch. A CQ
that the host does not reap therefore stops only the SQs that post to it.
Outstanding Asynchronous Event Requests do not count against the admin CQ.

Entries are fetched in batches of 1 to 4 from one SQ, never past the end of
the queue and never more than the arbitration burst. The admin SQ has
priority over every I/O SQ. Under CC.AMS 000b the I/O SQs are served round
robin. Under CC.AMS 001b the urgent class is served strictly before the
weighted classes, and high, medium and low priority SQs receive HPW+1, MPW+1
and LPW+1 batches per round (feature 01h). The arbitration burst is 2^AB
entries, and AB 7 means no limit (the batch size of 4 still applies).

Commands
--------

Hardware and firmware commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Queue
     - Opcode
     - Command
     - Executed by
   * - admin
     - 00h, 01h, 04h, 05h
     - Delete I/O SQ, Create I/O SQ, Delete I/O CQ, Create I/O CQ
     - hardware
   * - admin
     - 08h
     - Abort
     - hardware
   * - admin
     - 09h, 0Ah
     - Set and Get Features, FID 01h, 07h, 08h, 09h with SEL 000b
     - hardware
   * - admin
     - 0Ch
     - Asynchronous Event Request
     - hardware
   * - admin
     - any other
     - Identify, Get Log Page, other features and the rest
     - firmware
   * - I/O
     - 00h, 01h, 02h, 05h, 08h, 09h
     - Flush, Write, Read, Compare, Write Zeroes, Dataset Management
     - hardware
   * - I/O
     - 7Dh to an active zoned namespace
     - Zone Append
     - hardware
   * - I/O
     - any other, and 7Dh to any other namespace
     - vendor-specific opcodes, Zone Management and the rest
     - firmware

Field checks
~~~~~~~~~~~~

The checks of Read, Write, Compare and Write Zeroes are made in this order, and
the first that fails gives the status. Dataset Management takes the first four
(see `Dataset Management`_), and Zone Append has a longer list of its own (see
`Zone Append`_):

.. list-table::
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
   * - FUSE is not 00b
     - Invalid Field in Command (0h/02h)
   * - NSID is not 1 to ``NumNs``, or the namespace is not active
     - Invalid Namespace or Format (0h/0Bh)
   * - PSDT is 11b (not Write Zeroes)
     - Invalid Field in Command (0h/02h)
   * - PRP1 is not dword aligned, PSDT 00b (not Write Zeroes)
     - PRP Offset Invalid (0h/13h)
   * - SLBA + NLB + 1 is more than NSZE, or the sum overflows
     - LBA Out of Range (0h/80h)
   * - (NLB + 1) times the data size is more than 128 KiB (MDTS 5), not Write
       Zeroes; metadata is not counted
     - Invalid Field in Command (0h/02h)
   * - Type 1 namespace, PRCHK bit 0 set, and the initial reference tag is
       not the low R bits of SLBA (R is 32 for the 16-bit guard and 48 - STS
       for the 64-bit guard, see `End-to-end protection`_; nothing is
       compared when R is 0)
     - Invalid Protection Information (1h/81h)
   * - PRACT or PRCHK set on a namespace whose metadata holds no protection
       information
     - ignored

Flush needs a valid and active NSID, and NSID FFFF_FFFFh is Invalid Namespace
or Format. Every failed check completes the command at once with DNR set.

FUSE is not checked on Flush. Write Zeroes ignores PSDT. SGL descriptors are
not checked at decode. Their errors are found while the data moves, as `SGL
rules`_ describes. For a namespace without protection information the
descriptor carries PRACT and PRCHK as 0, and the tag fields as the command
gave them.

Dataset Management
~~~~~~~~~~~~~~~~~~

Dataset Management (NVM Command Set Specification, section 3.2.3) runs in
hardware. Its Number of Ranges field (NR, CDW10 bits 7:0) gives NR + 1 ranges
of 16 bytes each, and only its Attribute Deallocate bit (AD, CDW11 bit 2) has
an effect. The Integral Dataset attributes (IDR, IDW) and the context
attributes of each range are hints that the block does not use.

Decode makes the FUSE, NSID, PSDT and PRP1 offset checks of `Field checks`_ in
that order, with the same statuses, locations and DNR. There is no LBA range
or transfer size check at decode, and PRACT, PRCHK and the namespace format
have no effect on the command. A command that passes the checks goes on by AD:

- AD clear: the command completes at once with Successful Completion. Its
  range list is neither read nor checked, and no descriptor goes to the
  backend. Earlier releases forwarded Dataset Management to firmware, which
  read and checked the ranges of such a command as well.
- AD set: the command takes a context, sends one Deallocate descriptor to the
  backend (see `Deallocate`_) and waits for a DMA channel like a Write. Its
  range list is moved like a Write of one block of (NR + 1) x 16 bytes with
  no metadata and no protection information, whatever the namespace's block
  size and format. The list is read through PRP1 and PRP2 (see `PRP rules`_;
  it never needs a PRP list, because it is at most 4,096 bytes) or through
  SGL1 with every rule of `SGL rules`_ for a Write, so a Bit Bucket
  descriptor is SGL Descriptor Type Invalid. The metadata pointer is not
  used.

The list then goes to the backend as one frame of NR + 1 beats, one range a
beat in list order, and the block checks each range as it passes. A range
(context attributes in bytes 3:0, length in blocks in bytes 7:4, starting
LBA in bytes 15:8, each little-endian) fails when its length is not 0 and
its starting LBA plus its length is more than NSZE, or that 64-bit sum
carries out. A range of length 0 never fails. When any range fails, the
frame's last beat carries ``be_wr_err``, nothing is deallocated, and the
command completes with LBA Out of Range (0h/80h) and DNR set. An SGL error or
a Data Transfer Error while the list is read fails the command in the same
way, with its own status (see `Status precedence`_), and the frame's last
beat is then flagged, as for a failed Write block. Such a frame is a single
beat when the error is found before any of the list is read. A command succeeds when every range passes and the
backend's status is success.

Abort, SQ deletion, a controller reset and shutdown treat a Dataset
Management command with AD set like a Write. One that is aborted while it
waits for a channel sends a cancel and no frame, so nothing is deallocated.

Zone Append
~~~~~~~~~~~

Zone Append (Zoned Namespace specification, section 3.4.1, opcode 7Dh) writes
NLB + 1 blocks into the zone whose lowest LBA the command names, and the
backend chooses where in the zone they go. The completion returns the lowest
LBA written, the assigned LBA (ALBA). Several appends to one zone can be in
flight at once, and the host keeps no write pointer of its own.

The fields of the command that differ from a Write are these (section 3.4.1):

.. list-table::
   :header-rows: 1

   * - Field
     - Place
     - Use
   * - ZSLBA
     - CDW10 and CDW11
     - lowest LBA of the target zone, in the place of a Write's SLBA
   * - NLB
     - CDW12 bits 15:0
     - number of blocks minus one
   * - PIREMAP
     - CDW12 bit 25
     - Protection Information Remap (see `End-to-end protection`_)
   * - PRINFO
     - CDW12 bits 29:26
     - PRACT (bit 29) and PRCHK (bits 28:26)
   * - FUA
     - CDW12 bit 30
     - Force Unit Access

The data pointer, MPTR, the tag field (CDW14, with CDW3 for the 64-bit guard
format), STC (CDW12 bit 24), LBAT and LBATM (CDW15) are read as for a Write.

Decode runs 7Dh in hardware only when NSID is 1 to ``NumNs`` and names an
active namespace whose ZONE register has ZONED set (see `Namespace table`_).
Every other 7Dh on an I/O queue, including one with NSID FFFF_FFFFh or to a
namespace that is inactive or not zoned, is forwarded to firmware like any
other opcode, and firmware chooses its status. On the hardware route the
checks are made in this order, and the first that fails gives the status:

.. list-table::
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
     - Location
   * - FUSE is not 00b
     - Invalid Field in Command (0h/02h)
     - 0001h
   * - PSDT is 11b
     - Invalid Field in Command (0h/02h)
     - 0601h
   * - PRP1 is not dword aligned, PSDT 00b
     - PRP Offset Invalid (0h/13h)
     - 0018h
   * - ZSLBA + NLB + 1 is more than NSZE, or the sum overflows
     - LBA Out of Range (0h/80h)
     - 0028h
   * - (NLB + 1) times the data size is more than 128 KiB (MDTS 5);
       metadata is not counted
     - Invalid Field in Command (0h/02h)
     - 0030h
   * - Type 1 namespace, PRCHK bit 0 set, and the initial reference tag is
       not the low R bits of ZSLBA (as for a Write, both guard formats)
     - Invalid Protection Information (1h/81h)
     - 0038h or 000Ch, as for a Write
   * - ZSLBA is not the lowest LBA of a zone (ZSLBA modulo 2^ZSE is not 0)
     - Invalid Field in Command (0h/02h)
     - 0028h
   * - (NLB + 1) times the data size is more than the ZASL limit; metadata
       is not counted
     - Invalid Field in Command (0h/02h)
     - 0030h
   * - Type 1 namespace with PIREMAP 0, or Type 3 namespace with PIREMAP 1
     - Invalid Protection Information (1h/81h)
     - 0133h

The NSID check of `Field checks`_ cannot fail on this route. The zone start
rule, the ZASL limit and the PIREMAP rule and their statuses are those of
section 3.4.1. Their place in the order is our own, and so is the transfer
size check against MDTS. The ZASL limit is 4 KiB x 2^ZASL for a ZASL register
value of 1 to 5 and 128 KiB for 0 (see `Namespace table`_), so with ZASL 0 or
5 that check never fails. Type 2 takes either PIREMAP value, and a namespace
without protection information ignores PIREMAP as it ignores PRACT and
PRCHK. Every failed check completes the command at once with DNR set and
sends nothing to the backend. Its error log entry holds the NSID, ZSLBA as
the LBA and the location above.

A command that passes the checks takes a context, sends one Append descriptor
(see `Descriptors`_) and waits for a DMA channel like a Write of NLB + 1
blocks, with the metadata, protection, PRP and SGL rules of a Write. The
backend answers the descriptor with the ALBA or a zone status on ``be_alloc``
(see `Allocation`_), and block i goes to the media at ALBA + i. On success the
completion carries ALBA bits 31:0 in DW0 and bits 63:32 in DW1 (section
3.4.1). Any other status leaves DW0 and DW1 0.

A failed allocation is the command's status, whatever else failed, because no
block was written. The one exception is an append that an Abort caught first,
described below. No block of the command reaches ``be_wr``, although its host
buffer may still be read in part or in whole. An append whose failed
allocation is in before it leaves the channel wait queue takes no channel.

Appends to one zone that are in flight together complete in any order, each
with its own ALBA. The order of their ALBAs is the backend's and need not
follow the order of submission.

Abort, SQ deletion, a controller reset and shutdown treat an append like a
Write, except that an Abort compared at the channel wait queue and the
allocation answer decide in the order they come:

- An append whose failed allocation is in when the Abort compares it is not
  aborted. No cancel is sent, the append completes with the allocation's
  status, and the Abort reports not aborted (DW0 bit 0 set).
- An append that the Abort compares before its answer is in is aborted, and
  completes with Command Abort Requested (0h/07h) whatever the answer is.
  A cancel goes to the backend only once a successful answer is in, and none
  is sent after a failed one.

The blocks of a cancelled append that were not written read as never written.

Features
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - FID
     - Set (CDW11)
     - Get (DW0)
     - Reset value
   * - 01h Arbitration
     - AB [2:0], LPW [15:8], MPW [23:16], HPW [31:24]
     - the same
     - 0
   * - 07h Number of Queues
     - NSQR [15:0], NCQR [31:16]; FFFFh in either is Invalid Field
     - ``NumIoq`` - 1 in both halves
     - not applicable
   * - 08h Interrupt Coalescing
     - THR [7:0], TIME [15:8]
     - the same
     - 0
   * - 09h Interrupt Vector Configuration
     - IV [15:0], CD [16]; IV not below ``NumVec`` or CD 1 on IV 0 is Invalid
       Field
     - IV [15:0], CD [16] of the vector in CDW11
     - CD 0

Set Features returns DW0 0, except for FID 07h. Get Features 09h for a vector
that does not exist returns Invalid Field. The feature values return to their
reset values at a controller reset. Get Features with SEL other than 000b and
every other FID go to the firmware.
Set Features with SV set on these FIDs returns Feature Identifier Not Saveable
(1h/0Dh).

Queue management
~~~~~~~~~~~~~~~~

Create I/O CQ (CDW10 QSIZE [31:16], QID [15:0]; CDW11 IV [31:16], IEN [1], PC
[0]; PRP1 base) and Create I/O SQ (CDW11 CQID [31:16], QPRIO [2:1], PC [0])
check in this order:

.. list-table::
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
   * - QID is 0, above ``NumIoq``, or the queue exists
     - Invalid Queue Identifier (1h/01h)
   * - QSIZE is 0 or above 4095
     - Invalid Queue Size (1h/02h)
   * - PC is 0, or PRP1 bits [11:0] are not 0
     - Invalid Field in Command (0h/02h)
   * - CQ: IV is ``NumVec`` or more
     - Invalid Interrupt Vector (1h/08h)
   * - SQ: CQID is 0, above ``NumIoq``, or the CQ does not exist
     - Completion Queue Invalid (1h/00h)

Delete I/O CQ fails with Invalid Queue Identifier when the QID is 0, out of
range or not created, and with Invalid Queue Deletion (1h/0Ch) while any SQ
still posts to it.

Delete I/O SQ fails with Invalid Queue Identifier when the QID is 0, out of
range or not created. Otherwise the SQ stops taking doorbells. Its entries up
to the tail at that moment are still fetched and each completes with Command
Aborted due to SQ Deletion (0h/08h). Commands already fetched finish normally.
The Delete completes once every one of them has posted its CQE, so every
submitted command still gets exactly one completion. A full CQ delays the
Delete until the host frees room. During a shutdown, a Delete that is still
waiting completes with Command Sequence Error (0h/0Ch) and the SQ stays.

Data transfer
-------------

PRP rules
~~~~~~~~~

- PRP1 may have a dword offset into its 4 KiB page. Every later data page
  entry must be page aligned, and its low 12 bits are ignored. PRP2 used as a
  list pointer, and a list entry that points to the next list page, may have a
  qword offset into their page, and their low 3 bits are ignored.
- With PSDT 00b, MPTR must be dword aligned and its low 2 bits are ignored.
- PRP2 is unused when the transfer fits in the first page, is the second page
  when it fits in two, and otherwise points to a PRP list. A list entry whose
  position is the last of a list page (offset 4,088) points to the next list
  page when more entries are needed.
- The transfer length is (NLB + 1) times the host bytes per block.
- List entries are fetched ahead of use, in 16-byte aligned reads of at most
  64 bytes that do not cross a 4 KiB boundary. The controller may read one
  qword before the first entry and list entries that the command never uses,
  up to the end of the 64-byte aligned group that holds the last used entry.
- An error response to a list read fails the first block that needs an entry
  from that read. Blocks before it complete normally.

SGL rules
~~~~~~~~~

PSDT 01b and 10b describe the data buffer with an SGL, as the NVM Express
Base Specification defines it (section Scatter Gather List). Firmware reports
SGLS 000F_0001h in Identify Controller:

.. list-table::
   :header-rows: 1

   * - SGLS bits
     - Value
     - Meaning
   * - 1:0
     - 01b
     - SGLs supported, data blocks of any byte address and length
   * - 2
     - 0
     - no Keyed SGL Data Block
   * - 16
     - 1
     - Bit Bucket descriptors
   * - 17
     - 1
     - byte aligned contiguous metadata buffer (PSDT 01b)
   * - 18
     - 1
     - an SGL longer than the transfer is allowed
   * - 19
     - 1
     - MPTR holds one SGL descriptor (PSDT 10b)
   * - 20
     - 0
     - no address used as an offset

SGL1 (DW6 to DW9) is a Data Block, a Bit Bucket, a Segment or a Last Segment
descriptor. A Segment or Last Segment descriptor points to a segment of
descriptors in host memory, whose length is a nonzero multiple of 16 bytes.
Segment addresses are qword aligned and their low 3 bits are ignored. A
segment may lie anywhere in host memory and cross 4 KiB boundaries.

- Only the last descriptor of a segment may be a Segment or Last Segment
  descriptor. A segment that a Last Segment descriptor points to holds none.
  A segment whose last descriptor is a Data Block or Bit Bucket ends the SGL,
  even when it was pointed to by a Segment descriptor.
- Data blocks have any byte address and any byte length, and are used in
  order. A data block may hold part of a logical block, several logical
  blocks, or pieces of both. A length of 0 describes no bytes and is skipped.
- The transfer length is (NLB + 1) times the host bytes per block, as for
  PRP. Bytes that the SGL describes beyond it are not used.
- A Bit Bucket is allowed in a Read only. Its bytes are read from staging and
  pass the protection checks like any other, and are not written to host
  memory.
- With a separate metadata buffer and PSDT 01b, MPTR is the byte address of
  one contiguous buffer, and the metadata of block i is at MPTR + i x ms.
- With PSDT 10b, MPTR is the qword aligned address of one 16-byte descriptor
  (low 3 bits ignored), which must be a Data Block of at least (NLB + 1) x
  ms bytes. Its address then takes the place of MPTR.
- MPTR is not used, and the descriptor is not read, when the host holds no
  separate metadata (extended LBAs, MS 0, or PRACT 1 with metadata of the PI
  size, see `End-to-end protection`_).

SGL errors complete the command with DNR set:

.. list-table::
   :header-rows: 1

   * - Descriptor or segment
     - Status (SCT/SC)
   * - Keyed Data Block (4h), Transport Data Block (5h), a reserved type,
       vendor specific (Fh), or any nonzero subtype
     - SGL Descriptor Type Invalid (0h/11h)
   * - Bit Bucket in a Write or Compare
     - SGL Descriptor Type Invalid (0h/11h)
   * - MPTR descriptor (PSDT 10b) that is not a Data Block
     - SGL Descriptor Type Invalid (0h/11h)
   * - Segment or Last Segment descriptor that is not the last of its
       segment, or that lies in a last segment
     - SGL Segment Descriptor Invalid (0h/0Dh)
   * - Segment length of 0 or not a multiple of 16
     - SGL Segment Descriptor Invalid (0h/0Dh)
   * - The SGL ends before the transfer length (last descriptor of a last
       segment, or SGL1 a Data Block or Bit Bucket)
     - Data SGL Length Invalid (0h/0Fh)
   * - MPTR descriptor (PSDT 10b) shorter than (NLB + 1) x ms
     - Metadata SGL Length Invalid (0h/10h)
   * - Error response to a segment or MPTR descriptor read
     - Data Transfer Error (0h/04h)

The controller walks the SGL as the data moves, so an error is found only
when a block needs the descriptor. The failing block is the first one that
needs a byte from the bad descriptor, from beyond it, or from the descriptors
of a failed read. Descriptors that the transfer does not reach are never
checked. A failure of the MPTR descriptor fails block 0. Within one block the
data bytes are walked before the metadata, so a data SGL error of block 0 is
reported ahead of a metadata error. The failing block is handled like one
whose PRP list read failed: a Write or Compare sends the blocks before it,
sends it with ``be_wr_err`` and nothing after it, and a Read cancels its
backend descriptor while the blocks already granted are still delivered to
the host.

A block can fail after part of its bytes have been moved, because a logical
block may need any number of descriptors. The rest of such a block is still
moved, to or from the host range of the last piece moved for that block (a
Read writes those bytes again, a Write or Compare reads them again, and a
piece in a Bit Bucket is dropped again). No other host address is used, and
the contents of the command's buffers are undefined after the failure.

Descriptors are read ahead of use, in 16-byte aligned reads of at most 64
bytes that do not cross a 4 KiB boundary. A read never starts before the
segment rounded down to 16 bytes or ends after the segment rounded up to 16
bytes, so it covers at most 8 bytes beyond each end of the segment. The
controller may read every descriptor of a segment that it reaches and may
follow the Segment or Last Segment descriptor at its end, even when the
transfer ends earlier. Such reads do not change the status, even when they
fail. The MPTR descriptor is read as the 16-byte aligned beats that hold it.

Block formats
~~~~~~~~~~~~~

A namespace has 512 or 4,096 data bytes per block and 0 or 8 to 64 metadata
bytes (a multiple of 4). With extended LBAs the metadata of each block follows
its data in the data buffer. With a separate buffer the metadata of block i is
at MPTR + i x ms, in one contiguous buffer (dword aligned with PSDT 00b, see
`SGL rules`_ for PSDT 01b and 10b). The media
format of a block is its data followed by its metadata.

End-to-end protection
~~~~~~~~~~~~~~~~~~~~~

A namespace with protection information (PI type 1, 2 or 3) uses one of two PI
formats of the NVM Command Set Specification (section 5.3.1), chosen by the
PIF field of its format. The PI field is the first or the last PI-size bytes
of the metadata, and every multi-byte field in it is most significant byte
first.

.. list-table::
   :header-rows: 1

   * - Format (PIF)
     - PI size
     - Guard
     - Application tag
     - Storage and reference space
     - Metadata
   * - 16-bit guard (00b)
     - 8 bytes
     - bytes 0 and 1
     - bytes 2 and 3
     - bytes 4 to 7 (32 bits), the reference tag
     - 8 to 64 bytes
   * - 64-bit guard (10b)
     - 16 bytes
     - bytes 0 to 7
     - bytes 8 and 9
     - bytes 10 to 15 (48 bits)
     - 16 to 64 bytes

The 64-bit guard format splits its 48-bit space by the namespace's Storage Tag
Size (STS, 0 to 48, section 5.3.1.4 of the NVM Command Set Specification). The
upper STS bits are the storage tag and the lower 48 - STS bits the reference
tag. STS 0 leaves no storage tag and STS 48 no reference tag. The 16-bit guard
format here always has STS 0. The PI size below is 8 or 16 by the format, and
the reference tag width R is 32 for the 16-bit guard and 48 - STS for the
64-bit guard.

The specification (section 5.3.1.3) makes the 64-bit guard format available
only to namespaces of 4 KiB blocks or more, so the namespace table ignores a
format of 512-byte blocks with PIF 10b (see `Namespace table`_).

- Guard, 16-bit format: CRC-16 with polynomial 8BB7h, initial value 0, no
  reflection and no final inversion. Its check value for the ASCII string
  "123456789" is D0DBh.
- Guard, 64-bit format: CRC-64/NVME (NVM Command Set Specification, section
  5.3.1.3), polynomial AD93D235_94C93659h, initial value all ones, input and
  output reflected, final XOR all ones. Its check value for "123456789" is
  AE8B1486_0A799888h, and a 4 KiB block of zero bytes has the guard
  6482D367_EB22B64Eh. The guard is stored most significant byte first like
  every other PI field.
- Guard coverage, both formats: the data bytes of the block, and when the PI
  is the last PI-size bytes of a larger metadata field, also the metadata
  bytes before the PI.
- Command tag field: the 16-bit guard format takes CDW14 as the tag field
  (ILBRT or EILBRT). The 64-bit guard format takes a 48-bit field whose bits
  31:0 are CDW14 and bits 47:32 are CDW3 bits 15:0 (section 5.3.1.4.1). Its
  upper STS bits are the command's storage tag (LBST or ELBST) and its lower R
  bits the initial reference tag. CDW2 and CDW3 bits 31:16 are ignored.
- Application tag: checked under the mask, so a block fails when
  ((PI application tag xor LBAT) and LBATM) is not 0. Generated as LBAT.
- Reference tag: for types 1 and 2, block i of a command expects and is
  generated with the initial reference tag + i modulo 2^R, so it wraps to 0
  inside a command and never changes the storage tag bits above it. For type 3
  every block expects and is generated with the initial reference tag. For
  type 1 the initial reference tag must equal the low R bits of SLBA when
  PRCHK bit 0 is set (see `Field checks`_). With STS 48 there is no reference
  tag, so nothing is compared or sequenced.
- Storage tag (64-bit guard format with STS above 0): generated as the
  command's storage tag. It is checked when the command's Storage Tag Check
  bit (STC, CDW12 bit 24) and PRCHK bit 1 are both set. Bit k of the storage
  tag is compared with bit k of the command's storage tag only where bit k of
  the namespace's Logical Block Storage Tag Mask (LBSTM) is 1, so a block
  fails when ((PI storage tag xor command storage tag) and LBSTM) is not 0
  (section 5.3.3). STC is ignored on 16-bit guard namespaces and on STS 0.
- PRCHK bit 2 enables the guard check, bit 1 the application tag check (and
  with STC the storage tag check), bit 0 the reference tag check.
- Check disable: a block is not checked at all when its application tag is
  FFFFh (types 1 and 2), or when its application tag is FFFFh and its
  reference tag has all of its R bits set (type 3, 16-bit guard: reference tag
  FFFF_FFFFh; 64-bit guard: the low 48 - STS bits of the space all ones,
  whatever the storage tag; with STS 48 the application tag alone decides).
  The disable applies whatever PRCHK and STC say.
- Within one block the first failure in the order guard, application tag,
  reference tag, storage tag gives the status: End-to-end Guard Check Error
  (2h/82h), Application Tag Check Error (2h/83h), Reference Tag Check Error
  (2h/84h), Storage Tag Check Error (2h/88h). These statuses are returned
  with DNR clear.

Zone Append remaps the reference tag (Zoned Namespace specification, section
3.4.1). On a Type 1 or Type 2 namespace with PIREMAP set, block i is checked
as a Write checks it, against ILBRT + i modulo 2^R, where ILBRT is the low R
bits of the tag field. Its R reference tag bits are then replaced by

.. code-block:: text

   remap_i = (ILBRT + (ALBA - ZSLBA) + i) mod 2^R

before the block goes to the backend. ALBA - ZSLBA is the offset of ALBA in
its zone, the low ZSE bits of ALBA. For Type 1, where ILBRT is the low R bits
of ZSLBA, remap_i is the low R bits of ALBA + i, which is what a Read of that
LBA expects. The guard, the application tag and the storage tag bits are
kept. The replacement applies to every block, including one whose check is
disabled, and with R = 0 nothing changes. With PRACT 1 the generated
reference tag is remap_i. Type 2 with PIREMAP clear, Type 3 and namespaces
without protection information run the append exactly as a Write, with
reference tag ILBRT + i. Two parts of this are our own rules: the check is
made against ILBRT + i before the tag is replaced, and the 64-bit guard
format remaps its R-bit reference tag with the same sum.

Generated PI has the guard computed over the covered bytes, the application tag
LBAT and the space formed of the command's storage tag above the block's
reference tag. PRACT uses the PI size, so a 16-bit guard namespace with 16
bytes of metadata overwrites the PI on a write and passes it on a read, while
a 64-bit guard namespace with 16 bytes inserts and strips. Insert and
overwrite ignore PRCHK and STC.

.. list-table::
   :header-rows: 1

   * - Command
     - PRACT
     - Metadata
     - Action
     - Host block
     - Media block
   * - Write, Compare
     - 0
     - any
     - check, pass
     - data + ms
     - data + ms
   * - Write, Compare
     - 1
     - PI size
     - insert
     - data
     - data + PI
   * - Write, Compare
     - 1
     - more than the PI size
     - overwrite the PI field
     - data + ms
     - data + ms
   * - Read
     - 0
     - any
     - check, pass
     - data + ms
     - data + ms
   * - Read
     - 1
     - PI size
     - check, strip
     - data
     - data + PI
   * - Read
     - 1
     - more than the PI size
     - check, pass
     - data + ms
     - data + ms
   * - Zone Append, PIREMAP set, Type 1 or 2
     - 0
     - any
     - check, write remap_i into the reference tag, pass
     - data + ms
     - data + ms
   * - Zone Append, PIREMAP set, Type 1 or 2
     - 1
     - any
     - insert or overwrite as a Write, with reference tag remap_i
     - as a Write
     - as a Write

Every other Zone Append takes the Write rows.

Write Zeroes writes zero data. With PRACT 1 on a namespace with PI, the
backend writes a generated PI and zero metadata elsewhere. The generated PI
follows the rules above over zero bytes: the 16-bit guard of zero bytes is
0000h, while the 64-bit guard of zero bytes is not 0 (for 4 KiB of zero data
with the PI first it is 6482D367_EB22B64Eh). Its application tag is LBAT and
its space the storage tag and the stepped reference tag. Otherwise the
metadata is zero. The descriptor carries the PI format, STS and the 48-bit tag
field for this (see `Descriptors`_).

Every block flows even when a check fails. A write block that fails is sent to
the backend with ``be_wr_err`` set and no later block of that command is sent,
so the media holds exactly the blocks before the failing one. A read block that
fails is still written to the host, and so are the later blocks.

Status precedence
~~~~~~~~~~~~~~~~~

A command returns one status. The first failing block in LBA order decides.
Within one block the order is an SGL error (see `SGL rules`_), then Data
Transfer Error, then the media error (Unrecovered Read Error, Write Fault,
Compare Failure), then the Guard, Application Tag, Reference Tag and Storage
Tag Check Errors (2h/82h, 2h/83h, 2h/84h, 2h/88h), then LBA Out of Range of a
Deallocate range list. A zone status that the backend returns on
``be_status`` ranks as a media error at block ``be_status_blk``. A command that
an Abort caught at the channel wait queue returns Command Abort Requested
whatever else failed, a failed allocation included. Otherwise a Zone Append
whose allocation failed returns the allocation's zone status whatever else
failed, because none of its blocks was written. The order holds whichever
of the errors the controller meets first. An SGL error is a fault of the
command itself and carries DNR, so it is returned even when an error response
to a data read or write of the same block came earlier, because a retry would
meet it again. A
Write or Compare block that fails its check on the way to the media is not
written or compared, so it has no media error. The backend reports a media
error only at a block that it wrote or compared (see `Write data`_), so a
Write whose block k fails its PI check and whose media would have failed at
block k completes with the PI check status, and one whose media fails at a
block before k completes with Write Fault at that block. Compare reports an unrecovered
media read as Unrecovered Read Error, and Write Zeroes reports a media failure
as Write Fault. After a Write Fault the failing block and the blocks after it
hold undefined data. Never-written and deallocated blocks read as described
under `Read data and credits`_.

Host memory use
---------------

- AXI IDs are {class [10:9], index [8:0]}. Class 0 is command data with the
  context as index, class 1 is an SQ fetch with the SQ identifier, class 2 a
  PRP list, SGL segment or MPTR descriptor read with the DMA channel, class 3
  a CQE write with the CQ identifier. The bridge must keep the order of
  responses of one ID, and may return read beats of different IDs interleaved
  beat by beat.
- AxSIZE is 4 (16 bytes) and AxBURST is INCR. No burst crosses a 4 KiB
  boundary. A read is at most min(MRRS, 256 bytes) and a write at most MPS.
  At most 32 reads are outstanding.
- AxADDR is the address of the first byte of the burst, so a burst of an SGL
  data block may start at any byte. Reads return whole beats and the bytes
  outside the request are dropped. Writes carry WSTRB for partial first and
  last beats.
- Ordering is by responses. A CQE is written only after every data write of
  its command has its B response. An MSI-X message is sent only after the B
  response of the last CQE it covers.
- An SLVERR or DECERR on a data read, a data write, a PRP list read or an
  SGL descriptor read that a block needs completes the command with Data
  Transfer Error (0h/04h). On a read command whose list or descriptor read
  fails, blocks that were already granted are still delivered to the host,
  and the backend command is cancelled. On an SQ fetch or a CQE write it sets
  CSTS.CFS.

Completions
-----------

The CQE holds DW0, DW1, the SQ head and SQ identifier (DW2), and the
command identifier, phase tag and status (DW3, with CRD 0 and M 0). DW1 holds
ALBA bits 63:32 for a Zone Append that succeeds and is 0 for every other
completion, and the DW0 of such an append holds ALBA bits 31:0 (see `Zone
Append`_). The phase tag starts at 1 for a new CQ and flips each time the
tail wraps. Every
submitted command gets exactly one completion, in any order relative to other
commands. Entries of one CQ are written in the order their commands finished,
and no CQE is written to a full CQ, which only delays the commands of that CQ.

MSI-X
-----

Each table entry is 16 bytes: message address low (bits [1:0] read 0),
message address high, message data and vector control (bit 0 is the mask
bit, reset value 1). The table resets to address 0, data 0 and masked. The
Pending Bit Array holds one bit per vector.

A CQ with interrupts enabled sends its vector's message once a CQE has been
written (after its B response). A message for a vector that is masked, or
while the function is masked or MSI-X is disabled, sets the vector's pending
bit instead. When the vector becomes deliverable and its pending bit is set,
one message is sent and the bit clears. Several events of one vector while it
is pending give one message, and so do events that arrive before the
vector's message has been issued. An event after the AW of that message gives
another message. An event arrives when the interrupt unit takes it, after the
CQE's write response and those of earlier CQE writes, so a message may find
its CQ without a new entry. After the last CQE of a vector, a message is issued after that
CQE's write response. The MSI-X Enable and Function Mask inputs act one cycle
after they change.

A table write that masks a vector holds every message of that vector whose AW
has not yet been issued. A message whose AW was issued completes.

Coalescing (feature 08h) applies to I/O vectors whose CD bit (feature 09h) is
clear. A message is sent when the number of CQEs since the last message of
the vector reaches THR + 1, or at the TIME-th tick of a free-running
``CoalTick`` counter after the first of them, more than (TIME - 1) x
``CoalTick`` and at most TIME x ``CoalTick`` cycles after it. TIME 0 means no delay, so the default values send a message
for every CQE. The admin vector is never coalesced.

Backend interface
-----------------

Descriptors
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``be_desc_op``
     - Operation
     - Data
   * - 0
     - Read
     - read blocks on ``be_rd`` against credits
   * - 1
     - Write
     - write blocks on ``be_wr``
   * - 2
     - Compare
     - compare blocks on ``be_wr`` against the media
   * - 3
     - Write Zeroes
     - none, PI as described under `End-to-end protection`_
   * - 4
     - Flush
     - none
   * - 5
     - Flush all (shutdown), tag 1FFh
     - none
   * - 6
     - Cancel the command with this tag
     - none
   * - 7
     - Deallocate, ``be_desc_nlb`` holds NR (ranges minus one)
     - one range list frame on ``be_wr``
   * - 8
     - Append to the zone whose lowest LBA is ``be_desc_slba`` (ZSLBA)
     - one answer on ``be_alloc``, then the blocks on ``be_wr``

An Append descriptor carries the fields of a Write: tag, namespace, ZSLBA,
NLB, FUA, PRACT, PRCHK, the tag field as the command gave it (not remapped),
LBAT, LBATM, PIF and STS.

Each command has exactly one descriptor, and its tag is unique among the
commands that have not yet returned a status. A cancel is sent only after the
descriptor it cancels. A command's write data and credits may reach the
backend before its descriptor is taken, and the backend keeps them by tag.
The fields that an operation does not use are 0.

Block framing
~~~~~~~~~~~~~

A block on ``be_wr`` or ``be_rd`` is the media format of one LBA: data then
metadata, starting at byte lane 0 of its first beat, packed in order, with
``*_last`` on its final beat. Lanes after the last byte of that beat are
don't care. A block is sent without beats of other tags in between, and the
blocks of one command come in LBA order. Blocks of different commands may
follow each other in any order.

Write data
~~~~~~~~~~

The blocks of a Write, Compare or Append arrive in LBA order. A block with
``be_wr_err`` on its last beat failed and must not be written, and no later
block of the command follows. Such a block can be a single beat whose data is
don't care. The backend returns the status once it has received the last block
or the failed one. It reports a write fault or a compare mismatch only at a
block that it wrote or compared, never at a flagged block or a block after
it.

The frame of an Append comes only after a successful allocation, and block i
of it belongs at ALBA + i. Frames of appends to one zone arrive in any order,
not in the order of their allocations, and may interleave block by block
with the frames of other commands. ``be_wr_ready`` must never wait on another
command's data, because the controller's block pipe is shared and a frame
that the backend holds back stops every frame behind it. A backend that
programs the pages of a zone in order must therefore either write each block
at its allocated LBA as it arrives or buffer a whole append for every append
in flight, which is at most the ZASL limit (128 KiB) of data plus its
metadata. After a flagged block of an Append the blocks before it are
written, it and the later blocks are not, the write pointer stays past the
whole append, and the unwritten blocks read as never written.

Deallocate
~~~~~~~~~~

A Deallocate descriptor carries the tag, the namespace and NR in
``be_desc_nlb``. Its other fields are 0. Its range list follows on ``be_wr``
as one frame of NR + 1 beats with the command's tag, beat k holding range k
as in host memory: context attributes in bits 31:0, length in blocks in bits
63:32 and starting LBA in bits 127:64. ``be_wr_last`` marks beat NR.

- The backend acts only on a whole frame whose last beat is not flagged. It
  then deallocates the blocks of every range, in any order, and a range of
  length 0 deallocates nothing. Ranges are within NSZE, because the block
  flags the frame otherwise.
- A frame whose last beat carries ``be_wr_err`` deallocates nothing. Such a
  frame can be a single beat whose data is don't care.
- The backend returns one status, success, after the frame's last beat.
- A cancelled Deallocate deallocates nothing and returns its aborted status
  without a frame, as every cancelled command does. The controller cancels a
  Deallocate only before any beat of its frame.

Allocation
~~~~~~~~~~

The backend answers every Append descriptor exactly once on ``be_alloc`` with
the command's tag, its ALBA and a code. The answer comes before that command's
status, and never waits on ``be_wr`` data or on any other command. Answers of
different commands come in any order. ``be_alloc_ready`` is low only while
the controller's context events are backed up, as ``be_status_ready`` can be,
and it never waits on ``be_wr``, on a credit or on the backend's status.

.. list-table::
   :header-rows: 1

   * - ``be_alloc_code``
     - Meaning
   * - 0
     - success: ``be_alloc_lba`` is the ALBA
   * - 5, 6, 7, 8, 10, 11
     - the zone status of the same code under `Status`_, ``be_alloc_lba`` is
       ignored

On success block 0 goes to ALBA and block i to ALBA + i. The allocations of
one zone never overlap, and each lies inside its zone and below the zone's
capacity. The frame then arrives on ``be_wr`` (see `Write data`_), and the
status follows it as for a Write, with write faults reported as for a Write.

On failure nothing is written and the zone's write pointer does not move. The
backend returns the same code on ``be_status`` with ``be_status_blk`` 0,
without waiting for a frame, and the controller sends no beat of the command
on ``be_wr``.

Read data and credits
~~~~~~~~~~~~~~~~~~~~~

Each credit (``be_credit_valid`` with a tag) allows the backend to send one more
block of that command. The backend sends blocks only against credits, in LBA
order, and returns the status after the last block. The backend accepts a
credit in every cycle.

A block that was never written, or was deallocated and not written since,
reads as zero data and zero metadata, except that the PI field of a
namespace with protection information (8 bytes for the 16-bit guard format,
16 bytes for the 64-bit guard format, first or last in the metadata as the
format places it) reads as all FFh bytes (NVM Command Set Specification,
section 3.2.3.2.1). The check disable of every PI type passes such a block
under any PRCHK, STC included, and the matching Deallocate Logical Block
Features value (DLFEAT) is 01h: deallocated blocks read as zeros and the
guard field as all ones. Compare compares against the same pattern. Write
Zeroes writes zeros with the PI of `End-to-end protection`_, so a block it
wrote is not deallocated.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - ``be_status_code``
     - Meaning
     - Completion status
   * - 0
     - success
     - Successful Completion
   * - 1
     - write fault at block ``be_status_blk``
     - Write Fault (2h/80h)
   * - 2
     - unrecovered read error at block ``be_status_blk``
     - Unrecovered Read Error (2h/81h)
   * - 3
     - compare mismatch at block ``be_status_blk``
     - Compare Failure (2h/85h)
   * - 4
     - aborted after a cancel
     - none (the reason for the cancel decides)
   * - 5
     - the command crosses the end of its zone or of the zone's capacity
     - Zone Boundary Error (1h/B8h, DNR set)
   * - 6
     - the zone is full
     - Zone Is Full (1h/B9h, DNR set)
   * - 7
     - the zone is read only
     - Zone Is Read Only (1h/BAh, DNR set)
   * - 8
     - the zone is offline
     - Zone Is Offline (1h/BBh, DNR set)
   * - 9
     - a Write or Write Zeroes that does not start at the zone's write pointer
     - Zone Invalid Write (1h/BCh, DNR set)
   * - 10
     - the command would exceed the active zone limit
     - Too Many Active Zones (1h/BDh, DNR clear)
   * - 11
     - the command would exceed the open zone limit
     - Too Many Open Zones (1h/BEh, DNR clear)

``be_status_blk`` counts blocks from the command's SLBA, and is 0 with a zone
code. A read block with an unrecovered error is still delivered, with
undefined data.

The zone status values are those of the Zoned Namespace specification (section
3.1.2), which also defines Invalid Zone State Transition (1h/BFh). Only Zone
Management Send returns that one, so only firmware does here. The DNR values
are our own choice.

Cancel
~~~~~~

After a cancel the backend finishes a block that is already on ``be_rd``,
starts no other block of that command, writes nothing more of it, and returns
the command's status as aborted. A cancel for a command whose status was
already returned is ignored. A cancel has no status of its own.

An Append that is cancelled before its allocation answer still gets the
answer, success or a zone code, and then the aborted status. After a
successful answer a cancel is handled as for any write, and the write pointer
stays past the whole append, so the blocks not written read as never written.
The controller presents a cancel only before the cycle in which it takes that
command's status, and never for an Append whose failed allocation it has
taken.

Abort handshake
~~~~~~~~~~~~~~~

While ``be_abort_req`` is high the backend drops every command, sends no more
read data or status for them, and raises ``be_abort_ack`` when it is quiet.
The controller accepts and drops any read beat or status that the backend
still presents meanwhile. The
controller sends no descriptor, credit or write data while ``be_abort_req`` is
high. It drops the request after the acknowledgement, and the backend then
drops the acknowledgement.

No allocation answer follows ``be_abort_ack``. From the rise of
``be_abort_req`` until the controller's state clearing ends, the controller
takes every allocation answer (``be_alloc_ready`` high) and drops it, and
the clearing forgets every allocation it had taken before.

Backend contract
~~~~~~~~~~~~~~~~

- Every granted block is delivered without waiting on any other command.
- ``be_wr_ready`` never waits on read traffic.
- Exactly one status per command descriptor, after the last block or frame
  beat of the command, or without data after a cancel.
- A media error only at a block that was written, compared or read.
- Never-written and deallocated blocks read alike, as above.
- Exactly one allocation answer per Append descriptor, before its status,
  without waiting on write data or on any other command.
- ``be_wr_ready`` never waits on another command's data, so Append frames
  are taken in any order.
- Every zone's write pointer is kept and enforced by the backend, as below.

Zoned namespaces
~~~~~~~~~~~~~~~~

Read, Write, Compare, Write Zeroes, Flush and Dataset Management run on a
zoned namespace with the descriptors and rules they have on any other
namespace. The hardware checks no zone rule for them, and the backend
enforces the zone's state and write pointer:

- A Write or Write Zeroes that does not start at the zone's write pointer
  fails with Zone Invalid Write (code 9), and one that crosses the zone's end
  or capacity fails with Zone Boundary Error (code 5). A Full, Read Only or
  Offline zone gives code 6, 7 or 8, and a write that would open a zone
  beyond the active or open zone limits gives code 10 or 11. Such a command
  writes nothing, the backend takes its frame as usual, and the status has
  ``be_status_blk`` 0. A zone code is not tied to a written block, so it is
  returned even when block 0 was flagged.
- Reads are allowed anywhere in the namespace, also across zone boundaries.
  Blocks at or above a zone's write pointer read as never written (see `Read
  data and credits`_).
- Zone states and write pointers change only through the backend's own
  allocations and writes and through firmware's Zone Management commands,
  which do not pass through these ports.

Firmware mailbox
----------------

Firmware sees the controller through ``s_fw``. Every command that the hardware
does not own is forwarded to it with its context as a tag, and firmware moves
the command's data and completes it through the registers below. The host
cannot tell a firmware completion from a hardware one.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Meaning
   * - 0x000
     - ID
     - RO
     - 504C_4E01h
   * - 0x004
     - CFG
     - RO
     - ``NumIoq`` [7:0], ``NumNs`` [15:8], ``NumVec`` [23:16]
   * - 0x008
     - IRQ_STATUS
     - RW1C
     - FWD [0] command forwarded, RESET [1] reset cause set, XFER [2]
       transfer ended, DROP [3] completion or transfer dropped
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - same bits, ``fw_irq`` is high while any enabled bit is set
   * - 0x010
     - EPOCH
     - RO
     - enable epoch [7:0]
   * - 0x014
     - RESET_CAUSE
     - RW1C
     - EN [0] CC.EN cleared, SHN [1] shutdown, TIMEOUT [2] the reset went on
       without RESET_ACK
   * - 0x018
     - RESET_ACK
     - WO
     - ACK [0]: firmware has dropped every forwarded command
   * - 0x020
     - ZASL
     - RW
     - ZASL [2:0], 0 to 5: Zone Append size limit (see `Namespace table`_)
   * - 0x040
     - FWD_COUNT
     - RO
     - commands in the forward queue [9:0]
   * - 0x044
     - FWD_HEAD
     - RO
     - VALID [31], EPOCH [23:16], SQID [15:9], TAG [8:0] of the oldest
   * - 0x048
     - FWD_POP
     - WO
     - POP [0]: take the oldest command out of the queue
   * - 0x080 to 0x0BC
     - FWD_SQE
     - RO
     - the 16 dwords of the oldest command's entry
   * - 0x0C0
     - CPL_TAG
     - RW
     - EPOCH [23:16], TAG [8:0]
   * - 0x0C4
     - CPL_DW0
     - RW
     - DW0 of the completion
   * - 0x0C8
     - CPL_STATUS
     - WO
     - SC [7:0], SCT [10:8], M [13], DNR [14]. The write completes the command.
   * - 0x0D0
     - XFER_TAG
     - RW
     - EPOCH [23:16], TAG [8:0]
   * - 0x0D4
     - XFER_OFFSET
     - RW
     - byte offset [16:0] in the command's data buffer, a multiple of 4
   * - 0x0D8
     - XFER_LEN
     - RW
     - bytes [12:0], 4 to 4,096, a multiple of 4
   * - 0x0DC
     - XFER_CTRL
     - WO
     - DIR [0] (1: region to host, 0: host to region). The write starts the
       transfer.
   * - 0x0E0
     - XFER_STATUS
     - RO
     - BUSY [0], ERROR [1], REFUSED [2]
   * - 0x0E4
     - XFER_BUFLEN
     - RW
     - length [17:0] of the command's whole data buffer in bytes, 1 to
       131,072
   * - 0x100 + 16n
     - NS n NSZE low
     - RW
     - namespace n (NSID n + 1), size in blocks
   * - 0x104 + 16n
     - NS n NSZE high
     - RW
     -
   * - 0x108 + 16n
     - NS n FMT
     - RW
     - ACTIVE [0], LBA4K [1], MS [14:8], EXT [16], PIT [18:17], PIFIRST
       [19], PIF [21:20], STS [30:24]
   * - 0x10C + 16n
     - NS n ZONE
     - RW
     - ZONED [0], ZSE [13:8]: zones of 2^ZSE blocks
   * - 0x200
     - AER_EVENT
     - WO
     - DW0 of an asynchronous event (type [2:0], information [15:8], log page
       [23:16])
   * - 0x204
     - AER_UNMASK
     - WO
     - event type [2:0] whose log page the host has read
   * - 0x208
     - ERROR_COUNT
     - RO
     - Error Count of the newest error log entry, 0 when the log is empty
   * - 0x400 + 64i + 4j
     - ERROR_LOG
     - RO
     - dword j of error log entry i, i from 0 to 15
   * - 0x800 + 8n
     - NS n LBSTM low
     - RW
     - Logical Block Storage Tag Mask of namespace n, bits 31:0
   * - 0x804 + 8n
     - NS n LBSTM high
     - RW
     - bits 47:32 of the mask in [15:0]
   * - 0x1000 to 0x1FFF
     - DATA
     - RW
     - the 4 KiB mailbox region of the staging buffer

Bits that are not listed read 0 and ignore writes, and so do unmapped
offsets. Register writes take the byte enables. A write to RESET_ACK,
FWD_POP, CPL_STATUS, XFER_CTRL, AER_EVENT or AER_UNMASK is an action, which
takes the written data whatever the byte enables. A DATA
write with fewer than four byte enables is ignored. Every access gets an
OKAY response. Reads of FWD_SQE, DATA and ERROR_LOG, and the writes that act
on a command, hold their response for the few cycles the mailbox needs, so
firmware never sees a value older than its last write.

``rst_n`` clears the whole mailbox. The ``s_fw`` ready outputs are low while
``rst_n`` is low and in the first cycle after it, and the first access after
that is accepted as normal.

Namespace table
~~~~~~~~~~~~~~~

All namespaces reset to inactive with every field 0, LBSTM and ZONE included.
A FMT write is ignored as a whole, and the namespace keeps its format, when
any of these holds:

- MS is neither 0 nor a multiple of 4 from 8 to 64;
- PIT is not 0 and MS is below the PI size (8 for PIF 00b, 16 for PIF 10b);
- PIF is 01b (32-bit guard) or 11b;
- PIF is 00b and STS is not 0;
- PIF is 10b and STS is above 48;
- PIF is 10b and the data size is 512 bytes.

The namespace registers of n at or above ``NumNs`` (NSZE, FMT, LBSTM and ZONE)
are unmapped. PIF and STS of a namespace without PI (PIT 0) are kept and read back but have
no effect. LBSTM writes are always taken, and only the bits of the storage tag
(the low STS bits of the mask) are used. Firmware must not change a namespace
while commands to it are in flight, and the order between such a change and
those commands is free.

A namespace with ZONE.ZONED set is zoned. Its zones hold 2^ZSE blocks each,
ZSE from 4 to 48, and zone k starts at LBA k x 2^ZSE. A ZONE write with ZONED
1 and ZSE below 4 or above 48 is ignored as a whole. With ZONED 0 the ZSE
field is kept and read back and has no effect. Zones whose size is a power of
two are our own restriction: the Zoned Namespace specification reports the
zone size in blocks in the ZSZE field of the LBA format extension of its
Identify Namespace data structure (section 4.1.5), and firmware reports 2^ZSE
there. Firmware also
reports such a namespace under the Command Set Identifier of the Zoned
Namespace Command Set (CSI 02h), and reports Read Across Zone Boundaries set,
because reads are not checked against zones (see `Zoned namespaces`_).

The ZASL register holds the Zone Append Size Limit that firmware reports in
the Zoned Namespace Command Set's Identify Controller data structure (section
4.1.5). The specification gives the limit as a power of two in units of the
minimum memory page size (4 KiB here), with 0 meaning that MDTS applies. The
register takes 0 to 5, so the limit is 4 KiB x 2^ZASL, from 8 KiB at 1 to
128 KiB at 5, and 128 KiB (MDTS 5) at 0. A ZASL write of 6 or 7 is ignored.
ZASL resets to 0 on ``rst_n``. Firmware must not change it while appends are
in flight.

Forwarded commands
~~~~~~~~~~~~~~~~~~

The commands marked firmware under `Hardware and firmware commands`_ get no
field checks in hardware. Decode puts each one into the forward queue, sets
IRQ_STATUS.FWD, and the command keeps its context until firmware completes
it. An entry whose SQ is being deleted is aborted by the hardware and never
forwarded.

The forward queue has room for every context of both pools
(``NumIoCtx`` + ``NumAdmCtx``), and a context is in it at most once, so it can
never be full and decode never waits on it. A command that firmware does not
serve only holds its own context. Hardware commands keep flowing on the
remaining contexts, and a forwarded I/O command counts against its CQ's
credit like any other.

Firmware serves the queue in this order:

1. Read FWD_HEAD. VALID 0 means the queue is empty, and FWD_HEAD, FWD_SQE and
   FWD_COUNT then read 0. EPOCH is the current enable epoch, SQID the
   command's queue and TAG its context.
2. Read the entry from FWD_SQE (dword k at 0x080 + 4k, as in the SQ).
3. Write FWD_POP. The command leaves the queue and now waits for its
   completion. A pop of an empty queue is ignored. FWD_HEAD and FWD_SQE show
   the next command on the next read.
4. Move data with the transfer registers, as often as needed.
5. Write CPL_TAG, CPL_DW0 and then CPL_STATUS.

Firmware may hold any number of popped commands and complete them in any
order.

Firmware completion
~~~~~~~~~~~~~~~~~~~

A CPL_STATUS write completes the command named by CPL_TAG with CPL_DW0 and
the written status when all of these hold:

- CPL_TAG.EPOCH equals EPOCH,
- CPL_TAG.TAG is a context that was popped from the forward queue and is not
  yet completed,
- the controller is ready (CSTS.RDY 1) and no controller reset has started.

Otherwise the write is dropped, IRQ_STATUS.DROP is set and nothing reaches the
host. The completion goes to the host like any other: the CQE carries the SQ
head, the phase tag and the command identifier of the entry, CRD 0, and it
sends the CQ's interrupt. The context is freed after the CQE is written. The
command leaves the waiting state when the write is accepted, so a second
completion with the same tag is dropped and every forwarded command gets
exactly one completion. A CPL_STATUS write is held while a transfer is
running, so a command's data writes always precede its CQE.

Data transfers
~~~~~~~~~~~~~~

A transfer moves XFER_LEN bytes between the mailbox region, from its byte 0,
and the data buffer of a popped command, from byte XFER_OFFSET of that
buffer. The buffer is the one the command's entry describes: PRP1 and PRP2
(with a PRP list when the buffer needs more than two pages) for PSDT 00b, or
SGL1 for PSDT 01b or 10b, with the same rules as for I/O commands (see `PRP rules`_).
XFER_BUFLEN gives the length of the whole buffer, which decides whether PRP2
is a page or a list pointer. Data passes unchanged, with no protection
information. A transfer is started by a write to XFER_CTRL and is refused,
with XFER_STATUS.REFUSED and IRQ_STATUS.DROP set and nothing moved, when:

- a transfer is running (BUSY 1),
- XFER_TAG.EPOCH is not EPOCH, or XFER_TAG.TAG is not a popped command waiting
  for its completion,
- XFER_LEN is not 4 to 4,096, XFER_LEN or XFER_OFFSET is not a multiple of
  4, XFER_BUFLEN is 0 or more than 131,072, or XFER_OFFSET + XFER_LEN is more
  than XFER_BUFLEN,
- the controller is not ready or a controller reset has started.

An accepted start clears ERROR and REFUSED and sets BUSY. The transfer takes
one DMA channel, issues its host requests like an I/O command, and ends when
all of its data is in the region (DIR 0) or every host write has its write
response (DIR 1). BUSY then falls and IRQ_STATUS.XFER is set. An SLVERR or
DECERR on a data read or write, or on a list or descriptor read whose entries
the transfer uses, or an SGL error, sets ERROR, and
firmware chooses the command's status (normally Data Transfer Error, 0h/04h).
Longer data is moved by several transfers, one at a time. Firmware must not
access DATA while BUSY is 1, because the bytes of the region under transfer
are undefined until it ends. A transfer to the region writes whole 16-byte
beats, so the region bytes from XFER_LEN up to the next multiple of 16 are
undefined after it. Firmware must keep XFER_OFFSET + XFER_LEN
within the buffer that the command's entry describes.

The region is never cleared by either reset, and it reads undefined data
until firmware or a transfer writes it.

Reset handshake
~~~~~~~~~~~~~~~

EPOCH is 0 after ``rst_n`` and counts up by one, modulo 256, each time
CSTS.RDY rises after CC.EN goes from 0 to 1.

When CC.EN is cleared while CSTS.RDY is 1, RESET_CAUSE.EN and
IRQ_STATUS.RESET are set, and completions and transfer starts are dropped.
For the mailbox the reset starts two cycles after the CC write is taken on
``s_bar``: a CPL_STATUS or XFER_CTRL write taken on ``s_fw`` in the same
cycle as the CC write or in the cycle after is still accepted, and one taken
later is dropped. If IRQ_ENABLE.RESET is 1 when the reset starts, CSTS.RDY
falls only after firmware writes RESET_ACK, besides the other steps of
`Controller reset`_. With IRQ_ENABLE.RESET 0 no firmware is taken to be
listening, and the reset does not wait for an acknowledgement. A running transfer issues no new host request after the reset
starts. The reset waits for its outstanding requests like for those of any
command, so the transfer writes neither the region nor host memory after
CSTS.RDY falls. A transfer whose end is reported before the reset clears the
controller state keeps its own result. One still running then, even with all
its data moved or with its end reported in that cycle, ends there with BUSY 0
and ERROR set. Either way it ends once, with one IRQ_STATUS.XFER.

If firmware does not acknowledge within 65,536 cycles of the reset's start,
the reset goes on and RESET_CAUSE.TIMEOUT is set. An acknowledgement counts
in the cycle in which the mailbox acts on the write, one or two cycles after
the later of its AW and W handshakes. This is safe because the
reset empties the forward queue and ends the waiting state of every
forwarded command, and the epoch advances before the next command can be
forwarded. A completion or transfer that firmware issues later therefore
names a tag that is not waiting or a stale epoch, and is dropped with
IRQ_STATUS.DROP. A RESET_ACK while no reset is waiting is ignored.

When CC.SHN is accepted (CSTS.SHST becomes 01b), RESET_CAUSE.SHN and
IRQ_STATUS.RESET are set. No acknowledgement is needed. Forwarded commands
are still completed by firmware, and the shutdown waits for them like for
every other command in flight.

Interrupt
~~~~~~~~~

An IRQ_STATUS bit is set by its event and cleared by writing 1 to it. An
event in the same cycle as the clear wins. ``fw_irq`` is registered and
follows IRQ_STATUS and IRQ_ENABLE one cycle later.

Register values after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - After ``rst_n``
     - After a controller reset
   * - IRQ_STATUS
     - 0
     - kept, RESET set by the reset
   * - IRQ_ENABLE
     - 0
     - kept
   * - EPOCH
     - 0
     - kept until CSTS.RDY rises again
   * - RESET_CAUSE
     - 0
     - EN set, TIMEOUT set if the acknowledgement did not come
   * - FWD_COUNT, FWD_HEAD, FWD_SQE
     - 0
     - 0
   * - CPL_TAG, CPL_DW0
     - 0
     - kept
   * - XFER_TAG, XFER_OFFSET, XFER_LEN, XFER_BUFLEN
     - 0
     - kept
   * - XFER_STATUS
     - 0
     - BUSY 0, ERROR set if a transfer was still running when the reset
       cleared the controller state, REFUSED kept
   * - namespace table
     - every namespace inactive, fields 0
     - kept
   * - ZASL
     - 0
     - kept
   * - DATA
     - undefined
     - kept

Abort, asynchronous events and the error log
--------------------------------------------

Abort
~~~~~

Abort takes SQID from CDW10 [15:0] and CID from CDW10 [31:16]. It completes
with Successful Completion and DW0 bit 0 clear when it aborted its target, and
with DW0 bit 0 set when it did not. An Abort that completes with Abort
Command Limit Exceeded also has DW0 bit 0 set. DW0 bits [31:1] are 0. An aborted target
completes with Command Abort Requested (0h/07h, DNR clear) and is never
executed further, so it gets exactly one completion.

The checks are made in this order when the Abort reaches the error unit:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - SQID is 0
     - not aborted, at once (admin commands are never caught)
   * - SQID is above ``NumIoq``, the SQ was not created, or it is being deleted
     - not aborted, at once
   * - fetching has stopped for a shutdown
     - not aborted, at once
   * - an armed Abort already names the same SQID and CID
     - not aborted, at once
   * - 4 Aborts are already armed
     - Abort Command Limit Exceeded (1h/03h, DNR set)
   * - otherwise
     - the Abort arms one of 4 abort entries with (SQID, CID)

An armed entry is compared at two points, and a command whose SQID and CID
match is aborted there:

- at decode, with every command of its SQ that reaches the route stage,
- where a command leaves the channel wait queue of ``pln_xfer`` for a DMA
  channel.

A command aborted at decode completes at once and sends nothing to the
backend. A Read, Write, Compare or Zone Append aborted at the channel wait
queue has already sent its backend descriptor. It is not bound to a channel,
a cancel for its descriptor goes to the backend, and its context is held
until the backend returns the status of that descriptor. It then completes
with Command Abort Requested. A Zone Append whose failed allocation is in
when it is compared is the exception (see `Zone Append`_).

An armed Abort waits in two steps, and completes as not aborted when both
have passed without a match:

1. Every entry that its SQ held when the Abort was armed passes decode. These
   are the entries between the SQ's decode position and the tail written by
   the last accepted doorbell before the arm. An SQ that holds no such entry
   ends this step at once.
2. Every command that is in the channel wait queue when step 1 ends, of any
   SQ, leaves it. A target that was already waiting for a channel when the
   Abort was armed is therefore compared before the Abort ends.

The outcome for the target of an armed Abort follows from where it is:

.. list-table::
   :header-rows: 1

   * - Target
     - Outcome
   * - not yet fetched, or fetched and not yet at decode
     - aborted at decode
   * - waiting for a DMA channel
     - aborted when it leaves the wait queue, after the backend's status
   * - a Zone Append waiting for a DMA channel whose failed allocation is in
     - not aborted, the target completes with the allocation's status
   * - a Zone Append waiting for a DMA channel whose allocation answer comes
       after the compare
     - aborted, the target completes with 0h/07h even when the allocation
       failed
   * - a Zone Append whose failed allocation comes in the same cycle as the
       compare
     - order free, one of the two outcomes above, with exactly one completion
       each, and DW0 bit 0 of the Abort is clear exactly when the target
       completed with 0h/07h
   * - moving data, or a Flush or Write Zeroes already sent to the backend
     - not aborted, the target completes normally
   * - already completed, or no command with that CID
     - not aborted, when both steps have passed
   * - target completes in the same cycle as the compare
     - order free, with exactly one completion each, and DW0 bit 0 of the
       Abort is clear exactly when the target completed with 0h/07h

A command of an SQ
that is being deleted completes with Command Aborted due to SQ Deletion and is
never matched.

Other events end an armed Abort early:

- When fetching stops for a shutdown (CC.SHN written), every armed Abort
  completes as not aborted.
- When Delete I/O SQ names the SQ of an armed Abort, that Abort completes as
  not aborted. The order of its completion and the Delete's completion is free.
- A controller reset (CC.EN cleared) and ``rst_n`` drop every armed Abort with
  no completion.

Asynchronous Event Request
~~~~~~~~~~~~~~~~~~~~~~~~~~

Up to 4 requests are outstanding (AERL 3 in the Identify data that firmware
returns). A fifth completes at once with Asynchronous Event Request Limit
Exceeded (1h/05h, DNR set). An event completes the oldest outstanding request
with Successful Completion and this DW0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [2:0]
     - asynchronous event type
   * - [7:3]
     - 0
   * - [15:8]
     - asynchronous event information
   * - [23:16]
     - log page identifier
   * - [31:24]
     - 0

The events are:

.. list-table::
   :header-rows: 1

   * - Source
     - Type
     - Information
     - Log page
   * - invalid doorbell register (`Doorbell checks`_)
     - 0h, Error Status
     - 00h
     - 01h, Error Information
   * - invalid doorbell value (`Doorbell checks`_)
     - 0h, Error Status
     - 01h
     - 01h, Error Information
   * - firmware write to AER_EVENT
     - bits [2:0] of the write
     - bits [15:8]
     - bits [23:16]

Firmware may inject any type, including 0h. An event that cannot be reported
at once is kept pending, one per event type. The first event of a type is
kept, and later events of that type are dropped while it waits. After an event
of a type has been reported, that type is masked: a later event of the type
waits as the pending one until firmware writes the type to AER_UNMASK, which
firmware does once the host has read the log page. A pending event is
reported as soon as its type is unmasked and a request is outstanding. When
several types are pending, the lowest type number is reported first. A write
to AER_UNMASK for a type that is not masked has no effect.

Outstanding requests are left out of the admin CQ's fetch eligibility count
(see `Fetch eligibility and arbitration`_), so 3 outstanding requests never
stop the admin SQ of a 4-entry admin CQ. A request that completes takes its CQ
entry at that point. If the admin CQ is full, the completion waits on the
admin CQ's pending list until the host frees an entry.

After CC.SHN is written, outstanding requests stay outstanding and complete no
more. Events still arrive and wait as pending ones. A controller reset and
``rst_n`` drop outstanding requests with no completion and clear the pending
events and the masks.

Error log
~~~~~~~~~

The error log is a ring of 16 entries in the 64-byte format of the Error
Information log page (NVM Express Base Specification, Error Information log
page). An entry is added for every completion whose status is not Successful
Completion, whatever unit ends the command, at the point where the completion
gets its CQ slot. An entry is also added for every invalid doorbell write. A
completion that a controller reset drops before it reaches its CQ adds no
entry.

The entry of an invalid doorbell is written at most 64 cycles after the
clock edge at which the later of the write's AW and W handshakes completes,
and ERROR_COUNT shows it from the next cycle. The write response may come
earlier. Without other traffic the entry takes 9 cycles. The rest of the
bound covers a doorbell still waiting in the controller ahead of it, the
pipeline of the queue unit, which serves six sources in turn and holds back
an operation on a queue that one of the four operations in flight uses, and
command errors, which take the log's write port first.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Command error
     - Invalid doorbell
   * - 7:0
     - Error Count
     - the count after this entry, bits [63:32] read 0
     - same
   * - 9:8
     - Submission Queue ID
     - SQID of the command
     - FFFFh
   * - 11:10
     - Command ID
     - CID of the command
     - FFFFh
   * - 13:12
     - Status Field
     - status [15:1] as in the CQE, phase tag [0] of the CQE
     - 0
   * - 15:14
     - Parameter Error Location
     - see below
     - FFFFh
   * - 23:16
     - LBA
     - see below
     - 0
   * - 27:24
     - Namespace
     - see below
     - 0
   * - 35:32
     - Command Specific Information
     - 0
     - queue identifier [15:0], CQ doorbell [16], invalid value [17]
   * - all others
     - reserved
     - 0
     - 0

Namespace and LBA are filled for Read, Write, Compare, Write Zeroes and Flush
on an I/O queue and for a Zone Append that decode runs in hardware (its NSID
names an active zoned namespace, see `Zone Append`_), and Namespace alone for
Dataset Management, which logs LBA 0:

- Namespace is the NSID of the command as written in the SQE, also when it
  failed as an invalid namespace.
- LBA is the SLBA plus the index of the first failing block, as merged by the
  context unit. A command that fails at decode, before any block moves, logs
  its SLBA. The SLBA of a Zone Append here is its ZSLBA.
- Flush logs LBA 0.
- A Read, Write, Compare, Write Zeroes or Zone Append that ends as Abort
  Requested or as Command Aborted due to SQ Deletion logs an LBA within its
  own blocks, counted from SLBA or ZSLBA.

Every other command (admin commands, other I/O opcodes and commands that
firmware completes, a forwarded Zone Append included) logs Namespace 0 and
LBA 0. Firmware does not change a namespace while commands to it are in
flight, so the route of a Zone Append at log time is the one decode chose.

Parameter Error Location gives the SQE byte (bits [7:0]) and bit (bits
[10:8]) of the field whose check failed, for the checks of `Field checks`_,
`Zone Append`_, `Features`_ and `Queue management`_:

.. list-table::
   :header-rows: 1

   * - Failed check
     - Location
   * - FUSE
     - 0001h
   * - NSID
     - 0004h
   * - PSDT
     - 0601h
   * - PRP1 offset
     - 0018h
   * - SLBA and NLB range
     - 0028h
   * - transfer size (NLB)
     - 0030h
   * - initial reference tag, 16-bit guard format, and 64-bit guard format
       with a mismatch in bits 31:0 of the tag field
     - 0038h
   * - initial reference tag, 64-bit guard format with a mismatch in bits
       47:32 of the tag field only
     - 000Ch
   * - Zone Append: ZSLBA not the lowest LBA of a zone
     - 0028h
   * - Zone Append: transfer size above the ZASL limit
     - 0030h
   * - Zone Append: PIREMAP not allowed for the PI type (CDW12 bit 25)
     - 0133h
   * - QID of a queue operation, also Invalid Queue Deletion
     - 0028h
   * - QSIZE
     - 002Ah
   * - PC of a Create
     - 002Ch
   * - PRP1 base of a Create (PC set)
     - 0018h
   * - IV of Create I/O CQ, CQID of Create I/O SQ
     - 002Eh
   * - Set Features with SV on a hardware feature
     - 072Bh
   * - Number of Queues with NSQR FFFFh, or else NCQR FFFFh
     - 002Ch, 002Eh
   * - Interrupt Vector Configuration with IV out of range, or CD on IV 0
     - 002Ch, 002Eh

Every other entry reads FFFFh, including a command that decode completes as
Abort Requested and a Delete I/O SQ that ends with Command Sequence Error.

The Error Count starts at 1 for the first entry after ``rst_n`` and keeps
counting when the ring wraps. It is 32 bits wide and goes from FFFF_FFFFh to
1. Entry i of ERROR_LOG holds the entry whose count modulo 16 equals i + 1
modulo 16, so the first entry lands in entry 0. ERROR_COUNT holds the count of
the newest entry (0 when the log is empty), and firmware finds the newest
entry at index (ERROR_COUNT - 1) modulo 16. An entry that was never written
reads 0 in every dword. ``rst_n`` clears the log and the count. A controller
reset keeps them, like the log page it serves.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - SQ tail doorbell and a fetch of that SQ in the same cycle
     - The fetch uses the old tail, the next fetch sees the new one.
   * - CQ head doorbell and a post to that CQ
     - Both take effect. A post waits only while the CQ is full as seen
       after the doorbell.
   * - MSI-X table write or unmask and a message for that vector
     - A message whose AW was issued completes with the old entry. Every later
       message uses the new entry.
   * - Function mask or MSI-X disable and a message
     - As for a table mask.
   * - CC.EN cleared and work in flight
     - See `Controller reset`_. No completion, data write or message is
       started later than 8 cycles after the write of CC.EN is accepted.
   * - Abort and the completion of its target
     - Order free. The Abort reports in DW0 bit 0 whether the target was
       aborted (0) or not (1), and the target gets exactly one completion.
   * - Delete I/O SQ and that SQ's commands
     - See `Queue management`_.
   * - Two commands on overlapping LBAs or host buffers
     - Order free, as NVMe allows.
   * - Deallocate and a Read, Write, Compare or Write Zeroes of the same
       blocks, in flight together
     - Order free, as NVMe allows. Each block reads either its data or the
       deallocated pattern, and a written block holds either the new data or
       the deallocated pattern afterwards.
   * - Zone Appends to one zone in flight together
     - Order free. Each completes with its own ALBA, the allocations never
       overlap, and the ALBAs need not follow the order of submission.
   * - Namespace table write and commands to that namespace
     - Order free.
   * - Firmware completion (CPL_STATUS write) and CC.EN cleared
     - A completion accepted before the reset starts is in flight like any
       other, so its CQE is written within 8 cycles of the CC write or not at
       all. A completion written after the reset starts is dropped with
       IRQ_STATUS.DROP, and so is any later one.
   * - Firmware completion and Delete I/O SQ of the command's SQ
     - The Delete waits for the forwarded command like for every command
       already fetched. The command completes once, with the firmware's
       status, before the Delete completes.
   * - Transfer start and CC.EN cleared
     - A start written after the reset starts is refused. A running
       transfer ends as described under `Reset handshake`_.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Measure
     - Conditions
     - Target
   * - 4 KiB sequential read, Type 1, PRACT 1, 8-byte metadata stripped
     - 32 commands over 4 queues, host latency 300 cycles, 2,000 commands
     - at least 85% of 16 bytes a cycle
   * - 4 KiB write, metadata checked and passed
     - same
     - at least 85% of 16 bytes a cycle
   * - 4 KiB sequential read, 64-bit guard, Type 1, PRACT 1, 16-byte
       metadata stripped
     - same
     - at least 85% of 16 bytes a cycle
   * - 4 KiB write, 64-bit guard, 16-byte metadata checked and passed
     - same
     - at least 85% of 16 bytes a cycle
   * - 4 KiB Zone Append, Type 1, PIREMAP set, 8-byte metadata checked and
       remapped
     - same, with every allocation answered up to 200 cycles after its
       descriptor
     - at least 85% of 16 bytes a cycle
   * - Doorbell to first backend descriptor
     - idle controller, from the later of the AW and W handshakes of the
       tail doorbell to the descriptor's handshake, less the host latency
       from the fetch's AR handshake to its first R beat
     - at most 40 cycles beyond the host read latency
   * - Protection engine area
     - small build
     - at most 10% of standard-cell area
   * - Large build cell area, macros excluded
     - both builds
     - at most 1.6 times the small build

The measured figures are in the README, each with the make target that
produced it.
