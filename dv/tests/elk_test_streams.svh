class elk_vrf_access;
  longint unsigned cycle;
  int preg;
  int group;
endclass

// GROUP CHAINING, EXECUTION STREAMS, CLASS ROOM, R17 AND R18
class elk_test_streams extends elk_test_directed;
  static virtual elk_tb_vrf_if vrf;
  localparam int FIRST_GROUP_SLACK = 8;  // drain write to the MAC's read of that group
  localparam int SLOW = 3000;
  string scenario;
  longint unsigned probe_cycle;
  elk_vrf_access drains[$];
  elk_vrf_access kv_reads[$];
  int mid_qk_rounds;  // rounds whose trap fell between the QK's first and last group read

  function new(elk_env env, string name);
    super.new(env, name);
    scenario = name;
  endfunction

  // PROBE
  // Sampled on the falling edge, where the register-file ports hold this cycle's values.
  task start_probe();
    if (vrf == null) begin
      env.fail("register-file probe not connected");
      return;
    end
    fork
      forever begin
        @(negedge vrf.clk);
        probe_cycle++;
        if (vrf.drain_valid === 1'b1) record(drains, vrf.drain.preg, vrf.drain.group);
        if (vrf.kv_valid === 1'b1 && vrf.kv_gnt === 1'b1)
          record(kv_reads, vrf.kv_addr.preg, vrf.kv_addr.group);
      end
    join_none
  endtask

  function void record(ref elk_vrf_access accesses[$], input int preg, input int group);
    elk_vrf_access access = new();
    access.cycle = probe_cycle;
    access.preg  = preg;
    access.group = group;
    accesses.push_back(access);
  endfunction

  // PROGRAM PIECES
  // Registers of the smallest group that holds whole INT8 tokens.
  static function int token_regs();
    return (REG_BYTES >= 128) ? 1 : 128 / REG_BYTES;
  endfunction

  static function int group_tokens(int n);
    return n * REG_BYTES / 128;
  endfunction

  static function bit [63:0] gather_n(elk_attn kernel, int vd, int n, bit is_v, int t0, int nt);
    return encode(
        OP_GATHER,
        .vd(vd),
        .n(n),
        .fields((36'(is_v) << 31) | (36'(kernel.kv_head) << 27) | (36'(nt) << 16) | 36'(t0))
    );
  endfunction

  static function bit [63:0] qk(int vd, int vs1);
    return encode(OP_QK, .vd(vd), .vs1(vs1), .n(4), .vs3(elk_attn::REG_K_SCALES));
  endfunction

  // Address of burst r of a four-register K group that starts on a page.
  static function longint unsigned k_burst(elk_attn kernel, int t0, int r);
    return kernel.token_addr(t0, 0) + r * REG_BYTES;
  endfunction

  // Sequence, query, constants, dump ring, v8 to v11 and the K scales of tokens t0 on.
  task setup_query(elk_attn kernel, int qos, int t0);
    bit [63:0] words[$];
    longint unsigned data = kernel.region + 'ha0_0000;
    kernel.qos = qos;
    kernel.build_memory(env.mem);
    fill_bytes(data, 4 * REG_BYTES);
    env.start_model();
    kernel.words.delete();
    kernel.build_setup();
    words = kernel.words;
    dump_ring(kernel.c, words);
    words.push_back(enc_load(8, 4, data));
    words.push_back(kernel.sgather(elk_attn::REG_K_SCALES, 0, t0, group_tokens(4)));
    words.push_back(encode(OP_FENCE));
    env.issue_all(kernel.c, words);
  endtask

  task set_credit(int k, int beats);
    env.apb.write(APB_QOS_BASE + QOS_CREDIT + 4 * k, beats);
  endtask

  task set_reg_cap(int c, int regs);
    env.apb.write(APB_CAPS + 4 * c, {8'd8, 8'(regs), 8'd12, 8'd48});
  endtask

  // Waits until a context has taken every word and committed every instruction.
  task wait_committed(int c, int limit = 5000);
    bit [31:0] status;
    int waited = 0;
    do begin
      env.wait_cycles(8);
      waited += 8;
      env.apb.read(APB_CTX_STATUS, status);
    end while (!(status[8*c+1] && status[8*c+2]) && waited < limit);
    if (!(status[8*c+1] && status[8*c+2]))
      env.fail($sformatf("ctx %0d has uncommitted instructions after %0d cycles", c, limit));
  endtask

  // Waits until every word queued so far for a context has been taken.
  task wait_accepted(int c, int limit = 5000);
    int waited = 0;
    while ((env.cmd.pending[c].size() != 0 || env.cmd.busy) && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.cmd.pending[c].size() != 0)
      env.fail($sformatf("ctx %0d words still waiting after %0d cycles", c, limit));
  endtask

  // Context 1 takes every free register behind a FENCE on a slow load, and its ALU work
  // then renames as soon as any register returns. The ALU results are exposed only after
  // the slow load, so a late write into a register it took shows in memory.
  function void holder_program(elk_attn kernel, int held_elsewhere, longint unsigned slow_addr,
                               ref bit [63:0] words[$]);
    int hold = (NUM_PREGS - NUM_AREGS * NUM_CTX - held_elsewhere) / 4;
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
    words.push_back(enc_load(12, 1, slow_addr));
    words.push_back(encode(OP_FENCE));
    for (int g = 0; g < hold; g++)
      words.push_back(kernel.gather(0, 0, (g * group_tokens(4)) % kernel.ntokens, group_tokens(4)));
    for (int i = 0; i < 12; i++) begin
      elk_op_e op = (i % 3 == 0) ? OP_VADD : ((i % 3 == 1) ? OP_VMUL : OP_VMAX);
      int right = (i < 8) ? 8 + (i + 1) % 4 : 16 + i - 8;
      words.push_back(encode(op, .vd(16 + i % 8), .vs1(8 + i % 4), .vs2(right)));
    end
    words.push_back(enc_scatter(12, 1, 2));
    for (int r = 16; r < 24; r++) words.push_back(enc_scatter(r, 1, 2));
    words.push_back(encode(OP_FENCE));
  endfunction

  // a. A QK on a four-register INT8 group starts on its first group.
  task first_group();
    elk_attn kernel = new(0, KV_INT8, 64);
    int tokens = group_tokens(4);
    int t0 = 16 * $urandom_range(3);
    int drain_mark;
    int kv_mark;
    bit [63:0] words[$];
    elk_vrf_access first;
    elk_vrf_access last;
    elk_vrf_access start;
    setup_query(kernel, 1, t0);
    finish();

    for (int r = 0; r < 4; r++) env.axi.set_burst_latency(k_burst(kernel, t0, r), 100 + 50 * r);
    drain_mark = drains.size();
    kv_mark = kv_reads.size();
    words.push_back(kernel.gather(0, 0, t0, tokens));
    words.push_back(qk(20, 0));
    expose(words, 20, 1, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();

    if (drains.size() - drain_mark != 4 * BURST_BEATS || kv_reads.size() == kv_mark) begin
      env.fail($sformatf("first_group: %0d drain writes and %0d KV reads, expected %0d and some",
                         drains.size() - drain_mark, kv_reads.size() - kv_mark, 4 * BURST_BEATS));
      return;
    end
    first = drains[drain_mark];
    last  = drains[$];
    start = kv_reads[kv_mark];
    $display("first_group: group 0 of p%0d written at cycle %0d, last group at %0d, QK first read p%0d group %0d at %0d",
             first.preg, first.cycle, last.cycle, start.preg, start.group, start.cycle);
    if (first.group != 0 || start.preg != first.preg || start.group != 0)
      env.fail($sformatf("first_group: QK read p%0d group %0d first, the first group landed in p%0d group %0d",
                         start.preg, start.group, first.preg, first.group));
    if (start.cycle >= last.cycle)
      env.fail($sformatf("first_group: QK started at cycle %0d, after the last burst landed at %0d",
                         start.cycle, last.cycle));
    else if (start.cycle > first.cycle + FIRST_GROUP_SLACK)
      env.fail($sformatf("first_group: QK started %0d cycles after its first group, limit %0d",
                         start.cycle - first.cycle, FIRST_GROUP_SLACK));
  endtask

  // b. Context 0's QK waits on memory with its first group in; context 1 must not wait.
  task no_wait();
    elk_attn kernels[2];
    int tokens = group_tokens(4);
    int t0 = 16;
    bit [63:0] words[$];
    longint unsigned deadline;
    longint unsigned done;
    bit [31:0] status;
    for (int c = 0; c < 2; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      setup_query(kernels[c], c + 1, t0);
    end
    words.push_back(kernels[1].gather(0, 0, t0, tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(1, words);
    finish();

    for (int r = 0; r < 4; r++)
      env.axi.set_burst_latency(k_burst(kernels[0], t0, r), (r == 0) ? 100 : SLOW);
    deadline = log.cycle + SLOW;
    words.delete();
    words.push_back(enc_cfg_vl(8 * tokens, KV_INT8));
    words.push_back(kernels[0].gather(0, 0, t0, tokens));
    words.push_back(qk(20, 0));
    words.push_back(encode(OP_VMULI, .vd(21), .vs1(20), .fields(36'(elk_attn::LOG2E_RSQRT))));
    words.push_back(encode(OP_RMAX, .vd(22), .vs1(21)));
    expose(words, 20, 3, KV_INT8, 8 * tokens);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    wait_accepted(0);
    env.wait_cycles(400);

    words.delete();
    words.push_back(enc_cfg_vl(8 * tokens, KV_INT8));
    words.push_back(qk(20, 0));
    words.push_back(encode(OP_VMULI, .vd(21), .vs1(20), .fields(36'(elk_attn::LOG2E_RSQRT))));
    words.push_back(encode(OP_RMAX, .vd(22), .vs1(21)));
    words.push_back(encode(OP_EXP2, .vd(23), .vs1(21), .vs2(22), .fields(36'(F32_ONE))));
    words.push_back(encode(OP_CVTFB, .vd(24), .vs1(23)));
    expose(words, 20, 5, KV_INT8, 8 * tokens);
    words.push_back(encode(OP_FENCE));
    env.issue_all(1, words);
    wait_accepted(1);
    do begin
      env.wait_cycles(8);
      env.apb.read(APB_CTX_STATUS, status);
    end while (!(status[9] && status[10]) && log.cycle < deadline + SLOW);
    done = log.cycle;
    $display("no_wait: ctx 1 done at cycle %0d, ctx 0's later groups due from cycle %0d", done,
             deadline);
    if (done >= deadline)
      env.fail($sformatf("no_wait: ctx 1 finished at cycle %0d, not before ctx 0's data at %0d", done,
                         deadline));
    finish();
    expect_no_trap();
  endtask

  // c. A blocked class fills its queue with gathers of two contexts, while context 1
  // moves to another class and the other contexts stream in classes of their own.
  task blocked_class(bit by_credit);
    string label = by_credit ? "blocked_class_credit" : "blocked_class_quota";
    int blocked = 5;
    int n = token_regs();
    int nt = group_tokens(n);
    int open_classes[$];
    int expected = 0;
    int returned;
    int waited = 0;
    longint unsigned from;
    elk_attn kernels[NUM_CTX];
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, 128);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], (c < 2) ? blocked : c);
    end
    finish();

    if (by_credit) set_credit(blocked, BURST_BEATS - 1);
    else block_class(blocked);
    from = log.cycle;

    // Context 1's blocked-class gathers are queued before context 0 fills the class. A class
    // takes a gather only while its queue has room for MAX_GATHER_BURSTS bursts, so some of the
    // eleven always wait in the issue queue. One of context 1's among them would hold back its
    // commits, and its register cap would then stop its open-class gathers.
    begin
      bit [63:0] words[$];
      words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      for (int i = 0; i < 3; i++)
        words.push_back(gather_n(kernels[1], (i * n) % 8, n, i % 2, 16 * (i % 8) + 2 * i % 8, nt));
      env.issue_all(1, words);
      wait_committed(1);
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      if (c == 0) begin
        words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
        for (int i = 0; i < 8; i++)
          words.push_back(gather_n(kernels[c], (i * n) % 8, n, i % 2, 16 * (i % 8) + 2 * i % 8, nt));
        expose(words, 0, 8, KV_INT8, REG_BYTES / 4);
      end else begin
        int open = (c == 1) ? 6 : c;
        open_classes.push_back(open);
        if (c != 1) words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
        words.push_back(encode(OP_CFG_QOS, .fields(36'(open))));
        for (int i = 0; i < 16; i++)
          words.push_back(gather_n(kernels[c], 16 + (i * n) % 8, n, i % 2, 16 * (i % 8) + 8, nt));
        expose(words, 16, 8, KV_INT8, REG_BYTES / 4);
        expected += 16 * n * REG_BYTES / BURST_BYTES;
      end
      env.issue_all(c, words);
    end

    // Every burst of the open classes must return while the class stays blocked.
    do begin
      env.wait_cycles(16);
      waited += 16;
      returned = 0;
      foreach (log.reads[i])
        if (log.reads[i].id < NUM_TAGS && log.reads[i].cycle >= from &&
            log.reads[i].done_cycle != 0 && log.reads[i].qos inside {open_classes})
          returned++;
    end while (returned < expected && waited < 8000);
    $display("%s: %0d of %0d open-class bursts returned in %0d cycles with class %0d blocked",
             label, returned, expected, waited, blocked);
    if (returned < expected)
      env.fail($sformatf("%s: open classes stalled behind blocked class %0d, %0d of %0d bursts",
                         label, blocked, returned, expected));
    foreach (log.reads[i])
      if (log.reads[i].id < NUM_TAGS && log.reads[i].qos == blocked && log.reads[i].cycle > from + 2)
        env.fail($sformatf("%s: blocked class %0d granted at cycle %0d", label, blocked,
                           log.reads[i].cycle));

    if (by_credit) set_credit(blocked, NUM_TAGS * BURST_BEATS);
    else set_quota(blocked, NUM_TAGS);
    finish();
    expect_no_trap();
  endtask

  // d. R17. Context 0 is flushed by a bounds trap while its QK streams, and context 1,
  // short of registers, renames at once. Each round moves the trap by a few cycles.
  task flush_qk(int round);
    elk_attn kernels[2];
    int tokens = group_tokens(4);
    int t0 = 32;
    longint unsigned slow0;
    longint unsigned slow1;
    longint unsigned kv_mark;
    longint unsigned flush_cycle;
    int reads_before = 0;
    bit [63:0] words[$];
    kernels[0] = new(0, KV_INT8, 64);
    kernels[1] = new(1, KV_INT8, 64);
    setup_query(kernels[0], 1, t0);
    kernels[1].build_memory(env.mem);
    prepare(kernels[1], 2);
    slow0 = kernels[0].region + 'hb0_0000;
    slow1 = kernels[1].region + 'hb0_0000;
    fill_bytes(slow0, REG_BYTES);
    fill_bytes(slow1, REG_BYTES);
    env.start_model();
    finish();
    // Context 0's cap is raised as well, so that its QK renames before context 1 arrives. Under
    // the small build's default cap the QK waits for the older gather to commit, and context 1
    // has taken the registers by then.
    set_reg_cap(0, NUM_PREGS - NUM_AREGS * NUM_CTX);
    set_reg_cap(1, NUM_PREGS - NUM_AREGS * NUM_CTX);

    for (int r = 0; r < 4; r++) env.axi.set_burst_latency(k_burst(kernels[0], t0, r), 100 + 100 * r);
    env.axi.set_burst_latency(slow0, 270 + 5 * round);
    env.axi.set_burst_latency(slow1, 1500);
    kv_mark = kv_reads.size();
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
    words.push_back(kernels[0].gather(0, 0, t0, tokens));
    words.push_back(enc_load(12, 1, slow0));
    words.push_back(encode(OP_VMOV, .vd(13), .vs1(12)));
    words.push_back(kernels[0].gather(4, 0, kernels[0].ntokens, 1));
    words.push_back(qk(20, 0));
    expose(words, 20, 1, KV_INT8, REG_BYTES / 4);
    env.issue_all(0, words);
    wait_accepted(0);

    words.delete();
    holder_program(kernels[1], 6, slow1, words);
    env.issue_all(1, words);
    wait_irq(5000);
    flush_cycle = probe_cycle;
    env.check_traps();
    if (env.model.ctx[0].trap.cause != TRAP_BOUNDS)
      env.fail($sformatf("flush_qk: model record %s", env.model.ctx[0].trap.show()));
    for (int i = kv_mark; i < kv_reads.size(); i++) if (kv_reads[i].cycle < flush_cycle) reads_before++;
    $display("flush_qk round %0d: trap seen at cycle %0d with %0d of %0d QK group reads done",
             round, flush_cycle, reads_before, 16);
    if (reads_before > 0 && reads_before < 16) mid_qk_rounds++;
    env.resume(0);
    finish();
    expect_no_trap();
    set_reg_cap(0, (NUM_PREGS - NUM_AREGS * NUM_CTX) / 2);
    set_reg_cap(1, (NUM_PREGS - NUM_AREGS * NUM_CTX) / 2);
  endtask

  // e. R18. An error beat flushes context 0 while the beats of its squashed gather arrive
  // right behind it in one run, and context 1 is waiting for registers.
  task flush_drain();
    elk_attn kernels[2];
    int tokens = group_tokens(4);
    int n = token_regs();
    int committed = (NUM_TAGS - 5 - n) / 4;  // groups whose data waits with every tag held
    int inum_x;
    int error_mark;
    longint unsigned slow0;
    longint unsigned slow1;
    longint unsigned error_addr;
    longint unsigned squashed_last;
    longint unsigned release_cycle;
    longint unsigned error_done = 0;
    int squashed_early = 0;
    bit [63:0] words[$];
    bit seen;
    int waited = 0;
    int old_gap = env.axi.r_gap_pct;
    for (int c = 0; c < 2; c++) begin
      kernels[c] = new(c, KV_INT8, 128);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
    end
    slow0 = kernels[0].region + 'hb0_0000;
    slow1 = kernels[1].region + 'hb0_0000;
    fill_bytes(slow0, REG_BYTES);
    fill_bytes(slow1, REG_BYTES);
    env.start_model();
    finish();
    set_reg_cap(1, NUM_PREGS - NUM_AREGS * NUM_CTX);

    // Committed groups, the slow load that keeps the rest uncommitted, the error and the
    // squashed group, each data burst ready 20 cycles after its AR.
    if (committed > 4) committed = 4;
    for (int g = 0; g < committed; g++)
      for (int r = 0; r < 4; r++) env.axi.set_burst_latency(k_burst(kernels[0], 16 * g, r), 20);
    error_addr = kernels[0].token_addr(16 * 5, 0);
    for (int r = 0; r < n; r++) env.axi.set_burst_latency(error_addr + r * REG_BYTES, 20);
    env.axi.add_read_error(error_addr, error_addr + 1);
    for (int r = 0; r < 4; r++) env.axi.set_burst_latency(k_burst(kernels[0], 16 * 6, r), 20);
    squashed_last = k_burst(kernels[0], 16 * 6, 3);
    env.axi.set_burst_latency(slow0, 4 * SLOW);
    env.axi.set_burst_latency(slow1, SLOW);
    env.axi.r_hold = 1;
    env.axi.r_oldest_first = 1;
    error_mark = env.axi.error_reads.size();

    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
    for (int g = 0; g < committed; g++)
      words.push_back(kernels[0].gather(16 + 4 * g, 0, 16 * g, tokens));
    words.push_back(enc_load(12, 1, slow0));
    env.issue_all(0, words);
    inum_x = env.model.ctx[0].inum;
    words.delete();
    words.push_back(encode(OP_VMOV, .vd(13), .vs1(12)));
    words.push_back(gather_n(kernels[0], 14, n, 0, 16 * 5, group_tokens(n)));
    words.push_back(kernels[0].gather(0, 0, 16 * 6, tokens));
    env.issue_all(0, words);
    do begin
      env.wait_cycles(8);
      waited += 8;
      seen = 0;
      foreach (log.reads[i]) if (log.reads[i].addr == squashed_last) seen = 1;
    end while (!seen && waited < 5000);
    if (!seen) env.fail("flush_drain: the squashed group's bursts never reached AR");

    words.delete();
    holder_program(kernels[1], 5 + n, slow1, words);
    env.issue_all(1, words);
    env.wait_cycles(300);
    release_cycle = log.cycle;
    env.axi.r_hold = 0;
    wait_irq(2000);
    env.axi.r_oldest_first = 0;
    env.axi.r_gap_pct = old_gap;
    if (env.axi.error_reads.size() == error_mark) begin
      env.fail("flush_drain: no read reached the burst with the injected error");
    end else begin
      env.model.bus_error(0, inum_x, env.axi.error_reads[$]);
      env.check_traps();
    end
    $display("flush_drain: R released at cycle %0d, trap seen at cycle %0d", release_cycle,
             log.cycle);
    foreach (log.reads[i])
      if (log.reads[i].addr == error_addr) error_done = log.reads[i].done_cycle;
    foreach (log.reads[i])
      if (log.reads[i].addr >= k_burst(kernels[0], 16 * 6, 0) && log.reads[i].addr <= squashed_last)
      begin
        $display("flush_drain: squashed burst 0x%0h, last beat at cycle %0d, error burst at %0d",
                 log.reads[i].addr, log.reads[i].done_cycle, error_done);
        if (log.reads[i].done_cycle > error_done && log.reads[i].done_cycle < log.cycle)
          squashed_early++;
      end
    if (squashed_early == 0)
      env.fail("flush_drain: no beat of the squashed gather arrived between the error and the trap");
    env.resume(0);
    words.delete();
    for (int g = 0; g < committed; g++) expose(words, 16 + 4 * g, 4, KV_INT8, REG_BYTES / 4);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();
    env.axi.read_errors.delete();
    set_reg_cap(1, (NUM_PREGS - NUM_AREGS * NUM_CTX) / 2);
  endtask

  task run();
    start_log();
    start_probe();
    case (scenario)
      "streams_first_group": first_group();
      "streams_no_wait": no_wait();
      "streams_blocked_class": begin
        blocked_class(0);
        blocked_class(1);
      end
      "streams_flush_qk": begin
        for (int round = 0; round < 8; round++) flush_qk(round);
        if (mid_qk_rounds == 0) env.fail("flush_qk: no trap fell while the QK streamed");
      end
      "streams_flush_drain": flush_drain();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask
endclass
