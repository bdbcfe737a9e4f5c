// RESET, QUIESCENCE, HOLD AND THE CLAIM REGISTERS
virtual class elk_test_claim_engine extends elk_test_claim_one;
  function new(elk_env env, string name);
    super.new(env, name);
  endfunction

  function void claim_addrs(ref bit [APB_ADDR_W-1:0] addrs[$]);
    addrs = '{ADDR_CNT_COPIES, ADDR_CNT_COPIES + 4, ADDR_CLAIM_CTRL, ADDR_COUNT_BASE_LO,
              ADDR_COUNT_BASE_HI, ADDR_FREE_BASE_LO, ADDR_FREE_BASE_HI, ADDR_FREE_SIZE,
              ADDR_FREE_HEAD, ADDR_FREE_TAIL};
    for (int c = 0; c < NUM_CTX; c++) begin
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c);
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c + 4);
    end
  endfunction

  task expect_reset_values(string label);
    bit [APB_ADDR_W-1:0] addrs[$];
    claim_addrs(addrs);
    foreach (addrs[i]) begin
      bit [31:0] value;
      env.apb.read(addrs[i], value);
      if (value != 0)
        env.fail($sformatf("%s: claim register 0x%04h reads %08h after reset", label, addrs[i],
                           value));
    end
  endtask

  // Waits until count copy writes since log_first are on AXI, at most limit cycles.
  task wait_claim_writes(int log_first, int count, int limit, output int seen);
    for (int waited = 0; waited < limit; waited++) begin
      seen = 0;
      for (int i = log_first; i < env.axi.claim_log.size(); i++)
      seen += env.axi.claim_log[i].write && env.axi.claim_log[i].strobe == '1;
      if (seen >= count) return;
      @(posedge env.vif.clk);
    end
  endtask

  // Claim engine transfers open on AXI since log_first.
  function void open_transfers(int log_first, output int reads, output int writes);
    reads  = 0;
    writes = 0;
    for (int i = log_first; i < env.axi.claim_log.size(); i++)
    if (env.axi.claim_log[i].done_cycle == 0) begin
      if (env.axi.claim_log[i].write) writes++;
      else reads++;
    end
  endfunction

  // Q-channel request with the answer expected. A deny must come at once, with the command
  // readies never dropped, since the block does not start to quiesce.
  task quiesce(string label, bit expect_accept);
    int answer_edge = -1;
    bit accepted = 0;
    bit dropped = 0;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b0;
    for (int edge_count = 1; edge_count <= 64; edge_count++) begin
      @(posedge env.vif.clk);
      #1;
      if (env.vif.cmd_ready !== '1) dropped = 1;
      if (env.vif.qacceptn === 1'b0) begin
        accepted = 1;
        answer_edge = edge_count;
        break;
      end
      if (env.vif.qdeny === 1'b1) begin
        answer_edge = edge_count;
        break;
      end
    end
    $display("%s: %s %s at edge %0d%s", name, label, accepted ? "accept" : "deny", answer_edge,
             dropped ? ", command readies dropped" : "");
    if (answer_edge < 0) env.fail($sformatf("%s: %s: no answer to the request", name, label));
    else if (accepted != expect_accept)
      env.fail($sformatf("%s: %s: %s, expected %s", name, label, accepted ? "accepted" : "denied",
                         expect_accept ? "an accept" : "a deny"));
    else if (!accepted && (answer_edge > 4 || dropped))
      env.fail($sformatf("%s: %s: denied at edge %0d%s, not at once", name, label, answer_edge,
                         dropped ? " after the readies dropped" : ""));
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b1;
    for (int edge_count = 1; edge_count <= 8; edge_count++) begin
      @(posedge env.vif.clk);
      #1;
      if (env.vif.qacceptn === 1'b1 && env.vif.qdeny === 1'b0) return;
    end
    env.fail($sformatf("%s: %s: no exit within 8 cycles", name, label));
  endtask

  task read_ctrl(output bit [31:0] ctrl);
    env.apb.read(ADDR_CLAIM_CTRL, ctrl);
  endtask
endclass

// RESET IN THE MIDDLE OF A COPY
// The claim's writes so far stay in memory, every claim register returns to 0, and after
// software has written the registers back from its records the claim runs again whole.
class elk_test_claim_reset extends elk_test_claim_engine;
  function new(elk_env env);
    super.new(env, "claim_reset");
  endfunction

  task reset_case(int round);
    bit [63:0] words[$];
    int log_first;
    int copied;
    int model_first;
    string label = $sformatf("%s: round %0d", name, round);
    int lines = (1 << sw.page_shift) / 64;
    int target = (round == 0) ? 1 : $urandom_range(lines - 2, 2);

    new_pair(16 * $urandom_range(1) + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    log_first = env.axi.claim_log.size();
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    wait_claim_writes(log_first, target, 20000, copied);
    if (copied < target)
      env.fail($sformatf("%s: only %0d copy writes before the reset, waited for %0d", label, copied,
                         target));

    // RESET
    @(negedge env.vif.clk);
    #1;
    env.vif.rst_n = 0;
    env.cmd.flush();
    repeat (4) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    env.vif.rst_n = 1;
    repeat (3) @(posedge env.vif.clk);
    wait_claim_writes(log_first, lines, 1, copied);
    $display("%s: reset after %0d of %0d copy writes", label, copied, lines);
    if (copied > 0 && copied < lines) elk_claim_cover::hit("reset_in_copy");
    expect_reset_values(label);

    // Software rebuilds the registers from its records. Nothing was updated, so counts,
    // tables and the ring stand as before the claim.
    env.new_model();
    sw.hold();
    sw.restore_registers();
    sw.release_hold();
    sw.check_tables(label, 1);
    env.apb.write(APB_XLATE_INV, seq.seq_id);

    model_first = env.model.claims.size();
    log_first = env.axi.claim_log.size();
    words.delete();
    configure(kernel, words);
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    kit.check_since(model_first, log_first);
    claimed(seq.tokens / 16);
    append_and_read();
    sw.check_tables(label, 1);
  endtask

  task run();
    start();
    for (int round = 0; round < 3; round++) reset_case(round);
    kit.require('{"reset_in_copy", "copy"});
  endtask
endclass

// QUIESCENCE REQUESTS DURING A CLAIM
// A request while a claim copies, and one while a flushed claim drains its writes with no read
// left on AXI, must both be denied at once. Once the engine is idle the request is accepted.
class elk_test_claim_qchannel extends elk_test_claim_engine;
  function new(elk_env env);
    super.new(env, "claim_qchannel");
  endfunction

  task running_case();
    bit [63:0] words[$];
    int log_first;
    int model_first = env.model.claims.size();
    int copied;
    new_pair(16 + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    log_first = env.axi.claim_log.size();
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    wait_claim_writes(log_first, 2, 20000, copied);
    quiesce("request while the claim copies", 0);
    finish();
    kit.check_since(model_first, log_first);
    claimed(seq.tokens / 16);
    elk_claim_cover::hit("qchannel_running");
  endtask

  // Reads return in order at a fixed latency and writes answer late, so an error on the
  // second copy read flushes the claim once the first line's write is on AXI, and the engine
  // then drains that write alone.
  task draining_case();
    bit [63:0] words[$];
    int log_first;
    int claim_inum;
    int reads;
    int writes;
    int waited = 0;
    bit [31:0] ctrl;
    longint unsigned line;
    elk_claim_rec rec;
    int old_min = env.axi.read_latency_min;
    int old_max = env.axi.read_latency_max;
    new_pair(16 + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    env.axi.read_latency_min = 100;
    env.axi.read_latency_max = 100;
    env.axi.write_latency_min = 1500;
    env.axi.write_latency_max = 1500;
    line = sw.frame_addr(seq.frame(seq.tokens / 16)) + 64;
    env.axi.add_read_error(line, line + 64, 1, 1);
    log_first = env.axi.claim_log.size();
    claim_inum = env.model.ctx[0].inum;
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    rec = env.model.claims[$];
    do begin
      @(posedge env.vif.clk);
      open_transfers(log_first, reads, writes);
      waited++;
    end while ((env.vif.irq !== 1'b1 || reads != 0 || writes == 0) && waited < 5000);
    if (waited >= 5000) begin
      env.fail($sformatf("%s: no cycle with the claim flushed and only writes open (%0d reads, %0d writes)",
                         name, reads, writes));
    end else begin
      read_ctrl(ctrl);
      if (!ctrl[1]) env.fail($sformatf("%s: CLAIM_CTRL %08h while the claim drains", name, ctrl));
      quiesce("request while the flushed claim drains its writes", 0);
      elk_claim_cover::hit("qchannel_draining");
    end
    env.wait_idle();
    read_ctrl(ctrl);
    if (ctrl[1]) env.fail($sformatf("%s: CLAIM_CTRL %08h once idle", name, ctrl));
    quiesce("request once the engine is idle", 1);

    env.model.bus_error(0, claim_inum, line);
    env.model.claim_partial(rec, STAGE_NONE);
    $display("%s: %0d of %0d lines copied before the flush", name, kit.settle_copy(rec), rec.lines);
    env.check_all();
    env.axi.read_latency_min = old_min;
    env.axi.read_latency_max = old_max;
    env.axi.write_latency_min = 10;
    env.axi.write_latency_max = 60;

    env.resume(0);
    words[0] = enc_claim(seq.tokens);
    env.issue_all(0, words);
    finish();
    claimed(seq.tokens / 16);
    sw.check_tables(name, 1);
  endtask

  task run();
    start();
    running_case();
    draining_case();
    running_case();
    append_and_read();
    kit.require('{"qchannel_running", "qchannel_draining", "copy"});
  endtask
endclass

// CLAIM REGISTERS, HOLD AND BUSY
class elk_test_claim_regs extends elk_test_claim_engine;
  function new(elk_env env);
    super.new(env, "claim_regs");
  endfunction

  task expect_reg(string label, bit [APB_ADDR_W-1:0] addr, bit [31:0] want);
    bit [31:0] value;
    env.apb.read(addr, value);
    if (value != want)
      env.fail($sformatf("%s: %s: 0x%04h reads %08h, expected %08h", name, label, addr, value, want));
  endtask

  task fields();
    bit [APB_ADDR_W-1:0] bases[4] = '{ADDR_COUNT_BASE_LO, ADDR_COUNT_BASE_HI, ADDR_FREE_BASE_LO,
                                      ADDR_FREE_BASE_HI};
    foreach (bases[i]) begin
      env.claim_write(bases[i], '1);
      expect_reg("all ones", bases[i], (i % 2) ? 32'hff : 32'hffff_ffc0);
      env.claim_write(bases[i], 32'h5a5a_5a5a);
      expect_reg("pattern", bases[i], (i % 2) ? 32'h5a : 32'h5a5a_5a40);
    end
    env.claim_write(ADDR_FREE_SIZE, '1);
    expect_reg("all ones", ADDR_FREE_SIZE, 32'h00ff_ffff);
    env.claim_write(ADDR_CLAIM_CTRL, '1);
    expect_reg("hold only", ADDR_CLAIM_CTRL, 32'h1);
    env.claim_write(ADDR_CLAIM_CTRL, 0);
    expect_reg("cleared", ADDR_CLAIM_CTRL, 32'h0);

    // Head and tail writes at or above the size are ignored
    env.claim_write(ADDR_FREE_SIZE, 8);
    env.claim_write(ADDR_FREE_HEAD, 7);
    env.claim_write(ADDR_FREE_HEAD, 8);
    expect_reg("head at the size", ADDR_FREE_HEAD, 7);
    env.claim_write(ADDR_FREE_HEAD, 32'h40);
    expect_reg("head above the size", ADDR_FREE_HEAD, 7);
    env.claim_write(ADDR_FREE_TAIL, 3);
    env.claim_write(ADDR_FREE_TAIL, 9);
    expect_reg("tail above the size", ADDR_FREE_TAIL, 3);
    env.claim_write(ADDR_FREE_SIZE, 2);
    expect_reg("head left above a smaller size", ADDR_FREE_HEAD, 7);
    env.claim_write(ADDR_FREE_HEAD, 1);
    env.claim_write(ADDR_FREE_HEAD, 2);
    expect_reg("head below a size of 2", ADDR_FREE_HEAD, 1);
    env.claim_write(ADDR_FREE_SIZE, 0);
    env.claim_write(ADDR_FREE_HEAD, 0);
    env.claim_write(ADDR_FREE_TAIL, 0);
    expect_reg("head with size 0", ADDR_FREE_HEAD, 1);
    expect_reg("tail with size 0", ADDR_FREE_TAIL, 3);

    // Read-only registers ignore writes
    env.apb.write(ADDR_CLAIM_RESULT, 32'hdead_beef);
    env.apb.write(ADDR_CLAIM_RESULT + 4, 32'hdead_beef);
    env.apb.write(ADDR_CNT_COPIES, 32'hdead_beef);
    expect_reg("read-only result", ADDR_CLAIM_RESULT, 0);
    expect_reg("read-only counter", ADDR_CNT_COPIES, 0);
    env.check_claim_regs();
  endtask

  // Addresses between and after the claim registers are not listed, nor are the results of
  // contexts the build lacks.
  task unlisted();
    bit [APB_ADDR_W-1:0] addrs[$] = '{16'h01f0, 16'h01fc, 16'h0204, 16'h0224, 16'h0238, 16'h023c};
    for (int c = NUM_CTX; c < 4; c++) begin
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c);
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c + 4);
    end
    addrs.push_back(16'h0260);
    foreach (addrs[i]) begin
      bit [31:0] value;
      bit slverr;
      env.apb.transfer(1, addrs[i], 32'hffff_ffff, value, slverr);
      if (!slverr) env.fail($sformatf("%s: write of 0x%04h answered without PSLVERR", name, addrs[i]));
      env.apb.transfer(0, addrs[i], 0, value, slverr);
      if (!slverr || value != 0)
        env.fail($sformatf("%s: read of 0x%04h: PSLVERR %0d, data %08h", name, addrs[i], slverr,
                           value));
    end
  endtask

  // A claim sent while hold is set waits with nothing on AXI. Once hold clears it starts, and
  // busy reads 1 while it runs. Setting hold again while a claim runs waits for it.
  task hold_case();
    bit [63:0] words[$];
    bit [31:0] ctrl;
    bit [31:0] status;
    int log_first;
    int model_first = env.model.claims.size();
    int busy_reads = 0;
    int copied;
    longint unsigned released;
    new_pair(16 + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    sw.hold();
    log_first = env.axi.claim_log.size();
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    env.wait_cycles(600);
    read_ctrl(ctrl);
    env.apb.read(APB_CTX_STATUS, status);
    if (env.axi.claim_log.size() != log_first)
      env.fail($sformatf("%s: claim on AXI while hold is set: %s", name,
                         env.axi.claim_log[log_first].show()));
    if (ctrl != 32'h1) env.fail($sformatf("%s: CLAIM_CTRL %08h with a claim held", name, ctrl));
    if (status[2]) env.fail($sformatf("%s: CTX_STATUS %08h, the held claim counts as committed", name,
                                      status));
    released = env.axi.cycle;
    env.claim_write(ADDR_CLAIM_CTRL, 0);
    for (int polls = 0; polls < 400; polls++) begin
      read_ctrl(ctrl);
      busy_reads += ctrl[1];
      if (busy_reads != 0 && !ctrl[1]) break;
    end
    if (busy_reads == 0) env.fail($sformatf("%s: busy never read 1 while the claim ran", name));
    else elk_claim_cover::hit("hold_then_busy");
    if (env.axi.claim_log.size() > log_first && env.axi.claim_log[log_first].cycle <= released)
      env.fail($sformatf("%s: claim read at cycle %0d, before hold was cleared at %0d", name,
                         env.axi.claim_log[log_first].cycle, released));
    finish();
    kit.check_since(model_first, log_first);
    claimed(seq.tokens / 16);

    // HOLD WHILE A CLAIM RUNS
    model_first = env.model.claims.size();
    new_pair(16 + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    log_first = env.axi.claim_log.size();
    words.delete();
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    wait_claim_writes(log_first, 1, 20000, copied);
    sw.hold();
    if (all_done(log_first) == 0)
      env.fail($sformatf("%s: busy read 0 before the running claim's last write", name));
    sw.release_hold();
    finish();
    kit.check_since(model_first, log_first);
    claimed(seq.tokens / 16);
    sw.check_tables(name, 1);
  endtask

  // FREE_HEAD WRITTEN AS THE HEAD ADVANCES
  // Software writes FREE_HEAD back to its value before the claim while the B of the claim's
  // count write is held, at offsets from -3 to 3 cycles around that B. An earlier write is
  // advanced past, and one in the cycle of the advance or later wins, so the head read after
  // the claim must step once from the advanced value to the written one as the offset grows.
  // The writes bypass the model, whose head already counts the advance, and the head is put
  // back to that value under hold before the end-of-program checks.
  task head_write_case();
    int gap = env.axi.b_gap_pct;
    int first_kept = 99;
    int last_advanced = -99;
    for (int offset = -3; offset <= 3; offset++) begin
      bit [63:0] words[$];
      bit [31:0] head;
      int log_first;
      int model_first = env.model.claims.size();
      int written = sw.head;
      int next = (sw.head + 1 == sw.free_size) ? 0 : sw.head + 1;
      elk_axi_burst count_write = null;
      new_pair(16 + $urandom_range(15, 1));
      prelude();
      sw.top_up();
      log_first = env.axi.claim_log.size();
      words.push_back(enc_claim(seq.tokens));
      words.push_back(encode(OP_FENCE));
      env.issue_all(0, words);

      // The first partial claim write is the new frame's count
      for (int waited = 0; waited < 20000 && count_write == null; waited++) begin
        @(posedge env.vif.clk);
        foreach (env.axi.b_pending[i]) begin
          elk_axi_burst burst = env.axi.b_pending[i];
          if (burst.access != null && burst.access.strobe != '1) count_write = burst;
        end
      end
      if (count_write == null) begin
        env.fail($sformatf("%s: count write of the claim not seen", name));
        return;
      end
      env.axi.b_gap_pct = 0;
      count_write.ready_cycle = env.axi.cycle + 20;
      while (longint'(env.axi.cycle) + 1 < longint'(count_write.ready_cycle) + offset) begin
        @(posedge env.vif.clk);
      end
      env.apb.write(ADDR_FREE_HEAD, written);
      env.axi.b_gap_pct = gap;

      sw.hold();
      env.apb.read(ADDR_FREE_HEAD, head);
      if (head == written) begin
        if (offset < first_kept) first_kept = offset;
      end else if (head == next) begin
        last_advanced = offset;
      end else begin
        env.fail($sformatf("%s: FREE_HEAD %0d after a write of %0d beside an advance", name, head,
                           written));
      end
      env.apb.write(ADDR_FREE_HEAD, next);
      sw.release_hold();
      finish();
      kit.check_since(model_first, log_first);
      claimed(seq.tokens / 16);
      $display("%s: FREE_HEAD write of %0d at offset %0d, head %0d after the claim", name, written,
               offset, head);
    end
    if (first_kept == 99 || last_advanced == -99 || last_advanced > first_kept)
      env.fail($sformatf("%s: head writes advanced up to offset %0d and kept from %0d", name,
                         last_advanced, first_kept));
  endtask

  // Claim transfers since log_first, if every one has its response.
  function int all_done(int log_first);
    int done = 0;
    for (int i = log_first; i < env.axi.claim_log.size(); i++)
    if (env.axi.claim_log[i].done_cycle != 0) done++;
    return (done == env.axi.claim_log.size() - log_first) ? done : 0;
  endfunction

  task run();
    start_log();
    kit.watch();
    expect_reset_values("out of reset");
    sw = new(env, 'h8_0000_0000, 12, 4);
    write_inputs();
    env.start_model();
    fields();
    unlisted();
    sw.program_registers($urandom_range(3));
    hold_case();
    append_and_read();
    head_write_case();
    env.check_claim_regs();
    kit.require('{"hold_then_busy", "copy"});
  endtask
endclass
