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

  // A low-word read latches the high word for the access right after it, and only for that
  // access. CNT_CYCLES is loaded just below a carry into its high word.
  task high_word_latch();
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] other;
    @(negedge env.vif.clk);
    env.vif.cycles_preset = 64'h0000_0004_ffff_fe00;
    env.vif.cycles_load = 1'b1;
    @(negedge env.vif.clk);
    env.vif.cycles_load = 1'b0;

    env.apb.read(APB_CNT_CYCLES, low);
    env.wait_cycles(1024);
    env.apb.read(APB_CNT_CYCLES + 4, high);
    if (high != 4 || low < 32'hffff_fe00)
      env.fail($sformatf("latched read %08h_%08h, expected high word 4 before the carry", high,
                         low));
    env.apb.read(APB_CNT_CYCLES + 4, high);
    if (high != 5) env.fail($sformatf("second high-word read %0d, expected the live value 5", high));

    // A read of another counter in between drops the latch.
    env.apb.read(APB_CNT_CYCLES, low);
    env.apb.read(APB_CNT_RBEATS, other);
    env.apb.read(APB_CNT_CYCLES + 4, high);
    if (high != 5) env.fail($sformatf("high word %0d after an intervening read, expected 5", high));
    $display("counters: high-word latch checked, CNT_CYCLES %08h_%08h", high, low);
  endtask

  // Counter slots without a counter answer PSLVERR, and the new counters read within their
  // bounds. The units that feed the tag, MAC, ALU and conflict counters do not drive them yet,
  // so only their bounds are checked. A conflict between the KV read and another reader must
  // never happen.
  task new_counters();
    longint unsigned cycles;
    longint unsigned value;
    bit [31:0] data;
    bit slverr;
    bit [15:0] mapped[$] = '{APB_CNT_TAGS_USED, APB_CNT_MAC_BUSY, APB_CNT_ALU_BUSY,
                             APB_CNT_MAC_WAIT, APB_CNT_ALU_WAIT, APB_CNT_STALL_ROB,
                             APB_CNT_STALL_PREG, APB_CNT_STALL_IQ, APB_CNT_KV_CONFLICT};
    env.apb.read64(APB_CNT_CYCLES, cycles);
    foreach (mapped[i]) begin
      env.apb.read64(mapped[i], value);
      $display("info: counters: 0x%04h reads %0d", mapped[i], value);
      if (mapped[i] == APB_CNT_TAGS_USED ? value > cycles * NUM_TAGS : value > cycles)
        env.fail($sformatf("counter 0x%04h is %0d after %0d cycles", mapped[i], value, cycles));
    end
    expect_counter("CNT_KV_CONFLICT", APB_CNT_KV_CONFLICT, 0);
    expect_counter("CNT_QSAT", APB_CNT_QSAT, 0);
    expect_counter("CNT_COPIES", APB_CNT_COPIES, 0);
    for (int a = 'h1f0; a < 'h200; a += 4) begin
      env.apb.transfer(0, 16'(a), 0, data, slverr);
      if (!slverr || data != 0) env.fail($sformatf("unmapped counter slot 0x%04h: PSLVERR %b, data %08h",
                                                    a, slverr, data));
    end
    for (int c = NUM_CTX; c < 4; c++) begin
      env.apb.transfer(0, 16'(APB_CNT_COMMITS + 8 * c), 0, data, slverr);
      if (!slverr) env.fail($sformatf("CNT_COMMITS[%0d] of a missing context answered", c));
    end
  endtask

  // Decode stalls by cause: a context held to four reorder-buffer entries stalls on them.
  task stall_counters();
    bit [63:0] words[$];
    longint unsigned cycles;
    longint unsigned rob_stalls;
    longint unsigned preg_stalls;
    longint unsigned iq_stalls;
    env.apb.write(APB_CAPS, 32'h0804_0c04);
    clear();
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_BF16));
    for (int i = 0; i < 24; i++) words.push_back(encode(OP_VMULI, .vd(12 + i % 4), .vs1(8), .n(1),
                                                       .fields(36'h3f80_0000)));
    env.issue_all(0, words);
    finish();
    env.apb.read64(APB_CNT_CYCLES, cycles);
    env.apb.read64(APB_CNT_STALL_ROB, rob_stalls);
    env.apb.read64(APB_CNT_STALL_PREG, preg_stalls);
    env.apb.read64(APB_CNT_STALL_IQ, iq_stalls);
    $display("counters: decode stalls over %0d cycles: reorder buffer %0d, registers %0d, queue %0d",
             cycles, rob_stalls, preg_stalls, iq_stalls);
    if (rob_stalls == 0) env.fail("no reorder-buffer stall with a cap of four entries");
    if (rob_stalls > cycles || preg_stalls > cycles || iq_stalls > cycles)
      env.fail("a decode stall counter exceeds the cycle count");
    env.apb.write(APB_CAPS, 32'h0800_0c30 | (32'(NUM_PREGS == 160 ? 16 : 8) << 16));
  endtask

  task run();
    start_log();
    attention();
    flush_and_walks();
    high_word_latch();
    new_counters();
    stall_counters();
  endtask
endclass
