// hk_apb_cdc: APB4 clock converter between an APB4 subordinate interface on pclk (towards the
// pins) and an APB4 requester on aclk (towards the register block).
// Function: at the first access phase of a transfer the pclk side captures the request into
// registers and raises req. The aclk side, on the synchronized req, captures the request,
// runs a setup phase and access phases until m_pready_i, captures PRDATA and PSLVERR and raises
// ack. The pclk side, on the synchronized ack, captures the response and drives PREADY high
// for one cycle, then lowers req; the aclk side lowers ack when req has fallen. Four-phase
// handshake, every flag through hk_sync, so neither side needs the other's reset.
// Latency (125 / 500 MHz): PREADY rises 4 to 5 pclk cycles after the first access phase; the
// return to idle (2 to 3 aclk plus 2 to 3 pclk cycles) overlaps the next setup phase.
// Handshakes: APB4 on both sides; s_pready_o is a register. Request and response registers
// are held stable while their flag is up (quasi-static crossing, bounded by set_max_delay).
// Resets: presetn_i on pclk, aresetn_i on aclk, each released synchronously to its clock. After
// presetn_i the pclk side waits until its ack synchronizer shows the real ack.
`default_nettype none

module hk_apb_cdc (
    // APB side: clock, reset and APB4 subordinate interface
    input  wire        pclk_i,       // APB clock
    input  wire        presetn_i,    // APB-domain reset, active low
    input  wire        s_psel_i,     // PSEL
    input  wire        s_penable_i,  // PENABLE
    input  wire        s_pwrite_i,   // PWRITE
    input  wire [15:0] s_paddr_i,    // PADDR
    input  wire [31:0] s_pwdata_i,   // PWDATA
    input  wire [ 3:0] s_pstrb_i,    // PSTRB
    input  wire [ 2:0] s_pprot_i,    // PPROT
    output wire        s_pready_o,   // PREADY
    output wire [31:0] s_prdata_o,   // PRDATA
    output wire        s_pslverr_o,  // PSLVERR
    // Fabric side: clock, reset and APB4 requester interface
    input  wire        aclk_i,       // fabric clock
    input  wire        aresetn_i,    // fabric reset, active low
    output wire        m_psel_o,     // PSEL
    output wire        m_penable_o,  // PENABLE
    output wire        m_pwrite_o,   // PWRITE
    output wire [15:0] m_paddr_o,    // PADDR
    output wire [31:0] m_pwdata_o,   // PWDATA
    output wire [ 3:0] m_pstrb_o,    // PSTRB
    output wire [ 2:0] m_pprot_o,    // PPROT
    input  wire        m_pready_i,   // PREADY
    input  wire [31:0] m_prdata_i,   // PRDATA
    input  wire        m_pslverr_i   // PSLVERR
);

  localparam integer STAGES = 2;
  localparam integer REQ_W = 1 + 16 + 32 + 4 + 3;  // pwrite, paddr, pwdata, pstrb, pprot
  localparam integer RSP_W = 32 + 1;  // prdata, pslverr
  // Request word fields.
  localparam integer RQ_WRITE_BIT = 0;
  localparam integer RQ_ADDR_LSB = 1;
  localparam integer RQ_WDATA_LSB = 17;
  localparam integer RQ_STRB_LSB = 49;
  localparam integer RQ_PROT_LSB = 53;
  // Response word fields.
  localparam integer RS_SLVERR_BIT = 32;
  // pclk side states.
  localparam [1:0] PC_IDLE = 2'd0;
  localparam [1:0] PC_REQ = 2'd1;
  localparam [1:0] PC_DONE = 2'd2;
  localparam [1:0] PC_WAIT = 2'd3;
  // aclk side states.
  localparam [1:0] AC_IDLE = 2'd0;
  localparam [1:0] AC_SETUP = 2'd1;
  localparam [1:0] AC_ACCESS = 2'd2;
  localparam [1:0] AC_WAIT = 2'd3;
  // Cycles after presetn_i until the ack synchronizer holds the real ack.
  localparam [1:0] PC_FILL = 2'd3;

  // ---------------------------------------------------------------------------------------
  // pclk side
  reg  [      1:0] pc_state_d;
  reg  [      1:0] pc_state_q;
  reg  [      1:0] pc_fill_d;
  reg  [      1:0] pc_fill_q;
  reg              pc_req_q;
  reg  [REQ_W-1:0] pc_req_data_q;
  reg  [RSP_W-1:0] pc_rsp_data_q;
  wire             pc_ack;
  wire             pc_start;
  wire             pc_filled;
  // aclk side
  reg  [      1:0] ac_state_d;
  reg  [      1:0] ac_state_q;
  reg              ac_ack_q;
  reg  [REQ_W-1:0] ac_req_data_q;
  reg  [RSP_W-1:0] ac_rsp_data_q;
  wire             ac_req;
  wire             ac_start;
  wire             ac_done;

  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (ac_ack_q),
      .q_o   (pc_ack)
  );

  assign pc_filled = (pc_fill_q == PC_FILL);
  assign pc_start  = (pc_state_q == PC_IDLE) && pc_filled && !pc_ack && s_psel_i && s_penable_i;

  always @(*) begin
    pc_fill_d = pc_filled ? pc_fill_q : pc_fill_q + 2'd1;
  end

  always @(*) begin
    pc_state_d = pc_state_q;
    case (pc_state_q)
      PC_IDLE: begin
        if (pc_start) begin
          pc_state_d = PC_REQ;
        end
      end
      PC_REQ: begin
        if (pc_ack) begin
          pc_state_d = PC_DONE;
        end
      end
      PC_DONE: begin
        pc_state_d = PC_WAIT;
      end
      default: begin
        if (!pc_ack) begin
          pc_state_d = PC_IDLE;
        end
      end
    endcase
  end

  always @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      pc_state_q <= PC_IDLE;
      pc_fill_q  <= 2'd0;
      pc_req_q   <= 1'b0;
    end else begin
      pc_state_q <= pc_state_d;
      pc_fill_q  <= pc_fill_d;
      pc_req_q   <= (pc_state_d == PC_REQ);
    end
  end

  // Request held from the start until the transfer has ended; response loaded with PREADY.
  always @(posedge pclk_i) begin
    if (pc_start) begin
      pc_req_data_q <= {s_pprot_i, s_pstrb_i, s_pwdata_i, s_paddr_i, s_pwrite_i};
    end
  end

  always @(posedge pclk_i) begin
    if ((pc_state_q == PC_REQ) && pc_ack) begin
      pc_rsp_data_q <= ac_rsp_data_q;
    end
  end

  assign s_pready_o  = (pc_state_q == PC_DONE);
  assign s_prdata_o  = pc_rsp_data_q[0+:32];
  assign s_pslverr_o = pc_rsp_data_q[RS_SLVERR_BIT];

  // ---------------------------------------------------------------------------------------
  // aclk side
  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_req_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (pc_req_q),
      .q_o   (ac_req)
  );

  assign ac_start = (ac_state_q == AC_IDLE) && ac_req && !ac_ack_q;
  assign ac_done  = (ac_state_q == AC_ACCESS) && m_pready_i;

  always @(*) begin
    ac_state_d = ac_state_q;
    case (ac_state_q)
      AC_IDLE: begin
        if (ac_start) begin
          ac_state_d = AC_SETUP;
        end
      end
      AC_SETUP: begin
        ac_state_d = AC_ACCESS;
      end
      AC_ACCESS: begin
        if (m_pready_i) begin
          ac_state_d = AC_WAIT;
        end
      end
      default: begin
        if (!ac_req) begin
          ac_state_d = AC_IDLE;
        end
      end
    endcase
  end

  always @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      ac_state_q <= AC_IDLE;
      ac_ack_q   <= 1'b0;
    end else begin
      ac_state_q <= ac_state_d;
      ac_ack_q   <= (ac_state_d == AC_WAIT);
    end
  end

  // The pclk request registers have been stable for STAGES aclk cycles when req is seen.
  always @(posedge aclk_i) begin
    if (ac_start) begin
      ac_req_data_q <= pc_req_data_q;
    end
  end

  always @(posedge aclk_i) begin
    if (ac_done) begin
      ac_rsp_data_q <= {m_pslverr_i, m_prdata_i};
    end
  end

  assign m_psel_o    = (ac_state_q == AC_SETUP) || (ac_state_q == AC_ACCESS);
  assign m_penable_o = (ac_state_q == AC_ACCESS);
  assign m_pwrite_o  = ac_req_data_q[RQ_WRITE_BIT];
  assign m_paddr_o   = ac_req_data_q[RQ_ADDR_LSB+:16];
  assign m_pwdata_o  = ac_req_data_q[RQ_WDATA_LSB+:32];
  assign m_pstrb_o   = ac_req_data_q[RQ_STRB_LSB+:4];
  assign m_pprot_o   = ac_req_data_q[RQ_PROT_LSB+:3];

endmodule

`default_nettype wire
