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
Express MSI-X capability where this text is silent.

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
     - 3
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
     - starting LBA and number of blocks minus one
   * - ``be_desc_fua``
     - out
     - 1
     - Force Unit Access
   * - ``be_desc_pract``, ``be_desc_prchk``
     - out
     - 1, 3
     - PRINFO of the command
   * - ``be_desc_ilbrt``, ``be_desc_lbat``, ``be_desc_lbatm``
     - out
     - 32, 16, 16
     - protection tags of the command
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
     - 9, 3, 16
     - tag, status code, first failing block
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

1. Fetching stops, and no CQE, data write or MSI-X message is started later
   than 8 cycles after the write data of CC is accepted.
2. ``be_abort_req`` rises, and the firmware is told through the reset cause
   (see `Firmware mailbox`_).
3. Every AXI transaction that was issued completes (a write burst that has
   started finishes, with WSTRB low on beats whose data was not ready), the
   backend raises ``be_abort_ack``, and the firmware acknowledges the reset
   cause.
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

Shutdown
~~~~~~~~

When CC.SHN is written as 01b or 10b while CSTS.RDY is 1, CSTS.SHST becomes
01b and fetching stops. Commands that were already fetched run to completion,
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
posted entry is an invalid doorbell value. Either error ignores the write and
reports an asynchronous event (type Error Status, information 00h for an
invalid register and 01h for an invalid value) when an Asynchronous Event
Request is outstanding.

SQ head reporting
~~~~~~~~~~~~~~~~~

Each SQ has a fetch pointer and a head. The fetch pointer moves when a fetch is
issued. The head moves past a group of entries only after all of their data
has returned. Every CQE reports the head of its SQ at the time the CQE is
built, so the host may reuse exactly the slots before that head.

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
     - 00h, 01h, 02h, 05h, 08h
     - Flush, Write, Read, Compare, Write Zeroes
     - hardware
   * - I/O
     - any other
     - none
     - Invalid Command Opcode

Field checks
~~~~~~~~~~~~

The checks of Read, Write, Compare and Write Zeroes are made in this order, and
the first that fails gives the status:

.. list-table::
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
   * - FUSE is not 00b
     - Invalid Field in Command (0h/02h)
   * - NSID is not 1 to ``NumNs``, or the namespace is not active
     - Invalid Namespace or Format (0h/0Bh)
   * - PSDT is not 00b (not Write Zeroes)
     - Invalid Field in Command (0h/02h)
   * - PRP1 is not dword aligned, PSDT 00b (not Write Zeroes)
     - PRP Offset Invalid (0h/13h)
   * - SLBA + NLB + 1 is more than NSZE, or the sum overflows
     - LBA Out of Range (0h/80h)
   * - (NLB + 1) times the data size is more than 128 KiB (MDTS 5), not Write
       Zeroes; metadata is not counted
     - Invalid Field in Command (0h/02h)
   * - Type 1 namespace, PRCHK bit 0 set, and ILBRT is not the low 32 bits
       of SLBA
     - Invalid Protection Information (1h/81h)
   * - PRACT or PRCHK set on a namespace whose metadata holds no protection
       information
     - ignored

Flush needs a valid and active NSID, and NSID FFFF_FFFFh is Invalid Namespace
or Format. Every failed check completes the command at once with DNR set.

FUSE is not checked on Flush. SGL transfers (PSDT 01b and 10b) are not yet
built and complete with Invalid Field in Command, as does PSDT 11b. For a
namespace without protection information the descriptor carries PRACT and
PRCHK as 0.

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
- MPTR must be dword aligned; its low 2 bits are ignored.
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

Block formats
~~~~~~~~~~~~~

A namespace has 512 or 4,096 data bytes per block and 0 or 8 to 64 metadata
bytes (a multiple of 4). With extended LBAs the metadata of each block follows
its data in the PRP stream. With a separate buffer the metadata of block i is
at MPTR + i x ms, in one contiguous buffer that must be dword aligned. The media
format of a block is its data followed by its metadata.

End-to-end protection
~~~~~~~~~~~~~~~~~~~~~

