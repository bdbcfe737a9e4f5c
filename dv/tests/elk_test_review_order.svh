// PORT LOG
class elk_port_event;
  longint unsigned cycle;
  longint unsigned done_cycle;  // last R beat or B, 0 while open
  int id;
  longint unsigned addr;
  int qos;
  int beats;
endclass

// Records every AR, AW and their completions, and the beats and tags each class
// holds on the bus.
class elk_port_log;
  virtual elk_tb_if vif;
  longint unsigned cycle;
  elk_port_event reads[$];
  elk_port_event writes[$];
  elk_port_event open_reads[int];
  elk_port_event open_writes[int][$];
  int class_beats[NUM_CLASSES];
  int class_tags[NUM_CLASSES];
  int peak_beats[NUM_CLASSES];
  int peak_tags[NUM_CLASSES];
  longint unsigned active_cycles;  // cycles qactive_o was checked
  int errors;

  function new(virtual elk_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst_n) sample ();
    end
  endtask

  function void sample ();
    if (vif.arvalid && vif.arready) begin
      elk_port_event event_ar = new();
      event_ar.cycle = cycle;
      event_ar.id = vif.arid;
      event_ar.addr = vif.araddr;
      event_ar.qos = vif.arqos;
      event_ar.beats = vif.arlen + 1;
      reads.push_back(event_ar);
      if (event_ar.id < NUM_TAGS) begin
        open_reads[event_ar.id] = event_ar;
        class_beats[event_ar.qos] += event_ar.beats;
        class_tags[event_ar.qos]++;
        if (class_beats[event_ar.qos] > peak_beats[event_ar.qos])
          peak_beats[event_ar.qos] = class_beats[event_ar.qos];
        if (class_tags[event_ar.qos] > peak_tags[event_ar.qos])
          peak_tags[event_ar.qos] = class_tags[event_ar.qos];
      end
    end
    if (vif.rvalid && vif.rready && open_reads.exists(vif.rid)) begin
      elk_port_event event_ar = open_reads[vif.rid];
      class_beats[event_ar.qos]--;
      if (vif.rlast) begin
        event_ar.done_cycle = cycle;
        class_tags[event_ar.qos]--;
        open_reads.delete(vif.rid);
      end
    end
    if (vif.awvalid && vif.awready) begin
      elk_port_event event_aw = new();
      event_aw.cycle = cycle;
      event_aw.id = vif.awid;
      event_aw.addr = vif.awaddr;
      event_aw.qos = vif.awqos;
      event_aw.beats = vif.awlen + 1;
      writes.push_back(event_aw);
      open_writes[event_aw.id].push_back(event_aw);
    end
    if (vif.bvalid && vif.bready && open_writes.exists(
            vif.bid
        ) && open_writes[vif.bid].size() != 0) begin
      elk_port_event event_aw = open_writes[vif.bid].pop_front();
      event_aw.done_cycle = cycle;
    end
  endfunction

  function int reads_outstanding();
    int count = 0;
    foreach (open_reads[id]) count++;
    return count;
  endfunction

  function int writes_outstanding();
    int count = 0;
    foreach (open_writes[id]) count += open_writes[id].size();
    return count;
  endfunction

  // Data reads from a cycle on that overlap a byte range.
  function void reads_over(longint unsigned low, longint unsigned high, longint unsigned from,
                           ref elk_port_event found[$]);
    found.delete();
    foreach (reads[i])
    if (reads[i].id < NUM_TAGS && reads[i].cycle >= from && reads[i].addr < high &&
        reads[i].addr + reads[i].beats * GROUP_BYTES > low)
      found.push_back(reads[i]);
  endfunction

  function void writes_to(longint unsigned line, longint unsigned from,
                          ref elk_port_event found[$]);
    found.delete();
    foreach (writes[i])
    if (writes[i].addr == line && writes[i].cycle >= from) found.push_back(writes[i]);
  endfunction
endclass

