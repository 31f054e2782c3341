Error unit: pln_err
===================

pln_err executes Abort and Asynchronous Event Request, keeps the armed abort
entries that decode and the channel binder compare against, turns invalid
doorbells and firmware writes into asynchronous events, and keeps the error
log. It sits beside pln_cpl and completes its commands through the ``err``
port of ``pln_cpl_if``. The unit is split in three files:

- ``pln_err``: command intake, the abort entries, the per-SQ counts of
  entries before decode and the completion register,
- ``pln_err_aer``: outstanding requests, pending events and the event mask,
- ``pln_err_log``: the error log ring and its firmware read port.

Command intake
--------------

Decode routes opcodes 08h and 0Ch of the admin SQ to ``err_if.cmd`` from its
route stage. The unit takes a command when it can finish with it in that
cycle: an Abort that arms or an AER that joins the outstanding FIFO is always
taken, and a command that completes at once is taken only in a cycle that
also loads its completion. The checks follow the table in
``doc/interface.rst`` (Abort). The existence of the SQ comes from
``err_if.sq_live``, a flag per SQ that pln_queue drives from its created and
deleting bits.

One completion register feeds ``cpl_if.err``. Finished aborts load it first,
then event reports, then the commands that complete at once. Every
completion carries SQID 0, because both commands only exist on the admin SQ.

Abort entries
-------------

There are 4 entries of flops. An entry holds the Abort's own context and CID,
the target's SQID and CID, a count of entries still to pass decode and a mark
in the channel wait queue.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - ``A_FREE``
     - unused
     - an Abort arms it
   * - ``A_DECODE``
     - entries its SQ held at the arm are still before decode
     - the count reaches 0 (to ``A_WAITQ``)
   * - ``A_WAITQ``
     - commands that were in the wait queue at the end of ``A_DECODE`` are still
       there
     - the wait queue's exit count reaches the mark (to ``A_DONE``)
   * - ``A_DONE``
     - the result is known
     - its completion is loaded

A hit from decode or from the binder, a shutdown and the loss of the SQ
(``sq_live`` low) all move an entry in ``A_DECODE`` or ``A_WAITQ`` to
``A_DONE``. A hit takes precedence in the same cycle, so the Abort's DW0 and
the target's status always agree.

The entries are exported as ``arm_valid``, ``arm_sqid`` and ``arm_cid``.
Decode compares them at stage 3 with the command's SQID and CID. A match
turns the command into a completion with Command Abort Requested and pulses
``dec_hit``. The binder of pln_xfer compares them with the entry of
each command it takes from the wait queue, from registers in the cycle before
it loads the channel. It takes the SQID from CDW2 of the
stored entry, where decode writes it for Read, Write and Compare (the field
is reserved for these commands). A match pulses ``xfer_hit`` and loads a
channel with ``ld_abort``. That channel reserves nothing, lets the walker
read no list, sends a cancel for the descriptor and then reports its data
part with Command Abort Requested. pln_ctx completes the command after the
backend's status for the descriptor, which merges as a success after a
cancel. The context is therefore held until the backend has answered.

Counting entries before decode
------------------------------

No RAM is searched. pln_queue reports every accepted SQ tail doorbell with
the number of entries it adds (``sqdb_added``, the ring distance from the old
tail), and decode reports every command of an I/O SQ that leaves stage 3
(``dec_pass``), with a flag when it joins the channel wait queue. The unit
keeps two counts per SQ, entries rung and entries taken by decode, both
modulo 4,096. Their difference is the number of entries before decode. They
are flops (two arrays of 65 x 12 bits in the large build) because each can
change one row a cycle and an arm reads both. The doorbell sum is registered
before its row is written, so each update is one adder behind a row select.

An Abort copies the difference for its SQ at the arm, less a decode pass of
that cycle. A doorbell whose sum is still on its way counts as later than the
arm. An entry armed with nothing to wait for leaves ``A_DECODE`` in the next
cycle, which keeps the counts off the entry state.

Note that a command leaves the wait queue only when a channel is free, so an
Abort of a command waiting for a channel can take as long as the transfers
ahead of it.

The wait queue is a FIFO, so two free-running counters of its entries and
exits (11 bits, past its depth) replace a search. When an entry leaves
``A_DECODE`` it records the entry count, and it is done when the exit count
equals that mark. ``xfer_pop`` is the cycle in which the binder loads a
channel with a command of the wait queue, one cycle after that command was
compared. Mailbox jobs do not pulse it.

Asynchronous events
-------------------

Outstanding requests wait in a 4-entry FIFO of context and CID. Pending
events are one bit per event type with the information and log page of the
first event kept, and the mask is one bit per type. A report needs an
outstanding request and a pending type that is not masked. The lowest such
type is reported to the oldest request, its pending bit clears and its mask
bit sets. AER_UNMASK clears the mask bit. While ``ctrl_if.shutdown`` is high
nothing is reported.

``aer_out``, the number of outstanding requests, goes to two units:

- pln_queue adds it to the admin CQ's credit. The credit of each CQ has a sign
  bit for this, because claims may spend the loan and the credit of the
  admin CQ can then drop to -4. A claim of the admin SQ is limited by the
  credit plus ``aer_out``, clamped to 0 to 7 by ``adm_limit``. That limit is
  registered, so it is a cycle old. Claims are at least four cycles apart,
  so it can only miss a head doorbell, which understates it, or still count
  an AER that has just completed, whose CQE then waits for room on the
  pending list.
- pln_ctx counts the contexts of outstanding requests as free for
  ``io_idle``, so a shutdown does not wait for them.

A report pops the FIFO in the cycle its completion is loaded, so the admin
CQ's credit takes the entry back at that point. The completion then waits on
the admin CQ's pending list in pln_cpl like any other if the CQ is full.

Error log
---------

pln_cpl reports every completion whose SCT or SC is not 0 from a register,
one cycle after its ``post_rsp``, with the phase tag of the slot
(``log_valid``). That path has no
back pressure, so the log writes one entry every cycle if needed. Invalid
doorbell events from pln_queue wait in a 2-entry FIFO for a cycle without a
command error.

The log RAM is 16 rows of ``pln_ram_1r1w`` and holds only the fields that
vary: the count, SQID or queue, CID, status, phase tag and the doorbell
flags (72 bits). The row of a new entry is the new count minus 1, modulo 16.
A written bit per row makes a row that was never written read as 0. A
firmware read gives the row a cycle later and the built dword a cycle after
that. The count and the written bits are cleared by ``rst_n`` only.

Verification
------------

The bound checker ``pln_err_chk`` asserts:

- an Abort arms only with a free entry, and at most 4 are armed,
- at most 4 requests are outstanding,
- every hit names an armed entry, and decode and the binder never hit one
  entry in the same cycle,
- a decode pass always finds its SQ's count above 0,
- the command and completion handshakes hold their data until taken,
- every context taken by the unit completes exactly once, and only after it
  was taken,
- no log entry is written while ``rst_n`` is low.

The top-level tests of the unit are in ``dv/tests/test_err.svh``.
