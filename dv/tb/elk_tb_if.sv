/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface elk_tb_if
  import elk_pkg::*;
(
    input logic clk
);

  logic                  rst_n;
  logic                  clk_stop;  // the SoC stops the clock after a Q-channel accept
  int unsigned           ram_wake;  // register-file wake-up time after retention, in cycles
  int unsigned           ram_early;  // bank accesses seen in retention or wake-up
  logic [63:0]           cycles_preset;  // CNT_CYCLES is loaded with this on each rise of
  logic                  cycles_load;  // cycles_load, between two edges

  // COMMAND PORT
  logic                  cmd_valid;
  logic [     CTX_W-1:0] cmd_ctx;
  logic [          63:0] cmd_word;
  logic [   NUM_CTX-1:0] cmd_ready;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // AXI READ
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  // AXI WRITE
  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;

  // SIDEBAND
  logic                  irq;
  logic                  qreqn;
  logic                  qacceptn;
  logic                  qdeny;
  logic                  qactive;
  logic [ NUM_BANKS-1:0] ret_req;

  // Handshakes seen by the watchdog.
  function automatic bit progress();
    return (cmd_valid && cmd_ready[cmd_ctx]) || (arvalid && arready) || (rvalid && rready) ||
           (awvalid && awready) || (wvalid && wready) || (bvalid && bready);
  endfunction

endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */

// MAC KV read and gather drain of the register file, probed inside the top.
interface elk_tb_vrf_if
  import elk_pkg::*;
(
    input logic clk
);
  logic          kv_valid;
  logic          kv_gnt;
  elk_vrf_addr_t kv_addr;
  logic          drain_valid;
  elk_vrf_wr_t   drain;
endinterface
