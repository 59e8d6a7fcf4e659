// Hickory-AXI register description: the debug AXI manager at 0x3400 (Hickory-AXI registers,
// "Debug manager registers"; the debug manager page). Part of hk_regs.rdl.

regfile hk_dbg_rf #(longint DATA_W = 256, longint ADDR_W = 40) {
  name = "DBG";
  desc = "Debug AXI manager: one transfer of up to 16 beats at the fabric width, driven from registers.";

  reg {
    name = "DBG_ADDR_LO";
    desc = "Start address bits [31:0] (AxADDR). Writes while BUSY or DRAIN are ignored (PSLVERR).";
    field { sw = rw; hw = r; } ADDR[31:0] = 0;
  } DBG_ADDR_LO @ 0x000;

  reg {
    name = "DBG_ADDR_HI";
    desc = "Start address bits [ADDR_W-1:32]; with ADDR_W = 32 one bit that is stored and not used. Writes while BUSY or DRAIN are ignored (PSLVERR).";
    field { sw = rw; hw = r; } ADDR[((ADDR_W > 32) ? (ADDR_W - 32) : 1) - 1:0] = 0;
  } DBG_ADDR_HI @ 0x004;

  reg {
    name = "DBG_CFG";
    desc = "Transfer attributes. Writes while BUSY or DRAIN are ignored (PSLVERR).";
    default sw = rw;
    default hw = r;
    field { desc = "AxLEN: beats minus 1 (1 to 16 beats)"; } LEN[3:0] = 0;
    field { desc = "AxSIZE: bytes per beat = 2**SIZE, at most DATA_W/8"; } SIZE[6:4] = 0;
    field { desc = "AxBURST: 0 FIXED, 1 INCR, 2 WRAP"; } BURST[9:8] = 1;
    field { desc = "1 = write (AW, W, B), 0 = read (AR, R)"; } WRITE[12:12] = 0;
    field { desc = "AxPROT; bit 1 (non-secure) is forced to 1 by a non-secure START write (PPROT[1] = 1)"; } PROT[18:16] = 0;
    field { desc = "AxQOS"; } QOS[23:20] = 0;
    field { desc = "AxCACHE"; } CACHE[27:24] = 0;
  } DBG_CFG @ 0x008;

  reg {
    name = "DBG_CMD";
    desc = "A write with bit 0 = 1 starts the transfer of DBG_ADDR and DBG_CFG; bit 1 = 1 aborts the transfer in progress (it completes with ABORTED); reads 0.";
    field { sw = w; hw = r; singlepulse; } START[0:0] = 0;
    field { sw = w; hw = r; singlepulse; } ABORT[1:1] = 0;
  } DBG_CMD @ 0x00C;

  reg {
    name = "DBG_STATUS";
    field { sw = r; hw = w; desc = "a transfer is in progress"; } BUSY[0:0] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a transfer completed (B, or the last R beat)"; }
        DONE[1:1] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a start while BUSY was refused"; }
        REFUSED[2:2] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a start with illegal attributes was refused (nothing issued)"; }
        BAD_PROG[3:3] = 0;
    field { sw = r; hw = w; desc = "response of the last transfer: BRESP, or the first RRESP that is not OKAY"; }
        RESP[5:4] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a transfer ended with SLVERR or DECERR"; }
        RESP_ERR[6:6] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a transfer ended after an ABORT (its completion or time-out)"; }
        ABORTED[7:7] = 0;
    field { sw = r; hw = w; desc = "R beats received by the last read"; } RBEATS[12:8] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "a transfer timed out and was abandoned"; }
        TIMEOUT[13:13] = 0;
    field { sw = r; hw = w; desc = "an abandoned transfer still owes handshakes or responses; START is refused"; }
        DRAIN[14:14] = 0;
    field { sw = r; hw = w; desc = "the last accepted START was a non-secure write: AxPROT[1] forced to 1"; }
        NONSEC[15:15] = 0;
  } DBG_STATUS @ 0x010;

  reg {
    name = "DBG_TIMEOUT";
    desc = "Cycle limit of a transfer from its start, 0 = none; on expiry the transfer is abandoned (TIMEOUT, DRAIN). Writes while BUSY or DRAIN are ignored (PSLVERR).";
    field { sw = rw; hw = r; } LIMIT[31:0] = 0;
  } DBG_TIMEOUT @ 0x014;

  reg {
    name = "DBG_WBUF";
    desc = "Write data: word w holds bits [32 (w mod (DATA_W/32)) +: 32] of beat w / (DATA_W/32). Writes while BUSY or DRAIN are ignored (PSLVERR).";
    field { sw = rw; hw = r; } DATA[31:0] = 0;
  } DBG_WBUF[16 * DATA_W / 32] @ 0x400 += 4;

  reg {
    name = "DBG_RBUF";
    desc = "Read data as received: word w holds bits [32 (w mod (DATA_W/32)) +: 32] of beat w / (DATA_W/32).";
    field { sw = r; hw = w; } DATA[31:0] = 0;
  } DBG_RBUF[16 * DATA_W / 32] @ 0x800 += 4;
};
