`include "elk_assert.svh"

module tb_elk;
  import elk_pkg::*;
  import elk_tb_pkg::*;

  logic clk;
  elk_tb_if tb_if (.clk(clk));

  elk_vpu dut (
      .clk_i          (clk),
      .rst_ni         (tb_if.rst_n),
      .cmd_valid_i    (tb_if.cmd_valid),
      .cmd_ctx_i      (tb_if.cmd_ctx),
      .cmd_word_i     (tb_if.cmd_word),
      .cmd_ready_o    (tb_if.cmd_ready),
      .psel_i         (tb_if.psel),
      .penable_i      (tb_if.penable),
      .pwrite_i       (tb_if.pwrite),
      .paddr_i        (tb_if.paddr),
      .pwdata_i       (tb_if.pwdata),
      .pstrb_i        (tb_if.pstrb),
      .pprot_i        (tb_if.pprot),
      .prdata_o       (tb_if.prdata),
      .pready_o       (tb_if.pready),
      .pslverr_o      (tb_if.pslverr),
      .m_axi_arvalid_o(tb_if.arvalid),
      .m_axi_arready_i(tb_if.arready),
      .m_axi_arid_o   (tb_if.arid),
      .m_axi_araddr_o (tb_if.araddr),
      .m_axi_arlen_o  (tb_if.arlen),
      .m_axi_arsize_o (tb_if.arsize),
      .m_axi_arburst_o(tb_if.arburst),
      .m_axi_arlock_o (tb_if.arlock),
      .m_axi_arcache_o(tb_if.arcache),
      .m_axi_arprot_o (tb_if.arprot),
      .m_axi_arqos_o  (tb_if.arqos),
      .m_axi_rvalid_i (tb_if.rvalid),
      .m_axi_rready_o (tb_if.rready),
      .m_axi_rid_i    (tb_if.rid),
      .m_axi_rdata_i  (tb_if.rdata),
      .m_axi_rresp_i  (tb_if.rresp),
      .m_axi_rlast_i  (tb_if.rlast),
      .m_axi_awvalid_o(tb_if.awvalid),
      .m_axi_awready_i(tb_if.awready),
      .m_axi_awid_o   (tb_if.awid),
      .m_axi_awaddr_o (tb_if.awaddr),
      .m_axi_awlen_o  (tb_if.awlen),
      .m_axi_awsize_o (tb_if.awsize),
      .m_axi_awburst_o(tb_if.awburst),
      .m_axi_awlock_o (tb_if.awlock),
      .m_axi_awcache_o(tb_if.awcache),
      .m_axi_awprot_o (tb_if.awprot),
      .m_axi_awqos_o  (tb_if.awqos),
      .m_axi_wvalid_o (tb_if.wvalid),
      .m_axi_wready_i (tb_if.wready),
      .m_axi_wdata_o  (tb_if.wdata),
      .m_axi_wstrb_o  (tb_if.wstrb),
      .m_axi_wlast_o  (tb_if.wlast),
      .m_axi_bvalid_i (tb_if.bvalid),
      .m_axi_bready_o (tb_if.bready),
      .m_axi_bid_i    (tb_if.bid),
      .m_axi_bresp_i  (tb_if.bresp),
      .irq_o          (tb_if.irq),
      .qreqn_i        (tb_if.qreqn),
      .qacceptn_o     (tb_if.qacceptn),
      .qdeny_o        (tb_if.qdeny),
      .qactive_o      (tb_if.qactive),
      .ret_req_o      (tb_if.ret_req)
  );

  // MONITOR TAPS
  bind elk_vrf elk_tb_vrf_tap vrf_tap (.*);
  bind elk_commit elk_tb_commit_tap commit_tap (.*);
  bind elk_gather elk_tb_gather_tap gather_tap (.*);
`ifndef ELK_NETLIST
  bind elk_preg_free_list elk_tb_free_tap free_tap (.*);
`endif
  // REGISTER-FILE PROBE
  // A netlist has no hierarchy to probe or force, so these stay out of its simulation.
  elk_tb_vrf_if vrf_if (.clk(clk));
`ifndef ELK_NETLIST
  assign vrf_if.kv_valid    = dut.u_vrf.mkv_valid_i;
  assign vrf_if.kv_gnt      = dut.u_vrf.mkv_gnt_o;
  assign vrf_if.kv_addr     = dut.u_vrf.mkv_addr_i;
  assign vrf_if.drain_valid = dut.u_vrf.gw_valid_i;
  assign vrf_if.drain       = dut.u_vrf.gw_i;
`endif

  // MAC ARRAY STEPS
`ifndef ELK_NETLIST
  bind elk_mac elk_tb_mac_tap mac_tap (.*);
