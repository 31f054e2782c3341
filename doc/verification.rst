Verification
============

The top-level testbench puts ``pln_top`` between SystemVerilog models of
its peers and a host driver, and checks every outcome against the C
reference model, which has a section of its own. The same
testbench runs in the simulator and in Verilator, which measures line and
branch coverage. There is no UVM. Each model is a plain module with its own
state and a few tasks or functions that the host driver and the tests call
hierarchically.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb.sv``
     - top module ``tb``: clock, resets, the ``pln_top`` instance, the models,
       the reset-value check and the watchdog
   * - ``dv/tb/tb_pkg.sv``
     - random number generator, register offsets, SQE helpers, T10-DIF CRC
   * - ``dv/tb/tb_axi_mem.sv``
     - AXI4 slave memory on ``m_axi``
   * - ``dv/tb/tb_axil_master.sv``
     - AXI4-Lite master, one instance for BAR0 and one for the firmware port
   * - ``dv/tb/tb_msix_sink.sv``
     - MSI-X message sink on ``m_msix``
   * - ``dv/tb/tb_backend.sv``
     - backend model on ``be_*``
   * - ``dv/tb/tb_host.svh``
     - host driver, register access servers, firmware model and the final
       checks
   * - ``dv/tb/tb_tests.svh``
     - test selection by ``+test=NAME``
   * - ``dv/tests/test_*.svh``
     - the tests, one task each
   * - ``dv/tb/tb.f``
     - file list of the testbench, used after ``rtl/pln_<build>.f``

``tb`` takes the parameters of ``pln_top`` (``NumIoq``, ``NumIoCtx``,
``NumAdmCtx``, ``NumVec``, ``NumNs``, ``CoalTick``) and passes them on, so
the ``-G`` lines of ``rtl/pln_small.f`` set the small build.

Every model draws its random numbers from its own xorshift generator seeded
from ``+seed=N``, so a run repeats exactly and does not depend on how a
simulator seeds ``$urandom``. The block alone can also start from a random
two-state value, which the regression enables through the simulator.

``rst_n`` resets the block and a second reset resets the models, so a test
can reset the block in mid-traffic while its peers keep their state.

Models
------

Host memory
~~~~~~~~~~~

The AXI4 slave keeps host memory as a sparse array of 16-byte lines. Every
byte that the host driver writes also goes to the reference model through
``pm_host_write32``. Its behaviour:

- Read data returns after a random latency (``read_latency_min`` to
  ``read_latency_max``, 20 to 120 cycles by default, fixed at 300 for the
  performance tests). Beats of different IDs are interleaved beat by beat in
  random order, and the order within one ID is kept.
- AR, AW and W ready and R and B valid are random (``ready_percent``,
  ``valid_percent``).
- Write data may arrive before its address. Responses of one ID keep their
  order.
- An error window (``err_window``, also given to the model through
  ``pm_host_err_window``) answers every burst that touches it with SLVERR. A
  failing write does not change memory.
- After ``m_axi_flush_req`` every open transaction is dropped and
  ``m_axi_flush_ack`` is raised after a random delay.

Protocol checks on every burst: AxSIZE 4, INCR, dword-aligned address, no
4 KiB crossing, reads of at most min(MRRS, 256) bytes and writes of at most
MPS bytes (counted from the start address to the end of the last beat),
WLAST on exactly the last beat, no strobes below the start address of the
first beat, at most 32 reads outstanding, and no AR or AW during a flush.

The memory also logs every CQE write (class 3 IDs) for the host driver's
posting check and records the cycle of the last CQE of each CQ for the
interrupt check.

AXI4-Lite masters
~~~~~~~~~~~~~~~~~

One master drives BAR0 and one the firmware port. A write raises AW and W
in random order with random gaps, and BREADY is random until both have been
accepted. Host threads hand their accesses to one server process per port,
which serializes them. The server also keeps the Verilator build small,
because Verilator expands every task call in place and the handshake code
then appears once.

MSI-X sink
~~~~~~~~~~

The sink takes messages with random ready and checks each against the
table as the host programmed it (address and data, where the data is unique
per vector), WSTRB 1111b, no message while MSI-X is disabled, none on a
masked vector and none under the function mask. A mask counts from a few
cycles after the response to its BAR write, because a message whose AW was
already issued may complete. Messages are counted per vector with the cycle
of the last one.

Backend
~~~~~~~

