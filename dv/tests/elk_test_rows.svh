// ACCUMULATOR ROW HAZARDS
class elk_test_rows extends elk_test;
  localparam int ROWS = 128 / GROUP_BYTES;
  localparam int SWEEP = 6;  // distances past the shortest that must each be seen
  localparam int REVISIT_TIMEOUT = 2000;  // cycles

  // REGISTER PLAN
  localparam int REG_KV = 0;  // four groups of four, v0 to v15
  localparam int REG_F32 = 16;  // random FP32, four
  localparam int REG_PROBS = 20;  // two BF16 probability registers
  localparam int REG_FACTORS = 22;
  localparam int REG_SCORES = 23;
  localparam int REG_OUT = 24;  // four, also the query on its way to QLOAD
  localparam int REG_K_SCALES = 28;
  localparam int REG_V_SCALES = 29;

  // DATA AREAS, offsets in a context's region, 16 registers each
  localparam longint unsigned AREA_F32 = 'h40_0000;
  localparam longint unsigned AREA_FACTORS = 'h41_0000;
  localparam longint unsigned AREA_BF16 = 'h42_0000;
  localparam longint unsigned AREA_FP8 = 'h43_0000;
  localparam int AREA_REGS = 16;

  string scenario;
  int phases;
  elk_row_monitor monitor;
  elk_attn kernels[NUM_CTX];
  int query_fmt[NUM_CTX];
  int slot_fmt[NUM_CTX][4];
  int slot_n[NUM_CTX][4];
  int next_slot[NUM_CTX];
  int scale_base[NUM_CTX];  // first token of the scales in v28 and v29
  int scale_count[NUM_CTX];
  int rounds_by_fmt[3];
  int contexts_by_phase[NUM_CTX + 1];

  function new(elk_env env, string name);
    super.new(env, name);
    scenario = name;
    phases = (NUM_CTX == 4) ? 12 : 10;
    void'($value$plusargs("phases=%d", phases));
    // A narrow latency band brings the contexts' groups back together, so that their steps
    // interleave, and R gaps spread one context's steps.
    if (!$test$plusargs("lat_min")) env.axi.read_latency_min = 100;
    if (!$test$plusargs("lat_max")) env.axi.read_latency_max = 140;
    env.axi.r_gap_pct = 20;
  endfunction

  // MEMORY
  function f32_t random_value(real magnitude);
    if ($urandom_range(49) == 0) return random_f32_special(magnitude);
    return real_to_f32(random_real(-magnitude, magnitude));
  endfunction

  // Rescale factors truncate to small exponents, with a special value now and then.
  function f32_t random_factor();
    case ($urandom_range(19))
      0: return F32_PINF;
      1: return 32'h7fc0_0000;
      2: return real_to_f32(-0.5);
      default: return real_to_f32(random_real(-3.9, 3.9));
    endcase
  endfunction

  function void build_memory(int c);
    longint unsigned region = ctx_region(c);
    for (int e = 0; e < AREA_REGS * REG_BYTES / 4; e++) begin
      env.mem.write_word(region + AREA_F32 + 4 * e, random_value(1.0));
      env.mem.write_word(region + AREA_FACTORS + 4 * e, random_factor());
    end
    for (int e = 0; e < AREA_REGS * REG_BYTES / 2; e++) begin
      bf16_t value = random_bf16(2.0);
      env.mem.write_byte(region + AREA_BF16 + 2 * e, value[7:0]);
      env.mem.write_byte(region + AREA_BF16 + 2 * e + 1, value[15:8]);
    end
    for (int b = 0; b < AREA_REGS * REG_BYTES; b++)
    env.mem.write_byte(region + AREA_FP8 + b, random_e4m3());
  endfunction

  static function longint unsigned area_reg(int c, longint unsigned area, int r);
    return ctx_region(c) + area + r * REG_BYTES;
  endfunction

  // PROGRAM PIECES
  static function int capacity(int fmt, int n);
    return n * REG_BYTES / elk_row_monitor::token_bytes(fmt);
  endfunction

  // Group sizes whose token capacity is whole and leaves room for an offset.
  static function void group_sizes(int fmt, ref int choices[$]);
    for (int n = 1; n <= 4; n++) begin
      int t = capacity(fmt, n);
      if (t >= 1 && n * REG_BYTES % elk_row_monitor::token_bytes(fmt) == 0 && t * 16 <= REG_BYTES)
        choices.push_back(n);
    end
  endfunction

  static function int pick_n(int fmt);
    int choices[$];
    group_sizes(fmt, choices);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function void setup(int c, ref bit [63:0] words[$]);
    elk_attn kernel = kernels[c];
    words.push_back(enc_cfg_vl(8, KV_INT8));
    words.push_back(kernel.cfg_seq());
    words.push_back(encode(
                    OP_CFG_GEOM,
                    .fields(36'(kernel.page_shift) | (36'(kernel.head_shift) << 8) |
                            (36'(kernel.k_off) << 16) | (36'(kernel.v_off) << 24))
                    ));
    words.push_back(encode(OP_CFG_QOS, .fields(36'(c))));
    dump_ring(c, words);

    // Every register is written before it is read
    for (int r = 0; r < 16; r += 4) words.push_back(enc_load(r, 4, area_reg(c, AREA_BF16, r)));
    words.push_back(enc_load(REG_F32, 4, area_reg(c, AREA_F32, 0)));
    words.push_back(enc_load(REG_PROBS, 2, area_reg(c, AREA_F32, 4)));
    words.push_back(enc_load(REG_FACTORS, 1, area_reg(c, AREA_FACTORS, 0)));
    words.push_back(enc_load(REG_SCORES, 1, area_reg(c, AREA_F32, 6)));
    words.push_back(enc_load(REG_OUT, 4, area_reg(c, AREA_F32, 8)));
    words.push_back(enc_load(REG_K_SCALES, 2, area_reg(c, AREA_BF16, 0)));
    words.push_back(enc_load(30, 2, area_reg(c, AREA_F32, 12)));
    for (int s = 0; s < 4; s++) slot_fmt[c][s] = -1;
    query_fmt[c] = -1;
    scale_count[c] = 0;
  endfunction

  // Query in the round's format, through v24 to v27.
  function void load_query(int c, int fmt, ref bit [63:0] words[$]);
    if (query_fmt[c] == fmt) return;
    for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
      words.push_back(enc_load(REG_OUT, 4, kernels[c].q_addr + s * 4 * REG_BYTES));
      words.push_back(encode(OP_QLOAD, .vs1(REG_OUT), .n(4), .fields(36'(4 * s))));
    end
    query_fmt[c] = fmt;
  endfunction

  // Page scales of a run of tokens, for every INT8 group of the round.
  function void load_scales(int c, ref bit [63:0] words[$]);
    elk_attn kernel = kernels[c];
    int count = (REG_BYTES / 2 < kernel.ntokens) ? REG_BYTES / 2 : kernel.ntokens;
    scale_base[c] = $urandom_range(kernel.ntokens - count);
    scale_count[c] = count;
    words.push_back(kernel.sgather(REG_K_SCALES, 0, scale_base[c], count));
    words.push_back(kernel.sgather(REG_V_SCALES, 1, scale_base[c], count));
  endfunction

  // Fresh KV data in the next ring slot: paged INT8 tokens by gather, BF16 and FP8 by load.
  // Returns the slot and sets so to the scale offset of its first token.
  function int refill(int c, int fmt, int n, bit is_v, ref int so, ref bit [63:0] words[$]);
    int slot = next_slot[c];
    int base = REG_KV + 4 * slot;
    next_slot[c] = (slot + 1) % 4;
    so = 0;
    if (fmt == KV_INT8) begin
      int t = capacity(fmt, n);
      int first = scale_base[c] + $urandom_range(scale_count[c] - t);
      int nt = $urandom_range(t, 1);
      so = first - scale_base[c];
      words.push_back(elk_test_streams::gather_n(kernels[c], base, n, is_v, first, nt));
    end else begin
      longint unsigned area = (fmt == KV_BF16) ? AREA_BF16 : AREA_FP8;
      words.push_back(enc_load(base, n, area_reg(c, area, $urandom_range(AREA_REGS - n))));
    end
    slot_fmt[c][slot] = fmt;
    slot_n[c][slot] = n;
    return slot;
  endfunction

  // A slot already holding data of the format, or -1.
  function int held_slot(int c, int fmt);
    int slots[$];
    for (int s = 0; s < 4; s++) if (slot_fmt[c][s] == fmt) slots.push_back(s);
    if (slots.size() == 0) return -1;
    return slots[$urandom_range(slots.size() - 1)];
  endfunction

  function void pv(int c, int fmt, bit fresh, ref bit [63:0] words[$]);
    int slot = fresh ? -1 : held_slot(c, fmt);
    int so = 0;
    if (slot < 0) slot = refill(c, fmt, pick_n(fmt), 1, so, words);
    else if (fmt == KV_INT8) so = $urandom_range(scale_count[c] - capacity(fmt, slot_n[c][slot]));
    pv_slot(c, fmt, slot, so, words);
  endfunction

  function void pv_slot(int c, int fmt, int slot, int so, ref bit [63:0] words[$]);
    int n = slot_n[c][slot];
    int t = capacity(fmt, n);
    int po = $urandom_range(REG_BYTES / 16 - t);
    if (po > 15) po = 15;
    words.push_back(encode(
                    OP_PV,
                    .vs1(REG_KV + 4 * slot),
                    .n(n),
                    .vs2(REG_PROBS + $urandom_range(1)),
                    .vs3(REG_V_SCALES),
                    .fields((36'(po) << 8) | 36'(so))
                    ));
  endfunction

  function void qk(int c, int fmt, ref bit [63:0] words[$]);
    int so = 0;
    int slot = refill(c, fmt, pick_n(fmt), 0, so, words);
    words.push_back(encode(
                    OP_QK,
                    .vd(REG_SCORES),
                    .vs1(REG_KV + 4 * slot),
                    .n(slot_n[c][slot]),
                    .vs3(REG_K_SCALES),
                    .fields(36'(so))
                    ));
  endfunction

  function void rescale(int c, ref bit [63:0] words[$]);
    if ($urandom_range(3) == 0)
      words.push_back(enc_load(REG_FACTORS, 1, area_reg(c, AREA_FACTORS, $urandom_range(15))));
    words.push_back(encode(OP_RESCALE, .vs2(REG_FACTORS)));
  endfunction

  // A readout, often of the slice whose first group is in the last row a PV wrote.
  function void accrd(int c, int fmt, int vl, ref bit [63:0] words[$]);
    int slices = 4096 / REG_BYTES;
    int n = $urandom_range(4, 1);
    int slice;
    int head = $urandom_range(QHEADS - 1);
    if (fmt != KV_BF16 && $urandom_range(1))
      slice = (head * HEAD_DIM + (ROWS - 1) * GROUP_BYTES) * 4 / REG_BYTES;
    else slice = $urandom_range(slices - 1);
    if (slice + n > slices) n = slices - slice;
    words.push_back(encode(OP_ACCRD, .vd(REG_OUT), .n(n), .fields(36'(slice))));
    expose(words, REG_OUT, n, fmt, vl);
  endfunction

  // Probabilities as BF16, zero from a random vl on.
  function void probabilities(int fmt, ref int vl, ref bit [63:0] words[$]);
    vl = $urandom_range(REG_BYTES / 4, 1);
    words.push_back(enc_cfg_vl(vl, fmt));
    words.push_back(encode(OP_CVTFB, .vd(REG_PROBS), .vs1(REG_F32 + $urandom_range(3))));
    words.push_back(encode(OP_CVTFB, .vd(REG_PROBS + 1), .vs1(REG_F32 + $urandom_range(3))));
  endfunction

  // ROUNDS
  // One round clears the accumulators in one format, works on them, and reads them all out.
  function void round(int c, int fmt, ref bit [63:0] words[$]);
    int vl;
    int count = $urandom_range(14, 6);
    rounds_by_fmt[fmt]++;
    words.push_back(enc_cfg_vl(8, fmt));
    load_query(c, fmt, words);
    words.push_back(encode(OP_ACCCLR));
    if (fmt == KV_INT8) load_scales(c, words);
    probabilities(fmt, vl, words);

    for (int i = 0; i < count; i++) begin
      if (scenario == "rows_pv") begin
        case ($urandom_range(19))
          0, 1, 2, 3, 4, 5, 6, 7, 8: pv(c, fmt, 1, words);
          9, 10, 11, 12: pv(c, fmt, 0, words);
          13, 14, 15, 16: qk(c, fmt, words);
          17: rescale(c, words);
          18: words.push_back(encode(OP_ACCCLR));
          default: accrd(c, fmt, vl, words);
        endcase
      end else begin
        case ($urandom_range(9))
          0, 1: begin
            pv(c, fmt, $urandom_range(1), words);
            rescale(c, words);
            pv(c, fmt, $urandom_range(1), words);
          end
          2, 3: begin
            pv(c, fmt, $urandom_range(1), words);
            accrd(c, fmt, vl, words);
          end
          4, 5: begin
            pv(c, fmt, $urandom_range(1), words);
            words.push_back(encode(OP_ACCCLR));
            pv(c, fmt, $urandom_range(1), words);
          end
          6: begin
            rescale(c, words);
            pv(c, fmt, 0, words);
          end
          7: begin
            pv(c, fmt, 0, words);
            pv(c, fmt, 0, words);
          end
          8: qk(c, fmt, words);
          default: probabilities(fmt, vl, words);
        endcase
      end
    end

    for (int s = 0; s < 4096 / (4 * REG_BYTES); s++) begin
      words.push_back(encode(OP_ACCRD, .vd(REG_OUT), .n(4), .fields(36'(4 * s))));
      expose(words, REG_OUT, 4, fmt, vl);
    end
  endfunction

  // FORCED REVISITS
  // Each context in turn fills its slot with long PVs, and the other contexts' short PVs are sent
  // while it streams, ahead of its next PV. The array picks the slot whose head arrived first, so
  // the short PVs run between the long ones and the next, whatever the earlier latencies.
  task forced_revisits();
    int sizes[$];
    int vl[NUM_CTX];
    int long_slot[NUM_CTX];
    int short_slot[NUM_CTX];
    group_sizes(KV_FP8, sizes);

    // Data, probabilities and cleared accumulators
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      int so;
      words.push_back(enc_cfg_vl(8, KV_FP8));
      words.push_back(encode(OP_ACCCLR));
      probabilities(KV_FP8, vl[c], words);
      for (int s = 0; s < 4; s++) slot_fmt[c][s] = -1;
      long_slot[c] = refill(c, KV_FP8, sizes[$], 1, so, words);
      short_slot[c] = refill(c, KV_FP8, sizes[0], 1, so, words);
      env.issue_all(c, words);
    end
    finish();

    for (int c = 0; c < NUM_CTX; c++) begin
      revisit(c, long_slot[c], short_slot);
      $display("%s: forced revisit of ctx %0d done at cycle %0d", name, c, env.axi.cycle);
    end

    // Readout
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      for (int s = 0; s < 4096 / (4 * REG_BYTES); s++) begin
        words.push_back(encode(OP_ACCRD, .vd(REG_OUT), .n(4), .fields(36'(4 * s))));
        expose(words, REG_OUT, 4, KV_FP8, vl[c]);
      end
      env.issue_all(c, words);
    end
    finish();
  endtask

  task revisit(int c, int long_slot, int short_slot[NUM_CTX]);
    bit [63:0] words[$];
    longint unsigned dispatched[NUM_CTX];
    bit waiting;
    int waited = 0;

    // Long PVs, all held in the slot
    for (int i = 0; i < MAC_SLOT_DEPTH; i++) pv_slot(c, KV_FP8, long_slot, 0, words);
    env.issue_all(c, words);
    do begin
      @(negedge elk_row_monitor::vrf.clk);
      waited++;
    end while (!(elk_row_monitor::vrf.kv_valid === 1'b1 && elk_row_monitor::vrf.kv_gnt === 1'b1) &&
               waited < REVISIT_TIMEOUT);
    if (waited >= REVISIT_TIMEOUT) begin
      env.fail($sformatf("forced revisit: ctx %0d read no KV group", c));
      return;
    end

    // Short PVs of the other contexts
    dispatched = monitor.mac_dispatched;
    for (int k = 0; k < NUM_CTX; k++)
    if (k != c) begin
      words.delete();
      pv_slot(k, KV_FP8, short_slot[k], 0, words);
      env.issue_all(k, words);
    end
    do begin
      @(posedge env.vif.clk);
      waited++;
      waiting = 0;
      for (int k = 0; k < NUM_CTX; k++)
      if (k != c && monitor.mac_dispatched[k] == dispatched[k]) waiting = 1;
    end while (waiting && waited < REVISIT_TIMEOUT);
    if (waiting) begin
      env.fail($sformatf("forced revisit: the short PVs beside ctx %0d were not dispatched", c));
      return;
    end

    // The revisit, younger than every short PV
    env.wait_cycles(8);
    words.delete();
    pv_slot(c, KV_FP8, long_slot, 0, words);
    env.issue_all(c, words);
    finish();
  endtask

  // COVER
  // The distances and cases the test must reach, keyed as the monitor counts them.
  function void required(ref string keys[$]);
    for (int d = ROWS; d <= ROWS + SWEEP; d++) keys.push_back($sformatf("pv>pv d%0d", d));
    keys.push_back($sformatf("pv>next pv d%0d", ROWS));
    keys.push_back("pv steps in BF16");
    keys.push_back("pv steps in FP8");
    keys.push_back("pv steps in INT8");
    if (scenario == "rows_pv") begin
      keys.push_back("qk then pv of another context");
      keys.push_back("pv then qk of another context");
    end else begin
      keys.push_back($sformatf("pv>rescale d%0d", ROWS));
      keys.push_back($sformatf("rescale>pv d%0d", ROWS));
      keys.push_back($sformatf("pv>accclr d%0d", ROWS));
      keys.push_back($sformatf("accclr>pv d%0d", ROWS));
      keys.push_back("pv>accrd d1");
    end
  endfunction

  function void check_cover();
    string keys[$];
    required(keys);
    foreach (keys[i])
    if (monitor.count(keys[i]) == 0) env.fail($sformatf("cover rows: %s not reached", keys[i]));
    for (int k = 1; k <= NUM_CTX; k++) begin
      string key = $sformatf("pv>pv with %0d other contexts between", k - 1);
      $display("cover rows: phases with %0d contexts %0d", k, contexts_by_phase[k]);
      if (monitor.count(key) == 0) env.fail($sformatf("cover rows: %s not reached", key));
    end
    $display("cover rows: rounds in BF16 %0d, FP8 %0d, INT8 %0d", rounds_by_fmt[KV_BF16],
             rounds_by_fmt[KV_FP8], rounds_by_fmt[KV_INT8]);
  endfunction

  // RUN
  // Phase p runs p + 1 contexts at once for the first phases, then every context or a random
  // number of them.
  task run();
    monitor = new();
    elk_row_monitor::current = monitor;
    if (elk_row_monitor::vrf == null) begin
      env.fail("row monitor probes not connected");
      return;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, $urandom_range(160, 64));
      kernels[c].build_memory(env.mem);
      build_memory(c);
    end
    env.start_model();
    monitor.run();
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      setup(c, words);
      env.issue_all(c, words);
    end

    for (int p = 0; p < phases; p++) begin
      int chosen[$];
      int count = (p < NUM_CTX) ? p + 1 : $urandom_range(1) ? NUM_CTX : $urandom_range(NUM_CTX, 1);
      for (int c = 0; c < NUM_CTX; c++) chosen.push_back(c);
      chosen.shuffle();
      contexts_by_phase[count]++;
      for (int i = 0; i < count; i++) begin
        bit [63:0] words[$];
        int c = chosen[i];
        // Formats in turn, so that every phase of several contexts mixes them
        round(c, (p + c) % 3, words);
        env.issue_all(c, words);
      end
      finish();
      $display("%s: phase %0d with %0d contexts done at cycle %0d", name, p, count, env.axi.cycle);
    end
    forced_revisits();
    expect_no_trap();
    monitor.finish();
    monitor.report();
    check_cover();
    env.errors += monitor.errors;
  endtask
endclass
