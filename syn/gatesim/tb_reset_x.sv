module tb_reset_x;
  import elk_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 3;  // reset synchronizer and output registers
  localparam int unsigned RUN_CYCLES = 32;

  logic clk = 1'b0;
  logic rst_n;

  // COMMAND AND APB
  logic                  cmd_valid;
  logic [CTX_W-1:0]      cmd_ctx;
  logic [63:0]           cmd_word;
  logic [NUM_CTX-1:0]    cmd_ready;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;

  // AXI
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [ADDR_W-1:0]     araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [ADDR_W-1:0]     awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic [3:0]            awqos;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;

  // POWER
  logic                  irq;
  logic                  qreqn;
  logic                  qacceptn;
  logic                  qdeny;
  logic                  qactive;
  logic [NUM_BANKS-1:0]  ret_req;

  elk_vpu dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cmd_valid_i     (cmd_valid),
    .cmd_ctx_i       (cmd_ctx),
    .cmd_word_i      (cmd_word),
    .cmd_ready_o     (cmd_ready),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_arlock_o  (arlock),
    .m_axi_arcache_o (arcache),
    .m_axi_arprot_o  (arprot),
    .m_axi_arqos_o   (arqos),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awlock_o  (awlock),
    .m_axi_awcache_o (awcache),
    .m_axi_awprot_o  (awprot),
    .m_axi_awqos_o   (awqos),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (bvalid),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     (bid),
    .m_axi_bresp_i   (bresp),
    .irq_o           (irq),
    .qreqn_i         (qreqn),
    .qacceptn_o      (qacceptn),
    .qdeny_o         (qdeny),
    .qactive_o       (qactive),
    .ret_req_o       (ret_req)
  );

  always #5 clk = ~clk;

  // IDLE INPUTS
  // Valids and selects are low and the Q-channel is not requested. Payloads stay unknown, so
  // that a control output that depends on one shows up as unknown.
  initial begin
    rst_n     = 1'b0;
    cmd_valid = 1'b0;
    cmd_ctx   = 'x;
    cmd_word  = 'x;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 'x;
    paddr     = 'x;
    pwdata    = 'x;
    pstrb     = 'x;
    pprot     = 'x;
    arready   = 1'b1;
    rvalid    = 1'b0;
    rid       = 'x;
    rdata     = 'x;
    rresp     = 'x;
    rlast     = 'x;
    awready   = 1'b1;
    wready    = 1'b1;
    bvalid    = 1'b0;
    bid       = 'x;
    bresp     = 'x;
    qreqn     = 1'b1;
  end

  // CONTROL OUTPUTS
  logic [NUM_CTX+NUM_BANKS+9:0] control;

  assign control = {
    cmd_ready, pready, arvalid, rready, awvalid, wvalid, bready,
    irq, qacceptn, qdeny, qactive, ret_req
  };

  function automatic void check_known(string phase, int cycle);
    if ($isunknown(control)) begin
      $display("FAIL %s cycle %0d: cmd_ready %b pready %b arvalid %b rready %b awvalid %b wvalid %b",
               phase, cycle, cmd_ready, pready, arvalid, rready, awvalid, wvalid);
      $display("FAIL %s cycle %0d: bready %b irq %b qacceptn %b qdeny %b qactive %b ret_req %b",
               phase, cycle, bready, irq, qacceptn, qdeny, qactive, ret_req);
      $error("control output unknown");
      $finish;
    end
  endfunction

  // SEQUENCE
  initial begin
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= SETTLE_CYCLES) begin
        check_known("in reset", cycle);
      end
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end
    $display("PASS every control output known from cycle %0d of reset on", SETTLE_CYCLES);
    $finish;
  end

endmodule