A namespace with protection information (PI type 1, 2 or 3) holds an 8-byte PI
field in the first or the last 8 bytes of the metadata. Its bytes are the guard
(bytes 0 and 1), the application tag (2 and 3) and the reference tag (4 to 7),
each most significant byte first.

- Guard: CRC-16 with polynomial 8BB7h, initial value 0, no reflection and no
  final inversion, over the data bytes of the block. When the PI is the last 8
  bytes of a larger metadata field, the guard also covers the metadata bytes
  before the PI.
- Application tag: checked under the mask, so a block fails when
  ((PI application tag xor LBAT) and LBATM) is not 0. Generated as LBAT.
- Reference tag: for types 1 and 2, block i of a command expects and is
  generated with ILBRT + i (modulo 2^32). For type 3, it expects and is
  generated with ILBRT. For type 1 the ILBRT must equal the low 32 bits of
  SLBA when PRCHK bit 0 is set (see `Field checks`_).
- PRCHK bit 2 enables the guard check, bit 1 the application tag check, bit 0
  the reference tag check.
- A block is not checked at all when its application tag is FFFFh (types 1
  and 2), or when its application tag is FFFFh and its reference tag is
  FFFF_FFFFh (type 3).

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
     - 8 bytes
     - insert
     - data
     - data + PI
   * - Write, Compare
     - 1
     - more than 8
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
     - 8 bytes
     - check, strip
     - data
     - data + PI
   * - Read
     - 1
     - more than 8
     - check, pass
     - data + ms
     - data + ms

Write Zeroes writes zero data. With PRACT 1 on a namespace with PI, the
backend writes a generated PI (guard 0000h, application tag LBAT, reference
tag as above) and zero metadata elsewhere. Otherwise the metadata is zero.

Every block flows even when a check fails. A write block that fails is sent to
the backend with ``be_wr_err`` set and no later block of that command is sent,
so the media holds exactly the blocks before the failing one. A read block that
fails is still written to the host, and so are the later blocks.

Status precedence
~~~~~~~~~~~~~~~~~

A command returns one status. The first failing block in LBA order decides.
Within one block the order is Data Transfer Error, then the media error
(Unrecovered Read Error, Write Fault, Compare Failure), then the Guard,
Application Tag and Reference Tag Check Errors (2h/82h, 2h/83h, 2h/84h). A
Write or Compare block that fails its check on the way to the media is not
written or compared, so it has no media error. Compare reports an unrecovered
media read as Unrecovered Read Error, and Write Zeroes reports a media failure
as Write Fault. After a Write Fault the failing block and the blocks after it
hold undefined data. Unwritten media reads as zeros.

Host memory use
---------------

- AXI IDs are {class [10:9], index [8:0]}. Class 0 is command data with the
  context as index, class 1 is an SQ fetch with the SQ identifier, class 2 a
  PRP list read with the DMA channel, class 3 a CQE write with the CQ
  identifier. The bridge must keep the order of responses of one ID, and may
  return read beats of different IDs interleaved beat by beat.
- AxSIZE is 4 (16 bytes) and AxBURST is INCR. No burst crosses a 4 KiB
  boundary. A read is at most min(MRRS, 256 bytes) and a write at most MPS.
  At most 32 reads are outstanding.
- Writes carry WSTRB for partial first and last beats.
- Ordering is by responses. A CQE is written only after every data write of
  its command has its B response. An MSI-X message is sent only after the B
  response of the last CQE it covers.
- An SLVERR or DECERR on a data read, a data write or a PRP list read
  completes the command with Data Transfer Error (0h/04h). On a read command
  whose PRP list read fails, blocks that were already granted are still
  delivered to the host, and the backend command is cancelled. On an SQ fetch
  or a CQE write it sets CSTS.CFS.

Completions
-----------

The CQE holds DW0, DW1 (0), the SQ head and SQ identifier (DW2), and the
command identifier, phase tag and status (DW3, with CRD 0 and M 0). The phase
tag starts at 1 for a new CQ and flips each time the tail wraps. Every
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
another message. After the last CQE of a vector, a message is issued after that
CQE's write response. The MSI-X Enable and Function Mask inputs act one cycle
after they change.

