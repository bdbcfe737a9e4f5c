class elk_test_attn extends elk_test;
  localparam int ALU_BEAT_BUDGET = 64;
  localparam int KERNEL_REG_CAP = 12;
  int formats[$];
  int tokens;
  bit report_counters;
  elk_attn kernels[$];

  function new(elk_env env, string name, int formats[$], int tokens, bit report_counters = 0);
    super.new(env, name);
    this.formats = formats;
    this.tokens = tokens;
    this.report_counters = report_counters;
    void'($value$plusargs("tokens=%d", this.tokens));
  endfunction

  function void build(int tail_tokens = -1);
    foreach (formats[c]) begin
      int count = (tail_tokens >= 0 && c == 0) ? tail_tokens : tokens;
      elk_attn kernel = new(c, formats[c], count);
      kernel.build_memory(env.mem);
      kernel.build_program();
      kernels.push_back(kernel);
    end
  endfunction

  // Kernel register cap, large build only. ALU results and refills count against the cap until
  // they commit in order, so the reset cap lets one context run ahead and take the registers
  // that the other contexts' gathers need.
  task limit_registers();
    if (NUM_CTX != 4) return;
    foreach (kernels[c]) begin
      bit [31:0] caps;
      env.apb.read(APB_CAPS + 4 * c, caps);
      caps[23:16] = KERNEL_REG_CAP;
      env.apb.write(APB_CAPS + 4 * c, caps);
    end
  endtask

  function void issue();
    foreach (kernels[c]) env.issue_all(c, kernels[c].words);
  endfunction

  // The design's output, and the model's beside it so that NumPy checks the model on its own.
  function void dump();
    foreach (kernels[c]) begin
      string path = $sformatf("%s/%s_ctx%0d.txt", env.outdir, name, c);
      string model_path = $sformatf("%s/%s_ctx%0d_model.txt", env.outdir, name, c);
      if (!kernels[c].dump(path, env.mem, env.mem)) env.fail($sformatf("cannot write %s", path));
      if (!kernels[c].dump(model_path, env.mem, env.model.mem))
        env.fail($sformatf("cannot write %s", model_path));
      $display("attention dump: %s (format %0d, %0d tokens, %0d words)", path, kernels[c].fmt,
               kernels[c].ntokens, kernels[c].words.size());
    end
  endfunction

  // ALU lane beats of each block, counted from the loop's own words. A block starts at a QK
  // that follows a PV, and an ALU instruction takes one beat for every GB / 4 elements of vl.
  function void block_alu_beats(elk_attn kernel, ref int beats[$]);
    int vl = 0;
    bit after_pv = 1;
    beats.delete();
    for (int i = 0; i < kernel.loop_end; i++) begin
      bit [63:0] word = kernel.words[i];
      if (i < kernel.loop_first) begin
        if (word[63:58] == OP_CFG_VL) vl = word[15:0];
        continue;
      end
      case (word[63:58])
        OP_CFG_VL: vl = word[15:0];
        OP_QK: begin
          if (after_pv) beats.push_back(0);
          after_pv = 0;
        end
        OP_PV: after_pv = 1;
        default:
        if (word[63:58] >= OP_VADD && beats.size() != 0)
          beats[$] += (vl + GROUP_BYTES / 4 - 1) / (GROUP_BYTES / 4);
      endcase
    end
  endfunction

  // Held to the budget for INT8 and FP8 on the large build, where a block is 32 tokens.
  function void check_alu_budget();
    foreach (kernels[c]) begin
      int beats[$];
      int worst = 0;
      real total = 0;
      block_alu_beats(kernels[c], beats);
      foreach (beats[b]) begin
        total += beats[b];
        if (beats[b] > worst) worst = beats[b];
      end
      if (beats.size() == 0) begin
        env.fail($sformatf("ctx %0d program has no softmax block", c));
        continue;
      end
      $display("info: ctx %0d program ALU beats per block %0.1f on average, %0d at most", c,
               total / beats.size(), worst);
      if (NUM_CTX == 4 && kernels[c].fmt != KV_BF16 && worst > ALU_BEAT_BUDGET)
        env.fail($sformatf("ctx %0d program takes %0d ALU beats in a block, budget %0d", c, worst,
                           ALU_BEAT_BUDGET));
    end
  endfunction

  function int find_gather(elk_attn kernel, bit last);
    int found = -1;
    foreach (kernel.words[i])
    if (kernel.words[i][63:58] == OP_GATHER) begin
      found = i;
      if (!last) break;
    end
    return found;
  endfunction

  // The window runs from the cycle in which every context has its first gather word
  // accepted to the last KV beat. Counters are read once the run is idle, and the
  // cycles and beats after that beat are taken off.
  task start_window();
    bit ready;
    foreach (kernels[c]) begin
      elk_axi_region region = new();
      region.low  = kernels[c].region + 'h100_0000;
      region.high = kernels[c].region + 'h1000_0000;
      env.axi.kv_regions.push_back(region);
    end
    do begin
      @(posedge env.vif.clk);
      ready = 1;
      foreach (kernels[c]) if (env.cmd.accepted[c] <= find_gather(kernels[c], 0)) ready = 0;
    end while (!ready);
    env.apb.write(APB_CTRL, 1);
    env.axi.clear_counts();
    env.counters_exact = 0;
  endtask

  task report_window();
    longint unsigned cycles;
    longint unsigned beats;
    longint unsigned macs;
    longint unsigned reads;
    longint unsigned read_cycle;
    longint unsigned late_beats = env.axi.tag_beats - env.axi.tag_beats_at_kv;
    string busy_note = (name == "attn_perf") ? "target 0.90 with 4,096 INT8 tokens on four contexts" :
        (name == "attn_perf250") ? "fixed read latency of 250 cycles, reported only, no target" :
        "reported only, the target is that of attn_perf";
    read_cycle = env.axi.cycle;
    env.apb.read64(APB_CNT_CYCLES, cycles);
    env.apb.read64(APB_CNT_RBEATS, beats);
    env.apb.read64(APB_CNT_MACS, macs);
    env.apb.read64(APB_CNT_VRF_RD, reads);
    cycles = (cycles > read_cycle - env.axi.last_kv_cycle) ? cycles - (read_cycle - env.axi.last_kv_cycle) : 0;
    beats = (beats > late_beats) ? beats - late_beats : 0;
    $display(
        "info: window of %0d cycles to the last KV beat, %0d R beats for tags, CNT_MACS %0d, CNT_VRF_RD %0d",
        cycles, beats, macs, reads);
    $display("info: read-beat busy fraction %0.3f (%s)",
             (cycles == 0) ? 0.0 : real'(beats) / real'(cycles), busy_note);
    $display("info: register reads per MAC %0.4f (target 0.125 or less), over the whole run",
             (macs == 0) ? 0.0 : real'(reads) / real'(macs));
    $display(
        "info: conditions %0d contexts, %0d tokens each, formats %p, read latency %0d to %0d cycles",
        formats.size(), tokens, formats, env.axi.read_latency_min, env.axi.read_latency_max);
    if (!(name inside {"attn_perf", "attn_perf250"})) return;
    report_streams();

    // The target run is held to the requirements' figures. The run at a fixed latency of 250
    // cycles reports its busy fraction and is held to the register-read target and to zero
    // bank conflicts only.
    if (cycles == 0 || (name == "attn_perf" && real'(beats) / real'(cycles) < 0.90))
      env.fail($sformatf("read-beat busy fraction %0.3f below the target 0.90",
                         (cycles == 0) ? 0.0 : real'(beats) / real'(cycles)));
    if (macs == 0 || real'(reads) / real'(macs) > 0.125)
      env.fail($sformatf("register reads per MAC %0.4f above the target 0.125",
                         (macs == 0) ? 0.0 : real'(reads) / real'(macs)));
  endtask

  // Counters that explain a missed target, over the same window as the busy fraction but
  // up to the read. Only the bank conflicts of the KV stream have a required value.
  task report_streams();
    string names[11] = '{"CNT_TAGS_USED", "CNT_MAC_BUSY", "CNT_ALU_BUSY", "CNT_MAC_WAIT",
                         "CNT_ALU_WAIT", "CNT_STALL_ROB", "CNT_STALL_PREG", "CNT_STALL_IQ",
                         "CNT_KV_CONFLICT", "CNT_WALKS", "CNT_XL_STALL"};
    bit [15:0] addrs[11] = '{APB_CNT_TAGS_USED, APB_CNT_MAC_BUSY, APB_CNT_ALU_BUSY,
                             APB_CNT_MAC_WAIT, APB_CNT_ALU_WAIT, APB_CNT_STALL_ROB,
                             APB_CNT_STALL_PREG, APB_CNT_STALL_IQ, APB_CNT_KV_CONFLICT,
                             APB_CNT_WALKS, APB_CNT_XL_STALL};
    longint unsigned values[11];
    bit readable[11];
    longint unsigned cycles;
    int blocks = 0;
    env.apb.read64(APB_CNT_CYCLES, cycles);
    foreach (addrs[i]) begin
      int errors = env.apb.errors;
      env.apb.read64(addrs[i], values[i]);
      readable[i] = env.apb.errors == errors;
      if (!readable[i]) env.fail($sformatf("%s cannot be read", names[i]));
    end
    foreach (kernels[c]) begin
      int beats[$];
      block_alu_beats(kernels[c], beats);
      blocks += beats.size();
    end
    $display("info: %0d cycles from the clear to the read", cycles);
    foreach (names[i])
      if (readable[i])
        $display("info: %s %0d (%0.3f a cycle)", names[i], values[i],
                 (cycles == 0) ? 0.0 : real'(values[i]) / real'(cycles));
    $display("info: average tags in use %0.1f of %0d", (cycles == 0) ? 0.0 : real'(values[0]) /
             real'(cycles), NUM_TAGS);
    $display("info: ALU busy cycles per softmax block and context %0.1f (budget %0d), %0d blocks",
             (blocks == 0) ? 0.0 : real'(values[2]) / real'(blocks), ALU_BEAT_BUDGET, blocks);
    if (readable[8] && values[8] != 0)
      env.fail($sformatf("CNT_KV_CONFLICT %0d, the KV read must never lose a cycle to a bank",
                         values[8]));
  endtask

  task run();
    build();
    check_alu_budget();
    env.start_model();
    limit_registers();
    issue();
    if (report_counters) start_window();
    finish();
    expect_no_trap();
    dump();
    if (report_counters) report_window();
  endtask
endclass