// DIRECTED TEST HELPERS
virtual class elk_test_directed extends elk_test;
  elk_port_log log;

  function new(elk_env env, string name);
    super.new(env, name);
    log = new(env.vif);
  endfunction

  task start_log();
    fork
      log.run();
    join_none
  endtask

  // Configuration of a kernel's sequence and class, without its loads.
  static function void seq_setup(elk_attn kernel, int qos, ref bit [63:0] words[$]);
    words.push_back(kernel.cfg_vl(8));
    words.push_back(kernel.cfg_seq());
    words.push_back(encode(
                    OP_CFG_GEOM,
                    .fields(36'(kernel.page_shift) | (36'(kernel.head_shift) << 8) |
                            (36'(kernel.k_off) << 16) | (36'(kernel.v_off) << 24))
                    ));
    words.push_back(encode(OP_CFG_QOS, .fields(36'(qos))));
  endfunction

  // Context setup: sequence, class, dump ring and every register loaded from random bytes,
  // because register contents are undefined after reset.
  task prepare(elk_attn kernel, int qos);
    bit [63:0] words[$];
    longint unsigned data = kernel.region + 'ha0_0000;
    fill_bytes(data, 4 * REG_BYTES);
    env.start_model();
    seq_setup(kernel, qos, words);
    dump_ring(kernel.c, words);
    for (int r = 0; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, data));
    words.push_back(encode(OP_FENCE));
    env.issue_all(kernel.c, words);
  endtask

  task set_quota(int k, int quota);
    env.apb.write(APB_QOS_BASE + QOS_QUOTA + 4 * k, quota);
  endtask

  task block_class(int k);
    set_quota(k, 0);
  endtask

  task restore_after(int k, int cycles);
    fork
      begin
        env.wait_cycles(cycles);
        set_quota(k, NUM_TAGS);
        $display("%s: class %0d restored at cycle %0d", name, k, log.cycle);
      end
    join_none
  endtask

  // A token slot that is not the last of its page, so the next slot is contiguous.
  static function int pick_slot(elk_attn kernel);
    return 16 * $urandom_range(kernel.blocks() - 1) + $urandom_range(14);
  endfunction

  // Reads no data while the class is blocked.
  function void check_no_reads(string label, longint unsigned from, longint unsigned upto, int k);
    foreach (log.reads[i])
    if (log.reads[i].id < NUM_TAGS && log.reads[i].qos == k && log.reads[i].cycle > from + 2 &&
        log.reads[i].cycle < upto)
      env.fail(
          $sformatf(
          "%s: class %0d granted at cycle %0d while its quota was 0", label, k, log.reads[i].cycle
          ));
  endfunction

  task wait_irq(int limit);
    int waited = 0;
    while (env.vif.irq !== 1'b1 && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.vif.irq !== 1'b1) env.fail($sformatf("no interrupt within %0d cycles", limit));
  endtask
endclass

// R1, R4, R8 AND THE COMBINE, GATHER, COMBINE CASE
class elk_test_review_order extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "review_order");
  endfunction

  // V data of context 0 returned with the oldest group of each block last.
  task mac_program_order();
    int formats[$];
    elk_test_attn attn;
    elk_attn kernel;
    int step;
    for (int c = 0; c < NUM_CTX; c++) formats.push_back((c == 0) ? KV_INT8 : KV_BF16);
    attn = new(env, "mac_program_order", formats, 64);
    attn.build();
    kernel = attn.kernels[0];
    step   = kernel.tokens_per_step;
    for (int t = 0; t < kernel.ntokens; t += step) begin
      int group = (t / step) % 4;
      longint unsigned low = kernel.token_addr(t, 1);
      env.axi.add_slow_region(low, low + step * kernel.token_bytes(), 150 + 300 * (3 - group));
    end
    env.start_model();
    attn.issue();
    finish();
    expect_no_trap();
    env.axi.slow_regions.delete();
    $display("review_order: attention with reversed V returns done at cycle %0d", log.cycle);
  endtask

  // S1 to a slot, G of the slot, S2 right after S1. Checks the order on the bus.
  task combine_gather_combine(string label, int wptr, bit block, int aw_stall);
    elk_attn kernel = new(0, KV_INT8, 64);
    int slot;
    int qos = 2;
    longint unsigned slot_addr;
    longint unsigned start;
    bit [63:0] words[$];
    elk_port_event gather_reads[$];
    int old_stall = env.axi.aw_stall_pct;
    kernel.build_memory(env.mem);
    slot = pick_slot(kernel);
    slot_addr = kernel.token_addr(slot, 0);
    prepare(kernel, qos);
    words.push_back(enc_cfg_rbase(2, slot_addr));
    words.push_back(enc_cfg_rsize(2, 128, wptr));
    env.issue_all(0, words);
    finish();

    words.delete();
    env.axi.aw_stall_pct = aw_stall;
    if (block) block_class(qos);
    start = log.cycle;
    words.push_back(kernel.cfg_vl(32));
    words.push_back(enc_scatter(8, 2, 0));
    words.push_back(kernel.gather(0, 0, slot, 1));
    words.push_back(enc_scatter(9, 2, 0));
    expose(words, 0, (REG_BYTES >= 128) ? 1 : 2, KV_INT8, 32);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    if (block) restore_after(qos, 2000);
    finish();
    env.axi.aw_stall_pct = old_stall;
    expect_no_trap();

    // Bus order per line of the slot
    for (longint unsigned line = slot_addr; line < slot_addr + 128; line += 64) begin
      elk_port_event line_writes[$];
      bit s1_here = (wptr < line - slot_addr + 64) && (wptr + 32 > line - slot_addr);
      log.reads_over(line, line + 64, start, gather_reads);
      log.writes_to(line, start, line_writes);
      if (gather_reads.size() == 0) begin
        env.fail($sformatf("%s: no read of line 0x%0h", label, line));
        continue;
      end
      if (s1_here) begin
        if (line_writes.size() < 2)
          env.fail($sformatf(
                   "%s: line 0x%0h written %0d times, expected S1 and S2 apart",
                   label,
                   line,
                   line_writes.size()
                   ));
        else if (line_writes[0].done_cycle == 0 || line_writes[0].done_cycle >= gather_reads[0].cycle)
          env.fail($sformatf(
                   "%s: gather AR at cycle %0d before the B of S1's line 0x%0h (cycle %0d)",
                   label,
                   gather_reads[0].cycle,
                   line,
                   line_writes[0].done_cycle
                   ));
        if (line_writes.size() != 0) line_writes.delete(0);
      end
      foreach (line_writes[i])
      if (line_writes[i].cycle <= gather_reads[$].done_cycle)
        env.fail($sformatf(
                 "%s: S2's AW of line 0x%0h at cycle %0d, before the gather's last beat at %0d",
                 label,
                 line,
                 line_writes[i].cycle,
                 gather_reads[$].done_cycle
                 ));
    end
    log.reads_over(slot_addr, slot_addr + 128, start, gather_reads);
    if (gather_reads.size() != 0)
      $display(
          "%s: slot 0x%0h, write pointer %0d, gather AR at cycle %0d, done at cycle %0d",
          label,
          slot_addr,
          wptr,
          gather_reads[0].cycle,
          log.cycle
      );
  endtask

  // S1's line is acknowledged and its entry taken by S2 while the gather still waits.
  task line_reuse_wait();
    int old_latency[4] = '{
        env.axi.write_latency_min,
        env.axi.write_latency_max,
        env.axi.read_latency_min,
        env.axi.read_latency_max
    };
    env.axi.write_latency_min = 20;
    env.axi.write_latency_max = 20;
    env.axi.read_latency_min  = 250;
    env.axi.read_latency_max  = 250;
    combine_gather_combine("line_reuse_wait", 0, 1, env.axi.aw_stall_pct);
    env.axi.write_latency_min = old_latency[0];
    env.axi.write_latency_max = old_latency[1];
    env.axi.read_latency_min  = old_latency[2];
    env.axi.read_latency_max  = old_latency[3];
  endtask

  // A gather of two slots, then a ring that wraps from the second slot onto the first.
  task gather_then_scatter();
    elk_attn kernel = new(0, KV_INT8, 64);
    int slot;
    int qos = 3;
    longint unsigned slot_addr;
    longint unsigned start;
    bit [63:0] words[$];
    kernel.build_memory(env.mem);
    slot = pick_slot(kernel);
    slot_addr = kernel.token_addr(slot, 0);
    prepare(kernel, qos);
    words.push_back(enc_cfg_rbase(2, slot_addr));
    env.issue_all(0, words);
    finish();

    words.delete();
    block_class(qos);
    start = log.cycle;
    words.push_back(kernel.gather(0, 0, slot, 2));
    words.push_back(kernel.cfg_vl(32));
    words.push_back(enc_cfg_rsize(2, 256, 240));
    words.push_back(enc_scatter(8, 2, 0));
    words.push_back(enc_scatter(9, 2, 0));
    expose(words, 0, (REG_BYTES >= 256) ? 1 : 4, KV_INT8, 32);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    restore_after(qos, 2000);
    finish();
    expect_no_trap();

    for (longint unsigned line = slot_addr; line < slot_addr + 256; line += 64) begin
      elk_port_event line_reads [$];
      elk_port_event line_writes[$];
      log.reads_over(line, line + 64, start, line_reads);
      log.writes_to(line, start, line_writes);
      if (line_reads.size() == 0) begin
        env.fail($sformatf("gather_then_scatter: no read of line 0x%0h", line));
        continue;
      end
      foreach (line_writes[i])
      if (line_writes[i].cycle <= line_reads[$].done_cycle)
        env.fail($sformatf(
                 "gather_then_scatter: AW of line 0x%0h at cycle %0d, before the gather's last beat at %0d",
                 line,
                 line_writes[i].cycle,
                 line_reads[$].done_cycle
                 ));
    end
    $display("gather_then_scatter: slots at 0x%0h, done at cycle %0d", slot_addr, log.cycle);
  endtask

  task run();
    start_log();
    mac_program_order();
    combine_gather_combine("unaligned_ring", 16, 0, env.axi.aw_stall_pct);
    combine_gather_combine("combine_gather_combine", 0, 1, 80);
    line_reuse_wait();
    gather_then_scatter();
  endtask
endclass
