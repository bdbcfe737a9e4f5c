// SCATTER DURING A WALK
// The gather misses in the translator and its walk is slow, so the scatter to the same bytes
// arrives while the walk is in flight. The gather must still return the old bytes.
class elk_test_scatter_during_walk extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "scatter_during_walk");
  endfunction

  task run();
    elk_attn kernel = new(0, KV_INT8, 64);
    bit [63:0] words[$];
    int slot;
    longint unsigned slot_addr;
    start_log();
    kernel.build_memory(env.mem);
    prepare(kernel, 1);
    finish();

    for (int round = 0; round < 4; round++) begin
      longint unsigned walk_from;
      elk_port_event walks[$];
      slot = pick_slot(kernel);
      slot_addr = kernel.token_addr(slot, 0);
      env.axi.slow_regions.delete();
      env.axi.add_slow_region(kernel.bt_base & ~longint'(63), kernel.bt_base + 8 * kernel.blocks() + 64,
                              1200 + 200 * round);
      env.apb.write(APB_XLATE_INV, kernel.seq_id);
      walk_from = log.cycle;
      words.delete();
      words.push_back(enc_cfg_rbase(2, slot_addr));
      words.push_back(enc_cfg_rsize(2, 128, 0));
      words.push_back(kernel.gather(4 * round, 0, slot, 1));
      words.push_back(kernel.cfg_vl(((REG_BYTES / 4 < 32) ? REG_BYTES / 4 : 32) >> (round % 2)));
      words.push_back(enc_scatter(8 + round, 2, 2));
      words.push_back(kernel.gather(16 + 4 * round, 0, slot, 1));
      expose(words, 4 * round, 4, KV_INT8, 8);
      expose(words, 16 + 4 * round, 4, KV_INT8, 8);
      words.push_back(encode(OP_FENCE));
      env.issue_all(0, words);
      finish();

      // The first data read of the round must follow its walk
      walks.delete();
      foreach (log.reads[i])
      if (log.reads[i].id >= NUM_TAGS && log.reads[i].cycle >= walk_from) walks.push_back(log.reads[i]);
      if (walks.size() == 0)
        env.fail($sformatf("scatter_during_walk: round %0d made no walk after XLATE_INV", round));
    end
    env.axi.slow_regions.delete();
    expect_no_trap();
  endtask
endclass

