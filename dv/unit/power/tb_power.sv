module tb_power;

  import elk_pkg::*;

  localparam int unsigned ANSWER_BOUND = 64;  // cycles from a request to accept or deny
  localparam int unsigned WATCHDOG = 100_000;
  localparam int unsigned SCENARIOS = 60;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                            qreqn;
  logic                            qacceptn;
  logic                            qdeny;
  logic                            qactive;
  elk_idle_t                       idle;
  logic                            cmd_valid;
  logic                            psel;
  logic                            cmt_valid;
  logic      [NUM_LANE_GROUPS-1:0] lane_req;
  logic      [NUM_LANE_GROUPS-1:0] lane_en;
  logic      [               31:0] ret_idle;
  logic      [               15:0] ret_wake;
  logic      [      NUM_BANKS-1:0] ret_req;
  logic                            issue_hold;
  logic                            quiesce;

  elk_power dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .qreqn_i       (qreqn),
      .qacceptn_o    (qacceptn),
      .qdeny_o       (qdeny),
      .qactive_o     (qactive),
      .idle_i        (idle),
      .cmd_valid_i   (cmd_valid),
      .psel_i        (psel),
      .cmt_valid_i   (cmt_valid),
      .lane_grp_req_i(lane_req),
      .lane_grp_en_o (lane_en),
      .ret_idle_i    (ret_idle),
      .ret_wake_i    (ret_wake),
      .ret_req_o     (ret_req),
      .issue_hold_o  (issue_hold),
      .quiesce_o     (quiesce)
  );

  int errors = 0;
  int cycle = 0;
  int accepts = 0;
  int denials = 0;
  int slowest_accept = 0;
  int slowest_deny = 0;
  int wake_checks = 0;
  int apb_checks = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // CYCLE CHECKS
  logic                       prev_qreqn;
  logic                       prev_qacceptn;
  logic                       prev_qdeny;
  logic [NUM_LANE_GROUPS-1:0] prev_lane_req;
  logic                       prev_busy;
  logic                       prev_ret;
  bit                         prev_valid = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_power: watchdog");
        $fatal(1, "watchdog");
      end
      if ($isunknown({qacceptn, qdeny, qactive, ret_req, quiesce, lane_en})) begin
        fail("unknown output");
      end
      if (!qacceptn && qdeny) fail("accept and deny together");
      if (!qacceptn && (ret_req != '1 || !quiesce)) fail("stopped without retention or quiesce");
      if (prev_valid) begin
        // Device side of the Q-channel handshake.
        if (prev_qacceptn && !qacceptn && (prev_qreqn || prev_qdeny)) fail("illegal accept");
        if (!prev_qacceptn && qacceptn && !prev_qreqn) fail("accept released before qreqn rose");
        if (!prev_qdeny && qdeny && (prev_qreqn || !prev_qacceptn)) fail("illegal deny");
        if (prev_qdeny && !qdeny && !prev_qreqn) fail("deny released before qreqn rose");
        // The offer itself reaches qactive without a clock edge.
        if (qactive !== (prev_busy || cmd_valid || psel))
          fail($sformatf("qactive %b, want %b", qactive, prev_busy || cmd_valid || psel));
        if (ret_req != '0 && !issue_hold) fail("issue not held during retention");
        if (!prev_ret && lane_en !== prev_lane_req) fail("lane enables not registered requests");
        if (prev_ret && lane_en != '0) fail("lane enabled during retention");
      end
      prev_valid <= 1'b1;
      prev_qreqn <= qreqn;
      prev_qacceptn <= qacceptn;
      prev_qdeny <= qdeny;
      prev_lane_req <= lane_req;
      prev_ret <= ret_req != '0;
      prev_busy     <= !(idle.cmdq_empty && idle.rob_empty && idle.iq_empty && idle.reads_idle
                         && idle.stores_idle) || cmd_valid || psel;
    end
  end

  // STIMULUS
  task automatic set_idle(bit busy_core, bit stores_idle);
    idle.cmdq_empty  <= !busy_core || $urandom_range(1);
    idle.rob_empty   <= !busy_core;
    idle.iq_empty    <= !busy_core || $urandom_range(1);
    idle.reads_idle  <= !busy_core || $urandom_range(1);
    idle.stores_idle <= stores_idle;
  endtask

  // Request quiescence at a random point inside the cycle, as the SoC controller is on its
  // own clock, and return the cycles to the answer.
  task automatic request(output bit accepted, output int cycles);
    int start;
    #($urandom_range(1, 9));
    qreqn = 1'b0;
    start = cycle;
    while (qacceptn && !qdeny) begin
      @(posedge clk);
      if (cycle - start > 200) begin
        fail("no answer to a request");
        break;
      end
    end
    cycles   = cycle - start;
    accepted = !qacceptn;
  endtask

  task automatic release_request();
    int start;
    repeat ($urandom_range(0, 20)) @(posedge clk);
    #($urandom_range(1, 9));
    qreqn = 1'b1;
    start = cycle;
    while (!qacceptn || qdeny) begin
      @(posedge clk);
      if (cycle - start > 10) begin
        fail("no exit after qreqn rose");
        break;
      end
    end
  endtask

  // One Q-channel request with the block idle or busy, and the store side draining after
  // store_delay cycles of quiescence (or never, for a negative delay).
  task automatic scenario(bit busy_core, bit offer_cmd, int store_delay);
    bit accepted;
    int cycles;
    set_idle(busy_core, store_delay == 0);
    cmd_valid <= offer_cmd;
    repeat (3) @(posedge clk);
    fork
      if (store_delay > 0) begin
        wait (quiesce);
        repeat (store_delay) @(posedge clk);
        idle.stores_idle <= 1'b1;
      end
    join_none
    request(accepted, cycles);
    disable fork;
    if (cycles > ANSWER_BOUND) fail($sformatf("answer after %0d cycles", cycles));
    if (accepted) slowest_accept = (cycles > slowest_accept) ? cycles : slowest_accept;
    else slowest_deny = (cycles > slowest_deny) ? cycles : slowest_deny;
    if (accepted) begin
      accepts++;
      if (busy_core || offer_cmd) fail("accepted with work outstanding");
      if (store_delay < 0) fail("accepted with stores outstanding");
      repeat ($urandom_range(
          1, 30
      )) begin
        @(posedge clk);
        if (qacceptn) fail("left quiescence while qreqn low");
      end
    end else begin
      denials++;
      if (!busy_core && !offer_cmd && store_delay >= 0 && store_delay <= 40) begin
        fail($sformatf("denied an idle block (store delay %0d)", store_delay));
      end
    end
    release_request();
    @(posedge clk);
    if (quiesce && qreqn) fail("quiesce held after exit");
    cmd_valid <= 1'b0;
    set_idle(1'b1, 1'b1);
    repeat (5) @(posedge clk);
  endtask

  // Idle retention after ret_idle cycles without work, and its release on a command.
  task automatic retention(int limit);
    int start;
    int first_ret;
    // One cycle of work restarts the idle count.
    ret_idle  <= limit;
    cmd_valid <= 1'b1;
    set_idle(1'b0, 1'b1);
    @(posedge clk);
    cmd_valid <= 1'b0;
    @(posedge clk);
    start     = cycle;
    first_ret = -1;
    repeat (limit + 20) begin
      @(posedge clk);
      if (first_ret < 0 && ret_req == '1) first_ret = cycle - start;
      if (ret_req != '0 && ret_req != '1) fail("retention not on every bank");
    end
    if (limit == 0 && first_ret >= 0) fail("retention requested with RET_IDLE zero");
    if (limit != 0 && (first_ret < limit || first_ret > limit + 2)) begin
      fail($sformatf("retention after %0d idle cycles, limit %0d", first_ret, limit));
    end
    if (limit != 0) begin
      // Issue stays held for exactly RET_WAKE cycles once every bank has left retention.
      fork
        begin
          int held = 0;
          int wake = ret_wake;
          do @(posedge clk); while (ret_req != '0);
          while (issue_hold && held <= wake) begin
            held++;
            @(posedge clk);
          end
          if (held != wake)
            fail($sformatf("issue held %0d cycles after retention, RET_WAKE %0d", held, wake));
        end
      join_none
      cmd_valid <= 1'b1;
      lane_req  <= '1;
      @(posedge clk);
      @(posedge clk);
      @(posedge clk);
      if (ret_req != '0) fail("retention held with a command offered");
      cmd_valid <= 1'b0;
      set_idle(1'b1, 1'b1);
      lane_req <= '0;
      wake_checks++;
    end
    ret_idle <= 32'd0;
    repeat (3) @(posedge clk);
    wait fork;
  endtask

  // An APB transfer against a request: PSEL high when the request arrives or while the block
  // drains denies, and PSEL after the accept only raises qactive.
  task automatic apb_request(int phase);
    bit accepted;
    int cycles;
    set_idle(1'b0, phase != 1);
    repeat (3) @(posedge clk);
    if (phase == 0) psel <= 1'b1;
    fork
      if (phase == 1) begin
        wait (quiesce);
        repeat ($urandom_range(0, 5)) @(posedge clk);
        psel <= 1'b1;
      end
    join_none
    request(accepted, cycles);
    disable fork;
    if (cycles > ANSWER_BOUND) fail($sformatf("answer after %0d cycles", cycles));
    if (phase < 2 && accepted) fail($sformatf("accepted with an APB transfer in phase %0d", phase));
    if (phase == 2 && !accepted) fail("idle block denied with no APB transfer");
    if (accepted) accepts++;
    else denials++;
    if (phase == 2) begin
      repeat ($urandom_range(1, 10)) @(posedge clk);
      #1 psel = 1'b1;
      #1 if (qactive !== 1'b1) fail("qactive low in the cycle PSEL rose after the accept");
      repeat (5) begin
        @(posedge clk);
        if (qacceptn) fail("left quiescence on PSEL while qreqn low");
      end
    end
    psel <= 1'b0;
    idle.stores_idle <= 1'b1;
    release_request();
    set_idle(1'b1, 1'b1);
    apb_checks++;
    repeat (5) @(posedge clk);
  endtask

  // Reset while quiescing, with the controller reset too, then a request in the first cycle
  // after the reset ends.
  task automatic reset_while_draining();
    bit accepted;
    int cycles;
    set_idle(1'b0, 1'b0);
    lane_req <= '1;
    repeat (3) @(posedge clk);
    #($urandom_range(1, 9));
    qreqn = 1'b0;
    wait (quiesce);
    repeat ($urandom_range(1, 10)) @(posedge clk);
    #1;
    rst_n = 1'b0;
    qreqn = 1'b1;
    #1;
    if (!qacceptn || qdeny || quiesce || ret_req != '0 || lane_en != '0 || qactive) begin
      fail("outputs not at their reset values");
    end
    repeat ($urandom_range(1, 3)) @(posedge clk);
    rst_n    <= 1'b1;
    lane_req <= '0;
    set_idle(1'b0, 1'b1);
    @(posedge clk);
    request(accepted, cycles);
    if (!accepted) fail("idle block denied right after reset");
    if (cycles > ANSWER_BOUND) fail($sformatf("answer after %0d cycles", cycles));
    accepts++;
    release_request();
    set_idle(1'b1, 1'b1);
    repeat (5) @(posedge clk);
  endtask

  // Lane enables follow the requests one cycle later.
  task automatic lanes();
    set_idle(1'b1, 1'b1);
    repeat (200) begin
      lane_req  <= NUM_LANE_GROUPS'($urandom);
      cmt_valid <= $urandom_range(1);
      @(posedge clk);
    end
    lane_req  <= '0;
    cmt_valid <= 1'b0;
    repeat (17) @(posedge clk);
    if (lane_en != '0) fail("lane enables still high 16 cycles after the last request");
  endtask

  initial begin
    qreqn     = 1'b1;
    idle      = '1;
    cmd_valid = 1'b0;
    psel      = 1'b0;
    cmt_valid = 1'b0;
    lane_req  = '0;
    ret_idle  = 32'd0;
    ret_wake  = 16'd0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Directed cases first: accept, deny for work, deny for a command, deny for stores.
    scenario(1'b0, 1'b0, 0);
    scenario(1'b0, 1'b0, 10);
    scenario(1'b1, 1'b0, 0);
    scenario(1'b0, 1'b1, 0);
    scenario(1'b0, 1'b0, -1);
    lanes();
    retention(0);
    retention(1);
    ret_wake = 16'd24;
    retention(37);
    ret_wake = 16'd3;
    retention(5);
    for (int phase = 0; phase < 3; phase++) apb_request(phase);
    reset_while_draining();
    for (int index = 0; index < SCENARIOS; index++) begin
      unique case ($urandom_range(
          5
      ))
        0: scenario(1'b1, $urandom_range(1), $urandom_range(0, 10));
        1: scenario(1'b0, 1'b0, -1);
        2: begin
          ret_wake = 16'($urandom_range(0, 40));
          retention($urandom_range(0, 100));
        end
        3: apb_request($urandom_range(2));
        default: scenario(1'b0, 1'b0, $urandom_range(0, 40));
      endcase
    end

    $display("accepts %0d (slowest %0d cycles), denials %0d (slowest %0d cycles), cycles %0d",
             accepts, slowest_accept, denials, slowest_deny, cycle);
    $display("wake-up holds checked %0d, APB requests %0d", wake_checks, apb_checks);
    if (errors == 0 && accepts > 0 && denials > 0 && wake_checks > 0 && apb_checks >= 3)
      $display("PASS tb_power");
    else $display("FAIL tb_power: %0d errors", errors);
    $finish;
  end

endmodule
