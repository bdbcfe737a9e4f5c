class elk_test_tree_mask extends elk_test;
  localparam int K_IMAGES = 8;  // of each format: 0 to 5 plain, 6 NaN and infinity, 7 overflow
  localparam int MASK_IMAGES = 48;  // 0 all clear, 1 all set, 40 on for slow loads
  localparam int SLOW_MASK = 40;

  // REGISTER PLAN
  localparam int REG_K = 0;  // four
  localparam int REG_K2 = 4;  // four
  localparam int REG_MASK = 8;
  localparam int REG_MASK2 = 9;
  localparam int REG_SOURCE = 10;
  localparam int REG_SCALES = 11;
  localparam int REG_SCALES_SPECIAL = 12;
  localparam int REG_SCORES = 16;  // eight, in turn
  localparam int REG_SLOW = 24;
  localparam int REG_GATHER = 28;  // four

  int fmt_of[NUM_CTX];
  bit [63:0] last_word[NUM_CTX];
  int score_turn[NUM_CTX];
  int masked_on[NUM_CTX];
  int points[string];
  string cover_names[$] = '{
      "straddle",
      "offset_at_end",
      "illegal_offset",
      "mask_zeros",
      "mask_ones",
      "masked_nan",
      "masked_inf",
      "masked_scale_zero",
      "masked_scale_inf",
      "masked_scale_nan",
      "mask_from_load",
      "mask_from_alu",
      "mask_read_after_overwrite",
      "mask_in_k_group",
      "mask_is_scale_register",
      "unmasked_after_pv",
      "masked_after_pv",
      "masked_v_nan",
      "unmasked_garbage",
      "unmasked_not_delayed",
      "mask_waits_on_producer",
      "flush_mask_pending",
      "every_context"
  };
  bit [7:0] seq_id[NUM_CTX];

  function new(elk_env env);
    super.new(env, "tree_mask");
  endfunction

  function void hit(string point);
    if (!points.exists(point)) points[point] = 0;
    points[point]++;
  endfunction

  // MEMORY
  static function longint unsigned base_addr(int c);
    return ctx_region(c) + 'h140_0000;
  endfunction

  static function longint unsigned query_addr(int c);
    return base_addr(c);
  endfunction

  static function longint unsigned k_addr(int c, int fmt, int image);
    return base_addr(c) + 'h1_0000 + fmt * 'h1_0000 + image * 'h1000;
  endfunction

  static function longint unsigned mask_addr(int c, int image);
    return base_addr(c) + 'h4_0000 + image * 'h100;
  endfunction

  static function longint unsigned scales_addr(int c, bit special);
    return base_addr(c) + 'h5_0000 + special * 'h100;
  endfunction

  static function longint unsigned bt_addr(int c);
    return base_addr(c) + 'h7_0000;
  endfunction

  static function int frame_of(int c);
    return int'((base_addr(c) + 'h10_0000) >> 16);
  endfunction

  static function bit [63:0] bt_entry(int c, bit valid);
    elk_bt_entry_t entry = '0;
    entry.frame = frame_of(c);
    entry.valid = valid;
    entry.k_scale = 16'h3c00;
    entry.v_scale = 16'h3c00;
    return entry;
  endfunction

  function void write_bf16(longint unsigned addr, bf16_t value);
    env.mem.write_byte(addr, value[7:0]);
    env.mem.write_byte(addr + 1, value[15:8]);
  endfunction

  // The query has 2.0 in dimensions 7 and 8 of every head, so a K token with the largest
  // BF16 values there overflows to an infinite score.
  function void build_memory(int c);
    for (int e = 0; e < HEAD_DIM * QHEADS; e++)
    write_bf16(query_addr(c) + 2 * e, (e % HEAD_DIM inside {7, 8}) ? 16'h4000 : random_bf16(2.0));

    for (int image = 0; image < K_IMAGES; image++) begin
      for (int t = 0; t < 4 * REG_BYTES / 256; t++)
      for (int d = 0; d < HEAD_DIM; d++) begin
        bf16_t value = random_bf16(2.0);
        if (image == 6 && d == 5 && t % 3 == 0) value = 16'h7f80;
        if (image == 6 && d == 5 && t % 3 == 1) value = 16'h7fc1;
        if (image == 7 && d inside {7, 8} && t % 2 == 0) value = {1'(t % 4 != 0), 15'h7f7f};
        write_bf16(k_addr(c, KV_BF16, image) + 256 * t + 2 * d, value);
      end
      for (int b = 0; b < 4 * REG_BYTES; b++) begin
        bit [7:0] code = random_e4m3();
        if (image >= 6 && b % 128 == 3 && (b / 128) % 2 == 0) code = 8'h7f;
        if (image == 7 && b % 128 == 9 && (b / 128) % 4 == 1) code = 8'hff;
        env.mem.write_byte(k_addr(c, KV_FP8, image) + b, code);
        env.mem.write_byte(k_addr(c, KV_INT8, image) + b, 8'($urandom_range(254) - 127));
      end
    end

    for (int image = 0; image < MASK_IMAGES; image++)
    for (int b = 0; b < REG_BYTES; b++)
    env.mem.write_byte(mask_addr(c, image) + b, (image == 0) ? 8'h00 : (image == 1) ? 8'hff :
                       ($urandom_range(3) == 0) ? 8'hff : 8'($urandom));

    // Special scales in turn: +0, -0, +inf, -inf, NaN, then a plain one
    for (int e = 0; e < REG_BYTES / 2; e++) begin
      bf16_t specials[5] = '{16'h0000, 16'h8000, 16'h7f80, 16'hff80, 16'h7fc0};
      write_bf16(scales_addr(c, 0) + 2 * e, f32_to_bf16(real_to_f32(random_real(0.005, 0.05))));
      write_bf16(scales_addr(c, 1) + 2 * e, (e % 6 < 5) ? specials[e%6] :
                 f32_to_bf16(real_to_f32(random_real(0.005, 0.05))));
    end

    // Block 0 valid, block 1 invalid until the flush case repairs it
    env.mem.write_dword(bt_addr(c), bt_entry(c, 1));
    env.mem.write_dword(bt_addr(c) + 8, bt_entry(c, 0));
    env.mem.write_dword(bt_addr(c) + 16, '0);
    seq_id[c] = 8'h90 + 8'(c);
  endfunction

  // ISSUE
  static function int token_bytes(int fmt);
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  static function int capacity(int fmt, int n);
    int bytes = n * REG_BYTES;
    if (bytes % token_bytes(fmt) != 0 || bytes < token_bytes(fmt)) return 0;
    return bytes / token_bytes(fmt);
  endfunction

  static function int random_n(int fmt);
    int choices[$];
    for (int n = 1; n <= 4; n++) if (capacity(fmt, n) != 0) choices.push_back(n);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  static function int largest_n(int fmt);
    for (int n = 4; n >= 1; n--) if (capacity(fmt, n) != 0) return n;
    return 0;
  endfunction

  static function bit writes(bit [63:0] word, int reg_index);
    int vd = word[57:53];
    int n = int'(word[37:36]) + 1;
    if (!elk_model_results::writes_vd(word)) return 0;
    if (word[63:58] inside {OP_RMAX, OP_RSUM, OP_RSUMB, OP_QK}) n = 1;
    return reg_index >= vd && reg_index < vd + n;
  endfunction

  function int send(int c, bit [63:0] word);
    int cause = (word[63:58] == OP_QK) ? send_qk(c, word) : env.issue(c, word);
    last_word[c] = word;
    return cause;
  endfunction

  // The model's scores of a QK are checked against its own unmasked scores, and the
  // cover points are taken from the operands.
  function int send_qk(int c, bit [63:0] w);
    elk_model model = env.model;
    elk_ctx_state s = model.ctx[c];
    int vd = w[57:53];
    int vs1 = w[52:48];
    int vs2 = w[47:43];
    int vs3 = w[42:38];
    int n = int'(w[37:36]) + 1;
    int so = w[6:0];
    int mo = w[15:8];
    bit masked = w[16];
    int tcap = model.capacity(c, n);
    bit legal;
    bit [7:0] kgroup[];
    bit [7:0] mask[];
    bit [7:0] scales[];
    f32_t plain[];
    int cause;
    int wrong = 0;
    if (s.trap.valid) return env.issue(c, w);
    legal = vs1 + n <= NUM_AREGS && tcap != 0 && s.fmt == s.qfmt &&
        !(s.fmt == KV_INT8 && so + tcap > REG_BYTES / 2) && !(masked && mo + tcap > REG_BYTES);
    mask = s.vreg[vs2];
    scales = s.vreg[vs3];
    if (legal) begin
      model.read_group(c, vs1, n, kgroup);
      plain = new[8 * tcap];
      for (int j = 0; j < tcap; j++)
      for (int h = 0; h < QHEADS; h++) plain[j*8+h] = model.qk_score(c, kgroup, scales, j, h, so);
    end

    if (masked && legal) begin
      masked_on[c]++;
      if (mo / GROUP_BYTES != (mo + tcap - 1) / GROUP_BYTES) hit("straddle");
      if (mo + tcap == REG_BYTES) hit("offset_at_end");
      if (vs2 >= vs1 && vs2 < vs1 + n) hit("mask_in_k_group");
      if (vs2 == vs3) hit("mask_is_scale_register");
      if (last_word[c][63:58] == OP_LOAD && writes(last_word[c], vs2)) hit("mask_from_load");
      if (last_word[c][63:58] >= OP_VADD && writes(last_word[c], vs2)) hit("mask_from_alu");
    end
    if (!masked && (mo != 0 || vs2 != 0)) hit("unmasked_garbage");

    cause = env.issue(c, w);
    if (cause != TRAP_NONE) begin
      if (legal) env.fail($sformatf("model trapped a legal QK %016h with cause %0d", w, cause));
      else if (masked && mo + tcap > REG_BYTES) hit("illegal_offset");
      return cause;
    end
    if (!legal) begin
      env.fail($sformatf("model ran an illegal QK %016h", w));
      return cause;
    end

    // Scores, with every clear bit giving -inf and zeros from 8T on
    for (int e = 0; e < REG_BYTES / 4; e++) begin
      f32_t want = 32'h0;
      f32_t seen = elk_model::get_f32(s.vreg[vd], e);
      if (e < 8 * tcap) begin
        int j = e / 8;
        bit clear = masked && !mask[mo+j][e%8];
        want = clear ? F32_NINF : plain[e];
        if (clear && plain[e][30:23] == 8'hff && plain[e][22:0] != 0) hit("masked_nan");
        if (clear && plain[e][30:0] == 31'h7f80_0000) hit("masked_inf");
        if (clear && s.fmt == KV_INT8) begin
          bf16_t scale = elk_model::get_bf16(scales, so + j);
          if (scale[14:0] == 0) hit("masked_scale_zero");
          if (scale[14:0] == 15'h7f80) hit("masked_scale_inf");
          if (scale[14:7] == 8'hff && scale[6:0] != 0) hit("masked_scale_nan");
        end
      end
      if (seen != want && wrong++ < 4)
        env.fail($sformatf("model QK %016h element %0d: %08h, expected %08h", w, e, seen, want));
    end
    if (masked) begin
      bit any_set = 0;
      bit any_clear = 0;
      for (int j = 0; j < tcap; j++) begin
        any_set |= mask[mo+j] != 0;
        any_clear |= mask[mo+j] != 8'hff;
      end
      if (!any_set) hit("mask_zeros");
      if (!any_clear) hit("mask_ones");
    end
    return cause;
  endfunction

  function void show(int c, int vd);
    void'(send(c, enc_scatter(vd, 1, 2)));
  endfunction

  function int next_scores(int c);
    score_turn[c] = (score_turn[c] + 1) % 8;
    return REG_SCORES + score_turn[c];
  endfunction

  // SETUP
  // Every register is written first, so that a vs2 left in the word of an unmasked QK
  // always names a defined register.
  function void setup(int c, int fmt);
    bit [63:0] words[$];
    fmt_of[c] = fmt;
    dump_ring(c, words);
    foreach (words[i]) void'(send(c, words[i]));
    void'(send(c, enc_cfg_vl(REG_BYTES / 4, fmt)));
    for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
      void'(send(c, enc_load(0, 4, query_addr(c) + s * 4 * REG_BYTES)));
      void'(send(c, encode(OP_QLOAD, .vs1(0), .n(4), .fields(36'(4 * s)))));
    end
    for (int r = 0; r < NUM_AREGS; r += 4)
    void'(send(c, enc_load(r, 4, mask_addr(c, 2 + r / 4 * 4))));
    void'(send(c, enc_load(REG_SCALES, 1, scales_addr(c, 0))));
    void'(send(c, enc_load(REG_SCALES_SPECIAL, 1, scales_addr(c, 1))));
  endfunction

  // One format on its own: the query is loaded again under it.
  function void set_format(int c, int fmt);
    fmt_of[c] = fmt;
    void'(send(c, enc_cfg_vl(REG_BYTES / 4, fmt)));
    for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
      void'(send(c, enc_load(0, 4, query_addr(c) + s * 4 * REG_BYTES)));
      void'(send(c, encode(OP_QLOAD, .vs1(0), .n(4), .fields(36'(4 * s)))));
    end
  endfunction

  function int random_offset(int tcap);
    int mo = $urandom_range(REG_BYTES - tcap);
    case ($urandom_range(7))
      0, 1: if (tcap >= 2) mo = GROUP_BYTES * $urandom_range(3, 1) - 1 - $urandom_range(tcap - 2);
      2: mo = REG_BYTES - tcap;
      default: ;
    endcase
    return mo;
  endfunction

  function int random_so(int fmt, int tcap);
    return (fmt == KV_INT8) ? $urandom_range(REG_BYTES / 2 - tcap) : $urandom_range(127);
  endfunction

  // RANDOM MASKED QK
  // Each QK loads its K group, takes its mask from a LOAD, an ALU result, the register as
  // it stands or the K group itself, and now and then has its mask register overwritten
  // right after it.
  function void random_qks(int c, int count);
    int fmt = fmt_of[c];
    for (int i = 0; i < count; i++) begin
      int n = random_n(fmt);
      int tcap = capacity(fmt, n);
      int kreg = $urandom_range(1) ? REG_K : REG_K2;
      int image = ($urandom_range(3) == 0) ? $urandom_range(K_IMAGES - 1, 6) : $urandom_range(5);
      int vs2 = REG_MASK;
      int vs3 = (fmt == KV_INT8 && $urandom_range(1)) ? REG_SCALES_SPECIAL : REG_SCALES;
      int vd = next_scores(c);
      bit masked = $urandom_range(4) != 0;
      int mo = random_offset(tcap);

      void'(send(c, enc_load(kreg, n, k_addr(c, fmt, image))));
      case ($urandom_range(5))
        0, 1: void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, $urandom_range(SLOW_MASK - 1)))));
        2: begin
          void'(send(c, enc_load(REG_SOURCE, 1, mask_addr(c, $urandom_range(SLOW_MASK - 1, 2)))));
          void'(send(c, encode(OP_VMOV, .vd(REG_MASK2), .vs1(REG_SOURCE))));
          vs2 = REG_MASK2;
        end
        3: begin
          // A shorter vl leaves the upper mask bytes zero
          void'(send(c, enc_cfg_vl($urandom_range(REG_BYTES / 4, 1), fmt)));
          void'(send(c, encode(OP_VMOV, .vd(REG_MASK2), .vs1(REG_SOURCE))));
          void'(send(c, enc_cfg_vl(REG_BYTES / 4, fmt)));
          vs2 = REG_MASK2;
        end
        4: vs2 = ($urandom_range(3) == 0) ? vs3 : kreg + $urandom_range(n - 1);
        default: ;
      endcase
      if (!masked) begin
        vs2 = $urandom_range(NUM_AREGS - 1);
        mo = $urandom_range(255);
      end
      void'(send(c, enc_qk(vd, kreg, n, vs3, random_so(fmt, tcap), masked, mo, vs2)));
      if (masked && vs2 == REG_MASK && $urandom_range(2) == 0) begin
        void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, $urandom_range(SLOW_MASK - 1)))));
        hit("mask_read_after_overwrite");
      end
      show(c, vd);
    end
  endfunction

  // Offsets at the register end and the all-clear and all-set masks, on the largest group
  function void edge_qks(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    int tcap = capacity(fmt, n);
    int vd;
    void'(send(c, enc_load(REG_K, n, k_addr(c, fmt, 6))));
    for (int image = 0; image < 3; image++) begin
      void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, image))));
      vd = next_scores(c);
      void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES_SPECIAL, 0, 1, REG_BYTES - tcap, REG_MASK)));
      show(c, vd);
      vd = next_scores(c);
      void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES, random_so(fmt, tcap), 1, random_offset(tcap),
                           REG_MASK)));
      show(c, vd);
    end
  endfunction

  // ILLEGAL OFFSET
  // mo + T = RB + 1 traps as an illegal instruction, and the scatter behind it must not run.
  // After RESUME the same QK runs at mo + T = RB.
  task illegal_offset(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    int tcap = capacity(fmt, n);
    int mo = REG_BYTES - tcap + 1;
    int vd = next_scores(c);
    int cause;
    if (mo > 255) return;
    void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, 3 + fmt))));
    void'(send(c, enc_load(REG_K, n, k_addr(c, fmt, 1))));
    cause = send(c, enc_qk(vd, REG_K, n, REG_SCALES, 0, 1, mo, REG_MASK));
    show(c, vd);
    void'(send(c, encode(OP_FENCE)));
    env.wait_idle();
    env.check_all();
    if (cause != TRAP_ILLEGAL || env.model.ctx[c].trap.cause != TRAP_ILLEGAL)
      env.fail($sformatf("mo %0d with T %0d did not trap as illegal in the model", mo, tcap));
    $display("tree_mask: ctx %0d format %0d, mo %0d with T %0d traps at instruction %0d", c, fmt,
             mo, tcap, env.model.ctx[c].trap.inum);
    env.resume(c);
    void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES, 0, 1, mo - 1, REG_MASK)));
    show(c, vd);
    void'(send(c, enc_qk(next_scores(c), REG_K, n, REG_SCALES, 0, 1, 255, REG_MASK)));
    env.wait_idle();
    env.check_all();
    env.resume(c);
  endtask

  // NO DEPENDENCY WITHOUT MASK
  // vs2 of a QK with mk = 0 is written by a load of 3,000 cycles. The QK must start on its K
  // group long before, which CNT_MAC_BUSY shows. A masked QK on the same load must wait.
  task slow_producer(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    longint unsigned busy_before;
    longint unsigned busy_after;
    longint unsigned start;
    void'(send(c, enc_load(REG_K, n, k_addr(c, fmt, 2))));
    env.wait_idle();

    for (int masked = 0; masked < 2; masked++) begin
      int vd = next_scores(c);
      longint unsigned addr = mask_addr(c, SLOW_MASK + masked);
      env.apb.read64(APB_CNT_MAC_BUSY, busy_before);
      env.axi.set_burst_latency(addr, 3000);
      start = env.axi.cycle;
      void'(send(c, enc_load(REG_SLOW, 1, addr)));
      void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES, 0, masked, masked ? 0 : $urandom_range(255),
                           REG_SLOW)));
      show(c, vd);
      while (!env.cmd.empty()) @(posedge env.vif.clk);
      env.wait_cycles(400);
      env.apb.read64(APB_CNT_MAC_BUSY, busy_after);
      $display("tree_mask: mk %0d behind a slow vs2: CNT_MAC_BUSY rose by %0d in %0d cycles, load %s",
               masked, busy_after - busy_before, env.axi.cycle - start,
               env.axi.outstanding() ? "outstanding" : "returned");
      if (!env.axi.outstanding())
        env.fail("the slow load returned before CNT_MAC_BUSY was read");
      else if (!masked && busy_after - busy_before < 4 * n)
        env.fail($sformatf("QK with mk 0 waited on vs2: CNT_MAC_BUSY rose by %0d, its group has %0d",
                           busy_after - busy_before, 4 * n));
      else if (!masked) hit("unmasked_not_delayed");
      else if (busy_after != busy_before)
        env.fail($sformatf("masked QK started its K group before its mask was written: CNT_MAC_BUSY rose by %0d",
                           busy_after - busy_before));
      else hit("mask_waits_on_producer");
      env.wait_idle();
    end
    env.check_all();
  endtask

  // FLUSH WHILE THE MASK IS PENDING
  // An older gather faults after a walk of 1,500 cycles, while the QK still waits for a mask
  // load of 3,000 cycles. After RESUME the words run again from the gather.
  task flush_pending(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    int tcap = capacity(fmt, n);
    bit [63:0] tail[$];
    bit [63:0] word = encode(OP_CFG_SEQ);
    int vd = next_scores(c);
    int waited = 0;
    word[57:50] = seq_id[c];
    word[49:34] = 32;
    word[33:0] = bt_addr(c) >> 6;
    void'(send(c, word));
    void'(send(c, encode(OP_CFG_GEOM, .fields(36'(16) | (36'(13) << 8) | (36'(1) << 24)))));
    void'(send(c, enc_load(REG_K2, n, k_addr(c, fmt, 3))));
    env.wait_idle();

    tail.push_back(encode(OP_GATHER, .vd(REG_GATHER), .n(4), .fields((36'(1) << 16) | 36'(16))));
    tail.push_back(enc_load(REG_SLOW, 1, mask_addr(c, SLOW_MASK + 2)));
    tail.push_back(enc_qk(vd, REG_K2, n, REG_SCALES, 0, 1, random_offset(tcap), REG_SLOW));
    tail.push_back(enc_scatter(vd, 1, 2));
    tail.push_back(enc_scatter(REG_GATHER, 1, 2));
    tail.push_back(encode(OP_FENCE));
    env.axi.set_burst_latency(bt_addr(c) & ~longint'(63), 1500);
    env.axi.set_burst_latency(mask_addr(c, SLOW_MASK + 2), 3000);
    foreach (tail[i]) void'(send(c, tail[i]));
    while (env.vif.irq !== 1'b1 && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    $display("tree_mask: flush %0d cycles after the gather was queued, mask load %s", waited,
             env.axi.outstanding() ? "outstanding" : "returned");
    if (env.vif.irq === 1'b1 && env.axi.outstanding()) hit("flush_mask_pending");
    env.wait_idle();
    env.check_all();
    if (env.model.ctx[c].trap.cause != TRAP_BT_FAULT)
      env.fail($sformatf("flush case: model record %s", env.model.ctx[c].trap.show()));

    env.poke_dword(bt_addr(c) + 8, bt_entry(c, 1));
    env.apb.write(APB_XLATE_INV, seq_id[c]);
    env.resume(c);
    foreach (tail[i]) void'(send(c, tail[i]));
    finish();
  endtask

  // PV THEN QK THROUGH THE SAME SLOT ENTRIES
  // A QK with mk clear must see all-set masks whatever a PV left in the entry. Runs of one to
  // four PVs are followed by four QKs, so that every entry of the slot holds a PV and then a
  // QK in some run. The probabilities have clear bits in every byte. The second pass masks the
  // QKs.
  function void pv_then_qk(int c);
    int fmt = fmt_of[c];
    int n = random_n(fmt);
    int tcap = capacity(fmt, n);
    void'(send(c, enc_load(REG_K, n, k_addr(c, fmt, 4))));
    void'(send(c, enc_load(REG_K2, n, k_addr(c, fmt, 5))));
    void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, 5))));
    void'(send(c, enc_load(REG_SOURCE, 1, mask_addr(c, 6))));
    void'(send(c, encode(OP_ACCCLR)));
    for (int masked = 0; masked < 2; masked++)
    for (int run = 1; run <= MAC_SLOT_DEPTH; run++) begin
      for (int p = 0; p < run; p++)
      void'(send(c, encode(OP_PV, .vs1(REG_K2), .n(n), .vs2(REG_SOURCE), .vs3(REG_SCALES),
                           .fields((36'($urandom_range(REG_BYTES / 16 - tcap)) << 8) |
                                   36'(random_so(fmt, tcap) % (REG_BYTES / 2 - tcap + 1))))));
      for (int q = 0; q < MAC_SLOT_DEPTH; q++) begin
        int vd = next_scores(c);
        void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES, 0, masked, masked ? random_offset(tcap) : 0,
                             REG_MASK)));
        show(c, vd);
        hit(masked ? "masked_after_pv" : "unmasked_after_pv");
      end
    end
    read_accumulators(c);
  endfunction

  function void read_accumulators(int c);
    for (int slice = 0; slice < 4096 / REG_BYTES; slice += 4) begin
      void'(send(c, encode(OP_ACCRD, .vd(REG_K2), .n(4), .fields(36'(slice)))));
      for (int r = 0; r < 4; r++) show(c, REG_K2 + r);
    end
  endfunction

  // NAN V UNDER A CLEAR BIT
  // A masked token gets probability +0, and +0 times NaN or infinity is NaN, so with every
  // token masked a row ends NaN where a V element or an INT8 V scale is NaN or infinite.
  function void masked_v_nan(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    int tcap = capacity(fmt, n);
    int vd = next_scores(c);
    void'(send(c, enc_load(REG_K, n, k_addr(c, fmt, 2))));
    void'(send(c, enc_load(REG_K2, n, k_addr(c, fmt, 6))));
    void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, 0))));
    void'(send(c, enc_load(REG_SOURCE, 1, mask_addr(c, 0))));
    void'(send(c, enc_qk(vd, REG_K, n, REG_SCALES, 0, 1, 0, REG_MASK)));
    void'(send(c, enc_cfg_vl(8 * tcap, fmt)));
    void'(send(c, encode(OP_EXP2B, .vd(REG_MASK2), .vs1(vd), .vs2(REG_SOURCE), .fields(36'h3e02_93ee))));
    void'(send(c, enc_cfg_vl(REG_BYTES / 4, fmt)));
    void'(send(c, encode(OP_ACCCLR)));
    void'(send(c, encode(OP_PV, .vs1(REG_K2), .n(n), .vs2(REG_MASK2), .vs3(REG_SCALES_SPECIAL))));
    foreach (env.model.ctx[c].acc[i]) begin
      f32_t acc = env.model.ctx[c].acc[i];
      if (acc[30:23] == 8'hff && acc[22:0] != 0) begin
        hit("masked_v_nan");
        break;
      end
    end
    read_accumulators(c);
  endfunction

  // FLUSH SWEEP
  // An older gather faults after a walk whose latency steps by two cycles a round, while a
  // masked QK with its operands in place runs, so the flush meets the QK at every point of its
  // pass through the array, the score root among them.
  task flush_sweep(int c);
    int fmt = fmt_of[c];
    int n = largest_n(fmt);
    int tcap = capacity(fmt, n);
    void'(send(c, enc_load(REG_K2, n, k_addr(c, fmt, 1))));
    void'(send(c, enc_load(REG_MASK, 1, mask_addr(c, 8))));
    env.poke_dword(bt_addr(c) + 8, bt_entry(c, 0));
    env.wait_idle();
    for (int round = 0; round < 32; round++) begin
      int vd = next_scores(c);
      env.apb.write(APB_XLATE_INV, seq_id[c]);
      env.axi.set_burst_latency(bt_addr(c) & ~longint'(63), 4 + 2 * round);
      void'(send(c, encode(OP_GATHER, .vd(REG_GATHER), .n(4), .fields((36'(1) << 16) | 36'(16)))));
      void'(send(c, enc_qk(vd, REG_K2, n, REG_SCALES, 0, 1, random_offset(tcap), REG_MASK)));
      show(c, vd);
      env.wait_idle();
      env.check_all();
      if (env.model.ctx[c].trap.cause != TRAP_BT_FAULT)
        env.fail($sformatf("flush sweep round %0d: model record %s", round, env.model.ctx[c].trap.show()));
      env.resume(c);
      void'(send(c, enc_qk(vd, REG_K2, n, REG_SCALES, 0, 1, random_offset(tcap), REG_MASK)));
      show(c, vd);
    end
    finish();
  endtask

  task run();
    for (int c = 0; c < NUM_CTX; c++) build_memory(c);
    env.start_model();

    // Each format alone on context 0
    setup(0, KV_BF16);
    for (int fmt = 0; fmt < 3; fmt++) begin
      int order[3] = '{KV_BF16, KV_FP8, KV_INT8};
      set_format(0, order[fmt]);
      random_qks(0, 24);
      edge_qks(0);
      finish();
    end
    for (int fmt = 0; fmt < 3; fmt++) begin
      set_format(0, fmt);
      illegal_offset(0);
    end

    // Slot reuse and a NaN V under a clear bit
    for (int fmt = 0; fmt < 3; fmt++) begin
      set_format(0, fmt);
      pv_then_qk(0);
      masked_v_nan(0);
      finish();
    end

    // Timing cases in INT8
    set_format(0, KV_INT8);
    slow_producer(0);
    flush_pending(0);
    flush_sweep(0);

    // Every context at once, formats in turn
    for (int c = 0; c < NUM_CTX; c++) begin
      masked_on[c] = 0;
      if (c != 0) setup(c, (c + 1) % 3);
      else set_format(0, KV_FP8);
    end
    for (int round = 0; round < 4; round++)
    for (int c = 0; c < NUM_CTX; c++) random_qks(c, 6);
    finish();
    begin
      bit every = 1;
      foreach (masked_on[c]) every &= masked_on[c] != 0;
      if (every) hit("every_context");
    end

    foreach (cover_names[i]) begin
      int count = points.exists(cover_names[i]) ? points[cover_names[i]] : 0;
      $display("cover tree_mask: %s %0d", cover_names[i], count);
      if (count == 0) env.fail($sformatf("cover point %s not reached", cover_names[i]));
    end
  endtask
endclass