// FLUSH FREES REGISTERS
// Younger gathers wait in a blocked class behind a FENCE when a read error flushes the
// context. Their registers must return to the free list, so that programs needing the whole
// register cap still run.
class elk_test_flush_frees_registers extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "flush_frees_registers");
  endfunction

  // Every register in flight at once behind a gather held in a blocked class.
  task full_cap_program(elk_attn kernel, int held_class, int normal_class);
    bit [63:0] words[$];
    longint unsigned data = kernel.region + 'ha0_0000;
    block_class(held_class);
    words.push_back(encode(OP_CFG_QOS, .fields(36'(held_class))));
    words.push_back(kernel.gather(0, 0, 0, 1));
    words.push_back(encode(OP_CFG_QOS, .fields(36'(normal_class))));
    for (int r = 4; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, data));
    for (int r = 4; r < NUM_AREGS; r += 4)
    words.push_back(encode(OP_VADD, .vd(r), .vs1(r), .vs2(0), .n(4)));
    words.push_back(kernel.cfg_vl(REG_BYTES / 4));
    for (int r = 0; r < NUM_AREGS; r++) words.push_back(enc_scatter(r, 1, 2));
    words.push_back(kernel.cfg_vl(8));
    words.push_back(encode(OP_FENCE));
    env.issue_all(kernel.c, words);
    restore_after(held_class, 1500);
    finish();
  endtask

  task run();
    elk_attn kernel = new(0, KV_INT8, 64);
    bit [63:0] words[$];
    int error_class = 1;
    int blocked = 3;
    int fence_inum;
    int step = 4 * REG_BYTES / 128;
    longint unsigned error_addr;
    int first;
    start_log();
    kernel.build_memory(env.mem);
    prepare(kernel, error_class);
    finish();

    // The read error arrives after every younger gather is queued
    error_addr = kernel.token_addr(0, 1);
    env.axi.add_slow_region(error_addr, error_addr + 128, 1500);
    env.axi.add_read_error(error_addr, error_addr + 128);
    block_class(blocked);
    first = env.model.ctx[0].inum;
    words.push_back(kernel.gather(0, 1, 0, 1));
    words.push_back(encode(OP_FENCE));
    words.push_back(encode(OP_CFG_QOS, .fields(36'(blocked))));
    for (int g = 0; g < 6; g++) words.push_back(kernel.gather(4 + 4 * g, 0, g * step, step));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    fence_inum = first + 1;
    wait_irq(20000);
    env.wait_cycles(200);
    set_quota(blocked, NUM_TAGS);
    env.wait_idle();
    if (env.axi.error_reads.size() == 0) begin
      env.fail("flush_frees_registers: the read error was never given");
      return;
    end
    env.model.bus_error(0, fence_inum, env.axi.error_reads[0]);
    env.check_all();
    env.resume(0);
    env.axi.slow_regions.delete();

    // Twice, with the whole register cap in flight
    words.delete();
    words.push_back(encode(OP_CFG_QOS, .fields(36'(error_class))));
    env.issue_all(0, words);
    full_cap_program(kernel, blocked, error_class);
    full_cap_program(kernel, blocked, error_class);
    expect_no_trap();
  endtask
endclass

// COMMIT AND FLUSH IN ONE CYCLE
// A read error on an early gather of a stream flushes the context while later gathers
// commit. The latency of the error is moved a cycle per attempt until a gather commits in
// the flush cycle. The drain monitor then checks that its data is written.
class elk_test_commit_flush extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "commit_and_flush_same_cycle");
  endfunction

  static function int latency(int attempt);
    return 30 + 11 * attempt;
  endfunction

  task run();
    elk_attn kernel = new(0, KV_INT8, 64);
    int step = 4 * REG_BYTES / 128;
    int attempts = 24;
    start_log();
    kernel.build_memory(env.mem);
    prepare(kernel, 1);
    finish();

    for (int attempt = 0; attempt < attempts; attempt++) begin
      bit [63:0] words[$];
      bit [63:0] rest[$];
      int first = env.model.ctx[0].inum;
      int trap_inum;
      bit [31:0] inum;
      longint unsigned error_addr = kernel.token_addr(16 * (attempt % kernel.blocks()), 1);
      env.axi.add_slow_region(error_addr, error_addr + 128, latency(attempt));
      env.axi.add_read_error(error_addr, error_addr + 128);
      env.axi.error_reads.delete();
      words.push_back(kernel.gather(0, 1, 16 * (attempt % kernel.blocks()), 1));
      for (int g = 0; g < 48; g++)
      words.push_back(kernel.gather(4 + 4 * (g % 7), g % 2, (g * step) % (64 - step), step));
      words.push_back(encode(OP_FENCE));
      env.issue_all(0, words);
      env.wait_idle();
      env.axi.slow_regions.delete();
      if (env.axi.error_reads.size() == 0) begin
        env.fail("commit_and_flush_same_cycle: the read error was never given");
        return;
      end

      // The record names the oldest uncommitted instruction, which only the design knows here.
      // It must lie inside the program. Scatters wait until after the restart, because the
      // model cannot take back a store.
      env.apb.read(APB_TRAP + 4, inum);
      if (inum < first || inum >= first + words.size()) begin
        env.fail($sformatf("commit_and_flush_same_cycle: record names instruction %0d, outside %0d to %0d",
                           inum, first, first + words.size() - 1));
        return;
      end
      env.model.bus_error(0, inum, env.axi.error_reads[0]);
      env.check_traps();
      trap_inum = inum;
      env.resume(0);
      for (int i = trap_inum - first; i < words.size(); i++) rest.push_back(words[i]);
      for (int r = 0; r < NUM_AREGS; r += 4) expose(rest, r, 4, KV_INT8, 8);
      rest.push_back(encode(OP_FENCE));
      env.issue_all(0, rest);
      finish();
      $display("%s: attempt %0d, error latency %0d, record at word %0d of %0d, commits in a flush cycle %0d",
               name, attempt, latency(attempt), inum - first, words.size(),
               env.regmon.commit_flush_cycles);
      if (env.regmon.commit_flush_cycles != 0) return;
    end
    env.fail($sformatf("commit_and_flush_same_cycle: no gather committed in a flush cycle in %0d attempts",
                       attempts));
  endtask
endclass

// TWO-LEVEL TABLE MODE
// Every context streams gathers in its own class. The tables leave out the class of
// context 0, which must get no read until the mode returns to weighted fair queueing.
class elk_test_qos_table extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "qos_table");
  endfunction

  task run();
    elk_attn kernels[NUM_CTX];
    int step = 4 * REG_BYTES / 128;
    longint unsigned from;
    longint unsigned upto;
    int unlisted = 1;
    start_log();
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
    end
    finish();

    for (int e = 0; e < 64; e++) begin
      int k = 2 + e % (NUM_CTX - 1 > 0 ? NUM_CTX - 1 : 1);
      bit [31:0] high = (e < 2 && NUM_CTX > 2) ? {16'b0, 8'(4), 5'b0, 3'(2)} : 0;
      bit [31:0] low = (e >= 48) ? 0 : {16'b0, 8'($urandom_range(8, 1)), 5'b0, 3'(k)};
      env.apb.write(APB_QOS_BASE + QOS_HIGH_TBL + 4 * e, high);
      env.apb.write(APB_QOS_BASE + QOS_LOW_TBL + 4 * e, low);
    end
    env.apb.write(APB_QOS_BASE + QOS_HP_LIMIT, 1);
    env.apb.write(APB_QOS_BASE + QOS_MODE, 1);
    from = log.cycle;

    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      for (int i = 0; i < 24; i++)
      words.push_back(kernels[c].gather(4 * (i % 8), i % 2, (i * step) % (64 - step), step));
      for (int r = 0; r < NUM_AREGS; r += 4) expose(words, r, 4, KV_INT8, 8);
      words.push_back(encode(OP_FENCE));
      env.issue_all(c, words);
    end
    env.wait_cycles(4000);
    upto = log.cycle;
    env.apb.write(APB_QOS_BASE + QOS_MODE, 0);
    finish();
    expect_no_trap();

    foreach (log.reads[i])
    if (log.reads[i].id < NUM_TAGS && log.reads[i].qos == unlisted && log.reads[i].cycle > from + 2 &&
        log.reads[i].cycle < upto)
      env.fail($sformatf("qos_table: class %0d, listed in no table, granted at cycle %0d", unlisted,
                         log.reads[i].cycle));
    for (int k = 2; k <= NUM_CTX; k++) begin
      int bursts = 0;
      foreach (log.reads[i])
      if (log.reads[i].id < NUM_TAGS && log.reads[i].qos == k && log.reads[i].cycle > from &&
          log.reads[i].cycle < upto)
        bursts++;
      $display("qos_table: class %0d took %0d bursts in table mode", k, bursts);
      if (bursts == 0) env.fail($sformatf("qos_table: listed class %0d got no read in table mode", k));
    end
  endtask
endclass
