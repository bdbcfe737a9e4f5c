// FULL QUEUES AND SHARED PORTS
// Directed pressure on what random programs reach rarely: a full reorder buffer, stores that
// commit between gathers of two generations, and ALU results that meet gather drains and
// MAC writes at the register file.
class elk_test_rand_pressure extends elk_test_directed;
  elk_rand_prog progs[NUM_CTX];

  function new(elk_env env);
    super.new(env, "rand_pressure");
  endfunction

  // Every context stops behind a FENCE that waits for a gather of a blocked class, and
  // fills its share of the reorder buffer with configuration words.
  task full_rob();
    int k = 6;
    block_class(k);
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      words.push_back(encode(OP_CFG_QOS, .fields(36'(k))));
      words.push_back(progs[c].gather_word(0, progs[c].legal_gather_n(), 0, 0, 0, 1));
      words.push_back(encode(OP_FENCE));
      for (int i = 0; i < 60; i++) words.push_back(enc_cfg_vl(8 + i % 4, progs[c].fmt));
      words.push_back(encode(OP_CFG_QOS, .fields(36'(progs[c].qos))));
      env.issue_all(c, words);
    end
    restore_after(k, 3000);
    finish();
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
      progs[c].build_memory();
    end
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) progs[c].setup();
    finish();
    full_rob();
    interleaved_stores();
    shared_ports();
    expect_no_trap();
  endtask
endclass
