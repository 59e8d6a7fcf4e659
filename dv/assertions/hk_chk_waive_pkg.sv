// Hickory-AXI checker waivers: the manager ports whose manager breaks the AXI protocol on
// purpose (a test of the crossbar's protection against a faulty manager: WLAST early or late, a
// burst that crosses 4 KB). hk_axi_protocol_chk of such a port does not report the manager's
// own WLAST and 4 KB faults and ends a write burst by its AWLEN instead of its WLAST; every
// other rule, and every other port, is checked as before. Off (0) unless a test sets a bit.
`ifndef HK_CHK_WAIVE_PKG_SV
`define HK_CHK_WAIVE_PKG_SV
package hk_chk_waive_pkg;
  bit [15:0] mgr_proto_waive;
endpackage
`endif  // HK_CHK_WAIVE_PKG_SV
