// Hickory-AXI reference model: the address map of each shipped configuration, typed from the
// architecture specification, section "Address map" (its tables of base, size and subordinate
// per rule), independently of the RTL's configuration include. Rule k maps an address to
// subordinate sub[k] when (addr & mask[k]) == base[k], with mask[k] the complement of size - 1
// within the address width. The specification's tables give no AxREGION value per rule: every
// rule here gives region 0.
// The reference model decodes with this table; test addr_map compares it with the include.
class hk_addr_map;
  localparam int unsigned MAX_RULES = 16;

  string cfg_name;
  int unsigned addr_w;
  int unsigned num_rules;
  bit [63:0] base[MAX_RULES];
  bit [63:0] size[MAX_RULES];
  bit [63:0] mask[MAX_RULES];
  int unsigned sub[MAX_RULES];
  bit [3:0] region[MAX_RULES];
  bit known;  // the configuration name is one of the shipped ones

  function new(string cfg_name);
    this.cfg_name = cfg_name;
    num_rules = 0;
    known = 1'b1;
    case (cfg_name)
      "bringup_min": begin
        addr_w = 32;
        add(64'h0000_0000, 64'd1 << 30, 0);  // DDR, 1 GiB
        add(64'h4000_0000, 64'd1 << 28, 1);  // packet-buffer SRAM, 256 MiB
        add(64'h8000_0000, 64'd1 << 24, 2);  // peripheral segment, 16 MiB
      end
      "smartnic_main": begin
        addr_w = 40;
        for (int unsigned k = 0; k < 4; k++) begin
          add(64'(k) * 64'h04_0000_0000, 64'd1 << 34, k);  // DDR channel k, 16 GiB
        end
        add(64'h10_0000_0000, 64'd1 << 26, 4);  // packet-buffer SRAM 0, 64 MiB
        add(64'h10_0400_0000, 64'd1 << 26, 5);  // packet-buffer SRAM 1, 64 MiB
        add(64'h20_0000_0000, 64'd1 << 36, 6);  // PCIe outbound, 64 GiB
        add(64'h30_0000_0000, 64'd1 << 28, 7);  // peripheral segment, 256 MiB
      end
      default: begin
        known  = 1'b0;
        addr_w = 32;
      end
    endcase
  endfunction

  protected function void add(bit [63:0] b, bit [63:0] sz, int unsigned s);
    bit [63:0] am;
    am = (addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 64'd1);
    base[num_rules] = b;
    size[num_rules] = sz;
    mask[num_rules] = ~(sz - 64'd1) & am;
    sub[num_rules] = s;
    region[num_rules] = 4'd0;
    num_rules++;
  endfunction
endclass
