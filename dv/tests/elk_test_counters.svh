class elk_test_counters extends elk_test_directed;
  longint unsigned macs_at_clear;
  int unsigned commits_at_clear[NUM_CTX];
  longint unsigned clear_cycle;

  function new(elk_env env);
    super.new(env, "counters");
  endfunction

  // CTRL bit 0 while idle, on the design, the slave and the model's counts.
  task clear();
    env.apb.write(APB_CTRL, 1);
    clear_cycle = log.cycle;
    env.axi.clear_counts();
    macs_at_clear = env.model.macs;
    foreach (commits_at_clear[c]) commits_at_clear[c] = env.model.ctx[c].commits;
    env.counters_exact = 0;
  endtask

  task expect_counter(string label, bit [15:0] addr, longint unsigned want);
    longint unsigned value;
    env.apb.read64(addr, value);
    if (value != want) env.fail($sformatf("%s %0d, expected %0d", label, value, want));
  endtask

  // Every counter is zero after a clear while idle, and CNT_CYCLES counts the cycles since.
  task check_cleared();
    longint unsigned cycles;
    longint unsigned read_cycle;
    longint unsigned elapsed;
    expect_counter("CNT_RBEATS after clear", APB_CNT_RBEATS, 0);
    expect_counter("CNT_RBUSY after clear", APB_CNT_RBUSY, 0);
    expect_counter("CNT_MACS after clear", APB_CNT_MACS, 0);
    expect_counter("CNT_VRF_RD after clear", APB_CNT_VRF_RD, 0);
    expect_counter("CNT_WALKS after clear", APB_CNT_WALKS, 0);
    expect_counter("CNT_XL_STALL after clear", APB_CNT_XL_STALL, 0);
    for (int c = 0; c < NUM_CTX; c++)
      expect_counter($sformatf("CNT_COMMITS[%0d] after clear", c), APB_CNT_COMMITS + 8 * c, 0);
    for (int k = 0; k < NUM_CLASSES; k++)
      expect_counter($sformatf("CNT_CLASS[%0d] after clear", k), APB_CNT_CLASS + 8 * k, 0);

    // Both APB accesses take two to four edges, so allow that much either side.
    env.apb.read64(APB_CNT_CYCLES, cycles);
    read_cycle = log.cycle;
    elapsed = read_cycle - clear_cycle;
    $display("counters: CNT_CYCLES %0d, %0d edges between the ends of the two accesses", cycles,
             elapsed);
    if (cycles + 8 < elapsed || cycles > elapsed + 2)
      env.fail($sformatf(
               "CNT_CYCLES %0d after %0d edges from the clear to the read", cycles, elapsed));
  endtask

  // Counters against the slave and the model since the last clear.
  task check_since_clear(string label);
    longint unsigned value;
    expect_counter({label, " CNT_RBEATS"}, APB_CNT_RBEATS, env.axi.tag_beats);
    expect_counter({label, " CNT_RBUSY"}, APB_CNT_RBUSY, env.axi.busy_cycles);
    expect_counter({label, " CNT_WALKS"}, APB_CNT_WALKS, env.axi.walks);
    expect_counter({label, " CNT_MACS"}, APB_CNT_MACS, env.model.macs - macs_at_clear);
    for (int c = 0; c < NUM_CTX; c++)
      expect_counter($sformatf("%s CNT_COMMITS[%0d]", label, c), APB_CNT_COMMITS + 8 * c,
                     env.model.ctx[c].commits - commits_at_clear[c]);
    for (int k = 0; k < NUM_CLASSES; k++)
      expect_counter($sformatf("%s CNT_CLASS[%0d]", label, k), APB_CNT_CLASS + 8 * k,
                     env.axi.class_beats[k]);
    env.apb.read64(APB_CNT_VRF_RD, value);
    $display("info: counters %s: CNT_VRF_RD %0d", label, value);
    env.apb.read64(APB_CNT_XL_STALL, value);
    $display("info: counters %s: CNT_XL_STALL %0d", label, value);
    env.apb.read64(APB_CNT_CYCLES, value);
    $display("info: counters %s: CNT_CYCLES %0d, R beats %0d, walks %0d, MACs %0d", label, value,
             env.axi.tag_beats, env.axi.walks, env.model.macs - macs_at_clear);
  endtask

  // Attention on every context in its own class.
  task attention();
    int formats[$];
    elk_test_attn attn;
    for (int c = 0; c < NUM_CTX; c++) formats.push_back((c % 2) ? KV_FP8 : KV_INT8);
    attn = new(env, "counters_attn", formats, 32);
    attn.build();
    env.start_model();
    finish();
    clear();
    check_cleared();
    clear();
    attn.issue();
    finish();
    expect_no_trap();
    check_since_clear("attention");
  endtask

  // Beats of squashed gathers that land after the flush, a cancelled walk, a trapped
  // context's dropped words and configuration words all meet the exact counts. The trap
  // waits on a slow walk while the younger gathers are sent, and their data comes later.
  task flush_and_walks();
    elk_attn kernel = new(0, KV_INT8, 512);
    int step = 4 * REG_BYTES / 128;
    bit [63:0] words[$];
    kernel.build_memory(env.mem);
    prepare(kernel, 2);
    finish();
    clear();

    for (int g = 0; g < 4; g++) begin
      longint unsigned low = kernel.token_addr(128 + g * step, 1);
      env.axi.add_slow_region(low, low + step * 128, 2500);
    end
    env.axi.add_slow_region(kernel.region + 'h100_0000, kernel.region + 'h1000_0000, 400);
    env.axi.add_slow_region(kernel.bt_base + 3 * 64, kernel.bt_base + 4 * 64, 1200);
    env.axi.add_slow_region(kernel.bt_base, kernel.bt_base + 3 * 64, 300);
    for (int g = 0; g < 6; g++) words.push_back(kernel.gather(4 * g, g % 2, g * step, step));
    words.push_back(kernel.gather(24, 0, 24 * 16 + 5, 1));
    words.push_back(64'hfc00_0000_0000_0000);
    for (int g = 0; g < 4; g++) words.push_back(kernel.gather(4 * g, 1, 128 + g * step, step));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    fork
      begin
        @(posedge env.vif.irq);
        $display("counters: trap at cycle %0d with %0d data reads on the bus", log.cycle,
                 log.reads_outstanding());
      end
    join_none
    env.wait_cycles(40);
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    env.wait_idle();
    env.check_traps();
    check_since_clear("flush");
    env.resume(0);

    words.delete();
    words.push_back(kernel.cfg_vl(16));
    words.push_back(kernel.gather(0, 0, 200, 1));
    for (int r = 0; r < 8; r += 4) expose(words, r, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    check_since_clear("resumed");
    env.axi.slow_regions.delete();
  endtask

  task run();
    start_log();
    attention();
    flush_and_walks();
  endtask
endclass
