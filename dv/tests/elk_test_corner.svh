class elk_test_corner extends elk_test;
  function new(elk_env env);
    super.new(env, "corner");
  endfunction

  task ring_wrap();
    longint unsigned region = ctx_region(0);
    longint unsigned data = region + 'ha0_0000;
    longint unsigned ring = region + 'hb0_0000 + 64 * $urandom_range(31);
    int size = 64 * $urandom_range(4, 2);
    bit [63:0] words[$];
    fill_bytes(data, 8 * REG_BYTES);
    env.start_model();
    words.push_back(enc_load(0, 4, data));
    words.push_back(enc_load(4, 4, data + 4 * REG_BYTES));
    words.push_back(enc_cfg_rbase(2, ring));
    for (int i = 0, wptr = -1; i < 24; i++) begin
      int es = $urandom_range(2);
      int limit = (size < REG_BYTES) ? size : REG_BYTES;
      int vl = $urandom_range(limit >> es, 1);
      words.push_back(enc_cfg_vl(vl, KV_BF16));
      // Start close to the end so most stores wrap inside their burst
      if (wptr < 0 || wptr % (1 << es) != 0 || $urandom_range(2) != 0) begin
        wptr = (size - $urandom_range(vl << es, 1)) & ~((1 << es) - 1);
        words.push_back(enc_cfg_rsize(2, size, wptr));
      end
      words.push_back(enc_scatter($urandom_range(7), 2, es));
      wptr = (wptr + (vl << es)) % size;
    end
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();
  endtask

  task tail_page();
    int formats[$] = '{KV_INT8};
    elk_test_attn attn = new(env, "corner_tail", formats, 16 * $urandom_range(3, 1) + 1);
    attn.build();
    env.start_model();
    attn.issue();
    finish();
    expect_no_trap();
    attn.dump();
  endtask

  // Older gathers commit with every read tag in flight, an illegal instruction
  // flushes the younger ones while their bursts wait for tags, and memory under them changes
  // before they are sent again, so a stale beat that lands is seen.
  task flush_outstanding();
    elk_attn        kernel = new(0, KV_INT8, 256);
    int             older = NUM_TAGS / 4;  // four bursts each, so they take every tag
    int             gathers = 8;  // younger, squashed while queued
    int             step = 4 * REG_BYTES / 128;
    bit      [63:0] words                                                             [$];
    bit      [63:0] rest                                                              [$];
    int             first;
    longint unsigned data = kernel.region + 'ha0_0000;
    kernel.build_memory(env.mem);
    env.axi.add_slow_region(kernel.region + 'h100_0000, kernel.region + 'h1000_0000, 600);
    fill_bytes(data, 4 * REG_BYTES);
    env.start_model();

    // Every register is loaded first, because the restart exposes all of them and some were
    // never written since reset.
    for (int r = 0; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, data));
    kernel.build_setup();
    words = {words, kernel.words};
    dump_ring(0, words);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();

    words.delete();
    $display("corner: flush program starts at cycle %0d", env.axi.cycle);
    for (int g = 0; g < older; g++) words.push_back(kernel.gather(4 * (g % 8), 0, g * step, step));
    words.push_back(64'hfc00_0000_0000_0000);
    for (int g = older; g < gathers + older; g++)
      words.push_back(kernel.gather(4 * (g % 8), 1, (g * step) % 256, step));
    for (int r = 0; r < 32; r += 4) expose(words, r, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    first = env.model.ctx[0].inum;
    env.issue_all(0, words);
    fork
      begin
        int outstanding;
        @(posedge env.vif.irq);
        foreach (env.axi.reads[i]) outstanding += env.axi.reads[i].id < NUM_TAGS;
        $display(
            "corner: %0d of %0d read tags outstanding when the trap record appeared at cycle %0d",
            outstanding, NUM_TAGS, env.axi.cycle);
      end
    join_none
    env.wait_idle();
    env.check_all();
    if (env.model.ctx[0].trap.cause != TRAP_ILLEGAL)
      env.fail($sformatf(
               "flush program did not trap as planned (model %s)", env.model.ctx[0].trap.show()));

    // New V data under the squashed gathers, then the rest
    for (int g = older; g < gathers + older; g++)
      for (int j = 0; j < step; j++) begin
        longint unsigned addr = kernel.token_addr((g * step + j) % 256, 1);
        for (int b = 0; b < 128; b += 8) env.poke_dword(addr + b, {$urandom, $urandom});
      end
    for (int r = 0; r < 32; r += 4) expose(rest, r, 4, KV_INT8, 8);
    rest.push_back(kernel.gather(0, 0, 256 - 1, 1));
    for (int i = env.model.ctx[0].trap.inum - first + 1; i < words.size(); i++)
      rest.push_back(words[i]);
    env.resume(0);
    env.issue_all(0, rest);
    finish();
    expect_no_trap();
    env.axi.slow_regions.delete();
  endtask

  task slow_credits();
    int formats[$] = '{KV_BF16, KV_BF16};
    elk_test_attn attn = new(env, "corner_credit", formats, 64);
    bit [31:0] status;
    longint unsigned done_cycle[2];
    attn.tokens = 64;
    attn.build();
    attn.kernels[1].ntokens = 16;
    attn.kernels[1].build_program();
    env.apb.write(APB_QOS_BASE + QOS_CREDIT + 4 * 1, 8);
    env.axi.add_slow_region(ctx_region(1) + 'h100_0000, ctx_region(1) + 'h1000_0000, 2500);
    env.start_model();
    attn.issue();
    done_cycle = '{0, 0};
    while (done_cycle[0] == 0 || done_cycle[1] == 0) begin
      env.wait_cycles(64);
      env.apb.read(APB_CTX_STATUS, status);
      for (int c = 0; c < 2; c++)
      if (done_cycle[c] == 0 && env.cmd.pending[c].size() == 0 && status[8*c+1] && status[8*c+2])
        done_cycle[c] = env.axi.cycle;
      if (env.axi.cycle > 400000) begin
        env.fail("credit test did not finish");
        break;
      end
    end
    $display("corner: class 0 done at cycle %0d, slow class 1 done at cycle %0d", done_cycle[0],
             done_cycle[1]);
    if (done_cycle[0] >= done_cycle[1])
      env.fail("the context beside the slow class finished after it");
    finish();
    expect_no_trap();
    attn.dump();
    env.axi.slow_regions.delete();
  endtask

  task run();
    ring_wrap();
    tail_page();
    flush_outstanding();
    slow_credits();
  endtask
endclass