`endif

  // CLOCK
  // Time units are left to the simulator, since the packages of the design set none.
  // The clock stays low while clk_stop is high.
  initial clk = 1'b0;
  initial tb_if.clk_stop = 1'b0;
  always #5 clk = tb_if.clk_stop ? 1'b0 : ~clk;

  // LANE-CLOCK TARGET
  bind elk_power elk_tb_lane_mon u_lane_mon (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmt_valid_i  (cmt_valid_i),
      .idle_i       (idle_i),
      .lane_grp_en_i(lane_grp_en_o)
  );

  // COUNTER PRESET
  // A counter near a carry into its high word lets a test see the high-word latch at work.
  initial tb_if.cycles_load = 1'b0;
`ifndef ELK_NETLIST
  always @(posedge tb_if.cycles_load) begin
    force dut.u_frontend.u_counters.g_slot[0].g_counter.count_q = tb_if.cycles_preset;
    #1 release dut.u_frontend.u_counters.g_slot[0].g_counter.count_q;
  end
`endif

  // REGISTER-FILE RETENTION, AS THE SOC APPLIES IT
  // A bank is held from the edge after its retention request rises until ram_wake cycles after
  // the request falls. Its RAM model reads and writes X in that time.
  initial tb_if.ram_wake = 0;
  initial tb_if.ram_early = 0;

`ifndef ELK_NETLIST
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_retention
    int unsigned waking = 0;
    always @(posedge clk) begin
      if (tb_if.ret_req[bank] === 1'b1) waking = tb_if.ram_wake;
      else if (waking != 0) waking--;
      dut.u_vrf.g_bank[bank].u_ram.asleep <= (tb_if.ret_req[bank] === 1'b1) || waking != 0;
      if (dut.u_vrf.g_bank[bank].u_ram.asleep &&
          (dut.u_vrf.g_bank[bank].u_ram.re_i || dut.u_vrf.g_bank[bank].u_ram.we_i)) begin
        tb_if.ram_early++;
        if (tb_if.ram_early <= 4)
          $display("FAIL register-file bank %0d accessed in retention or wake-up at cycle %0d",
                   bank, cycles);
      end
    end
  end
`endif

  // PORT ASSERTIONS
  wire rst_n = tb_if.rst_n;

  `ELK_ASSERT_HS(ar_stable, tb_if.arvalid, tb_if.arready, {
                 tb_if.arid, tb_if.araddr, tb_if.arlen, tb_if.arsize, tb_if.arburst}, clk, rst_n)
  `ELK_ASSERT_HS(aw_stable, tb_if.awvalid, tb_if.awready, {
                 tb_if.awid, tb_if.awaddr, tb_if.awlen, tb_if.awsize, tb_if.awburst}, clk, rst_n)
  `ELK_ASSERT_HS(w_stable, tb_if.wvalid, tb_if.wready, {tb_if.wdata, tb_if.wstrb, tb_if.wlast},
                 clk, rst_n)
  `ELK_ASSERT_HS(r_stable, tb_if.rvalid, tb_if.rready, {tb_if.rid, tb_if.rdata, tb_if.rresp,
                                                        tb_if.rlast}, clk, rst_n)
  `ELK_ASSERT_HS(b_stable, tb_if.bvalid, tb_if.bready, {tb_if.bid, tb_if.bresp}, clk, rst_n)

  `ELK_ASSERT_KNOWN(controls_known, {tb_if.cmd_ready, tb_if.pready, tb_if.arvalid, tb_if.rready,
                                     tb_if.awvalid, tb_if.wvalid, tb_if.bready, tb_if.irq,
                                     tb_if.qacceptn, tb_if.qdeny, tb_if.qactive, tb_if.ret_req},
                    clk, rst_n)
  `ELK_ASSERT(ar_known, tb_if.arvalid |-> !$isunknown({tb_if.arid, tb_if.araddr, tb_if.arlen,
                                                       tb_if.arsize, tb_if.arburst, tb_if.arlock,
                                                       tb_if.arcache, tb_if.arprot, tb_if.arqos}),
              clk, rst_n)
  `ELK_ASSERT(aw_known, tb_if.awvalid |-> !$isunknown({tb_if.awid, tb_if.awaddr, tb_if.awlen,
                                                       tb_if.awsize, tb_if.awburst, tb_if.awlock,
                                                       tb_if.awcache, tb_if.awprot, tb_if.awqos}),
              clk, rst_n)
  `ELK_ASSERT(
      ar_attributes,
      tb_if.arvalid |-> tb_if.arlock == 1'b0 && tb_if.arcache == 4'b0011 && tb_if.arprot == 3'b000,
      clk, rst_n)
  `ELK_ASSERT(
      aw_attributes,
      tb_if.awvalid |-> tb_if.awlock == 1'b0 && tb_if.awcache == 4'b0011 && tb_if.awprot == 3'b000,
      clk, rst_n)
  `ELK_ASSERT(walk_qos, tb_if.arvalid && 32'(tb_if.arid) >= NUM_TAGS |-> tb_if.arqos == 4'd15, clk,
              rst_n)
  `ELK_ASSERT(data_qos,
              tb_if.arvalid && 32'(tb_if.arid) < NUM_TAGS |-> 32'(tb_if.arqos) < NUM_CLASSES, clk,
              rst_n)

  // RREADY and BREADY stay high from the third edge after reset is released.
  // The edge count is reset asynchronously while the checks sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  int unsigned out_of_reset;
  always @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) out_of_reset <= 0;
    else if (out_of_reset < 3) out_of_reset <= out_of_reset + 1;
  end
  `ELK_ASSERT(ready_after_reset, out_of_reset >= 3 |-> tb_if.rready && tb_if.bready, clk, rst_n)
  `ELK_ASSERT(w_known, tb_if.wvalid |-> !$isunknown({tb_if.wstrb, tb_if.wlast}), clk, rst_n)
  `ELK_ASSERT(apb_known, tb_if.psel && tb_if.penable && tb_if.pready |-> !$isunknown
                         ({tb_if.prdata, tb_if.pslverr}), clk, rst_n)
  `ELK_ASSERT(apb_ready_in_access, tb_if.pready |-> tb_if.psel && tb_if.penable, clk, rst_n)
  `ELK_COVER(
      r_interleaved,
      tb_if.rvalid && tb_if.rready && !tb_if.rlast ##1 tb_if.rvalid && tb_if.rready && tb_if.rid != $past
      (tb_if.rid), clk, rst_n)

  // No ready and no valid while rst_ni is low.
  // The first edge of the run is not checked. From a random start state the internal reset can
  // start asserted with no falling edge, and its flops then clear only at that edge.
  int port_errors;
  bit past_first_edge;
  always @(posedge clk) begin
    past_first_edge <= 1'b1;
    if (!tb_if.rst_n && past_first_edge && ({tb_if.cmd_ready, tb_if.pready, tb_if.rready, tb_if.bready, tb_if.arvalid,
                          tb_if.awvalid, tb_if.wvalid, tb_if.irq, tb_if.qactive, tb_if.qdeny,
                          tb_if.ret_req} !== '0 || tb_if.qacceptn !== 1'b1)) begin
      port_errors <= port_errors + 1;
      $error(
          "output active in reset: cmd_ready %b pready %b rready %b bready %b arvalid %b awvalid %b wvalid %b irq %b qactive %b qdeny %b ret_req %b qacceptn %b",
          tb_if.cmd_ready, tb_if.pready, tb_if.rready, tb_if.bready, tb_if.arvalid, tb_if.awvalid,
          tb_if.wvalid, tb_if.irq, tb_if.qactive, tb_if.qdeny, tb_if.ret_req, tb_if.qacceptn);
    end
  end

  // WATCHDOG
  string test_name;
  longint unsigned stall_limit = 30000;
  longint unsigned cycle_limit = 4000000;
  longint unsigned stalled;
  longint unsigned cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (tb_if.progress() || !tb_if.rst_n) stalled <= 0;
    else stalled <= stalled + 1;
    if (stalled > stall_limit) begin
      $display("FAIL %s (watchdog: no handshake for %0d cycles at cycle %0d)", test_name, stalled,
               cycles);
      $fatal(1, "watchdog");
    end
    if (cycles > cycle_limit) begin
      $display("FAIL %s (watchdog: cycle bound %0d reached)", test_name, cycle_limit);
      $fatal(1, "watchdog");
    end
  end

  // TEST
  elk_env env;

  initial begin
    elk_test test;
    // Reset is released high for an instant, so that it has a falling edge under every simulator.
    tb_if.rst_n = 1'b1;
    #1 tb_if.rst_n = 1'b0;
    tb_if.qreqn = 1'b1;
    cycles = 0;
    stalled = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    env = new(tb_if);
    void'($value$plusargs("lat_min=%d", env.axi.read_latency_min));
    void'($value$plusargs("lat_max=%d", env.axi.read_latency_max));
    elk_test_streams::vrf = vrf_if;
    elk_row_monitor::vrf = vrf_if;
    elk_root_probe::vrf = vrf_if;
    test = make_test(test_name, env);
    if (test == null) begin
      $display("FAIL %s (no such test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end
    env.start();
    repeat (5) @(posedge clk);
    @(negedge clk);
    tb_if.rst_n = 1'b1;
    test.run();
    env.errors += port_errors;
    env.report(test_name);
    $finish;
  end

endmodule
