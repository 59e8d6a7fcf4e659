// Hickory-AXI manager-node unit testbench: smoke check of the per-transaction latency unit
// hk_perf_lat beside the node. An independent model keeps, per AXI ID, the cycle of every
// AR and AW handshake at the node's AXI port in issue order (the per-ID order the node
// guarantees); at each RLAST handshake whose ID has a read outstanding it expects
// lat_rd_valid with the saturated cycle count, at an RLAST of an atomic (no read of that ID
// outstanding) no pulse, and at each B handshake lat_wr_valid with its count. Signals are
// sampled at the falling edge, when the cycle's values are settled; a mismatch prints
// HK_NODE_ERROR and counts in n_err, which the closing line reads.
`timescale 1ns / 1ps

module hk_node_lat_chk #(
    parameter integer MGR_ID_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        31:0] now,            // time base given to the unit
    input logic                ar_fire,
    input logic [MGR_ID_W-1:0] arid,
    input logic                rlast_fire,
    input logic [MGR_ID_W-1:0] rid,
    input logic                aw_fire,
    input logic [MGR_ID_W-1:0] awid,
    input logic                b_fire,
    input logic [MGR_ID_W-1:0] bid,
    input logic                lat_rd_valid,
    input logic [        15:0] lat_rd_cycles,
    input logic                lat_wr_valid,
    input logic [        15:0] lat_wr_cycles
);

  int unsigned q_rd[int][$];
  int unsigned q_wr[int][$];
  int n_err = 0;
  int n_rd = 0;
  int n_wr = 0;
  int n_atom_r = 0;

  function automatic int unsigned sat16(int unsigned d);
    return (d > 65535) ? 65535 : d;
  endfunction

  always @(negedge clk) begin : p_model
    int unsigned t;
    int unsigned exp;
    if (!rst_n) begin
      q_rd.delete();
      q_wr.delete();
    end else begin
      // Completions first: a request and its own completion never share a cycle.
      if (rlast_fire) begin
        if (q_rd.exists(int'(rid)) && q_rd[int'(rid)].size() > 0) begin
          t   = q_rd[int'(rid)].pop_front();
          exp = sat16(now - t);
          n_rd++;
          if (!lat_rd_valid || lat_rd_cycles != 16'(exp)) begin
            n_err++;
            $display(
                "HK_NODE_ERROR latency: read ID %0h: lat_rd_valid %0b cycles %0d, expected 1 %0d",
                rid, lat_rd_valid, lat_rd_cycles, exp);
          end
        end else begin
          n_atom_r++;
          if (lat_rd_valid) begin
            n_err++;
            $display("HK_NODE_ERROR latency: RLAST of ID %0h without a read: lat_rd_valid", rid);
          end
        end
      end else if (lat_rd_valid) begin
        n_err++;
        $display("HK_NODE_ERROR latency: lat_rd_valid without an RLAST handshake");
      end
      if (b_fire) begin
        if (q_wr.exists(int'(bid)) && q_wr[int'(bid)].size() > 0) begin
          t   = q_wr[int'(bid)].pop_front();
          exp = sat16(now - t);
          n_wr++;
          if (!lat_wr_valid || lat_wr_cycles != 16'(exp)) begin
            n_err++;
            $display(
                "HK_NODE_ERROR latency: write ID %0h: lat_wr_valid %0b cycles %0d, expected 1 %0d",
                bid, lat_wr_valid, lat_wr_cycles, exp);
          end
        end else begin
          n_err++;
          $display("HK_NODE_ERROR latency: B of ID %0h without a write", bid);
        end
      end else if (lat_wr_valid) begin
        n_err++;
        $display("HK_NODE_ERROR latency: lat_wr_valid without a B handshake");
      end
      if (ar_fire) q_rd[int'(arid)].push_back(now);
      if (aw_fire) q_wr[int'(awid)].push_back(now);
    end
  end

  final begin
    $display("HK_RESULT latency checked reads %0d writes %0d atomic RLAST %0d, errors %0d", n_rd,
             n_wr, n_atom_r, n_err);
  end

endmodule
