class elk_test_qchannel extends elk_test_directed;
  bit hold_retention_check;  // set while a word is offered to a quiescent block
  int rule_errors;
  longint unsigned busy_cycles;

  function new(elk_env env);
    super.new(env, "qchannel");
  endfunction

  // qactive_o and ret_req_o against the work seen at the ports. A cycle with a word
  // offered, a valid on AR, AW or W, or a transaction outstanding is not idle.
  task watch_activity();
    int reads_open[int];
    int writes_open[int];
    int open_reads = 0;
    int open_writes = 0;
    bit busy_before = 0;
    forever begin
      bit busy;
      @(posedge env.vif.clk);
      if (!env.vif.rst_n) begin
        busy_before = 0;
        continue;
      end
      if (busy_before && env.vif.qactive !== 1'b1) begin
        rule_errors++;
        if (rule_errors <= 4) env.fail("qactive_o low in the cycle after a cycle with work");
      end
      if (busy_before && !hold_retention_check && env.vif.qacceptn === 1'b1 &&
          env.vif.ret_req !== '0) begin
        rule_errors++;
        if (rule_errors <= 4)
          env.fail($sformatf("ret_req_o %b in the cycle after a cycle with work", env.vif.ret_req));
      end
      busy = env.vif.cmd_valid || env.vif.arvalid || env.vif.awvalid || env.vif.wvalid ||
          open_reads != 0 || open_writes != 0;
      busy_cycles += busy;
      if (env.vif.arvalid && env.vif.arready) begin
        reads_open[env.vif.arid] = 1;
        open_reads++;
      end
      if (env.vif.rvalid && env.vif.rready && env.vif.rlast && reads_open.exists(env.vif.rid)) begin
        reads_open.delete(env.vif.rid);
        open_reads--;
      end
      if (env.vif.awvalid && env.vif.awready) begin
        writes_open[env.vif.awid] = writes_open.exists(env.vif.awid) ?
            writes_open[env.vif.awid] + 1 : 1;
        open_writes++;
      end
      if (env.vif.bvalid && env.vif.bready && writes_open.exists(
              env.vif.bid
          ) && writes_open[env.vif.bid] != 0) begin
        writes_open[env.vif.bid]--;
        open_writes--;
      end
      busy_before = busy;
    end
  endtask

  // Outputs as they stand after the next edge.
  task edge_after();
    @(posedge env.vif.clk);
    #1;
  endtask

  // Request, then wait for the answer. Returns 1 for an accept.
  task request(string label, output bit accepted, output int answer_edge, input bit check_readies);
    int readies_low_edge = -1;
    answer_edge = -1;
    accepted = 0;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b0;
    for (int edge_count = 1; edge_count <= 64; edge_count++) begin
      edge_after();
      if (env.vif.cmd_ready === '0 && readies_low_edge < 0) readies_low_edge = edge_count;
      if (env.vif.qacceptn === 1'b0 && env.vif.qdeny === 1'b1)
        env.fail($sformatf("%s: qacceptn_o low and qdeny_o high together", label));
      if (env.vif.qacceptn === 1'b0) begin
        accepted = 1;
        answer_edge = edge_count;
        if (env.vif.ret_req !== '1)
          env.fail($sformatf("%s: ret_req_o %b in the cycle qacceptn_o fell", label, env.vif.ret_req
                   ));
        if (log.writes_outstanding() != 0)
          env.fail($sformatf(
                   "%s: accepted with %0d writes outstanding", label, log.writes_outstanding()));
        break;
      end
      if (env.vif.qdeny === 1'b1) begin
        answer_edge = edge_count;
        break;
      end
    end
    if (answer_edge < 0)
      env.fail($sformatf("%s: no accept or deny within 64 cycles of qreqn_i falling", label));
    if (check_readies && accepted && (readies_low_edge < 0 || readies_low_edge > 3))
      env.fail($sformatf(
               "%s: command readies low only at edge %0d after the request, expected 3 at most",
               label,
               readies_low_edge
               ));
    $display("%s: %s at edge %0d, readies low at edge %0d", label, accepted ? "accept" : "deny",
             answer_edge, readies_low_edge);
  endtask

  task release_request(string label, bit accepted);
    int exit_edge = -1;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b1;
    for (int edge_count = 1; edge_count <= 8; edge_count++) begin
      edge_after();
      if (accepted ? env.vif.qacceptn === 1'b1 : env.vif.qdeny === 1'b0) begin
        exit_edge = edge_count;
        break;
      end
    end
    if (exit_edge < 0) begin
      env.fail($sformatf("%s: no exit within 8 cycles of qreqn_i rising", label));
    end else if (accepted && env.vif.cmd_ready !== '1) begin
      env.fail($sformatf("%s: cmd_ready_o %b in the cycle qacceptn_o rose", label, env.vif.cmd_ready
               ));
    end
    $display("%s: exit at edge %0d", label, exit_edge);
  endtask

  // Quiescent: readies low, a word offered is not taken, qactive_o rises, then exit.
  task idle_request();
    bit [63:0] words[$];
    bit accepted;
    int answer_edge;
    int hold = $urandom_range(80, 30);
    bit old_blind = env.cmd.blind;
    int old_withdraw = env.cmd.withdraw_pct;
    longint unsigned taken_before;
    env.start_model();
    finish();
    request("idle", accepted, answer_edge, 1);
    if (!accepted) begin
      env.fail("idle: the idle block denied");
      release_request("idle", 0);
      return;
    end

    env.cmd.blind = 1;
    env.cmd.withdraw_pct = 0;
    hold_retention_check = 1;
    taken_before = env.cmd.accepted[0];
    words.push_back(enc_cfg_vl(8, KV_BF16));
    env.issue_all(0, words);
    for (int i = 0; i < hold; i++) begin
      edge_after();
      if (env.vif.cmd_ready !== '0)
        env.fail($sformatf("idle: cmd_ready_o %b while quiescent", env.vif.cmd_ready));
      if (env.vif.qacceptn !== 1'b0 || env.vif.qdeny !== 1'b0)
        env.fail("idle: qacceptn_o or qdeny_o changed while qreqn_i is low");
    end
    if (env.cmd.accepted[0] != taken_before) env.fail("idle: a word was taken while quiescent");
    release_request("idle", 1);
    finish();
    hold_retention_check = 0;
    env.cmd.blind = old_blind;
    env.cmd.withdraw_pct = old_withdraw;
  endtask

  // A partial combining line is written out before the accept.
  task partial_line_request();
    elk_attn kernel = new(0, KV_INT8, 16);
    longint unsigned ring = kernel.region + 'hf0_0000;
    bit [63:0] words[$];
    bit [31:0] status;
    bit accepted;
    int answer_edge;
    int old_min = env.axi.write_latency_min;
    int old_max = env.axi.write_latency_max;
    kernel.build_memory(env.mem);
    prepare(kernel, 1);
    words.push_back(enc_cfg_rbase(2, ring));
    words.push_back(enc_cfg_rsize(2, 4096, 64 * $urandom_range(10)));
    env.issue_all(0, words);
    finish();

    env.axi.write_latency_min = 10;
    env.axi.write_latency_max = 20;
    words.delete();
    words.push_back(kernel.cfg_vl(32));
    words.push_back(enc_scatter(8, 2, 0));
    env.issue_all(0, words);
    // The status is read only after the last word was taken, or it may predate that word.
    do begin
      while (!env.cmd.empty()) @(posedge env.vif.clk);
      env.apb.read(APB_CTX_STATUS, status);
    end while (!env.cmd.empty() || !status[1] || !status[2]);
    $display("partial_line: request at cycle %0d, %0d writes on the bus so far, %0d outstanding",
             log.cycle, log.writes.size(), log.writes_outstanding());
    request("partial_line", accepted, answer_edge, 1);
    if (!accepted) env.fail("partial_line: denied with only a partial line to write");
    env.wait_cycles(10);
    release_request("partial_line", accepted);
    finish();
    env.axi.write_latency_min = old_min;
    env.axi.write_latency_max = old_max;
  endtask

  // Reads outstanding: deny, then the program completes.
  task busy_request();
    int formats[$] = '{KV_INT8};
    elk_test_attn attn = new(env, "qchannel_busy", formats, 64);
    bit accepted;
    int answer_edge;
    attn.build();
    env.start_model();
    attn.issue();
    while (log.reads_outstanding() < 4) @(posedge env.vif.clk);
    request("busy", accepted, answer_edge, 0);
    if (accepted) env.fail("busy: accepted with reads outstanding");
    env.wait_cycles(20);
    if (env.vif.qdeny !== 1'b1 && !accepted) env.fail("busy: qdeny_o fell while qreqn_i is low");
    release_request("busy", accepted);
    finish();
    expect_no_trap();
  endtask

  // PREADY never rises while the block is accepted, and PSEL or a command offered raises
  // qactive_o with the clock stopped.
  int apb_accepts;
  int apb_denials;
  int apb_phases[3];  // requests that met no transfer, a setup phase, an access phase

  task watch_pready();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n && env.vif.qacceptn === 1'b0 && env.vif.pready === 1'b1) begin
        rule_errors++;
        if (rule_errors <= 4) env.fail("PREADY high while qacceptn_o is low");
      end
    end
  endtask

  // Stops the clock while the request is accepted, for a random time.
  task stop_clock(string label, bit check_offer);
    @(negedge env.vif.clk);
    env.vif.clk_stop = 1'b1;
    #($urandom_range(100, 400));
    if (check_offer && env.vif.qactive !== 1'b1)
      env.fail($sformatf("%s: qactive_o low with the clock stopped and an offer pending", label));
    #($urandom_range(50, 200));
    env.vif.clk_stop = 1'b0;
  endtask

  // An APB write of RET_IDLE that starts offset cycles after the request, or before it for a
  // negative offset. The request lands in each APB phase in turn, so some are denied and some
  // accepted, and an accepted one leaves the write waiting until the exit.
  task apb_phase_request(int offset);
    bit accepted = 0;
    bit answered = 0;
    int phase;
    bit [31:0] value = 32'(2000 + offset + 8);
    bit [31:0] readback;
    env.apb.relaxed = 1;
    fork
      begin
        if (offset > 0) env.wait_cycles(offset);
        env.apb.write(APB_RET_IDLE, value);
      end
      begin
        if (offset < 0) env.wait_cycles(-offset);
        @(negedge env.vif.clk);
        env.vif.qreqn = 1'b0;
        // The third edge after qreqn_i falls is the first that acts on the synchronized
        // request. The APB phase seen there decides the answer.
        repeat (3) @(posedge env.vif.clk);
        phase = !env.vif.psel ? 0 : !env.vif.penable ? 1 : 2;
        #1;
        for (int edge_count = 3; edge_count < 64 && !answered; edge_count++) begin
          if (edge_count > 3) edge_after();
          if (env.vif.qacceptn === 1'b0) {answered, accepted} = 2'b11;
          else if (env.vif.qdeny === 1'b1) answered = 1;
        end
        if (!answered) env.fail($sformatf("APB offset %0d: no answer to the request", offset));
        if (accepted) stop_clock($sformatf("APB offset %0d", offset), env.vif.psel === 1'b1);
        env.wait_cycles($urandom_range(2, 10));
        @(negedge env.vif.clk);
        env.vif.qreqn = 1'b1;
      end
    join
    while (env.vif.qacceptn !== 1'b1 || env.vif.qdeny !== 1'b0) @(posedge env.vif.clk);
    env.apb.relaxed = 0;
    env.apb.read(APB_RET_IDLE, readback);
    if (readback != value)
      env.fail($sformatf("APB offset %0d: RET_IDLE reads %0d after writing %0d", offset, readback,
                         value));
    if (accepted) apb_accepts++;
    else apb_denials++;
    apb_phases[phase]++;
    if (phase != 0 && accepted)
      env.fail($sformatf("APB offset %0d: accepted with a transfer in its %s phase", offset,
                         phase == 1 ? "setup" : "access"));
    $display("apb offset %0d: request met the %s phase, %s", offset,
             phase == 0 ? "idle" : phase == 1 ? "setup" : "access", accepted ? "accept" : "deny");
  endtask

  // Accepted and stopped, then an APB write starts: qactive_o rises without the clock, and
  // the write completes only after the exit.
  task apb_after_accept();
    bit accepted;
    int answer_edge;
    bit [31:0] readback;
    bit done = 0;
    request("apb_after_accept", accepted, answer_edge, 0);
    if (!accepted) begin
      env.fail("apb_after_accept: the idle block denied");
      release_request("apb_after_accept", 0);
      return;
    end
    env.apb.relaxed = 1;
    @(negedge env.vif.clk);
    env.vif.clk_stop = 1'b1;
    fork
      begin
        env.apb.write(APB_RET_IDLE, 4321);
        done = 1;
      end
    join_none
    #($urandom_range(50, 300));
    if (env.vif.psel !== 1'b1 || env.vif.qactive !== 1'b1)
      env.fail($sformatf("apb_after_accept: PSEL %b, qactive_o %b with the clock stopped",
                         env.vif.psel, env.vif.qactive));
    env.vif.clk_stop = 1'b0;
    env.wait_cycles(20);
    if (done) env.fail("apb_after_accept: the write completed before the exit");
    release_request("apb_after_accept", 1);
    wait (done);
    env.apb.relaxed = 0;
    env.apb.read(APB_RET_IDLE, readback);
    if (readback != 4321) env.fail($sformatf("apb_after_accept: RET_IDLE reads %0d", readback));
    env.apb.write(APB_RET_IDLE, 1024);
  endtask

  // Accepted and stopped, then a command word is offered: qactive_o rises without the clock,
  // and the word is taken after the exit.
  task cmd_after_accept();
    bit [63:0] words[$];
    bit accepted;
    int answer_edge;
    bit old_blind = env.cmd.blind;
    longint unsigned taken_before = env.cmd.accepted[0];
    request("cmd_after_accept", accepted, answer_edge, 0);
    if (!accepted) begin
      env.fail("cmd_after_accept: the idle block denied");
      release_request("cmd_after_accept", 0);
      return;
    end
    hold_retention_check = 1;
    @(negedge env.vif.clk);
    env.vif.clk_stop = 1'b1;
    #($urandom_range(20, 100));
    words.push_back(enc_cfg_vl(16, KV_BF16));
    env.vif.cmd_ctx = 0;
    env.vif.cmd_word = words[0];
    env.vif.cmd_valid = 1'b1;
    #1;
    if (env.vif.qactive !== 1'b1)
      env.fail("cmd_after_accept: qactive_o low with a word offered and the clock stopped");
    #($urandom_range(50, 300));
    env.cmd.blind = 1;
    env.issue_all(0, words);
    env.vif.clk_stop = 1'b0;
    env.wait_cycles(20);
    if (env.cmd.accepted[0] != taken_before) env.fail("cmd_after_accept: word taken while accepted");
    release_request("cmd_after_accept", 1);
    finish();
    env.cmd.blind = old_blind;
    hold_retention_check = 0;
  endtask

  task run();
    start_log();
    fork
      watch_pready();
    join_none
    fork
      watch_activity();
    join_none
    idle_request();
    partial_line_request();
    busy_request();
    idle_request();
    env.start_model();
    for (int offset = -4; offset <= 4; offset++) apb_phase_request(offset);
    if (apb_accepts == 0 || apb_denials == 0 || apb_phases[1] == 0 || apb_phases[2] == 0)
      env.fail($sformatf("APB requests: %0d accepts, %0d denials, phases %p", apb_accepts,
                         apb_denials, apb_phases));
    apb_after_accept();
    cmd_after_accept();
    $display("qchannel: %0d cycles with work checked against qactive_o and ret_req_o", busy_cycles);
  endtask
endclass
