// Hickory-AXI testbench: APB4 port (AMBA APB protocol specification, APB4), 12-bit address,
// 32-bit data. Clocking block cb is the requester's (hk_apb_master): inputs sampled in the step
// before the rising edge of pclk; the requester drives its outputs directly after the edge.
// mon_cb only samples.
interface hk_apb_if (
    input logic pclk,
    input logic presetn
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking cb @(posedge pclk);
    default input #1step output #0;
    input presetn;
    input pready, prdata, pslverr;
  endclocking

  clocking mon_cb @(posedge pclk);
    default input #1step;
    input presetn, psel, penable, pwrite, paddr, pwdata, pstrb, pprot, pready, prdata, pslverr;
  endclocking
endinterface
