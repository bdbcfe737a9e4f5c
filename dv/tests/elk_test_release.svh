// RELEASE OF PHYSICAL REGISTERS
class elk_test_release extends elk_test_directed;
  elk_attn kernels[NUM_CTX];
  longint unsigned slow_line;  // lines of context 0 that only slow reads reach
  int rounds = 4;

  function new(elk_env env, string name);
    super.new(env, name);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // SETUP
  function int regs_cap();
    return (NUM_PREGS == 160) ? 32 : 16;
  endfunction

  // The smallest INT8 gather, and its token capacity
  function int small_n();
    return (REG_BYTES >= 128) ? 1 : 128 / REG_BYTES;
  endfunction

  function int small_tokens();
    return small_n() * REG_BYTES / 128;
  endfunction

  task set_caps(int c, int regs);
    env.apb.write(APB_CAPS + 4 * c, {8'd8, 8'(regs), 8'd12, 8'd48});
  endtask

  // Every context gets its registers loaded, the query of its kernel, and the largest cap.
  task setup_all();
    env.axi.read_latency_min = 20;
    env.axi.read_latency_max = 60;
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
      load_query(c);
      set_caps(c, regs_cap());
    end
    slow_line = kernels[0].region + 'hb0_0000;
    finish();
  endtask

  task load_query(int c);
    bit [63:0] words[$];
    for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
      words.push_back(enc_load(0, 4, kernels[c].q_addr + s * 4 * REG_BYTES));
      words.push_back(encode(OP_QLOAD, .vs1(0), .n(4), .fields(36'(4 * s))));
    end
    words.push_back(enc_load(0, 4, kernels[c].region + 'ha0_0000));
    env.issue_all(c, words);
  endtask

  function bit [63:0] gather_n(int c, int vd, int n, int t0, int nt);
    return encode(OP_GATHER, .vd(vd), .n(n),
                  .fields((36'(kernels[c].kv_head) << 27) | (36'(nt) << 16) | 36'(t0)));
  endfunction

  function bit [63:0] addi(int vd, int vs1, real imm, int n = 1);
    return encode(OP_VADDI, .vd(vd), .vs1(vs1), .n(n), .fields(36'(real_to_f32(imm))));
  endfunction

  function bit [63:0] muli(int vd, int vs1, real imm, int n = 1);
    return encode(OP_VMULI, .vd(vd), .vs1(vs1), .n(n), .fields(36'(real_to_f32(imm))));
  endfunction

  // A slow line of context 0, one per round, so that an earlier round's slow region stays
  // apart from the next one's.
  function longint unsigned slow_load(int round, int latency);
    longint unsigned line = slow_line + 64 * round;
    env.axi.add_slow_region(line, line + 64, latency);
    return line;
  endfunction

  // OTHER CONTEXTS
  // Short loads and gathers, each read at once by an ALU result and stored, on rotating
  // registers. Every word renames, so a register that comes free is taken at once and
  // written within some tens of cycles.
  task rename_others(int blocks);
    for (int c = 1; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      for (int k = 0; k < blocks; k++) begin
        int loaded = 4 + (2 * k) % 16;
        int t0 = small_tokens() * $urandom_range(64 / small_tokens() - 1);
        words.push_back(enc_load(loaded, 1, kernels[c].region + 'ha0_0000 + 64 * (k % 16)));
        words.push_back(muli(loaded + 1, loaded, 0.5));
        words.push_back(gather_n(c, 24, small_n(), t0, small_tokens()));
        words.push_back(addi(28, 24, 1.0));
        words.push_back(enc_scatter(loaded + 1, 1, 2));
        words.push_back(enc_scatter(28, 1, 2));
      end
      env.issue_all(c, words);
    end
  endtask

  // CHECKS
  task expose_all();
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      for (int r = 0; r < NUM_AREGS; r += 4) expose(words, r, 4, KV_INT8, REG_BYTES / 4);
      words.push_back(encode(OP_FENCE));
      env.issue_all(c, words);
    end
    finish();
  endtask

  // Waits for the last beat of the read of a line.
  task wait_read_done(longint unsigned line, int limit, output longint unsigned done_cycle);
    int waited = 0;
    done_cycle = 0;
    while (waited < limit) begin
      foreach (log.reads[i])
      if (log.reads[i].id < NUM_TAGS && log.reads[i].addr == line && log.reads[i].done_cycle != 0)
        done_cycle = log.reads[i].done_cycle;
      if (done_cycle != 0) return;
      env.wait_cycles(8);
      waited += 8;
    end
    env.fail($sformatf("%s: no read of line 0x%0h finished within %0d cycles", name, line, limit));
  endtask

  function longint unsigned others_renamed();
    longint unsigned total = 0;
    for (int c = 1; c < NUM_CTX; c++) total += env.regmon.allocations[c];
    return total;
  endfunction

  task read_record(int c, output bit [31:0] inum);
    env.apb.read(APB_TRAP + 16 * c + 4, inum);
  endtask

  // R22
  // ALU results A0 wait on a slow load, each followed by a younger A1 that overwrites its
  // architectural register from a ready source. At most two pairs are sent, so that every
  // one of them fits in the context's ALU slot together, which is where early release would
  // commit their mappings. A0's register must not go to another context before A0 has
  // written it, which the sharing monitor checks at every rename and write.
  task committed_write_pending();
    for (int round = 0; round < 2 * rounds; round++) begin
      bit [63:0] words[$];
      int pairs = 1 + round % 2;
      int latency = 600 + 250 * round;
      longint unsigned line = slow_load(round, latency);
      longint unsigned renamed_before;
      longint unsigned done_cycle;
      words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      words.push_back(enc_load(31, 1, line));
      for (int i = 0; i < pairs; i++) begin
        words.push_back(addi(4 + i, 31, 0.25 * (i + 1)));
        words.push_back(muli(4 + i, 12 + i, -2.0));
      end
      for (int i = 0; i < pairs; i++) words.push_back(addi(20 + i, 4 + i, 1.0));
      env.issue_all(0, words);
      renamed_before = others_renamed();
      rename_others(30);
      wait_read_done(line, latency + 4000, done_cycle);
      $display("%s: round %0d, %0d pairs, load latency %0d, %0d registers renamed by other contexts while A0 waited",
               name, round, pairs, latency, others_renamed() - renamed_before);
      if (others_renamed() == renamed_before)
        env.fail($sformatf("%s: round %0d, no other context renamed while A0 waited", name, round));
      finish();
    end
    env.axi.slow_regions.delete();
    expose_all();
    expect_no_trap();
  endtask

  // R23
  // Readers R of v12 and v13 wait on a slow load. A gather G then faults after a slow walk,
  // and the scatters S of v12 and v13 behind it read their sources before the flush squashes
  // them. After RESUME, VMOV overwrites of v12 and v13 commit while the other contexts rename.
  // R must still read its own sources. Two readers and two overwrites fit in the ALU slot
  // together, so that early release could commit the overwrites while R waits.
  task squash_read_source();
    int bad_block = 3;
    longint unsigned table_line = kernels[0].bt_base + 8 * bad_block;
    table_line &= ~longint'(63);
    for (int round = 0; round < rounds; round++) begin
      bit [63:0] words[$];
      bit [63:0] rest[$];
      int first;
      int walk_latency = 500 + 300 * round;
      int load_latency = walk_latency + 1200;
      longint unsigned line = slow_load(round, load_latency);
      env.poke_dword(kernels[0].bt_base + 8 * bad_block, kernels[0].bt_entry(bad_block, 0));
      env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
      env.axi.add_slow_region(table_line, table_line + 64, walk_latency);
      first = env.model.ctx[0].inum;
      words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      words.push_back(enc_load(31, 1, line));
      for (int i = 0; i < 2; i++)
      words.push_back(encode(OP_VADD, .vd(20 + i), .vs1(31), .vs2(12 + i)));
      words.push_back(gather_n(0, 0, small_n(), 16 * bad_block, small_tokens()));
      for (int i = 0; i < 2; i++) words.push_back(enc_scatter(12 + i, 1, 2));
      for (int i = 0; i < 2; i++) words.push_back(encode(OP_VMOV, .vd(12 + i), .vs1(16 + i)));
      env.issue_all(0, words);
      rename_others(30);
      wait_irq(load_latency + 6000);
      env.wait_idle();
      env.check_all();
      if (env.model.ctx[0].trap.cause != TRAP_BT_FAULT)
        env.fail($sformatf("%s: round %0d, model record %s, expected a block-table fault", name,
                           round, env.model.ctx[0].trap.show()));

      // The entry is repaired and the rest sent again while the others keep renaming
      env.poke_dword(kernels[0].bt_base + 8 * bad_block, kernels[0].bt_entry(bad_block, 1));
      env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
      env.axi.slow_regions.delete();
      env.resume(0);
      for (int i = env.model.ctx[0].inum - first; i < words.size(); i++) rest.push_back(words[i]);
      env.issue_all(0, rest);
      rename_others(30);
      finish();
    end
    expose_all();
  endtask

  // R24
  // ALU and QK work on a slow load and a slow K group, then a younger gather that traps,
  // either at once on bounds or after a slow walk. After RESUME, consumers read every result
  // of the chain, so a dropped write hangs them or shows in the data.
  task trap_after_committed_alu();
    int tokens = 4 * REG_BYTES / 128;
    int bad_block = 2;
    longint unsigned table_line = kernels[0].bt_base + 8 * bad_block;
    table_line &= ~longint'(63);
    for (int round = 0; round < rounds; round++) begin
      bit [63:0] words[$];
      bit [63:0] rest[$];
      int first;
      int latency = 500 + 400 * round;
      bit on_bounds = (round % 2 == 0);
      int t0 = tokens * (round % (16 / tokens));
      longint unsigned line = slow_load(round, latency);
      longint unsigned k_low = kernels[0].token_addr(t0, 0);
      env.axi.add_slow_region(k_low, k_low + tokens * 128, latency + 100);
      if (!on_bounds) begin
        env.poke_dword(kernels[0].bt_base + 8 * bad_block, kernels[0].bt_entry(bad_block, 0));
        env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
        env.axi.add_slow_region(table_line, table_line + 64, latency / 2);
      end
      first = env.model.ctx[0].inum;
      words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      words.push_back(kernels[0].gather(0, 0, t0, tokens));
      words.push_back(enc_load(31, 1, line));
      words.push_back(addi(4, 31, 1.0));
      words.push_back(muli(5, 4, 3.0));
      words.push_back(encode(OP_VADD, .vd(6), .vs1(5), .vs2(4)));
      words.push_back(encode(OP_QK, .vd(7), .vs1(0), .n(4), .vs3(29)));
      words.push_back(encode(OP_VMULR, .vd(8), .vs1(7), .vs2(6)));
      words.push_back(encode(OP_RMAX, .vd(9), .vs1(8)));
      words.push_back(enc_cfg_vl(REG_BYTES, KV_INT8));
      words.push_back(addi(12, 0, -1.5, 4));
      words.push_back(encode(OP_VMUL, .vd(16), .vs1(12), .vs2(0), .n(4)));
      if (on_bounds) words.push_back(gather_n(0, 24, small_n(), 64 - small_tokens() + 1,
                                              small_tokens()));
      else words.push_back(gather_n(0, 24, small_n(), 16 * bad_block, small_tokens()));
      words.push_back(encode(OP_VMOV, .vd(4), .vs1(20)));
      words.push_back(encode(OP_VMOV, .vd(12), .vs1(20), .n(4)));
      env.issue_all(0, words);
      rename_others(30);
      wait_irq(latency + 8000);
      env.wait_idle();
      env.check_all();
      if (env.model.ctx[0].trap.cause != (on_bounds ? TRAP_BOUNDS : TRAP_BT_FAULT))
        env.fail($sformatf("%s: round %0d, model record %s", name, round,
                           env.model.ctx[0].trap.show()));

      // A legal gather takes the trapping one's place, and consumers read the chain
      if (!on_bounds) begin
        env.poke_dword(kernels[0].bt_base + 8 * bad_block, kernels[0].bt_entry(bad_block, 1));
        env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
      end
      env.axi.slow_regions.delete();
      env.resume(0);
      rest.push_back(gather_n(0, 24, small_n(), 0, small_tokens()));
      rest.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      rest.push_back(encode(OP_VADD, .vd(20), .vs1(9), .vs2(8)));
      rest.push_back(encode(OP_VADD, .vd(21), .vs1(7), .vs2(6)));
      rest.push_back(encode(OP_VMAX, .vd(22), .vs1(5), .vs2(4)));
      rest.push_back(enc_cfg_vl(REG_BYTES, KV_INT8));
      rest.push_back(encode(OP_VMOV, .vd(24), .vs1(16), .n(4)));
      rest.push_back(encode(OP_VADD, .vd(12), .vs1(12), .vs2(16), .n(4)));
      env.issue_all(0, rest);
      rename_others(20);
      finish();
      expect_no_trap();
    end
    expose_all();
  endtask

  // R25
  // The last work of a kernel is a chain of four ALU instructions on a slow load and four QK
  // that wait for its last result, so that all of it can sit in the stream slots while the
  // load is outstanding. Once the load has returned and no read or write is outstanding, the
  // request must be denied, because the chain has not committed.
  task qchannel_committed_work();
    bit accepted;
    int answer_edge;
    for (int round = 0; round < rounds; round++) begin
      bit [63:0] words[$];
      int delay = 8 * round;
      int latency = 700 + 200 * round;
      longint unsigned line = slow_load(round, latency);
      longint unsigned done_cycle;
      longint unsigned commits_at_request;
      longint unsigned request_cycle;
      longint unsigned falls_before = env.regmon.lane_falls;
      words.push_back(enc_cfg_vl(REG_BYTES, KV_INT8));
      words.push_back(kernels[0].gather(0, 0, 8 * round, 4 * REG_BYTES / 128));
      words.push_back(enc_load(31, 1, line));
      words.push_back(encode(OP_VADDR, .vd(4), .vs1(8), .vs2(31), .n(4)));
      words.push_back(muli(12, 4, 0.75, 4));
      words.push_back(encode(OP_VADD, .vd(4), .vs1(12), .vs2(8), .n(4)));
      words.push_back(encode(OP_RMAX, .vd(29), .vs1(4), .n(4)));
      for (int k = 0; k < 4; k++) words.push_back(encode(OP_QK, .vd(20 + k), .vs1(0), .n(4), .vs3(29)));
      env.issue_all(0, words);
      while (!env.cmd.empty()) env.wait_cycles(1);
      wait_read_done(line, latency + 4000, done_cycle);
      while (log.reads_outstanding() != 0 || log.writes_outstanding() != 0) env.wait_cycles(1);
      env.wait_cycles(delay);
      commits_at_request = env.regmon.commit_events;
      request_cycle = log.cycle;
      q_request($sformatf("round %0d", round), accepted, answer_edge);
      q_release($sformatf("round %0d", round), accepted);
      finish();
      $display("%s: round %0d, request %0d cycles after the last beat, %0d commits after it", name,
               round, request_cycle - done_cycle, env.regmon.commit_events - commits_at_request);
      if (env.regmon.commit_events == commits_at_request)
        env.fail($sformatf("%s: round %0d, nothing committed after the request, so no work was in flight",
                           name, round));
      else if (accepted)
        env.fail($sformatf("%s: round %0d, accepted at edge %0d with %0d commits still to come",
                           name, round, answer_edge,
                           env.regmon.commit_events - commits_at_request));
      if (env.regmon.lane_falls == falls_before)
        env.fail($sformatf("%s: round %0d, the lane-clock monitor measured no fall after the last commit",
                           name, round));
    end
    env.axi.slow_regions.delete();
    expose_all();
    q_request("idle", accepted, answer_edge);
    if (!accepted) env.fail($sformatf("%s: the idle block denied", name));
    q_release("idle", accepted);
    expect_no_trap();
  endtask

  // Q-CHANNEL
  task q_request(string label, output bit accepted, output int answer_edge);
    accepted = 0;
    answer_edge = -1;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b0;
    for (int edge_count = 1; edge_count <= 64 && answer_edge < 0; edge_count++) begin
      @(posedge env.vif.clk);
      #1;
      if (env.vif.qacceptn === 1'b0) begin
        accepted = 1;
        answer_edge = edge_count;
      end else if (env.vif.qdeny === 1'b1) begin
        answer_edge = edge_count;
      end
    end
    if (answer_edge < 0)
      env.fail($sformatf("%s: %s, no answer within 64 cycles of qreqn_i falling", name, label));
    $display("%s: %s, %s at edge %0d", name, label, accepted ? "accept" : "deny", answer_edge);
  endtask

  task q_release(string label, bit accepted);
    int waited = 0;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b1;
    do begin
      @(posedge env.vif.clk);
      #1;
      waited++;
    end while ((accepted ? env.vif.qacceptn !== 1'b1 : env.vif.qdeny !== 1'b0) && waited < 8);
    if (accepted ? env.vif.qacceptn !== 1'b1 : env.vif.qdeny !== 1'b0)
      env.fail($sformatf("%s: %s, no exit within 8 cycles of qreqn_i rising", name, label));
  endtask

  // R27
  // A gather G gets an error response late, after younger ALU results on ready sources have
  // committed, while a reader of G and younger overwrites of the same registers wait behind
  // it. After the record, the registers that no instruction at or after the recorded number
  // names must hold their committed values, and the program then runs again from G.
  task bus_error_restart();
    for (int round = 0; round < rounds; round++) begin
      bit [63:0] words[$];
      bit [63:0] rest[$];
      bit [31:0] inum;
      bit named[NUM_AREGS];
      int first;
      int latency = 800 + 400 * round;
      int t0 = small_tokens() * $urandom_range(16 / small_tokens() - 1);
      longint unsigned error_addr = kernels[0].token_addr(t0, 0);
      env.axi.add_slow_region(error_addr, error_addr + small_tokens() * 128, latency);
      env.axi.add_read_error(error_addr, error_addr + small_tokens() * 128);
      env.axi.error_reads.delete();
      env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
      first = env.model.ctx[0].inum;
      words.push_back(gather_n(0, 0, small_n(), t0, small_tokens()));
      for (int i = 0; i < 4; i++) words.push_back(addi(8 + i, 16 + i, 0.5 * (i + 1)));
      words.push_back(addi(24, 0, 1.0));
      for (int i = 0; i < 12; i++) words.push_back(muli(4 + i, 16 + i % 4, -0.5 * (i + 1)));
      words.push_back(encode(OP_VMAX, .vd(25), .vs1(24), .vs2(17)));
      env.issue_all(0, words);
      rename_others(40);
      wait_irq(latency + 8000);
      env.wait_idle();
      if (env.axi.error_reads.size() == 0) begin
        env.fail($sformatf("%s: round %0d, the read error was never given", name, round));
        return;
      end
      read_record(0, inum);
      $display("%s: round %0d, error latency %0d, record at word %0d of %0d", name, round, latency,
               inum - first, words.size());
      if (inum < first || inum >= first + words.size()) begin
        env.fail($sformatf("%s: round %0d, record names instruction %0d, outside %0d to %0d",
                           name, round, inum, first, first + words.size() - 1));
        return;
      end
      env.model.bus_error(0, inum, env.axi.error_reads[0]);
      env.check_all();
      env.resume(0);

      // Registers named at or after the record are undefined, and so is G's group
      foreach (named[r]) named[r] = 0;
      for (int i = inum - first; i < words.size(); i++) named[words[i][57:53]] = 1;
      for (int r = 0; r < small_n(); r++) named[r] = 1;
      rest.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
      foreach (named[r]) if (!named[r]) rest.push_back(enc_scatter(r, 1, 2));
      rest.push_back(encode(OP_FENCE));
      env.issue_all(0, rest);
      rename_others(20);
      finish();

      // The program again from G
      rest.delete();
      rest.push_back(words[0]);
      for (int i = inum - first; i < words.size(); i++) if (i > 0) rest.push_back(words[i]);
      env.issue_all(0, rest);
      finish();
      env.axi.slow_regions.delete();
    end
    expose_all();
  endtask

  task run();
    start_log();
    setup_all();
    case (name)
      "r22_committed_write_pending": committed_write_pending();
      "r23_squash_read_source": squash_read_source();
      "r24_trap_after_committed_alu": trap_after_committed_alu();
      "r25_qchannel_committed_work": qchannel_committed_work();
      "r27_bus_error_restart": bus_error_restart();
      default: env.fail($sformatf("no release case %s", name));
    endcase
  endtask
endclass

// RANDOM PROGRAMS FOR EARLY RELEASE
// The random generator with ALU results crowded onto a few registers, slow KV pages, more
// planned traps, and in every phase a tail on one context: a gather that gets an error
// response late, then ALU work that reads it and old registers and overwrites the crowded
// ones. The tail holds no store and no configuration word, so the model needs no rewinding.
// After the record, every register the tail names is loaded again, because those the record
// leaves undefined are not known to the test.
class elk_test_rand_release extends elk_test_rand;
  int tail_ctx;
  int unsigned tail_first;
  int unsigned tail_end;
  longint unsigned tail_error;
  bit tail_named[NUM_AREGS];
  int tails;

  function new(elk_env env, string name, int seed);
    super.new(env, name, seed);
    trap_pct = 50;
    mix_formats = 1;
  endfunction

  // Tokens of a context's phase that a gather already reads, by K or V and head
  function bit token_read(int c, bit is_v, int head, int token);
    foreach (progs[c].words[i]) begin
      bit [63:0] word = progs[c].words[i];
      if (word[63:58] != OP_GATHER || word[31] != is_v || int'(word[30:27]) != head) continue;
      if (token >= int'(word[15:0]) && token < int'(word[15:0]) + int'(word[23:16])) return 1;
    end
    return 0;
  endfunction

  function void slow_pages();
    env.axi.slow_regions.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      longint unsigned page = progs[c].page_addr($urandom_range(progs[c].blocks() - 1));
      env.axi.add_slow_region(page, page + (longint'(1) << progs[c].page_shift),
                              $urandom_range(2500, 1000));
    end
  endfunction

  task extend_phase();
    elk_rand_prog prog;
    elk_op_e ops[] = '{OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VADDI, OP_VMULI,
                       OP_EXP2, OP_CEIL, OP_VMOV, OP_RMAX, OP_RSUM, OP_CVTFB};
    int candidates[$];
    int n;
    int vd;
    int t0;
    int nt;
    bit is_v;
    int head;
    int tries = 0;
    int ops_in_tail;
    slow_pages();
    tail_ctx = -1;
    for (int c = 0; c < NUM_CTX; c++)
    if (progs[c].planned == elk_rand_prog::TRAP_PLAN_NONE && !progs[c].trapped())
      candidates.push_back(c);
    if (candidates.size() == 0) return;
    tail_ctx = candidates[$urandom_range(candidates.size() - 1)];
    prog = progs[tail_ctx];

    // A token that no gather of the phase reads, so that only the tail's burst meets the error
    n = prog.legal_gather_n();
    nt = n * REG_BYTES / prog.token_bytes();
    if (nt > prog.usable) nt = prog.usable;
    do begin
      is_v = $urandom_range(1);
      head = $urandom_range(3);
      t0 = $urandom_range(prog.usable - nt);
    end while (token_read(tail_ctx, is_v, head, t0) && ++tries < 50);
    if (tries >= 50) begin
      tail_ctx = -1;
      return;
    end
    tail_error = env.model.token_addr(tail_ctx, is_v, head, t0);
    // The slave takes the first region that holds an address, and a slow page may hold this one
    env.axi.add_slow_region(tail_error, tail_error + prog.token_bytes(), $urandom_range(2500, 1500));
    env.axi.slow_regions.push_front(env.axi.slow_regions.pop_back());
    env.axi.add_read_error(tail_error, tail_error + prog.token_bytes());
    env.axi.error_reads.delete();

    prog.set_vl(REG_BYTES / 4);
    void'(prog.send(encode(OP_FENCE)));
    tail_first = env.model.ctx[tail_ctx].inum;
    foreach (tail_named[r]) tail_named[r] = 0;
    vd = $urandom_range(NUM_AREGS - n);
    void'(prog.send(prog.gather_word(vd, n, is_v, head, t0, nt)));
    for (int r = 0; r < n; r++) tail_named[vd + r] = 1;
    ops_in_tail = $urandom_range(12, 4);
    for (int k = 1; k <= ops_in_tail; k++) begin
      elk_op_e op = ops[$urandom_range(ops.size() - 1)];
      int an = $urandom_range(4, 1);
      int src = (k == 1 || $urandom_range(1) == 0) ? vd : $urandom_range(NUM_AREGS - an);
      int span = (op inside {OP_VADD, OP_VMUL, OP_VMAX}) ? an : 1;
      int dst = $urandom_range(prog.hot_regs - an);
      if (src > NUM_AREGS - an) src = NUM_AREGS - an;
      void'(prog.send(encode(op, .vd(dst), .vs1(src), .vs2($urandom_range(NUM_AREGS - span)),
                             .n(an), .fields(36'(random_f32_special(8.0))))));
      for (int r = 0; r < ((op inside {OP_RMAX, OP_RSUM}) ? 1 : an); r++) tail_named[dst + r] = 1;
    end
    tail_end = env.model.ctx[tail_ctx].inum;
    if (prog.trapped())
      env.fail($sformatf("%s: the tail of ctx %0d traps in the model (%s)", name, tail_ctx,
                         env.model.ctx[tail_ctx].trap.show()));
  endtask

  // The record names the oldest instruction of the tail not committed, or the next number if
  // the whole tail committed before the response. Walks of a
  // planned walk error also answer with errors, so the tail's burst is found by its address.
  task settle_phase();
    bit [31:0] inum;
    int found = -1;
    if (tail_ctx < 0) return;
    foreach (env.axi.error_reads[i])
    if (env.axi.error_reads[i] >= tail_error &&
        env.axi.error_reads[i] < tail_error + progs[tail_ctx].token_bytes())
      found = i;
    if (found < 0) begin
      env.fail($sformatf("%s: the read error of the tail of ctx %0d was never given", name, tail_ctx));
      tail_ctx = -1;
      return;
    end
    env.apb.read(APB_TRAP + 16 * tail_ctx + 4, inum);
    $display("%s: tail of ctx %0d, words %0d to %0d, record at %0d", name, tail_ctx, tail_first,
             tail_end - 1, inum);
    if (inum < tail_first || inum > tail_end)
      env.fail($sformatf("%s: ctx %0d record names instruction %0d, outside %0d to %0d", name,
                         tail_ctx, inum, tail_first, tail_end));
    env.model.bus_error(tail_ctx, inum, env.axi.error_reads[found]);
    tails++;
  endtask

  task after_resume();
    if (tail_ctx < 0) return;
    env.axi.slow_regions.delete();
    foreach (tail_named[r]) if (tail_named[r]) void'(progs[tail_ctx].send(enc_load(r, 1, progs[tail_ctx].random_line(1))));
    tail_ctx = -1;
  endtask

  task run_phase(int number);
    if (number == 0)
      foreach (progs[c]) begin
        progs[c].w_gather = 18;
        progs[c].w_sgather = 2;
        progs[c].w_load = 4;
        progs[c].w_scatter = 8;
        progs[c].w_qscatter = 6;
        progs[c].w_alu = 34;
        progs[c].w_mac = 6;
        progs[c].w_fence = 1;
        progs[c].w_config = 3;
        progs[c].hot_regs = 10;
      end
    super.run_phase(number);
  endtask

  task run();
    super.run();
    if (tails == 0) env.fail($sformatf("%s: no phase ran a tail with a bus error", name));
    else $display("%s: %0d tails with a bus error", name, tails);
    $display("%s: %0d QSCATTER run by the model, CNT_QSAT %0d", name, env.model.qscatters,
             env.model.qsat);
    if (env.model.qscatters == 0) env.fail($sformatf("%s: no QSCATTER ran", name));
  endtask
endclass
