// Hickory-AXI testbench: APB4 requester (AMBA APB protocol specification, APB4). One transfer
// at a time (callers from several processes are serialized): a setup phase of one cycle
// (PSEL), then the access phase (PENABLE) until PREADY; PSEL drops after the transfer, so
// transfers are separated by at least one idle cycle. Reads drive PSTRB = 0. A transfer waits
// for PRESETn high before it starts; one that sees PRESETn low, or no PREADY within
// timeout_cycles, ends with PSLVERR reported as 1 and read data 0.
// Outputs are driven with nonblocking assignments right after the rising edge that the clocking
// block marks (the design samples the previous values at that edge); inputs are read through the
// clocking block. Verilator 5.052 drops a clocking-block output drive that equals a stale value
// of the block under random initial state, so the outputs do not go through the block.
class hk_apb_master;
  string name;
  virtual hk_apb_if vif;
  int unsigned timeout_cycles = 1000;
  bit [2:0] prot = 3'b000;  // PPROT of every transfer
  bit last_slverr;  // PSLVERR of the last transfer (writes too)
  int unsigned n_xfer;

  protected std::semaphore lock;

  function new(string inst_name, virtual hk_apb_if port_vif);
    name = inst_name;
    vif  = port_vif;
    if (vif == null) $fatal(1, "%s: no virtual interface", name);
    lock = new(1);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused_rdata;
    bit slverr;
    xfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
    xfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  protected task xfer(bit wr, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                      output bit [31:0] rdata, output bit slverr);
    int unsigned n;
    lock.get(1);
    rdata  = '0;
    slverr = 1'b1;
    @(vif.cb);
    while (!vif.presetn) @(vif.cb);
    // Setup phase.
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= wr;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= strb;
    vif.pprot <= prot;
    @(vif.cb);
    // Access phase until PREADY.
    vif.penable <= 1'b1;
    n = 0;
    forever begin
      @(vif.cb);
      if (!vif.cb.presetn || !vif.presetn) begin
        $warning("%s: reset during the transfer to 0x%0h", name, addr);
        break;
      end
      if (vif.cb.pready) begin
        slverr = vif.cb.pslverr;
        if (!wr) rdata = vif.cb.prdata;
        break;
      end
      n++;
      if (n >= timeout_cycles) begin
        $error("%s: no PREADY within %0d cycles at 0x%0h", name, timeout_cycles, addr);
        break;
      end
    end
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    last_slverr = slverr;
    n_xfer++;
    lock.put(1);
  endtask
endclass
