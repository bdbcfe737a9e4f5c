// R5, R6, R7, R10 AND THE REUSED REORDER-BUFFER ENTRY
class elk_test_review_flush extends elk_test_directed;
  localparam bit [63:0] ILLEGAL_WORD = 64'hfc00_0000_0000_0000;

  function new(elk_env env);
    super.new(env, "review_flush");
  endfunction

  // Every context's oldest scatter waits on a blocked gather with ready scatters behind it.
  task store_buffer_order();
    elk_attn kernels[NUM_CTX];
    int contexts = (NUM_CTX < 2) ? NUM_CTX : 2;
    for (int c = 0; c < contexts; c++) begin
      bit [63:0] words[$];
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
      words.push_back(enc_cfg_rbase(2, kernels[c].region + 'hc0_0000));
      words.push_back(enc_cfg_rsize(2, 1 << 16, 0));
      env.issue_all(c, words);
    end
    finish();

    for (int c = 0; c < contexts; c++) block_class(c + 1);
    for (int c = 0; c < contexts; c++) begin
      bit [63:0] words[$];
      words.push_back(kernels[c].cfg_vl(REG_BYTES / 4));
      words.push_back(kernels[c].gather(0, 1, pick_slot(kernels[c]), 1));
      words.push_back(enc_scatter(0, 2, 2));
      for (int i = 0; i < 12; i++) words.push_back(enc_scatter(8 + i % 4, 2, 2));
      words.push_back(encode(OP_FENCE));
      env.issue_all(c, words);
    end
    for (int c = 0; c < contexts; c++) restore_after(c + 1, 2000);
    finish();
    expect_no_trap();
    $display("store_buffer_order: done at cycle %0d", log.cycle);
  endtask

  // A committed gather's bursts wait in a blocked class across a trap and RESUME.
  task flush_committed_queued();
    elk_attn kernel = new(0, KV_INT8, 64);
    bit [63:0] words[$];
    int qos = 4;
    longint unsigned blocked_from;
    kernel.build_memory(env.mem);
    prepare(kernel, qos);
    finish();

    block_class(qos);
    blocked_from = log.cycle;
    words.push_back(kernel.gather(0, 0, pick_slot(kernel), 1));
    words.push_back(ILLEGAL_WORD);
    env.issue_all(0, words);
    wait_irq(20000);
    env.check_traps();
    if (env.model.ctx[0].trap.cause != TRAP_ILLEGAL)
      env.fail($sformatf("flush_committed_queued: model record %s", env.model.ctx[0].trap.show()));
    env.resume(0);
    check_no_reads("flush_committed_queued", blocked_from, log.cycle, qos);
    set_quota(qos, NUM_TAGS);
    words.delete();
    words.push_back(kernel.cfg_vl(REG_BYTES / 4));
    words.push_back(encode(OP_VMOV, .vd(1), .vs1(0)));
    words.push_back(enc_scatter(1, 1, 2));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();
    $display("flush_committed_queued: done at cycle %0d", log.cycle);
  endtask

  // Committed gathers queued in a blocked class, ALU work that cycles every reorder-buffer
  // entry, then a trap behind a slow walk, with younger gathers issued in another class.
  task flush_rob_reuse();
    elk_attn kernel = new(0, KV_INT8, 512);
    bit [63:0] words[$];
    bit [63:0] rest[$];
    int blocked = 5;
    int open = 6;
    int step = 4 * REG_BYTES / 128;
    longint unsigned blocked_from;
    kernel.build_memory(env.mem);
    prepare(kernel, blocked);
    finish();

    block_class(blocked);
    blocked_from = log.cycle;
    words.push_back(kernel.gather(0, 0, 0, step));
    words.push_back(kernel.gather(4, 1, step, step));
    for (int i = 0; i < NUM_ROB + 8; i++)
      words.push_back(encode(OP_VMOV, .vd(16 + i % 8), .vs1(8 + i % 4)));
    words.push_back(encode(OP_CFG_QOS, .fields(36'(open))));
    words.push_back(kernel.gather(12, 0, 24 * 16 + 3, 1));
    words.push_back(ILLEGAL_WORD);
    words.push_back(kernel.gather(20, 0, 2 * step, step));
    words.push_back(kernel.gather(24, 1, 3 * step, step));
    env.axi.add_slow_region(kernel.bt_base + 3 * 64, kernel.bt_base + 4 * 64, 3000);
    env.issue_all(0, words);
    wait_irq(20000);
    env.check_traps();
    if (env.model.ctx[0].trap.cause != TRAP_ILLEGAL)
      env.fail($sformatf("flush_rob_reuse: model record %s", env.model.ctx[0].trap.show()));
    $display("flush_rob_reuse: trap at cycle %0d, %0d reads on the bus", log.cycle,
             log.reads_outstanding());
    env.resume(0);
    check_no_reads("flush_rob_reuse", blocked_from, log.cycle, blocked);
    set_quota(blocked, NUM_TAGS);
    rest.push_back(kernel.gather(28, 0, 4 * step, 1));
    for (int r = 0; r < 32; r += 4) expose(rest, r, 4, KV_INT8, 8);
    rest.push_back(encode(OP_FENCE));
    env.issue_all(0, rest);
    finish();
    expect_no_trap();
    env.axi.slow_regions.delete();
  endtask

  // Context 0's gather waits in a blocked class while a younger VMOV overwrites its target
  // and context 1 renames every free register.
  task register_reuse_blocked_class();
    elk_attn kernels[2];
    int qos[2] = '{6, 7};
    longint unsigned data = ctx_region(1) + 'hd0_0000;
    bit [63:0] words[$];
    for (int c = 0; c < 2; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
    end
    fill_f32(data, 4 * REG_BYTES, 100.0);
    for (int c = 0; c < 2; c++) prepare(kernels[c], qos[c]);
    for (int r = 16; r < 32; r += 4) words.push_back(enc_load(r, 4, data + (r - 16) * REG_BYTES));
    env.issue_all(1, words);
    finish();

    block_class(qos[0]);
    words.delete();
    words.push_back(kernels[0].cfg_vl(REG_BYTES / 4));
    words.push_back(kernels[0].gather(0, 0, pick_slot(kernels[0]), 1));
    words.push_back(encode(OP_VMOV, .vd(0), .vs1(9)));
    expose(words, 0, 4, KV_INT8, REG_BYTES / 4);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);

    words.delete();
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_INT8));
    for (int i = 0; i < 2 * NUM_PREGS; i++) begin
      int target = 18 + i % 14;
      int left = 16 + (i + 1) % 16;
      int right = 16 + $urandom_range(15);
      elk_op_e op = (i % 3 == 0) ? OP_VMAX : ((i % 3 == 1) ? OP_VADD : OP_VMUL);
      words.push_back(encode(op, .vd(target), .vs1(left), .vs2(right)));
    end
    for (int r = 16; r < 32; r += 4) expose(words, r, 4, KV_INT8, REG_BYTES / 4);
    words.push_back(encode(OP_FENCE));
    env.issue_all(1, words);
    restore_after(qos[0], 2000);
    finish();
    expect_no_trap();
    $display("register_reuse_blocked_class: done at cycle %0d", log.cycle);
  endtask

  // Error on the last write of a program and on a read of its last gather, with no FENCE.
  task bus_error_late();
    elk_attn kernel = new(0, KV_INT8, 64);
    longint unsigned ring = kernel.region + 'he0_0000;
    bit [63:0] words[$];
    int slot;
    kernel.build_memory(env.mem);
    prepare(kernel, 1);
    words.push_back(enc_cfg_rbase(2, ring));
    words.push_back(enc_cfg_rsize(2, 4096, 0));
    env.issue_all(0, words);
    finish();

    // Last write
    words.delete();
    words.push_back(kernel.cfg_vl(REG_BYTES / 4));
    words.push_back(enc_scatter(8, 2, 2));
    env.axi.add_write_error(ring + REG_BYTES - 64, ring + REG_BYTES);
    env.issue_all(0, words);
    env.wait_idle();
    if (env.axi.error_writes.size() == 0) begin
      env.fail("bus_error_late: no write reached the line with the injected error");
    end else begin
      env.model.bus_error(0, env.model.ctx[0].inum, env.axi.error_writes[$]);
      env.check_all();
    end
    env.resume(0);
    words.delete();
    words.push_back(enc_scatter(9, 2, 2));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();

    // Read of the last gather
    words.delete();
    slot = pick_slot(kernel);
    words.push_back(kernel.gather(16, 1, slot, 1));
    env.axi.add_read_error(kernel.token_addr(slot, 1), kernel.token_addr(slot, 1) + 128);
    env.issue_all(0, words);
    env.wait_idle();
    if (env.axi.error_reads.size() == 0) begin
      env.fail("bus_error_late: no read reached the token with the injected error");
    end else begin
      env.model.bus_error(0, env.model.ctx[0].inum, env.axi.error_reads[$]);
      env.check_all();
    end
    env.resume(0);
    words.delete();
    words.push_back(enc_scatter(10, 2, 2));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    env.axi.write_errors.delete();
    env.axi.read_errors.delete();
    $display("bus_error_late: done at cycle %0d", log.cycle);
  endtask

  task run();
    start_log();
    store_buffer_order();
    flush_committed_queued();
    register_reuse_blocked_class();
    bus_error_late();
    flush_rob_reuse();
  endtask
endclass