A table write that masks a vector holds every message of that vector whose AW
has not yet been issued. A message whose AW was issued completes.

Coalescing (feature 08h) applies to I/O vectors whose CD bit (feature 09h) is
clear. A message is sent when the number of CQEs since the last message of
the vector reaches THR + 1, or when TIME x ``CoalTick`` cycles have passed since
the first of them. TIME 0 means no delay, so the default values send a message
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

Each command has exactly one descriptor, and its tag is unique among the
commands that have not yet returned a status. A cancel is sent only after the
descriptor it cancels. The fields that an operation does not use are 0.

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

The blocks of a Write or Compare arrive in LBA order. A block with
``be_wr_err`` on its last beat failed and must not be written, and no later
block of the command follows. Such a block can be a single beat whose data is
don't care. The backend returns the status once it has received the last block
or the failed one.

Read data and credits
~~~~~~~~~~~~~~~~~~~~~

Each credit (``be_credit_valid`` with a tag) allows the backend to send one more
block of that command. The backend sends blocks only against credits, in LBA
order, and returns the status after the last block. The backend accepts a
credit in every cycle.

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

``be_status_blk`` counts blocks from the command's SLBA. A read block with an
unrecovered error is still delivered, with undefined data.

Cancel
~~~~~~

After a cancel the backend finishes a block that is already on ``be_rd``,
starts no other block of that command, writes nothing more of it, and returns
the command's status as aborted. A cancel for a command whose status was
already returned is ignored. A cancel has no status of its own.

Abort handshake
~~~~~~~~~~~~~~~

While ``be_abort_req`` is high the backend drops every command, sends no more
read data or status for them, and raises ``be_abort_ack`` when it is quiet.
The controller accepts and drops any read beat or status that the backend
still presents meanwhile. The
controller sends no descriptor, credit or write data while ``be_abort_req`` is
high. It drops the request after the acknowledgement, and the backend then
drops the acknowledgement.

Backend contract
~~~~~~~~~~~~~~~~

- Every granted block is delivered without waiting on any other command.
- ``be_wr_ready`` never waits on read traffic.
- Exactly one status per command descriptor.

Firmware mailbox
----------------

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
     - FWD [0] forwarded command waiting, RESET [1] controller reset, XFER [2]
       transfer done
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - same bits, ``fw_irq`` is high while any enabled bit is set
   * - 0x010
     - EPOCH
     - RO
     - enable epoch [7:0], counts each CC.EN 0 to 1
   * - 0x014
     - RESET_CAUSE
     - RO
     - CC.EN cleared [0], shutdown [1]
   * - 0x018
     - RESET_ACK
     - WO
     - write 1 after every forwarded command was dropped
   * - 0x040
     - FWD_COUNT
     - RO
     - forwarded commands waiting
   * - 0x044
     - FWD_HEAD
     - RO
     - VALID [31], EPOCH [23:16], SQID [15:9], TAG [8:0] of the oldest
   * - 0x048
     - FWD_POP
     - WO
     - remove the oldest forwarded command
   * - 0x080 to 0x0BC
     - FWD_SQE
     - RO
     - the 16 dwords of the oldest forwarded command's entry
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
     - status [14:0] (DNR, M, CRD, SCT, SC); the write completes the command
   * - 0x0D0
     - XFER_TAG
     - RW
     - EPOCH [23:16], TAG [8:0]
   * - 0x0D4
     - XFER_OFFSET
     - RW
     - byte offset in the command's data, a multiple of 4
   * - 0x0D8
     - XFER_LEN
     - RW
     - bytes, 4 to 4,096, a multiple of 4
   * - 0x0DC
     - XFER_CTRL
     - WO
     - DIR [0] (1: to host), the write starts the transfer
   * - 0x0E0
     - XFER_STATUS
     - RO
     - BUSY [0], ERROR [1]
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
     - ACTIVE [0], LBA4K [1], MS [14:8], EXT [16], PIT [18:17], PIFIRST [19]
   * - 0x200
     - AER_EVENT
     - WO
     - DW0 of an asynchronous event (type [2:0], information [15:8], log page
       [23:16])
   * - 0x204
     - AER_UNMASK
     - WO
     - event type [2:0] whose log page the host has read
   * - 0x400 + 64i + 4j
     - ERROR_LOG
     - RO
     - dword j of error log entry i, i from 0 to 15
   * - 0x1000 to 0x1FFF
     - DATA
     - RW
     - the 4 KiB mailbox region of the staging buffer

