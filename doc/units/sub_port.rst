Subordinate port
================

This page describes ``hk_sub_port`` (``rtl/sub``). Its port list is in the architecture
specification, section "Unit interfaces".

Function
--------

The fabric side of one subordinate port: one ``hk_reg_slice`` per AXI channel between the
crossbars and the AXI manager interface towards the subordinate.

* AW, W, AR: the fabric payloads of ``hk_fabric.vh`` pass the slice with the fabric ID beside
  them, and are unpacked after it to the AXI signals: ``axi_aw*_o`` including AWREGION (set by
  the address decoder), AWATOP and AWUSER; ``axi_w*_o``; ``axi_ar*_o`` including ARREGION and
  ARUSER. The AR payload's atop field is zero by construction and has no AXI signal.
* B, R: the AXI signals are packed into the fabric payloads before the slice.
* IDs: the AXI ID at this port is the fabric ID ``{manager index, remapped ID}``, ``FID_W``
  bits. The subordinate returns it on B and R, and the response crossbar routes by it.

``SLICE`` sets the mode per channel, bit order ``{R, AR, B, W, AW}`` (bit 0 = AW): 1 = full
(two-entry skid buffer), 0 = bypass (wires). Both shipped configurations use full mode on every
channel.

Latency
-------

One cycle per channel in full mode, zero in bypass mode. In full mode the slice input is the
last register of the request path (the third cycle of the 3-cycle AW/AR path and the second of
the 2-cycle W path in the architecture's latency table) and the slice output is the start of
the response path (the first of the 2-cycle B/R path).

Buffers
-------

Two entries per channel (the skid buffer of ``hk_reg_slice``): valid, ready and data at the
AXI port come from registers and one beat per cycle moves under backpressure, so an integrator
budgets only one register's setup and clock-to-output at this port.

Handshakes
----------

Valid/ready streams on the fabric side and AXI valid/ready at the port. In full mode no signal
passes combinationally through the unit: the request crossbar's grant ends at the slice input
(``aw_ready_o``, ``w_ready_o``, ``ar_ready_o`` are registers), and the response crossbar's
arbitration starts from the slice output registers. In bypass mode a channel is wires and the
stability rules of the AXI handshake rest on the unit on the other side: the crossbar's
arbiters hold a grant until it is taken.

In ``hk_sub_node`` the AW and AR inputs are the tracker point (subordinate node page, "In-flight
tracker"): the node holds ``aw_valid_i`` / ``ar_valid_i`` low, and the ready it passes up, while
the tracker has no free entry of that direction, and the tracker allocates on the handshakes
there. It retires entries on the handshakes of ``b_valid_o`` and of ``r_valid_o`` with RLAST,
whose valid, ID and RLAST are the slice's output registers in full mode.

Hazards
-------

* Ordering: each slice is first in, first out, so the order in which the crossbar grants AWs
  and ARs, and the order of W beats that the W-order FIFO enforces, is the order at the AXI
  port. Responses leave in the order the subordinate gives them.
* Reset: the valid flags of the slices are reset, so every valid output is low after reset;
  the data registers have no reset and their contents matter only while valid is high.

Checks at elaboration: ``FID_W`` 1..32, ``ADDR_W`` 12..64, ``DATA_W`` a power of two in
32..1024, ``USER_W`` 1..64.
