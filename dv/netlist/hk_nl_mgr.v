// hk_nl_mgr: manager model of the netlist smoke test (plain Verilog for Icarus). One AXI4
// manager port of DW bits with two tasks: wr(addr, len, id, seed) writes an INCR burst of
// full-width beats whose byte at address A is byte_of(A, seed) and checks BRESP OKAY and BID;
// rd(addr, len, id, seed) reads an INCR burst and checks every byte against byte_of(A, seed),
// RRESP OKAY, RID and RLAST on the last beat. One transaction at a time; the counts of
// checked bytes and of errors are read by the test top.
`default_nettype none

module hk_nl_mgr #(
    parameter integer DW  = 64,
    parameter integer IDW = 4,
    parameter integer AW  = 32,
    parameter integer UW  = 2
) (
    input  wire            clk,
    // AW
    output reg             awvalid,
    input  wire            awready,
    output reg  [ IDW-1:0] awid,
    output reg  [  AW-1:0] awaddr,
    output reg  [     7:0] awlen,
    output wire [     2:0] awsize,
    output wire [     1:0] awburst,
    output wire            awlock,
    output wire [     3:0] awcache,
    output wire [     2:0] awprot,
    output wire [     3:0] awqos,
    output wire [  UW-1:0] awuser,
    output wire [     5:0] awatop,
    // W
    output reg             wvalid,
    input  wire            wready,
    output reg  [  DW-1:0] wdata,
    output wire [DW/8-1:0] wstrb,
    output reg             wlast,
    // B
    input  wire            bvalid,
    output reg             bready,
    input  wire [ IDW-1:0] bid,
    input  wire [     1:0] bresp,
    // AR
    output reg             arvalid,
    input  wire            arready,
    output reg  [ IDW-1:0] arid,
    output reg  [  AW-1:0] araddr,
    output reg  [     7:0] arlen,
    output wire [     2:0] arsize,
    output wire [     1:0] arburst,
    output wire            arlock,
    output wire [     3:0] arcache,
    output wire [     2:0] arprot,
    output wire [     3:0] arqos,
    output wire [  UW-1:0] aruser,
    // R
    input  wire            rvalid,
    output reg             rready,
    input  wire [ IDW-1:0] rid,
    input  wire [  DW-1:0] rdata,
    input  wire [     1:0] rresp,
    input  wire            rlast
);

  localparam integer NB = DW / 8;

  assign awsize  = $clog2(NB);
  assign awburst = 2'b01;
  assign awlock  = 1'b0;
  assign awcache = 4'b0011;
  assign awprot  = 3'b000;
  assign awqos   = 4'd0;
  assign awuser  = {UW{1'b0}};
  assign awatop  = 6'd0;
  assign wstrb   = {NB{1'b1}};
  assign arsize  = $clog2(NB);
  assign arburst = 2'b01;
  assign arlock  = 1'b0;
  assign arcache = 4'b0011;
  assign arprot  = 3'b000;
  assign arqos   = 4'd0;
  assign aruser  = {UW{1'b0}};

  integer n_bytes;
  integer n_err;
  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    wlast   = 1'b0;
    n_bytes = 0;
    n_err   = 0;
  end

  function [7:0] byte_of;
    input [AW-1:0] a;
    input integer seed;
    begin
      byte_of = (a * 13 + seed * 29 + (a >> 8)) & 8'hFF;
    end
  endfunction

  task wr;
    input [AW-1:0] addr;
    input [7:0] len;
    input [IDW-1:0] id;
    input integer seed;
    integer beat;
    integer k;
    begin
      @(posedge clk);
      awvalid <= 1'b1;
      awid    <= id;
      awaddr  <= addr;
      awlen   <= len;
      @(posedge clk);
      while (!awready) @(posedge clk);
      awvalid <= 1'b0;
      for (beat = 0; beat <= len; beat = beat + 1) begin
        for (k = 0; k < NB; k = k + 1) wdata[8*k+:8] <= byte_of(addr + beat * NB + k, seed);
        wvalid <= 1'b1;
        wlast  <= (beat == len);
        @(posedge clk);
        while (!wready) @(posedge clk);
      end
      wvalid <= 1'b0;
      wlast  <= 1'b0;
      bready <= 1'b1;
      @(posedge clk);
      while (!bvalid) @(posedge clk);
      if (bresp !== 2'b00 || bid !== id) begin
        $display("HK_NL ERROR %m: write 0x%08h BRESP %b BID %h (expected OKAY, %h)", addr, bresp,
                 bid, id);
        n_err = n_err + 1;
      end
      bready <= 1'b0;
    end
  endtask

  task rd;
    input [AW-1:0] addr;
    input [7:0] len;
    input [IDW-1:0] id;
    input integer seed;
    integer beat;
    integer k;
    begin
      @(posedge clk);
      arvalid <= 1'b1;
      arid    <= id;
      araddr  <= addr;
      arlen   <= len;
      @(posedge clk);
      while (!arready) @(posedge clk);
      arvalid <= 1'b0;
      rready  <= 1'b1;
      for (beat = 0; beat <= len; beat = beat + 1) begin
        @(posedge clk);
        while (!rvalid) @(posedge clk);
        if (rresp !== 2'b00 || rid !== id || rlast !== (beat == len)) begin
          $display("HK_NL ERROR %m: read 0x%08h beat %0d RRESP %b RID %h RLAST %b", addr, beat,
                   rresp, rid, rlast);
          n_err = n_err + 1;
        end
        for (k = 0; k < NB; k = k + 1) begin
          if (rdata[8*k+:8] !== byte_of(addr + beat * NB + k, seed)) begin
            $display("HK_NL ERROR %m: read 0x%08h byte %0d = %h, expected %h", addr, beat * NB + k,
                     rdata[8*k+:8], byte_of(addr + beat * NB + k, seed));
            n_err = n_err + 1;
          end
          n_bytes = n_bytes + 1;
        end
      end
      rready <= 1'b0;
    end
  endtask

endmodule

`default_nettype wire
