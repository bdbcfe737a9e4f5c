class elk_test_rand extends elk_test;
  elk_rand_prog progs[NUM_CTX];
  int phases = 8;
  int words_per_phase = 120;
  int trap_pct = 35;
  bit [31:0] caps_reset[NUM_CTX];
  bit noise_done;

  // QoS settings that every phase returns to
  localparam int QUOTA_RESET = NUM_TAGS;
  localparam int CREDIT_RESET = (NUM_TAGS == 64) ? 256 : 64;

  function new(elk_env env, string name, int seed);
    super.new(env, name);
    void'($urandom(seed * 7919 + $urandom));
  endfunction

  // APB ACTIVITY WHILE PROGRAMS RUN
  task qos_write_check(bit [REG_ADDR_W-1:0] offset, bit [31:0] value, bit [31:0] mask);
    bit [31:0] seen;
    env.apb.write(APB_QOS_BASE + offset, value);
    env.apb.read(APB_QOS_BASE + offset, seen);
    if (seen != (value & mask))
      env.fail($sformatf("scheduler register 0x%03h reads %08h after writing %08h", offset, seen,
                         value));
  endtask

  // Both tables list every class, so no class starves in table mode.
  task table_mode(int cycles);
    for (int e = 0; e < 64; e++) begin
      bit [31:0] high = (e < NUM_CLASSES && $urandom_range(1)) ? {16'b0, 8'($urandom_range(8, 1)), 5'b0, 3'(e)} : 0;
      bit [31:0] low = {16'b0, 8'($urandom_range(16, 1)), 5'b0, 3'(e % NUM_CLASSES)};
      if ($urandom_range(3) == 0 && e >= NUM_CLASSES) low[15:8] = 0;
      qos_write_check(QOS_HIGH_TBL + 4 * e, high, 32'h0000_ff07);
      qos_write_check(QOS_LOW_TBL + 4 * e, low, 32'h0000_ff07);
    end
    qos_write_check(QOS_HP_LIMIT, $urandom_range(255), 32'hff);
    qos_write_check(QOS_MODE, 1, 1);
    env.wait_cycles(cycles);
    qos_write_check(QOS_MODE, 0, 1);
  endtask

  // A class that holds no tags for thousands of cycles, then gets its quota back.
  task block_class(int cycles);
    int k = progs[$urandom_range(NUM_CTX - 1)].qos;
    qos_write_check(QOS_QUOTA + 4 * k, 0, 32'hff);
    env.wait_cycles(cycles);
    qos_write_check(QOS_QUOTA + 4 * k, QUOTA_RESET, 32'hff);
  endtask

  task noise(int actions);
    for (int i = 0; i < actions; i++) begin
      env.wait_cycles($urandom_range(800, 100));
      case ($urandom_range(6))
        0: env.apb.write(APB_XLATE_INV, progs[$urandom_range(NUM_CTX - 1)].seq_id);
        1: begin
          int c = $urandom_range(NUM_CTX - 1);
          bit [31:0] caps = caps_reset[c];
          caps[7:0] = $urandom_range(caps_reset[c][7:0], 8);
          caps[15:8] = $urandom_range(caps_reset[c][15:8], 4);
          caps[23:16] = $urandom_range(caps_reset[c][23:16], 4);
          caps[31:24] = $urandom_range(caps_reset[c][31:24], 2);
          env.apb.write(APB_CAPS + 4 * c, caps);
        end
        2: qos_write_check(QOS_WEIGHT + 4 * $urandom_range(NUM_CLASSES - 1), $urandom_range(255),
                           32'hff);
        3: qos_write_check(QOS_CREDIT + 4 * $urandom_range(NUM_CLASSES - 1),
                           $urandom_range(CREDIT_RESET, 8), 32'hffff);
        4: block_class($urandom_range(4000, 2200));
        5: table_mode($urandom_range(3000, 500));
        default: begin
          bit [31:0] status;
          env.apb.read(APB_CTX_STATUS, status);
        end
      endcase
    end
    restore();
    noise_done = 1;
  endtask

  task restore();
    for (int c = 0; c < NUM_CTX; c++) env.apb.write(APB_CAPS + 4 * c, caps_reset[c]);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      env.apb.write(APB_QOS_BASE + QOS_QUOTA + 4 * k, QUOTA_RESET);
      env.apb.write(APB_QOS_BASE + QOS_CREDIT + 4 * k, CREDIT_RESET);
    end
  endtask

  // KV FORMATS
  // With mix_formats set, the last context takes the other tree depth when every context before
  // it drew the same depth as it did. No number is drawn for that, so a seed whose formats were
  // mixed already runs as before.
  bit mix_formats;

  function int mixed_format(int c, int drawn);
    bit deep = drawn == KV_BF16;
    if (!mix_formats || c != NUM_CTX - 1) return drawn;
    for (int k = 0; k < c; k++) if ((progs[k].fmt == KV_BF16) != deep) return drawn;
    if (!deep) return KV_BF16;
    return (progs[0].ntokens % 2 == 0) ? KV_INT8 : KV_FP8;
  endfunction

  // PHASES
  virtual task run_phase(int number);
    bit invalidate[NUM_CTX];
    for (int c = 0; c < NUM_CTX; c++) begin
      progs[c].plan($urandom_range(99) < trap_pct);
      invalidate[c] = progs[c].planned inside {elk_rand_prog::TRAP_PLAN_BT_FAULT,
                                               elk_rand_prog::TRAP_PLAN_WALK_ERROR};
    end
    for (int c = 0; c < NUM_CTX; c++)
    if (invalidate[c]) env.apb.write(APB_XLATE_INV, progs[c].seq_id);
    for (int c = 0; c < NUM_CTX; c++) progs[c].phase(words_per_phase);
    extend_phase();
    $display("%s: phase %0d starts at cycle %0d", name, number, env.axi.cycle);
    for (int c = 0; c < NUM_CTX; c++)
    $display("%s: ctx %0d fmt %0d, %0d words, trap planned %s", name, c, progs[c].fmt,
             progs[c].words.size(), progs[c].planned.name());
    noise_done = 0;
    fork
      noise($urandom_range(6, 2));
      env.wait_idle();
    join
    env.wait_idle();
    settle_phase();
    env.check_all();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!env.model.ctx[c].trap.valid) continue;
      $display("%s: ctx %0d trapped, %s", name, c, env.model.ctx[c].trap.show());
      if (progs[c].repair()) env.apb.write(APB_XLATE_INV, progs[c].seq_id);
      env.resume(c);
      progs[c].fix_rings();
    end
    after_resume();
  endtask

  // Hooks of a variant: more work sent with the phase, records the phase leaves to be
  // entered before the checks, and work after every context has resumed.
  virtual task extend_phase();
  endtask

  virtual task settle_phase();
  endtask

  virtual task after_resume();
  endtask

  // An error response at the end of one context's work: on its last store, or on the read
  // of its last gather. Only a FENCE follows, so the model needs no rewinding.
  task error_tail();
    int c = $urandom_range(NUM_CTX - 1);
    elk_rand_prog prog = progs[c];
    int fence_inum;
    bit [31:0] inum;
    // Walk errors of the planned faults are answered by then
    env.axi.error_reads.delete();
    if ($urandom_range(1)) begin
      int ring = $urandom_range(NUM_RINGS - 1);
      longint unsigned base = env.model.ctx[c].ring_base[ring];
      env.axi.add_write_error(base, base + env.model.ctx[c].ring_size[ring]);
      prog.words.delete();
      prog.set_vl(4);
      if (env.model.ctx[c].ring_wptr[ring] % 4 != 0) prog.fix_rings();
      void'(prog.send(enc_scatter($urandom_range(NUM_AREGS - 1), ring, 2)));
      void'(prog.send(encode(OP_FENCE)));
      fence_inum = env.model.ctx[c].inum - 1;
      env.wait_idle();
      if (env.axi.error_writes.size() == 0) begin
        env.fail("no write reached the ring with the injected error");
        return;
      end
      env.model.bus_error(c, fence_inum, env.axi.error_writes[0]);
    end else begin
      int t0 = $urandom_range(prog.ntokens - 1);
      longint unsigned addr = env.model.token_addr(c, 0, 0, t0);
      env.axi.add_read_error(addr, addr + prog.token_bytes());
      void'(prog.send(prog.gather_word(0, prog.legal_gather_n(), 0, 0, t0, 1)));
      void'(prog.send(encode(OP_FENCE)));
      fence_inum = env.model.ctx[c].inum - 1;
      env.wait_idle();
      if (env.axi.error_reads.size() == 0) begin
        env.fail("no read reached the token with the injected error");
        return;
      end
      env.apb.read(APB_TRAP + 16 * c + 4, inum);
      // The gather may or may not have committed when the response arrives.
      env.model.bus_error(c, (inum == fence_inum - 1) ? fence_inum - 1 : fence_inum,
                          env.axi.error_reads[0]);
    end
    env.check_all();
    env.resume(c);
  endtask

  task run();
    int formats[] = '{KV_BF16, KV_FP8, KV_INT8};
    env.axi.read_latency_min = $urandom_range(60, 20);
    env.axi.read_latency_max = $urandom_range(300, 120);
    env.axi.ar_stall_pct = $urandom_range(40, 5);
    env.axi.aw_stall_pct = $urandom_range(40, 5);
    env.axi.w_stall_pct = $urandom_range(40, 5);
    env.axi.r_gap_pct = $urandom_range(30, 2);
    env.axi.b_gap_pct = $urandom_range(30, 2);
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("phase_words=%d", words_per_phase));

    for (int c = 0; c < NUM_CTX; c++) begin
      progs[c] = new(env, c, mixed_format(c, formats[$urandom_range(2)]));
      progs[c].build_memory();
      env.apb.read(APB_CAPS + 4 * c, caps_reset[c]);
    end
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) progs[c].setup();
    env.wait_idle();
    env.check_all();
    expect_no_trap();

    for (int p = 0; p < phases; p++) run_phase(p);
    error_tail();
    finish();
  endtask
endclass

// BLOCK TABLES LARGER THAN THE TRANSLATOR
// Every context runs random programs over a sequence of 160 / contexts pages, so the live
// logical blocks of all contexts together are far more than the 64 entries the translator
// caches, and lines are evicted and walked again throughout.
class elk_test_large_tables extends elk_test_rand;
  bit touched[int];

  function new(elk_env env, string name, int seed);
    super.new(env, name, seed);
    phases = 4;
    words_per_phase = 150;
  endfunction

  function void count_blocks(int c, bit [63:0] words[$]);
    foreach (words[i]) begin
      int t0 = words[i][15:0];
      int nt = words[i][23:16];
      if (!(words[i][63:58] inside {OP_GATHER, OP_SGATHER}) || nt == 0) continue;
      for (int b = t0 >> 4; b <= (t0 + nt - 1) >> 4; b++) touched[(c << 16) | b] = 1;
    end
  endfunction

  task run();
    int formats[] = '{KV_BF16, KV_FP8, KV_INT8};
    longint unsigned walks;
    env.axi.read_latency_min = $urandom_range(60, 20);
    env.axi.read_latency_max = $urandom_range(300, 120);
    env.axi.ar_stall_pct = $urandom_range(30, 5);
    env.axi.r_gap_pct = $urandom_range(20, 2);
    for (int c = 0; c < NUM_CTX; c++) begin
      progs[c] = new(env, c, formats[$urandom_range(2)]);
      progs[c].ntokens = 16 * (160 / NUM_CTX) - $urandom_range(15);
      progs[c].usable = progs[c].ntokens;
      progs[c].w_gather = 30;
      progs[c].w_sgather = 6;
      progs[c].w_load = 2;
      progs[c].build_memory();
      env.apb.read(APB_CAPS + 4 * c, caps_reset[c]);
    end
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) progs[c].setup();
    env.wait_idle();
    env.check_all();
    expect_no_trap();

    for (int p = 0; p < phases; p++) begin
      run_phase(p);
      for (int c = 0; c < NUM_CTX; c++) count_blocks(c, progs[c].words);
    end
    finish();
    env.apb.read64(APB_CNT_WALKS, walks);
    $display("%s: %0d logical blocks gathered, %0d walks", name, touched.size(), walks);
    if (touched.size() <= XLATE_ENTRIES)
      env.fail($sformatf("%s: only %0d logical blocks gathered, not more than the %0d cached",
                         name, touched.size(), XLATE_ENTRIES));
  endtask
endclass
