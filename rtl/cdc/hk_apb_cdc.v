// hk_apb_cdc: APB4 clock converter between an APB4 subordinate interface on pclk (towards the
// pins) and an APB4 requester on aclk (towards the register block).
// Function: at the first access phase of a transfer the pclk side captures the request and
// raises req; the aclk side, on the synchronized req, runs a setup and access phases until
// m_pready_i, captures PRDATA and PSLVERR and raises ack; the pclk side, on the synchronized
// ack, drives PREADY for one cycle and lowers req; the aclk side lowers ack when req is low
// (four-phase handshake, every flag through hk_sync). Reset races: each side takes the other
// side's reset through a reset synchronizer. The aclk side offers rdy (idle, pclk side seen out
// of reset); the pclk side starts only on rdy, so an access begun before a presetn pulse is
// finished without ack. A fabric reset clears req and ends the waiting transfer with PSLVERR,
// so an access is never run twice.
// Latency (125 / 500 MHz): PREADY rises 4 to 5 pclk cycles after the first access phase; the
// return to idle (2 to 3 aclk plus 2 to 3 pclk cycles) overlaps the next setup phase.
// Handshakes: APB4 on both sides; s_pready_o is a register. Request and response registers
// are held stable while their flag is up (quasi-static crossing, bounded by set_max_delay).
// Resets: presetn_i on pclk, aresetn_i on aclk, each released synchronously to its clock.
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
  // Response of a transfer cut by a fabric reset: PSLVERR, PRDATA 0.
  localparam [RSP_W-1:0] RSP_RESET_ERR = {1'b1, 32'd0};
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

  // ---------------------------------------------------------------------------------------
  // pclk side
  reg  [      1:0] pc_state_d;
  reg  [      1:0] pc_state_q;
  reg              pc_req_d;
  reg              pc_req_q;
  reg              pc_fab_up_q;
  reg  [REQ_W-1:0] pc_req_data_q;
  reg  [RSP_W-1:0] pc_rsp_data_q;
  wire             pc_any_rst_n;
  wire             pc_fab_rst_n;
  wire             pc_ack;
  wire             pc_rdy;
  wire             pc_fab_ok;
  wire             pc_start;
  wire             pc_acked;
  wire             pc_cut;
  // aclk side
  reg  [      1:0] ac_state_d;
  reg  [      1:0] ac_state_q;
  reg              ac_ack_q;
  reg              ac_lost_d;
  reg              ac_lost_q;
  reg              ac_rdy_q;
  reg              ac_pc_up_q;
  reg  [REQ_W-1:0] ac_req_data_q;
  reg  [RSP_W-1:0] ac_rsp_data_q;
  wire             ac_any_rst_n;
  wire             ac_req;
  wire             ac_pc_ok;
  wire             ac_start;
  wire             ac_done;
  wire             ac_give_ack;

  // ---------------------------------------------------------------------------------------
  // Reset crossings. pc_any_rst_n: presetn or the fabric reset, on pclk (clears req, so the
  // aclk side never sees a request raised before its own reset). pc_fab_rst_n: the fabric
  // reset on pclk (clears the "fabric up" flag). ac_any_rst_n: the fabric reset or presetn, on
  // aclk (clears rdy and the "pclk side up" flag). Each flag enters an hk_sync as data.
  hk_reset_sync_dual #(
      .STAGES(STAGES)
  ) u_pc_any_rst_sync (
      .clk_i   (pclk_i),
      .rst_a_ni(presetn_i),
      .rst_b_ni(aresetn_i),
      .rst_no  (pc_any_rst_n)
  );

  hk_reset_sync #(
      .STAGES(STAGES)
  ) u_pc_fab_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(aresetn_i),
      .rst_no(pc_fab_rst_n)
  );

  hk_reset_sync_dual #(
      .STAGES(STAGES)
  ) u_ac_any_rst_sync (
      .clk_i   (aclk_i),
      .rst_a_ni(aresetn_i),
      .rst_b_ni(presetn_i),
      .rst_no  (ac_any_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // pclk side
  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (ac_ack_q),
      .q_o   (pc_ack)
  );

  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_rdy_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (ac_rdy_q),
      .q_o   (pc_rdy)
  );

  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_fab_ok_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (pc_fab_up_q),
      .q_o   (pc_fab_ok)
  );

  // A transfer starts only on rdy: the aclk side is idle and has seen this side out of reset.
  assign pc_start = (pc_state_q == PC_IDLE) && pc_rdy && pc_fab_ok && !pc_ack && s_psel_i &&
      s_penable_i;
  // The waiting transfer ends with the aclk side's response, or with PSLVERR when the fabric
  // reset has cut it (the access ran at most once).
  assign pc_acked = (pc_state_q == PC_REQ) && pc_ack;
  assign pc_cut = (pc_state_q == PC_REQ) && !pc_ack && !pc_fab_ok;

  always @(*) begin
    pc_state_d = pc_state_q;
    case (pc_state_q)
      PC_IDLE: begin
        if (pc_start) begin
          pc_state_d = PC_REQ;
        end
      end
      PC_REQ: begin
        if (pc_acked || pc_cut) begin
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
    end else begin
      pc_state_q <= pc_state_d;
    end
  end

  // req rises only at a start and falls at the end of the transfer, so once a reset has
  // cleared it, it stays low until the next start (never re-raised for a transfer that was
  // waiting across the reset).
  always @(*) begin
    pc_req_d = pc_req_q;
    if (pc_start) begin
      pc_req_d = 1'b1;
    end else if (pc_acked || pc_cut) begin
      pc_req_d = 1'b0;
    end
  end

  always @(posedge pclk_i or negedge pc_any_rst_n) begin
    if (!pc_any_rst_n) begin
      pc_req_q <= 1'b0;
    end else begin
      pc_req_q <= pc_req_d;
    end
  end

  always @(posedge pclk_i or negedge pc_fab_rst_n) begin
    if (!pc_fab_rst_n) begin
      pc_fab_up_q <= 1'b0;
    end else begin
      pc_fab_up_q <= 1'b1;
    end
  end

  // Request held from the start until the transfer has ended; response loaded with PREADY.
  always @(posedge pclk_i) begin
    if (pc_start) begin
      pc_req_data_q <= {s_pprot_i, s_pstrb_i, s_pwdata_i, s_paddr_i, s_pwrite_i};
    end
  end

  always @(posedge pclk_i) begin
    if (pc_acked) begin
      pc_rsp_data_q <= ac_rsp_data_q;
    end else if (pc_cut) begin
      pc_rsp_data_q <= RSP_RESET_ERR;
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

  hk_sync #(
      .W     (1),
      .STAGES(STAGES)
  ) u_pc_ok_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (ac_pc_up_q),
      .q_o   (ac_pc_ok)
  );

  assign ac_start = (ac_state_q == AC_IDLE) && ac_req && ac_pc_ok && !ac_ack_q;
  assign ac_done = (ac_state_q == AC_ACCESS) && m_pready_i;
  // An access during which the pclk side was seen in reset (a request raised before presetn)
  // is finished on the register bus but not acknowledged.
  assign ac_give_ack = ac_done && ac_pc_ok && !ac_lost_q;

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
        if (ac_give_ack) begin
          ac_state_d = AC_WAIT;
        end else if (ac_done) begin
          ac_state_d = AC_IDLE;
        end
      end
      default: begin
        if (!ac_req || !ac_pc_ok) begin
          ac_state_d = AC_IDLE;
        end
      end
    endcase
  end

  always @(*) begin
    ac_lost_d = ac_lost_q;
    if (ac_state_q == AC_IDLE) begin
      ac_lost_d = 1'b0;
    end else if (!ac_pc_ok) begin
      ac_lost_d = 1'b1;
    end
  end

  always @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      ac_state_q <= AC_IDLE;
      ac_ack_q   <= 1'b0;
      ac_lost_q  <= 1'b0;
    end else begin
      ac_state_q <= ac_state_d;
      ac_ack_q   <= (ac_state_d == AC_WAIT);
      ac_lost_q  <= ac_lost_d;
    end
  end

  // rdy: idle with the pclk side up. Cleared at once by either reset, raised only after the
  // "pclk side up" flag has crossed again, so the pclk side never starts a transfer while an
  // access or an ack of a request from before its reset is still in this side's pipeline.
  always @(posedge aclk_i or negedge ac_any_rst_n) begin
    if (!ac_any_rst_n) begin
      ac_rdy_q   <= 1'b0;
      ac_pc_up_q <= 1'b0;
    end else begin
      ac_rdy_q   <= ac_pc_ok && (ac_state_d == AC_IDLE);
      ac_pc_up_q <= 1'b1;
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
