// RANDOM PROGRAMS
// Each word goes to the model as it is drawn, so a draw can read the state it runs on.
class elk_rand_prog;
  typedef enum {
    TRAP_PLAN_NONE,
    TRAP_PLAN_ILLEGAL,
    TRAP_PLAN_BT_FAULT,
    TRAP_PLAN_BOUNDS,
    TRAP_PLAN_RING,
    TRAP_PLAN_WALK_ERROR
  } trap_plan_e;

  elk_env env;
  int c;
  int fmt;
  bit [7:0] seq_id;
  int ntokens;
  int page_shift;
  int head_shift = 13;
  int k_off;
  int v_off;
  longint unsigned region;
  longint unsigned bt_base;
  longint unsigned data_base;
  int data_bytes = 64 * 1024;
  longint unsigned ring_window[NUM_RINGS];
  int frames[];
  int qos;

  // Weights of the instruction kinds
  int w_gather = 14;
  int w_sgather = 3;
  int w_load = 5;
  int w_scatter = 10;
  int w_qscatter = 0;
  int w_alu = 26;
  int w_mac = 10;
  int w_fence = 2;
  int w_config = 4;
  int hot_regs = 0;  // when set, ALU results go to v0 upwards, so they overwrite each other

  // Mask fields of QK are drawn from a generator of their own, seeded from earlier draws, so
  // that a seed draws the same program as before apart from the masks and the traps they add.
  int mask_pct = 30;  // QKs with mk set
  bit [31:0] mask_state;

  bit [63:0] words[$];  // everything sent in the current phase
  trap_plan_e planned;
  int fault_block = -1;  // block made invalid for a planned fault
  longint unsigned error_line;  // table line whose walks get an error response
  bit error_planned;
  int usable;  // tokens that ordinary gathers of this phase may read

  static bit [7:0] next_seq_id = 8'h40;

  function new(elk_env env, int c, int fmt);
    this.env = env;
    this.c = c;
    this.fmt = fmt;
    region = ctx_region(c);
    seq_id = next_seq_id;
    next_seq_id += 8'd17;
    ntokens = $urandom_range(200, 33);
    if ($urandom_range(3) == 0) ntokens = 16 * $urandom_range(8, 2) + 1;  // one-token tail page
    usable = ntokens;
    page_shift = $urandom_range(16, 15);
    k_off = $urandom_range(1);
    v_off = 1 - k_off;
    qos = $urandom_range(NUM_CLASSES - 1);
    bt_base = region + 'h10_0000 + 64 * $urandom_range(15);
    data_base = region + 'h20_0000;
    foreach (ring_window[r]) ring_window[r] = region + 'h40_0000 + (longint'(r) << 20);
    mask_state = 32'(ntokens * 7919) ^ 32'(bt_base >> 6) ^ (32'(page_shift) << 24) ^
        (32'(qos) << 20) ^ (32'(c) << 28) ^ 32'h2545_f491;
  endfunction

  // Xorshift, 0 to high
  function int mask_draw(int high);
    mask_state ^= mask_state << 13;
    mask_state ^= mask_state >> 17;
    mask_state ^= mask_state << 5;
    return int'(mask_state % (high + 1));
  endfunction

  // mk set with a legal offset, or mk clear with garbage in mo and vs2
  function bit [63:0] mask_fields(bit [63:0] word, int tcap);
    if (mask_draw(99) < mask_pct) begin
      word[16] = 1;
      word[15:8] = (mask_draw(3) == 0) ? REG_BYTES - tcap : mask_draw(REG_BYTES - tcap);
      word[47:43] = mask_draw(NUM_AREGS - 1);
    end else if (mask_draw(1) == 0) begin
      word[15:8] = mask_draw(255);
      word[47:43] = mask_draw(NUM_AREGS - 1);
    end
    return word;
  endfunction

  // A QK that is legal but for mo + T > RB, or 0 if no offset of eight bits is that large
  function bit [63:0] illegal_masked_qk();
    int choices[$];
    int n;
    int tcap;
    int low;
    if (state().fmt != state().qfmt) return 0;
    for (int i = 1; i <= 4; i++)
    if ((i * REG_BYTES) % token_bytes() == 0 && i * REG_BYTES >= token_bytes()) choices.push_back(i);
    n = choices[mask_draw(choices.size() - 1)];
    tcap = n * REG_BYTES / token_bytes();
    low = REG_BYTES - tcap + 1;
    if (low > 255) return 0;
    return enc_qk(mask_draw(NUM_AREGS - 1), mask_draw(NUM_AREGS - n), n, mask_draw(NUM_AREGS - 1),
                  (fmt == KV_INT8) ? mask_draw(REG_BYTES / 2 - tcap) : mask_draw(127), 1,
                  low + mask_draw(255 - low), mask_draw(NUM_AREGS - 1));
  endfunction

  function int token_bytes();
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  function int blocks();
    return (ntokens + 15) / 16;
  endfunction

  function longint unsigned page_addr(int block);
    return longint'(frames[block]) << page_shift;
  endfunction

  function bit [63:0] bt_entry(int b, bit valid);
    elk_bt_entry_t entry = '0;
    entry.frame = frames[b];
    entry.valid = valid;
    entry.k_scale = random_bf16(0.05);
    entry.v_scale = random_bf16(0.05);
    return entry;
  endfunction

  // MEMORY IMAGE
  // Block table of permuted pages, random KV bytes, and random FP32 data for loads.
  function void build_memory();
    int pool[$];
    longint unsigned frame_base = (region + 'h100_0000) >> page_shift;
    frames = new[blocks()];
    for (int i = 0; i < 2 * blocks() + 4; i++) pool.push_back(i);
    pool.shuffle();
    foreach (frames[b]) frames[b] = int'(frame_base) + pool[b];
    for (int b = 0; b < blocks(); b++) env.mem.write_dword(bt_base + 8 * b, bt_entry(b, 1));
    env.mem.write_dword(bt_base + 8 * blocks(), '0);
    for (int b = 0; b < blocks(); b++)
    for (int kv = 0; kv < 2; kv++)
    for (int head = 0; head < 4; head++) begin
      longint unsigned base = page_addr(b) + (longint'(kv ? v_off : k_off) << 12) +
          (longint'(head) << head_shift);
      for (int i = 0; i < 16 * token_bytes(); i += 4) env.mem.write_word(base + i, $urandom);
    end
    for (int i = 0; i < data_bytes; i += 4)
    env.mem.write_word(data_base + i, random_f32_special(64.0));
  endfunction

  // ISSUE
  function int send(bit [63:0] word);
    words.push_back(word);
    return env.issue(c, word);
  endfunction

  function bit trapped();
    return env.model.ctx[c].trap.valid;
  endfunction

  function elk_ctx_state state();
    return env.model.ctx[c];
  endfunction

  function void set_vl(int vl);
    if (state().vl != vl || state().fmt != fmt) void'(send(enc_cfg_vl(vl, fmt)));
  endfunction

  // SETUP
  function void setup();
    bit [63:0] word = encode(OP_CFG_SEQ);
    word[57:50] = seq_id;
    word[49:34] = ntokens;
    word[33:0] = bt_base >> 6;
    void'(send(enc_cfg_vl(8, fmt)));
    void'(send(word));
    void'(send(encode(OP_CFG_GEOM, .fields(36'(page_shift) | (36'(head_shift) << 8) |
                                           (36'(k_off) << 16) | (36'(v_off) << 24)))));
    void'(send(encode(OP_CFG_QOS, .fields(36'(qos)))));
    for (int r = 0; r < NUM_RINGS; r++) new_ring(r);

    // Every register is written before anything reads it
    for (int r = 0; r < NUM_AREGS; r += 4) void'(send(enc_load(r, 4, random_line(4))));
    for (int s = 0; s < 2048 / REG_BYTES; s += 4) begin
      void'(send(encode(OP_QLOAD, .vs1($urandom_range(7) * 4), .n(4), .fields(36'(s)))));
    end
    void'(send(encode(OP_ACCCLR)));
  endfunction

  function longint unsigned random_line(int n);
    return data_base + 64 * $urandom_range((data_bytes - n * REG_BYTES) / 64);
  endfunction

  // A ring of random geometry. Ring 3 is laid over a KV page now and then, so that its
  // stores meet later gathers of the same bytes.
  function void new_ring(int r);
    int size = 64 * $urandom_range(64, (REG_BYTES + 63) / 64);
    longint unsigned base = ring_window[r] + 64 * $urandom_range(256);
    if (r == 3 && $urandom_range(2) == 0) begin
      base = page_addr($urandom_range(blocks() - 1)) + (longint'(k_off) << 12);
      size = 64 * $urandom_range(16, 4);
    end
    void'(send(enc_cfg_rbase(r, base)));
    void'(send(enc_cfg_rsize(r, size, 4 * $urandom_range(size / 4 - 1))));
  endfunction

  // INSTRUCTION KINDS
  function int legal_gather_n();
    int choices[$];
    for (int n = 1; n <= 4; n++)
    if ((n * REG_BYTES) % token_bytes() == 0 && n * REG_BYTES >= token_bytes())
      choices.push_back(n);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function bit [63:0] gather_word(int vd, int n, bit is_v, int head, int t0, int nt);
    return encode(OP_GATHER, .vd(vd), .n(n),
                  .fields((36'(is_v) << 31) | (36'(head) << 27) | (36'(nt) << 16) | 36'(t0)));
  endfunction

  function void gather();
    int n = legal_gather_n();
    int tcap = n * REG_BYTES / token_bytes();
    int nt = $urandom_range(tcap, 1);
    int t0;
    if (nt > usable) nt = usable;
    t0 = $urandom_range(usable - nt);
    if ($urandom_range(5) == 0) t0 = usable - nt;  // the last tokens
    void'(send(gather_word($urandom_range(NUM_AREGS - n), n, $urandom_range(1),
                           $urandom_range(3), t0, nt)));
  endfunction

  function void sgather();
    int limit = (REG_BYTES / 2 < usable) ? REG_BYTES / 2 : usable;
    int nt = $urandom_range(limit, 1);
    int t0 = $urandom_range(usable - nt);
    void'(send(encode(OP_SGATHER, .vd($urandom_range(NUM_AREGS - 1)),
                      .fields((36'($urandom_range(1)) << 31) | (36'(nt) << 16) | 36'(t0)))));
  endfunction

  function void load();
    int n = $urandom_range(4, 1);
    void'(send(enc_load($urandom_range(NUM_AREGS - n), n, random_line(n))));
  endfunction

  // The element size follows the write pointer, so the store is aligned.
  function void scatter();
    int ring = $urandom_range(NUM_RINGS - 1);
    int size = state().ring_size[ring];
    int wptr = state().ring_wptr[ring];
    int es = $urandom_range(2);
    int limit;
    while (es > 0 && wptr % (1 << es) != 0) es--;
    limit = ((size < REG_BYTES) ? size : REG_BYTES) >> es;
    set_vl($urandom_range(limit, 1));
    void'(send(enc_scatter($urandom_range(NUM_AREGS - 1), ring, es)));
  endfunction

  // Any length that fits the ring, either format, and a multiplier that is usually moderate.
  function void qscatter();
    int ring = $urandom_range(NUM_RINGS - 1);
    int size = state().ring_size[ring];
    int most = (size < REG_BYTES / 2) ? size : REG_BYTES / 2;
    bf16_t qm;
    case ($urandom_range(9))
      0, 1, 2, 3: qm = 16'h3f80;
      4, 5, 6: qm = f32_to_bf16(real_to_f32(random_real(1.0, 127.0)));
      7: qm = random_bf16(4.0);
      8: qm = f32_to_bf16(random_f32_special(1000.0));
      default: qm = 16'($urandom);
    endcase
    set_vl(($urandom_range(3) == 0) ? most : $urandom_range(most, 1));
    void'(send(enc_qscatter($urandom_range(NUM_AREGS - 1), ring, $urandom_range(1) ? KV_INT8 : KV_FP8,
                            qm)));
  endfunction

  function void alu();
    elk_op_e ops[] = '{OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR, OP_VADDI,
                       OP_VMULI, OP_VMAXI, OP_EXP2, OP_RECIP, OP_CEIL, OP_VMOV, OP_RMAX,
                       OP_RSUM, OP_CVTFB, OP_CVTBF};
    elk_op_e op = ops[$urandom_range(ops.size() - 1)];
    int n = $urandom_range(4, 1);
    int vl = $urandom_range(n * REG_BYTES / 4, 1);
    int vs2_span = (op inside {OP_VADD, OP_VMUL, OP_VMAX}) ? n : 1;
    bit [31:0] imm = random_f32_special(8.0);
    int vd;
    if ($urandom_range(3) == 0) vl = n * REG_BYTES / 4;
    set_vl(vl);
    vd = (hot_regs >= n) ? $urandom_range(hot_regs - n) : $urandom_range(NUM_AREGS - n);
    void'(send(encode(op, .vd(vd), .vs1($urandom_range(NUM_AREGS - n)),
                      .vs2($urandom_range(NUM_AREGS - vs2_span)), .n(n), .fields(36'(imm)))));
  endfunction

  function void mac();
    int n = legal_gather_n();
    int tcap = n * REG_BYTES / token_bytes();
    int so = (fmt == KV_INT8) ? $urandom_range(REG_BYTES / 2 - tcap) : $urandom_range(127);
    int vs1 = $urandom_range(NUM_AREGS - n);
    case ($urandom_range(9))
      0, 1, 2, 3:
      void'(send(mask_fields(encode(OP_QK, .vd($urandom_range(NUM_AREGS - 1)), .vs1(vs1), .n(n),
                                    .vs3($urandom_range(NUM_AREGS - 1)), .fields(36'(so))), tcap)));
      4, 5, 6: begin
        int po;
        if ((tcap * 16) > REG_BYTES) begin
          n = 1;
          while ((n * REG_BYTES) % token_bytes() != 0 || n * REG_BYTES < token_bytes()) n++;
          tcap = n * REG_BYTES / token_bytes();
        end
        if (tcap * 16 > REG_BYTES) return;
        po = $urandom_range(REG_BYTES / 16 - tcap);
        if (fmt == KV_INT8) so = $urandom_range(REG_BYTES / 2 - tcap);
        void'(send(encode(OP_PV, .vs1($urandom_range(NUM_AREGS - n)), .n(n),
                          .vs2($urandom_range(NUM_AREGS - 1)), .vs3($urandom_range(NUM_AREGS - 1)),
                          .fields((36'(po) << 8) | 36'(so)))));
      end
      7: void'(send(encode(OP_RESCALE, .vs2($urandom_range(NUM_AREGS - 1)))));
      8: begin
        int rn = $urandom_range(4, 1);
        void'(send(encode(OP_ACCRD, .vd($urandom_range(NUM_AREGS - rn)), .n(rn),
                          .fields(36'($urandom_range(4096 / REG_BYTES - rn))))));
      end
      default: void'(send(encode(OP_ACCCLR)));
    endcase
  endfunction

  function void config_change();
    case ($urandom_range(2))
      0: void'(send(encode(OP_CFG_QOS, .fields(36'($urandom_range(NUM_CLASSES - 1))))));
      1: new_ring($urandom_range(NUM_RINGS - 1));
      default: begin
        int ring = $urandom_range(NUM_RINGS - 1);
        int size = state().ring_size[ring];
        void'(send(enc_cfg_rsize(ring, size, 4 * $urandom_range(size / 4 - 1))));
      end
    endcase
  endfunction

  // PLANNED TRAPS
  // A block-table fault needs its entry invalid before the phase starts, and the test
  // invalidates the translations while the block is idle. Ordinary gathers then stay below it.
  function void plan(bit with_trap);
    planned = TRAP_PLAN_NONE;
    usable = ntokens;
    if (!with_trap) return;
    planned = trap_plan_e'($urandom_range(TRAP_PLAN_WALK_ERROR, TRAP_PLAN_ILLEGAL));
    if (planned == TRAP_PLAN_WALK_ERROR) begin
      // Every walk of one line of the table, demand or next-line, gets SLVERR
      int line_index;
      if (blocks() < 9) begin
        planned = TRAP_PLAN_BOUNDS;
        return;
      end
      line_index = $urandom_range((blocks() - 1) >> 3, 1);
      error_line = bt_base + 64 * line_index;
      error_planned = 1;
      usable = 128 * line_index;
      env.axi.add_read_error(error_line, error_line + 64, 1000);
      env.model.bt_fault_lines.push_back(error_line);
    end
    if (planned == TRAP_PLAN_BT_FAULT) begin
      if (blocks() < 2) begin
        planned = TRAP_PLAN_BOUNDS;
        return;
      end
      fault_block = $urandom_range(blocks() - 1, 1);
      usable = 16 * fault_block;
      env.poke_dword(bt_base + 8 * fault_block, bt_entry(fault_block, 0));
    end
  endfunction

  function void trap_now();
    case (planned)
      TRAP_PLAN_ILLEGAL: begin
        bit [63:0] word = 64'hfc00_0000_0000_0000 | 64'($urandom);
        bit [63:0] masked = illegal_masked_qk();
        if (masked != 0 && mask_draw(2) == 0) word = masked;
        void'(send(word));
      end
      TRAP_PLAN_BT_FAULT, TRAP_PLAN_WALK_ERROR: begin
        // The first block translates and the next one faults
        int n = legal_gather_n();
        int tcap = n * REG_BYTES / token_bytes();
        int lead = $urandom_range((tcap > 1) ? tcap - 1 : 1, 1);
        int first_bad = (planned == TRAP_PLAN_BT_FAULT) ? fault_block : usable / 16;
        int t0 = 16 * first_bad - lead;
        int nt = (tcap < ntokens - t0) ? tcap : ntokens - t0;
        if (nt <= lead) nt = lead + 1;
        void'(send(gather_word(4 * $urandom_range(7), n, $urandom_range(1), $urandom_range(3), t0,
                               nt)));
      end
      TRAP_PLAN_BOUNDS: begin
        int n = legal_gather_n();
        int nt = $urandom_range(n * REG_BYTES / token_bytes(), 1);
        void'(send(gather_word(0, n, 0, 0, ntokens - nt + $urandom_range(3, 1), nt)));
      end
      TRAP_PLAN_RING: begin
        int ring = $urandom_range(NUM_RINGS - 1);
        // With QSCATTER in the mix, half the ring traps are a QSCATTER whose pointer is at the size
        if (w_qscatter != 0 && $urandom_range(1)) begin
          void'(send(enc_cfg_rsize(ring, state().ring_size[ring], state().ring_size[ring])));
          set_vl(4);
          void'(send(enc_qscatter($urandom_range(NUM_AREGS - 1), ring, KV_INT8, 16'h3f80)));
        end else begin
          void'(send(enc_cfg_rsize(ring, state().ring_size[ring], 2)));
          set_vl(4);
          void'(send(enc_scatter($urandom_range(NUM_AREGS - 1), ring, 2)));
        end
      end
      default: ;
    endcase
  endfunction

  // One phase of random work, with a trap at a random point if asked.
  function void phase(int count);
    int total = w_gather + w_sgather + w_load + w_scatter + w_qscatter + w_alu + w_mac + w_fence +
        w_config;
    int trap_at = (planned != TRAP_PLAN_NONE) ? $urandom_range(count - 1) : -1;
    words.delete();
    for (int i = 0; i < count && !trapped(); i++) begin
      int pick = $urandom_range(total - 1);
      if (i == trap_at) begin
        trap_now();
        continue;
      end
      if ((pick -= w_gather) < 0) gather();
      else if ((pick -= w_sgather) < 0) sgather();
      else if ((pick -= w_load) < 0) load();
      else if ((pick -= w_scatter) < 0) scatter();
      else if ((pick -= w_qscatter) < 0) qscatter();
      else if ((pick -= w_alu) < 0) alu();
      else if ((pick -= w_mac) < 0) mac();
      else if ((pick -= w_fence) < 0) void'(send(encode(OP_FENCE)));
      else config_change();
    end
  endfunction

  // The entry of a planned fault is made valid again, and the test then invalidates the
  // translations. Returns 1 if it did.
  function bit repair();
    if (error_planned) begin
      foreach (env.axi.read_errors[i])
      if (env.axi.read_errors[i].low == error_line) env.axi.read_errors[i].value = 0;
      env.model.bt_fault_lines.delete();
      error_planned = 0;
      return 1;
    end
    if (fault_block < 0) return 0;
    env.poke_dword(bt_base + 8 * fault_block, bt_entry(fault_block, 1));
    fault_block = -1;
    return 1;
  endfunction

  function void fix_rings();
    for (int r = 0; r < NUM_RINGS; r++)
    if (state().ring_wptr[r] % 4 != 0 || state().ring_wptr[r] >= state().ring_size[r])
      void'(send(enc_cfg_rsize(r, state().ring_size[r],
                               (state().ring_wptr[r] & ~3) % state().ring_size[r])));
  endfunction
endclass
