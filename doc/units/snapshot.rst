Outstanding-transaction snapshot
================================

``rtl/regs``: ``hk_snap`` (capture and register-bus block) and ``hk_snap_age`` (the age of the
oldest outstanding transaction, one per fabric manager and direction).

Purpose
-------

Software reads a frozen copy of every fabric manager's outstanding-transaction state while
traffic goes on: the ID-remapper tables, the reorder occupancy and the age of the oldest
outstanding read and write. A subordinate that never answers shows as an age that grows from
capture to capture, without a debugger.

Captured state
--------------

A write of ``SNAP_CMD.CAPTURE = 1`` (strobe lane 0) captures, in one fabric cycle ``C`` (the cycle
in which the write takes effect, no later than its acknowledge), for every fabric manager ``m``
(the manager ports and the debug manager, ``NUM_FMGR`` in all):

* **ID-remapper tables**, read and write, every entry ``e`` of ``2**RID_W``: ``VALID`` (the entry
  is in use), ``MID`` (the manager ID it holds), ``DEST`` and ``DEST_ERR`` (its destination: a
  subordinate index, or the decode-error responder), ``COUNT`` (its transactions in flight). The
  values are those the remapper's table registers hold in cycle ``C``.
* **Totals**: ``SNAP_OUT.RD`` and ``.WR``, the remappers' in-flight totals in cycle ``C`` (the sum
  of the valid entries' counts).
* **Reorder occupancy**: ``SNAP_ROB.RD_BEATS``, fabric beats of the read reorder buffer allocated
  in cycle ``C``; ``SNAP_ROB.WR_HELD``, B responses held in the write-response reorder table.
* **Ages**: ``SNAP_AGE_RD`` and ``SNAP_AGE_WR``: ``C - A``, where ``A`` is the cycle in which the
  remapper accepted the oldest transaction of that manager and direction that is still in
  flight (accepted and not yet completed by the remapper's completion); 0 when none is in
  flight; saturating at ``2**32 - 1``. The age unit may observe the set of transactions in
  flight up to ``L`` cycles late (``L`` at most 4, stated in ``hk_snap_age``'s header): the age
  is exact whenever no transaction of that manager and direction was accepted or completed in
  cycles ``C - L`` to ``C``; otherwise it is the age of a transaction that was in flight in one
  of those cycles.
* ``SNAP_TIME``: the time base (``hk_timestamp``) in cycle ``C``. ``SNAP_STATUS.VALID`` is 1 from
  the first capture on.

Acceptance and completion are the remapper's: a transaction is in flight from its acceptance
(the remapper's request handshake) until its completion (the last R beat or the B delivered to
the manager port's side of the node). An atomic with read data is a write; its R beats do not
make it a read.

Reading the copy
----------------

The copy stays until the next capture; reads never disturb traffic. Offsets
(``doc/registers.rst``, "Snapshot registers"): ``SNAP_CMD`` 0x4000, ``SNAP_STATUS`` 0x4004,
``SNAP_TIME`` 0x4008, and per fabric manager ``m`` a block at ``0x4100 + 0x100 x m``:
``SNAP_OUT`` +0x00, ``SNAP_ROB`` +0x04, ``SNAP_AGE_RD`` +0x08, ``SNAP_AGE_WR`` +0x0C,
``SNAP_RD_ENTRY_e`` +0x40 + 4e, ``SNAP_WR_ENTRY_e`` +0x80 + 4e. Every other offset of 0x4000 to
0x7FFF returns ``pslverr``. Reset values are 0. Fields narrower than their register
(``MID`` of ``MGR_ID_W`` bits, ``DEST`` of ``SUB_IDX_W`` bits) read 0 above their width.

Microarchitecture requirements
------------------------------

* The copy is a register per captured bit (datapath registers loaded in cycle ``C``); the read
  multiplexer is registered and a tree; the answer comes within the register bus's 8 cycles.
* The manager nodes export their table state as wires from existing registers; the snapshot adds
  no logic to a node's request or response path and never stalls traffic.
* The age: each direction keeps the acceptance time of every transaction in flight (for example
  one time per reorder tag) and a pipelined minimum over those in flight, or any structure with
  the same result; no search loop over a RAM.