The backend model holds its own media image per namespace (the actual
image, compared with the model's expected image at the end) and executes
descriptors:

- Read: each credit queues one block, which is sent after a random media
  latency. Blocks of one command go in LBA order, blocks of different
  commands in any order, and a block is never interleaved with another tag.
  Each block is framed as data then metadata with ``be_rd_last`` on its
  final beat. A block marked with an unrecovered read error is still
  delivered, with a recognisable pattern, and the status reports the first
  such block.
- Write and Compare: beats are collected into blocks and checked for
  framing (the beat count of data plus metadata, or a single flagged beat,
  ``be_wr_err`` only with ``be_wr_last``, no beat of another tag inside a
  block). A flagged block is not written and ends the command. Write faults
  stop the writing at the marked block, and Compare reports the first block
  that differs.
- Write Zeroes writes zero data and, with PRACT on a PI namespace, the
  generated PI. Flush and flush-all return success.
- Cancel drops blocks not yet on the wire, lets a block on the wire finish,
  and returns the aborted status once. A cancel of a command whose status
  was returned is ignored.
- While ``be_abort_req`` is high everything is dropped, and
  ``be_abort_ack`` rises once the wire is quiet.

Checks: one descriptor per tag until its status, no credit beyond the
command's blocks or for a tag without a read, no write data for a tag
without a write, after its last block or after a cancel, and nothing on
the descriptor, credit or write ports during an abort.

Firmware
~~~~~~~~

The firmware model programs the namespace table through ``s_fw`` (NSZE and
FMT of each namespace). The same format goes to the backend and to the
reference model (``pm_set_ns``). It enables the RESET interrupt, and on
``fw_irq`` (or a slow poll of IRQ_STATUS) it reads RESET_CAUSE, writes
RESET_ACK and clears the status bit. Forwarded commands are not served yet,
because the mailbox completes them itself for now.

Host driver
~~~~~~~~~~~

The host driver enables the controller (AQA, ASQ, ACQ, CC.EN, then polls
CSTS.RDY), programs the MSI-X table with one vector per CQ, creates and
deletes I/O queues, and submits commands:

- Before a submission it waits for a free slot. A slot is free only when a
  CQE has reported an SQ head past it, so an entry is never overwritten
  while the controller may still be fetching it.
- It writes the entry, calls ``pm_submit`` for the expected status and DW0
  (and ``pm_alt_status`` for a second status that the specification allows),
  and rings the tail doorbell.
- One reaper per CQ wakes on its vector's message (with a slow poll as a
  fall-back, so a lost message is reported by the final check rather than a
  hang) or polls every 40 cycles, consumes entries by phase tag and writes
  the CQ head doorbell once per batch.
- Data buffers start at a random dword offset in a scattered page. PRP2 is a
  page or a PRP list at a random entry position, and a test can ask for the
  list to run into a second list page through its last entry. Every page of
  a buffer or list is filled with random bytes and checked whole, so a stray
  write anywhere in it is found.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - every command gets exactly one CQE, on the CQ of its SQ, with its CID
       and SQID
     - ``check_cqe``
   * - status and DW0 equal the model's, DW1 is 0
     - ``check_cqe``
   * - the reported SQ head only moves forward, stays within the submitted
       entries and has passed the command's own entry
     - ``check_cqe``
   * - each CQE lands in the next slot with the current phase and never in a
       full CQ (as seen by the head doorbell)
     - ``drain_cqe_log``
   * - host pages and media blocks equal the model, except bytes the model
       marks as don't care
     - ``check_host_memory``, ``check_media``
   * - every CQ with IEN that received CQEs got a message on its vector after
       its last CQE, or the vector's PBA bit is set
     - ``check_interrupts``
   * - every command submitted has completed at the end of the test
     - ``final_checks``
   * - every valid and ready output is low in reset and in the cycle after it
     - ``tb.sv``
   * - the bus, backend and MSI-X rules above
     - each model
   * - the test ends within ``+timeout`` cycles (2,000,000 by default)
     - watchdog

