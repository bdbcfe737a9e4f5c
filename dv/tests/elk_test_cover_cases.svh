// COVER POINTS OF THE TEST PLAN
class elk_test_cover_cases extends elk_test_directed;
  elk_attn kernels[NUM_CTX];

  function new(elk_env env, string name);
    super.new(env, name);
  endfunction

  function int regs_cap();
    return (NUM_PREGS == 160) ? 32 : 16;
  endfunction

  task set_caps(int c, int rob, int regs);
    env.apb.write(APB_CAPS + 4 * c, {8'd16, 8'(regs), 8'd16, 8'(rob)});
  endtask

  task restore_caps();
    for (int c = 0; c < NUM_CTX; c++) set_caps(c, 48, (NUM_PREGS == 160) ? 16 : 8);
  endtask

  // One INT8 gather of the kernel's head with a chosen register count.
  function bit [63:0] gather_n(elk_attn kernel, int vd, int n, bit is_v, int t0, int nt);
    return encode(OP_GATHER, .vd(vd), .n(n),
                  .fields((36'(is_v) << 31) | (36'(kernel.kv_head) << 27) | (36'(nt) << 16) |
                          36'(t0)));
  endfunction

  task setup_all(int ntokens);
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, ntokens);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
    end
    finish();
  endtask

  function int data_reads_since(longint unsigned from);
    int count = 0;
    foreach (log.reads[i]) if (log.reads[i].id < NUM_TAGS && log.reads[i].cycle >= from) count++;
    return count;
  endfunction

  task expose_all(int c);
    bit [63:0] words[$];
    for (int r = 0; r < NUM_AREGS; r += 4) expose(words, r, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    env.issue_all(c, words);
  endtask

  // FULL REORDER BUFFER
  // The oldest instruction of every context is a gather whose walk takes 4,000 cycles, and
  // behind it each context offers more work than the 64 entries hold. The work is spread over
  // configuration words, fences, one-register loads and ACCCLR, so that neither the register
  // pool nor one issue queue stops decode first.
  task rob_full();
    longint unsigned stall_before;
    longint unsigned stall_rob;
    int head_regs = (REG_BYTES >= 128) ? 1 : 2;
    int loads = (NUM_PREGS - 32 * NUM_CTX - head_regs * NUM_CTX - 4) / NUM_CTX;
    int fences = 12 / NUM_CTX;
    for (int c = 0; c < NUM_CTX; c++) begin
      longint unsigned line = kernels[c].bt_base & ~longint'(63);
      set_caps(c, 64, regs_cap());
      env.axi.add_slow_region(line, line + 64 * ((kernels[c].blocks() + 7) / 8 + 1), 4000);
      env.apb.write(APB_XLATE_INV, kernels[c].seq_id);
    end
    env.apb.read64(APB_CNT_STALL_ROB, stall_before);
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      int n = (REG_BYTES >= 128) ? 1 : 2;
      words.push_back(gather_n(kernels[c], 0, n, 0, 0, 1));
      for (int i = 0; i < 8; i++) words.push_back(kernels[c].cfg_vl(8 + i));
      for (int i = 0; i < loads; i++)
      words.push_back(enc_load(8 + i, 1, kernels[c].region + 'ha0_0000));
      for (int i = 0; i < fences; i++) words.push_back(encode(OP_FENCE));
      for (int i = 0; i < 16; i++) words.push_back(encode(OP_ACCCLR));
      words.push_back(kernels[c].cfg_vl(8));
      env.issue_all(c, words);
    end
    env.wait_cycles(2000);
    begin
      longint unsigned stall_preg;
      longint unsigned stall_iq;
      bit [31:0] status;
      env.apb.read64(APB_CNT_STALL_PREG, stall_preg);
      env.apb.read64(APB_CNT_STALL_IQ, stall_iq);
      env.apb.read(APB_CTX_STATUS, status);
      $display("%s: after 2,000 cycles, register stalls %0d, issue-queue stalls %0d, CTX_STATUS %08h",
               name, stall_preg, stall_iq, status);
    end
    finish();
    env.apb.read64(APB_CNT_STALL_ROB, stall_rob);
    stall_rob -= stall_before;
    $display("%s: decode waited %0d cycles for reorder-buffer room", name, stall_rob);
    // Two contexts of the small build fill their issue queues and the 16 free registers with
    // fewer than 64 instructions, so only the large build must reach the limit.
    if (stall_rob == 0 && NUM_CTX == 4)
      env.fail("rob_full: decode never waited for reorder-buffer room");
    env.axi.slow_regions.delete();
    restore_caps();
    for (int c = 0; c < NUM_CTX; c++) expose_all(c);
    finish();
    expect_no_trap();
  endtask

  // STRICT STORE
  // Gathers and scatters of one context alternate while every gather's reads take 3,000
  // cycles. The eight store generations are then all busy when the eighth scatter commits, so
  // it shares the current generation. A LOAD of the ring line at the end must see every store.
  task store_strict();
    elk_attn kernel = kernels[0];
    bit [63:0] words[$];
    int n = (REG_BYTES >= 128) ? 1 : 2;
    int pairs = 10;
    longint unsigned ring = kernel.region + 'hc0_0000;
    env.axi.add_slow_region(longint'(kernel.frames[0]) << kernel.page_shift,
                            (longint'(kernel.frames[0]) << kernel.page_shift) + (1 << kernel.page_shift),
                            3000);
    words.push_back(enc_cfg_rbase(2, ring));
    words.push_back(enc_cfg_rsize(2, 4096, 0));
    words.push_back(kernel.cfg_vl(8));
    for (int i = 0; i < pairs; i++) begin
      words.push_back(gather_n(kernel, n * (i % 8), n, i % 2, i % 16, 1));
      words.push_back(enc_scatter(24 + i % 8, 2, 2));
    end
    words.push_back(enc_load(20, 2, ring));
    expose(words, 20, 2, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    env.axi.slow_regions.delete();
    expose_all(0);
    finish();
    expect_no_trap();
  endtask

  // EVERY READ TAG OUTSTANDING AT A FLUSH
  // R is held while every context fills its share of the tags with committed gathers. Once
  // every tag is on the bus, context 0 takes an illegal word. The committed gathers must all be
  // written after R is released, and nothing of the words behind the trap.
  task flush_every_tag();
    longint unsigned from = log.cycle;
    int per_ctx = NUM_TAGS / (4 * NUM_CTX);
    int tokens = 4 * REG_BYTES / 128;
    int waited = 0;
    bit [63:0] tail[$];
    env.axi.r_hold = 1;
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      for (int g = 0; g < per_ctx; g++)
      words.push_back(kernels[c].gather(4 * g, g % 2, (g * tokens) % 16, tokens));
      env.issue_all(c, words);
    end
    while (data_reads_since(from) < NUM_TAGS && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (data_reads_since(from) < NUM_TAGS) begin
      env.fail($sformatf("flush_every_tag: %0d of %0d tags sent with R held",
                         data_reads_since(from), NUM_TAGS));
      env.axi.r_hold = 0;
      return;
    end
    tail.push_back(64'hfc00_0000_0000_0000);
    tail.push_back(kernels[0].gather(16, 0, 0, tokens));
    tail.push_back(encode(OP_VADD, .vd(0), .vs1(4), .vs2(8)));
    env.issue_all(0, tail);
    wait_irq(5000);
    begin
      int outstanding = 0;
      foreach (env.axi.reads[i]) if (env.axi.reads[i].id < NUM_TAGS) outstanding++;
      $display("%s: %0d read tags outstanding when the trap was recorded", name, outstanding);
      if (outstanding != NUM_TAGS)
        env.fail($sformatf("flush_every_tag: %0d of %0d tags outstanding at the trap", outstanding,
                           NUM_TAGS));
    end
    env.wait_cycles(50);
    env.axi.r_hold = 0;
    finish();
    if (!env.model.ctx[0].trap.valid || env.model.ctx[0].trap.cause != TRAP_ILLEGAL)
      env.fail("flush_every_tag: the model took no illegal-instruction trap");
    env.resume(0);
    for (int c = 0; c < NUM_CTX; c++) expose_all(c);
    finish();
  endtask

  // BLOCK-TABLE FAULT AFTER THE FIRST BLOCK OF A GATHER
  // Block 7 is cached and block 8 starts a line whose walk takes 1,500 cycles and finds the
  // entry invalid. A second case gets an error response on that walk instead.
  task fault_mid_gather(bit walk_error);
    elk_attn kernel = kernels[0];
    bit [63:0] words[$];
    int tokens = 4 * REG_BYTES / 128;
    int lead = (tokens > 1) ? tokens / 2 : 1;
    longint unsigned line = kernel.bt_base + 64;
    if (kernel.blocks() < 10) begin
      env.fail("fault_mid_gather: the sequence has too few blocks");
      return;
    end
    if (walk_error) env.axi.add_read_error(line, line + 64, 1000);
    else env.poke_dword(kernel.bt_base + 8 * 8, kernel.bt_entry(8, 0));
    if (walk_error) env.model.bt_fault_lines.push_back(line);
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    env.axi.add_slow_region(line, line + 64, 1500);
    words.push_back(kernel.gather(0, 0, 16 * 7, 1));
    words.push_back(encode(OP_FENCE));
    words.push_back(kernel.gather(4, 1, 16 * 8 - lead, (tokens > 1) ? tokens : 2));
    words.push_back(encode(OP_VADD, .vd(8), .vs1(4), .vs2(4)));
    words.push_back(enc_scatter(4, 1, 2));
    env.issue_all(0, words);
    finish();
    env.axi.slow_regions.delete();
    env.axi.read_errors.delete();
    env.model.bt_fault_lines.delete();
    if (!env.model.ctx[0].trap.valid || env.model.ctx[0].trap.cause != TRAP_BT_FAULT ||
        env.model.ctx[0].trap.info != 8)
      env.fail($sformatf("fault_mid_gather: model record %s, expected a fault at block 8",
                         env.model.ctx[0].trap.show()));
    env.poke_dword(kernel.bt_base + 8 * 8, kernel.bt_entry(8, 1));
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    env.resume(0);
    expose_all(0);
    finish();
  endtask

  task run();
    start_log();
    case (name)
      "rob_full": begin
        setup_all(64);
        rob_full();
      end
      "store_strict": begin
        setup_all(64);
        store_strict();
      end
      "flush_every_tag": begin
        setup_all(64);
        flush_every_tag();
      end
      "fault_mid_gather": begin
        setup_all(160);
        fault_mid_gather(0);
        fault_mid_gather(1);
      end
      default: env.fail($sformatf("no cover case %s", name));
    endcase
  endtask
endclass
