Address decoder and decode-error responder
==========================================

This page describes ``hk_addr_dec`` and ``hk_err_sub`` (``rtl/decode``). Both sit inside each
manager node (see the manager port page). The port lists are in the architecture
specification, section "Unit interfaces"; the address map is in its section "Address map" and
the error behaviour in its section "Error behaviour".

Address decoder: ``hk_addr_dec``
--------------------------------

Function. The configuration gives ``NUM_RULES`` rules. Rule k matches when
``(addr & RULE_MASK[k]) == RULE_BASE[k]``; the lowest matching rule gives ``sub_o =
RULE_SUB[k]`` and ``region_o = RULE_REGION[k]``. When no rule matches, ``err_o`` is high and
``sub_o`` and ``region_o`` are zero. The node instantiates one decoder on AW and one on AR.

Structure and latency. Combinational, zero cycles: it sits between the manager-port slice
output and the ID remapper input, in the cycle that ends in the remapper's output register.

* One masked compare per rule, all in parallel. With constant masks each compare reduces to an
  AND of the address bits that the mask selects (one XOR level folds away against the
  constant base), a tree of depth log2 of the mask's width.
* First match, one-hot: rule k is first when it matches and the OR of the lower rules' matches
  is zero. Each rule has its own wide NOR, so there is no chain through the rules.
* ``sub_o`` and ``region_o``: the OR over the rules of each rule's constant fields ANDed with
  its one-hot bit. ``err_o`` is the NOR of all matches.

An estimate for 16 rules and 40-bit addresses with two-input gates: about 6 levels for the
compare, 4 for the NOR and 5 for the AND-OR, well inside the cycle it shares with the remapper
lookup.

4 KB crossing. The decoder also takes AxLEN, AxSIZE and AxBURST (``len_i``, ``size_i``,
``burst_i``) and gives ``cross_o``: high when an INCR burst's last byte lies in another 4 KB
page than its start, ``(addr_i[11:0] | m) + (len_i << size_i) > 4095`` with ``m = 2**size_i -
1`` (the start aligned down to the size plus the burst's bytes, less one). WRAP and FIXED bursts
never cross (a WRAP burst covers at most 16 x 128 bytes, aligned to its total size; a FIXED
burst repeats one address), so ``cross_o`` is 0 for them. The check is a 3-level shift of the
8-bit AxLEN by AxSIZE (a 15-bit result) and one 16-bit add of it to the 12-bit page offset,
parallel to the rule compares and about as deep; like them it ends in the remapper's output
register. The manager node sends a crossing request to the error responder (the manager port
page, "Manager protocol faults"); ``cross_o`` does not depend on the rules, and ``err_o`` has
priority in the fault record.

Checks at elaboration (each prints ``ERROR: hk_addr_dec: ...`` and stops): ``ADDR_W`` 12..64;
``NUM_SUB`` 1..8; ``SUB_IDX_W = max(1, clog2(NUM_SUB))``; ``NUM_RULES >= 1``; every
``RULE_SUB[k] < NUM_SUB``; no ``RULE_BASE[k]`` bit outside ``RULE_MASK[k]``; no two rules
overlap. Rules i and j overlap when some address satisfies both, that is when
``((RULE_BASE[i] ^ RULE_BASE[j]) & RULE_MASK[i] & RULE_MASK[j]) == 0``. With these checks at
most one rule matches, so the lowest-rule priority matters only if the checks are bypassed.

Handshakes: none. Buffers: none.

Hazard: the decoder output reaches the remapper's destination compare and the region field of
the payload in the same cycle; it depends only on the registered slice output, so the remapper
sees a stable destination while its request waits.

Decode-error responder: ``hk_err_sub``
--------------------------------------

Function. An AXI subordinate without memory that answers every request with DECERR. The
manager node sends it the AWs and ARs that match no rule and those whose burst crosses a 4 KB
boundary, after the ID remapper, and the W beats of those AWs. The node forms the response
payloads: B and R carry DECERR, R data is zero.

Writes. Each AW (its remapped ID) enters a 2-entry AW FIFO. W beats are accepted and dropped
while an AW is held; the handshake of the beat with ``w_last_i`` pops the AW and pushes its
remapped ID into a 2-entry B FIFO, whose head is the B output. ``w_last_i`` is the manager
node's counted last beat (beat AWLEN of the burst, the manager port page, "Manager protocol
faults"), not the manager's WLAST, so the responder drains exactly AWLEN + 1 beats, and B comes
only after that beat. An atomic with read data (AWATOP[5] = 1) also pushes its R burst into the
atomic-read FIFO at that handshake: AtomicLoad and AtomicSwap AWLEN + 1 beats, AtomicCompare
max(1, (AWLEN + 1) / 2).

Reads. Each AR (remapped ID and ARLEN) enters a 2-entry AR FIFO. The head read returns ARLEN + 1
R beats, one per cycle while ``r_ready_i`` is high, counted by an 8-bit beat counter;
``r_last_o`` is high on the beat where the counter equals ARLEN, and the RLAST handshake pops
the AR and clears the counter.

Latency: one cycle from the AW handshake to the first ``w_ready_o``, from the WLAST handshake
to ``b_valid_o`` and from the AR handshake to ``r_valid_o`` (the FIFO registers). W and R move
one beat per cycle.

Buffers and why.

===========  =======  =========================================================================
FIFO         Entries  Why
===========  =======  =========================================================================
AW           2        Holds the write whose beats are draining and accepts the next one, so a
                      later request of the same manager to a subordinate is not held behind an
                      error write that still waits for its data.
B            2        Decouples the W drain from the response crossbar.
AR           2        Holds the read whose beats are being returned and accepts the next one.
===========  =======  =========================================================================

Error traffic has no throughput target. One entry would also be free of deadlock; two keep the
remapper's output register free in the common case of one error between normal requests.

Handshakes. ``aw_ready_o`` and ``ar_ready_o`` are the FIFOs' not-full flags. ``w_ready_o`` is
"an AW is held and the B FIFO has room", both registered, so it does not depend on
``w_valid_i`` or ``w_last_i``. ``b_valid_o`` and ``r_valid_o`` are the FIFOs' not-empty flags;
``b_rid_o``, ``r_rid_o`` and ``r_last_o`` stay stable until taken.

Hazards and how they are handled.

* B before the last beat: impossible, the B FIFO is written only on the handshake of the
  counted last beat.
* A manager's WLAST that is early, late or missing: cannot hang or shorten the drain, the count
  ends the burst.
* A last beat without room for its B: ``w_ready_o`` is low while the B FIFO is full, so no last
  beat is taken that could not be answered.
* W beats before their AW: ``w_ready_o`` stays low while no AW is held; the AW input does not
  depend on W, so the AW arrives and the beats move. The manager node routes W beats here only
  after their AW was taken here, in AW order, so the head AW is always the one the beats belong
  to.
* Reads and writes are independent: no state is shared, so a stalled B cannot hold R and the
  other way round.

Checks at elaboration: ``RID_W >= 1``; ``DATA_W`` a power of two in 32..1024 (the data width of
the node that forms the zero R data).