A test passes when the simulator exits with 0 and the log holds the line
``tb: TEST PASSED <name>``. Any ``$error``, from the testbench or from an
assertion in the design, fails the run.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``reg_reset``
     - reset values of every BAR0 register, the MSI-X table and PBA, and the
       firmware ID and CFG registers, starting in the first cycle after reset
   * - ``reg_access``
     - read back of AQA, ASQ and ACQ with reserved bits, byte enables,
       read-only registers, CC stored while disabled, MSI-X table read back,
       a doorbell while disabled is ignored
   * - ``enable_disable``
     - enable, traffic, CC.EN cleared, enable again with new admin queues,
       CC.MPS 1 sets CSTS.CFS and the next reset clears it
   * - ``admin_queues``
     - Create and Delete I/O CQ and SQ with every error status in check
       order, two SQs on one CQ, the highest queue identifier, a recreated
       pair of two entries
   * - ``features``
     - Set and Get Features 01h, 07h, 08h and 09h, invalid values, the save
       bit, SEL, and forwarded admin commands
   * - ``io_basic``, ``io_basic_4k``
     - Write then Read of 1 block up to 128 KiB over two queues, with PRP1
       only, PRP1 and PRP2, lists and chained lists, 512 and 4096-byte blocks
   * - ``io_prp``
     - long reads and writes through lists that chain at their last entry
   * - ``io_other``
     - Flush, Write Zeroes, Compare that matches and that fails
   * - ``io_errors``
     - invalid namespace, inactive namespace, LBA out of range and overflow,
       MDTS, unknown opcode, PRP1 not dword aligned, FUSE, PSDT
   * - ``cq_wrap``
     - admin and I/O CQs of 4 and 3 entries that wrap many times
   * - ``io_random``
     - random mix of all I/O commands over 4 queues of random size, both
       block sizes, random backpressure everywhere, two queues completed by
       interrupt and two by polling
   * - ``slverr_data``
     - SLVERR on a data read (Write) and a data write (Read)
   * - ``slverr_list_read``, ``slverr_list_write``
     - SLVERR on the second page of a chained PRP list and on the first list
       page
   * - ``slverr_fetch``, ``slverr_cqe``
     - SLVERR on an SQ fetch and on a CQE write set CSTS.CFS, and the
       controller reset clears it
   * - ``media_errors``
     - unrecovered read error, write fault and compare failure
   * - ``msix``
     - vector mask, function mask, PBA, one message on unmask for several
       events, changed message data while pending
   * - ``sq_full``
     - an SQ of 8 kept full at 300 cycles of host latency with commands that
       finish at once
   * - ``sq_delete_full``
     - Delete I/O SQ while its CQ of 4 entries is full: the Delete waits
       until the host frees room and completes after all 20 CQEs of its SQ,
       each command completing normally or as aborted by the deletion
   * - ``io_wrr``
     - CC.AMS 001b, feature 01h weights and burst, SQs of all four classes
       under random traffic
   * - ``msix_coalesce``
     - feature 08h with THR 3 and TIME 1, and feature 09h CD on a second
       vector: no message is lost, and a coalesced vector sends no more
       messages than CQEs
   * - ``cq_unreaped``
     - a CQ of 4 entries is not reaped while three other queues run, then is
       released
   * - ``pi_type1``, ``pi_type2``, ``pi_type3``
     - insert, strip, overwrite, check and pass, wrong reference tag,
       masked application tag, check disable, Compare and Write Zeroes with
       PRACT, over PI first and last, 8, 16 and 20-byte metadata, extended
       and separate
   * - ``pi_corner``
     - Type 2 write with a mismatching reference tag and LBATM clearing bits,
       Type 1 ILBRT not equal to SLBA, guard over metadata before a last PI
   * - ``cc_reset_traffic``
     - CC.EN cleared with up to 200 commands in flight: no CQE, data write or
       message starts after the write is accepted, the backend is aborted,
       CSTS.RDY falls, and traffic runs again after a new enable
   * - ``block_reset``
     - ``rst_n`` alone in mid-traffic while the peers keep their state, the
       flush and abort handshakes, a register read in the first cycle after
       the reset, and traffic after a new enable
   * - ``shutdown``
     - CC.SHN 01b under traffic: SHST goes 01b then 10b, every fetched
       command completes, one flush-all descriptor, SHN 00b clears SHST
   * - ``perf_latency``
     - doorbell to first backend descriptor on an idle controller
   * - ``perf_read``, ``perf_write``, ``perf_read_pi``, ``perf_write_pi``
     - 4 KiB commands, 32 in flight over 4 queues, 300 cycles of host
       latency; the PI variants strip Type 1 PI on reads and check and pass
       it on writes

The performance tests print a line starting with ``measure:`` and fail when
the target is missed (40 cycles beyond the host latency, and 85% of 16 bytes
a cycle). They run 200 commands in the regression and 2,000 in
``dv/tests_long.list`` (``+commands=2000``).

Running
-------

``dv/regress.sh [LIST]`` runs ``dv/tests.list`` (or LIST), one run per line
``name build seed``, optionally followed by plusargs, up to ``nproc`` at a
time. ``SIM`` holds the simulator
command, as set by the make include in ``tools/``. ``SIM_RANDOM_INIT_FMT``,
if set, gives the options for a random start state of the block with ``%s``
for the seed. When ``SIM`` names Verilator, the script builds each build
once in ``build/tb/regress`` and runs the binary. Logs are kept in
``build/tb/regress``.

Each run prints one line, and the last line is ``N passed, N failed``. The
script exits non-zero when a run that is not listed in
``dv/known_issues.list`` fails or a run cannot start. A listed run that
fails is reported with its reason, and one that passes is reported so that
its entry can be removed.

``FILELIST_DIR`` and ``TB_FILELIST`` change where the design and testbench
file lists are read from, which is useful for a local variant of either.
``REGRESS_OUT`` moves the logs, so that two regressions can run in one tree,
and ``JOBS`` limits the number of runs at a time.

A single test is run by hand with ``+test=NAME +seed=N``, plus ``+verbose``
for every submission and completion, ``+axi_trace`` for every burst and
``+timeout=CYCLES``.

Cover points
------------

These are the events the tests are written to reach. They are checked by
reading the logs for now and will become covergroups.

- each opcode with success and with each error status it can return
- PRP1 only, PRP1 and PRP2, a list, a list chained at its last entry
- 512 and 4096-byte blocks, metadata 0, 8, 16, 20 and 32 bytes, PI first and
  last, extended and separate metadata, PI types 1 to 3
- each PI action: insert, strip, overwrite, check and pass, check disable
- a CQ wrap on the admin and on an I/O CQ, a full CQ that stalls its SQ
- an SQ whose every slot is reused as soon as the reported head allows
- SLVERR on data read, data write, list read, SQ fetch and CQE write
- each media status: unrecovered read, write fault, compare failure
- vector mask, function mask and unmask with a pending bit
- read beats of two IDs interleaved, write data before its address