Namespace table
~~~~~~~~~~~~~~~

All namespaces reset to inactive with every field 0. A FMT write whose MS is
neither 0 nor a multiple of 4 from 8 to 64, or whose PIT is not 0 while MS is
below 8, is ignored. Firmware must not change a namespace while commands to it
are in flight, and the order between such a change and those commands is free.

Forwarded commands
~~~~~~~~~~~~~~~~~~

Commands for firmware enter the forward queue with their tag and the epoch.
Firmware reads the entry, moves data with the XFER registers between the
command's PRP buffer and the mailbox region, and completes the command by
writing CPL_TAG, CPL_DW0 and CPL_STATUS. A completion or transfer whose epoch
is not the current one is dropped, so nothing from before a controller reset
reaches the host.

The forward queue, transfers, reset acknowledgement, AER injection and error
log reads are specified here and not yet built. Until they are, every command
that goes to the firmware completes at once with Invalid Command Opcode
(0h/01h), including Abort, Asynchronous Event Request, Identify and Get Log
Page, ``fw_irq`` stays low, and a controller reset does not wait for a
firmware acknowledgement.

Abort, asynchronous events and the error log
--------------------------------------------

Abort
~~~~~

Abort (CDW10: SQID [15:0], CID [31:16]) arms one of 4 abort entries. A fifth
Abort while 4 are armed completes with Abort Command Limit Exceeded (1h/03h).
An armed entry is compared with every command of its SQ at decode and when a
command leaves the channel wait queue. A command found there completes with
Command Abort Requested (0h/07h), after the backend has answered the cancel of
its descriptor. The Abort completes with DW0 bit 0 clear when it aborted its
target, and with DW0 bit 0 set (not aborted) when its target has already
passed both points, when every command that its SQ held at the time has
passed decode, or when fetching stops for a shutdown or a reset. An Abort
whose SQID is 0 completes at once as not aborted, because admin commands
cannot be caught at either point. An Abort whose SQID does not name an
existing SQ completes at once as not aborted. No RAM is searched for the
target.

Asynchronous Event Request
~~~~~~~~~~~~~~~~~~~~~~~~~~

Up to 4 requests are outstanding (Asynchronous Event Request Limit Exceeded,
1h/05h, for a fifth). Outstanding requests do not reserve admin CQ entries. An
event completes the oldest outstanding request with DW0 as the NVMe Base
Specification defines it (event type [2:0], information [15:8], log page
[23:16]). Events are the invalid doorbell register and invalid doorbell value
errors of `Doorbell checks`_, and events written by firmware to AER_EVENT. An
event that finds no request waiting is kept, one per event type, until a
request arrives. After an event type is reported, further events of that type
are masked until firmware writes its type to AER_UNMASK, which firmware does
when the host has read the matching log page. A completion of an event request
takes a CQ entry when it is written, and waits on the admin CQ's pending list
while the CQ is full.

Error log
~~~~~~~~~

Every command that completes with an error, and every invalid doorbell, adds
an entry to a ring of 16 error information entries (the 64-byte format of the
Error Information log page). Firmware reads the ring through ERROR_LOG and
serves Get Log Page for it.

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
   * - Namespace table write and commands to that namespace
     - Order free.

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
   * - Doorbell to first backend descriptor
     - idle controller
     - at most 40 cycles beyond the host read latency
   * - Protection engine area
     - small build
     - at most 10% of standard-cell area
   * - Large build cell area, macros excluded
     - both builds
     - at most 1.6 times the small build

The measured figures are in the README, each with the make target that
produced it.
