// FULL QUEUES AND SHARED PORTS
class elk_test_rand_pressure extends elk_test_directed;
  elk_rand_prog progs[NUM_CTX];

  function new(elk_env env);
    super.new(env, "rand_pressure");
  endfunction

  // Every context fills its share of the reorder buffer with work that waits on a gather of
  // a blocked class: loads of that class, ALU results and stores of the gathered register,
  // and configuration words.
  task full_rob();
    int k = 6;
    block_class(k);
    for (int c = 0; c < NUM_CTX; c++) begin
      elk_rand_prog prog = progs[c];
      prog.words.delete();
      void'(prog.send(encode(OP_CFG_QOS, .fields(36'(k)))));
      void'(prog.send(prog.gather_word(0, prog.token_bytes() / REG_BYTES > 0 ? prog.token_bytes() / REG_BYTES : 1,
                                       0, 0, 0, 1)));
      for (int i = 0; i < 4; i++) begin
        if (i < 3) void'(prog.send(enc_load(8 + i, 1, prog.random_line(1))));
        void'(prog.send(encode(OP_VADD, .vd(16 + i), .vs1(0), .vs2(0))));
        void'(prog.send(enc_scatter(0, 0, 0)));
        if (i < 3) void'(prog.send(enc_cfg_vl(8 + i % 2, prog.fmt)));
      end
      void'(prog.send(encode(OP_CFG_QOS, .fields(36'(prog.qos)))));
    end
    restore_after(k, 3000);
    finish();
  endtask

  // A gather whose first block is cached and whose next block starts a block-table line that
  // a slow walk must fetch, so the first block's burst is queued before the fault is found.
  task fault_mid_gather();
    elk_rand_prog prog = progs[0];
    int fault_block = 8;
    int n = 4;
    int tcap = n * REG_BYTES / prog.token_bytes();
    longint unsigned line = prog.bt_base + 8 * fault_block;
    if (prog.blocks() <= fault_block) begin
      env.fail("rand_pressure: context 0 has too few blocks for the mid-gather fault");
      return;
    end
    env.poke_dword(line, prog.bt_entry(fault_block, 0));
    env.apb.write(APB_XLATE_INV, prog.seq_id);
    env.axi.add_slow_region(line, line + 64, 1500);
    prog.words.delete();
    void'(prog.send(prog.gather_word(0, n, 0, 0, 16 * (fault_block - 1), 1)));
    void'(prog.send(encode(OP_FENCE)));
    void'(prog.send(prog.gather_word(4, n, 0, 0, 16 * fault_block - tcap / 2, tcap)));
    finish();
    env.axi.slow_regions.delete();
    if (!env.model.ctx[0].trap.valid || env.model.ctx[0].trap.cause != TRAP_BT_FAULT)
      env.fail($sformatf("rand_pressure: mid-gather fault not taken (model %s)",
                         env.model.ctx[0].trap.show()));
    env.poke_dword(line, prog.bt_entry(fault_block, 1));
    env.apb.write(APB_XLATE_INV, prog.seq_id);
    env.resume(0);
  endtask

  // Gathers and scatters of one context alternate while the class is blocked, so a store
  // commits with reads queued in two generations.
  task interleaved_stores();
    int k = 5;
    block_class(k);
    for (int c = 0; c < NUM_CTX; c++) begin
      elk_rand_prog prog = progs[c];
      prog.words.delete();
      void'(prog.send(encode(OP_CFG_QOS, .fields(36'(k)))));
      for (int i = 0; i < 6; i++) begin
        prog.gather();
        prog.scatter();
      end
      void'(prog.send(encode(OP_CFG_QOS, .fields(36'(prog.qos)))));
      void'(prog.send(encode(OP_FENCE)));
    end
    restore_after(k, 2500);
    finish();
  endtask

  // Long ALU groups beside gathers and MAC work on every context.
  task shared_ports();
    for (int c = 0; c < NUM_CTX; c++) begin
      elk_rand_prog prog = progs[c];
      prog.w_gather = 30;
      prog.w_alu = 40;
      prog.w_mac = 20;
      prog.w_scatter = 2;
      prog.w_sgather = 0;
      prog.w_load = 4;
      prog.w_fence = 0;
      prog.w_config = 0;
      prog.plan(0);
      prog.phase(200);
    end
    finish();
  endtask

  task run();
    int formats[] = '{KV_BF16, KV_FP8, KV_INT8};
    start_log();
    env.axi.read_latency_min = 20;
    env.axi.read_latency_max = 120;
    for (int c = 0; c < NUM_CTX; c++) begin
      progs[c] = new(env, c, formats[c % 3]);
      if (c == 0) begin
        progs[c].ntokens = 160;
        progs[c].usable = 160;
      end
      progs[c].build_memory();
    end
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) progs[c].setup();
    finish();
    full_rob();
    interleaved_stores();
    shared_ports();
    expect_no_trap();
    fault_mid_gather();
  endtask
endclass
