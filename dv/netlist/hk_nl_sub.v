// hk_nl_sub: subordinate model of the netlist smoke test (plain Verilog for Icarus). One AXI4
// subordinate port of DW bits with a memory of WORDS bus words, preset to a pattern of its
// index, answering INCR and FIXED bursts of any legal size: one write burst and one read
// burst at a time, OKAY responses, BID/RID from the request. A write's bytes land by WSTRB at
// the AXI address of each beat; a read returns the bytes at the address of each beat on their
// lanes. Ready signals and response delays follow a fixed per-port pattern (a backpressure
// cycle every few beats) so that the netlist sees stalls.
`default_nettype none

module hk_nl_sub #(
    parameter integer IDX   = 0,
    parameter integer DW    = 64,
    parameter integer IDW   = 5,
    parameter integer AW    = 32,
    parameter integer WORDS = 512
) (
    input  wire            clk,
    input  wire            rst_n,
    // AW
    input  wire            awvalid,
    output reg             awready,
    input  wire [ IDW-1:0] awid,
    input  wire [  AW-1:0] awaddr,
    input  wire [     7:0] awlen,
    input  wire [     2:0] awsize,
    input  wire [     1:0] awburst,
    // W
    input  wire            wvalid,
    output reg             wready,
    input  wire [  DW-1:0] wdata,
    input  wire [DW/8-1:0] wstrb,
    input  wire            wlast,
    // B
    output reg             bvalid,
    input  wire            bready,
    output reg  [ IDW-1:0] bid,
    output wire [     1:0] bresp,
    // AR
    input  wire            arvalid,
    output reg             arready,
    input  wire [ IDW-1:0] arid,
    input  wire [  AW-1:0] araddr,
    input  wire [     7:0] arlen,
    input  wire [     2:0] arsize,
    input  wire [     1:0] arburst,
    // R
    output reg             rvalid,
    input  wire            rready,
    output reg  [ IDW-1:0] rid,
    output reg  [  DW-1:0] rdata,
    output wire [     1:0] rresp,
    output reg             rlast
);

  localparam integer NB = DW / 8;
  localparam integer MEM_BYTES = WORDS * NB;

  reg [7:0] mem[0:MEM_BYTES-1];
  integer i;
  initial begin
    for (i = 0; i < MEM_BYTES; i = i + 1) mem[i] = (i * 7 + IDX * 16 + 3) & 8'hFF;
  end

  assign bresp = 2'b00;
  assign rresp = 2'b00;

  // Write side: AW taken when no write burst is open; W beats until WLAST; then B.
  reg               wr_open;
  reg     [ AW-1:0] wr_addr;
  reg     [    2:0] wr_size;
  reg     [    1:0] wr_burst;
  reg     [IDW-1:0] wr_id;
  reg     [    3:0] wr_tick;
  integer           b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      wr_open <= 1'b0;
      wr_tick <= 4'd0;
      bid     <= {IDW{1'b0}};
    end else begin
      wr_tick <= wr_tick + 4'd1;
      awready <= !wr_open && !awready && !bvalid;
      wready  <= wr_open && (wr_tick[1:0] != 2'd3) && !(wvalid && wready && wlast);
      if (awvalid && awready) begin
        wr_open  <= 1'b1;
        wr_addr  <= awaddr;
        wr_size  <= awsize;
        wr_burst <= awburst;
        wr_id    <= awid;
        awready  <= 1'b0;
      end
      if (wvalid && wready) begin
        for (b = 0; b < NB; b = b + 1) begin
          if (wstrb[b]) mem[((wr_addr&~(NB-1))+b)%MEM_BYTES] <= wdata[8*b+:8];
        end
        if (wr_burst != 2'b00) wr_addr <= (wr_addr & ~((1 << wr_size) - 1)) + (1 << wr_size);
        if (wlast) begin
          wr_open <= 1'b0;
          wready  <= 1'b0;
          bvalid  <= 1'b1;
          bid     <= wr_id;
        end
      end
      if (bvalid && bready) bvalid <= 1'b0;
    end
  end

  // Read side: AR taken when no read burst is open; R beats with a stall every fourth cycle.
  reg               rd_open;
  reg     [ AW-1:0] rd_addr;
  reg     [    2:0] rd_size;
  reg     [    1:0] rd_burst;
  reg     [    7:0] rd_left;
  reg     [IDW-1:0] rd_id;
  reg     [    3:0] rd_tick;
  integer           k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rd_open <= 1'b0;
      rd_tick <= 4'd0;
      rid     <= {IDW{1'b0}};
      rdata   <= {DW{1'b0}};
    end else begin
      rd_tick <= rd_tick + 4'd1;
      arready <= !rd_open && !arready;
      if (arvalid && arready) begin
        rd_open  <= 1'b1;
        rd_addr  <= araddr;
        rd_size  <= arsize;
        rd_burst <= arburst;
        rd_left  <= arlen;
        rd_id    <= arid;
        arready  <= 1'b0;
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) rd_open <= 1'b0;
      end
      if (rd_open && (!rvalid || rready) && !(rvalid && rready && rlast) &&
          rd_tick[1:0] != 2'd2) begin
        rvalid <= 1'b1;
        rid    <= rd_id;
        rlast  <= (rd_left == 8'd0);
        for (k = 0; k < NB; k = k + 1) rdata[8*k+:8] <= mem[((rd_addr&~(NB-1))+k)%MEM_BYTES];
        rd_left <= rd_left - 8'd1;
        if (rd_burst != 2'b00) rd_addr <= (rd_addr & ~((1 << rd_size) - 1)) + (1 << rd_size);
      end
    end
  end

endmodule

`default_nettype wire
