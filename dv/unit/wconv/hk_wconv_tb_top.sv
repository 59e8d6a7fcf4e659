// Hickory-AXI width-converter unit testbench top: the clock (10 ns period), the reset (low
// from time 0 for 10 cycles, released at a falling edge), one hk_wconv_tb_inst per converter
// instance, and the test run: +HK_TEST=<rand|rate|directed> selects the test, +HK_SEED=<n>
// the seed of $urandom, +HK_INST=<name> one instance. Closes with "HK_TEST <name> PASSED" or
// "HK_TEST <name> FAILED (<n> errors)" and exit code 0 or 1.
// Instances: the width ratios of the shipped configurations (architecture specification,
// "Configurations"): upsizers 64->256 and 128->256 (manager ports M7, M5 of
// smartnic-main), 256->512 (DDR subordinate ports), downsizers 512->256 (manager port M6),
// 256->64 (subordinate port S7), 64->32 (bringup-min subordinate port S2, its ID, address and
// user widths and MAX_OUT), and the ratio 16 both ways (32->512, 512->32).
`timescale 1ns / 1ps

module hk_wconv_tb_top;
  import hk_wconv_pkg::*;

  logic clk;
  logic rst_n;

  initial begin : p_clk
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin : p_rst
    rst_n = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
  end

  hk_wconv_tb_inst #(
      .NAME    ("up64_256"),
      .IDX     (0),
      .IS_UP   (1),
      .S_DATA_W(64),
      .M_DATA_W(256)
  ) u_up64_256 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("up128_256"),
      .IDX     (1),
      .IS_UP   (1),
      .S_DATA_W(128),
      .M_DATA_W(256)
  ) u_up128_256 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("up256_512"),
      .IDX     (2),
      .IS_UP   (1),
      .S_DATA_W(256),
      .M_DATA_W(512)
  ) u_up256_512 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("up32_512"),
      .IDX     (3),
      .IS_UP   (1),
      .S_DATA_W(32),
      .M_DATA_W(512)
  ) u_up32_512 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("dn512_256"),
      .IDX     (4),
      .IS_UP   (0),
      .S_DATA_W(512),
      .M_DATA_W(256)
  ) u_dn512_256 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("dn256_64"),
      .IDX     (5),
      .IS_UP   (0),
      .S_DATA_W(256),
      .M_DATA_W(64)
  ) u_dn256_64 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("dn64_32"),
      .IDX     (6),
      .IS_UP   (0),
      .ID_W    (4),
      .ADDR_W  (32),
      .USER_W  (2),
      .S_DATA_W(64),
      .M_DATA_W(32),
      .MAX_OUT (8)
  ) u_dn64_32 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hk_wconv_tb_inst #(
      .NAME    ("dn512_32"),
      .IDX     (7),
      .IS_UP   (0),
      .S_DATA_W(512),
      .M_DATA_W(32)
  ) u_dn512_32 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  initial begin : p_test
    string test_name;
    int unsigned seed;
    hk_wconv_test_base t;
    hk_wconv_test_rand t_rand;
    hk_wconv_test_rate t_rate;
    hk_wconv_test_directed t_directed;
    if (!$value$plusargs("HK_TEST=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("HK_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;  // the instances register their tables at time 0
    case (test_name)
      "rand": begin
        t_rand = new();
        t = t_rand;
      end
      "rate": begin
        t_rate = new();
        t = t_rate;
      end
      "directed": begin
        t_directed = new();
        t = t_directed;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("HK_TEST %s seed %0d", test_name, seed);
    t.run();
    if (t.n_errors == 0) begin
      $display("HK_TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("HK_TEST %s FAILED (%0d errors)", test_name, t.n_errors);
      $fatal(1, "test failed");
    end
  end
endmodule
