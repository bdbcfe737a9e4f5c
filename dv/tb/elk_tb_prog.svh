// DATA
function automatic f32_t real_to_f32(real value);
  bit [63:0] bits = $realtobits(value);
  int biased = int'(bits[62:52]);
  if (biased == 0) return {bits[63], 31'b0};
  return f32_round(bits[63], 128'({1'b1, bits[51:0]}), biased - 1075);
endfunction

function automatic real f32_to_real(f32_t value);
  bit [63:0] bits;
  if (value[30:23] == 0) return 0.0;
  bits = {value[31], 11'(int'(value[30:23]) - 127 + 1023), value[22:0], 29'b0};
  return $bitstoreal(bits);
endfunction

function automatic real random_real(real low, real high);
  return low + (high - low) * (real'($urandom) / 4294967296.0);
endfunction

function automatic bf16_t random_bf16(real magnitude);
  return f32_to_bf16(real_to_f32(random_real(-magnitude, magnitude)));
endfunction

// FP8 E4M3 code of moderate size, never NaN.
function automatic bit [7:0] random_e4m3();
  return {1'($urandom), 4'($urandom_range(9)), 3'($urandom)};
endfunction

// FP32 value with some special values mixed in.
function automatic f32_t random_f32_special(real magnitude);
  case ($urandom_range(
      39
  ))
    0: return 32'h0;
    1: return 32'h8000_0000;
    2: return F32_PINF;
    3: return F32_NINF;
    4: return 32'h7fa0_0001;  // signaling NaN
    5: return {1'($urandom), 8'h00, 23'($urandom)};  // subnormal
    6: return {1'($urandom), 8'($urandom_range(254, 1)), 23'($urandom)};
    7: return {1'($urandom), 8'($urandom_range(3, 1)), 23'($urandom)};  // near the flush limit
    8: return {1'($urandom), 8'($urandom_range(254, 250)), 23'($urandom)};  // near overflow
    default: return real_to_f32(random_real(-magnitude, magnitude));
  endcase
endfunction

// LAYOUT
function automatic longint unsigned ctx_region(int c);
  return longint'(c + 1) << 32;
endfunction

// ATTENTION KERNEL
// One KV head of decode attention on one context, with its memory image and program.
class elk_attn;
  static bit [7:0] next_seq_id = 8'($urandom_range(255));
  int c;
  int fmt;
  int ntokens;
  int kv_head;
  bit [7:0] seq_id;
  int page_shift;
  int head_shift = 13;
  int k_off;
  int v_off;
  int qos;
  longint unsigned region;
  longint unsigned bt_base;
  longint unsigned q_addr;
  longint unsigned const_addr;
  longint unsigned stage_addr;
  longint unsigned mask_addr;
  longint unsigned out_base;
  int out_size;
  int out_wptr;
  int frames[];
  int invalid_blocks[$];  // entries written invalid on request
  bit [63:0] words[$];
  int tokens_per_step;

  // REGISTER PLAN
  localparam int RING_GROUPS = 5;  // KV groups of four registers, v0 to v19
  localparam int REG_SCORES = 20;  // four
  localparam int REG_PROBS = 24;  // two
  localparam int REG_TEMP = 26;
  localparam int REG_NEG_MAX = 27;  // -m, followed by l
  localparam int REG_SUM = 28;
  localparam int REG_K_SCALES = 29;
  localparam int REG_V_SCALES = 30;
  localparam int REG_PART = 31;  // m, then d = m - m' until RESCALE
  localparam f32_t LOG2E_RSQRT = 32'h3e02_93ee;

  // KV groups in kernel order, K then V of each block
  typedef struct {
    bit is_v;
    int t0;
    int nt;
    int block;
    int group;
  } kv_item_t;
  kv_item_t items[$];
  int prefetch = RING_GROUPS;
  int current_vl;
  int loop_first;  // words of the block loop
  int loop_end;

  function new(int c, int fmt, int ntokens);
    this.c = c;
    this.fmt = fmt;
    this.ntokens = ntokens;
    region = ctx_region(c);
    seq_id = next_seq_id++;
    kv_head = $urandom_range(3);
    page_shift = $urandom_range(16, 15);
    if ($urandom_range(1)) begin
      k_off = 0;
      v_off = 1;
    end else begin
      k_off = 1;
      v_off = 0;
    end
    qos = c;
    bt_base = region + 'h10_0000 + 64 * $urandom_range(15);
    q_addr = region + 'h20_0000;
    const_addr = region + 'h21_0000;
    stage_addr = region + 'h22_0000;
    mask_addr = region + 'h23_0000;
    out_base = region + 'h30_0000 + 64 * $urandom_range(63);
    out_size = 4096 + 64 * $urandom_range(64);
    out_wptr = 4 * $urandom_range(out_size / 4 - 1);
    void'($value$plusargs("prefetch=%d", prefetch));
  endfunction

  function int token_bytes();
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  function int blocks();
    return (ntokens + 15) / 16;
  endfunction

  function longint unsigned token_addr(int token, bit is_v);
    return (longint'(frames[token>>4]) << page_shift) + (longint'(is_v ? v_off : k_off) << 12) +
           (longint'(kv_head) << head_shift) + (token & 15) * token_bytes();
  endfunction

  function bit [63:0] bt_entry(int b, bit valid);
    elk_bt_entry_t entry;
    entry = '0;
    entry.frame = frames[b];
    entry.valid = valid;
    if (fmt == KV_INT8) begin
      entry.k_scale = f32_to_bf16(real_to_f32(random_real(0.005, 0.02)));
      entry.v_scale = f32_to_bf16(real_to_f32(random_real(0.005, 0.02)));
    end else begin
      entry.k_scale = 16'h3f80;
      entry.v_scale = 16'h3f80;
    end
    return entry;
  endfunction

  // Block table of randomly permuted pages, KV, query and constants.
  function void build_memory(elk_mem mem);
    int pool[$];
    longint unsigned frame_base = (region + 'h100_0000) >> page_shift;
    frames = new[blocks()];
    for (int i = 0; i < 2 * blocks() + 4; i++) pool.push_back(i);
    pool.shuffle();
    foreach (frames[b]) frames[b] = int'(frame_base) + pool[b];

    for (int b = 0; b < blocks(); b++) begin
      bit valid = !(b inside {invalid_blocks});
      mem.write_dword(bt_base + 8 * b, bt_entry(b, valid));
    end
    // An invalid entry past the sequence end catches a walk that reads too far.
    mem.write_dword(bt_base + 8 * blocks(), '0);

    for (int t = 0; t < ntokens; t++) begin
      for (int kv = 0; kv < 2; kv++) begin
        longint unsigned addr = token_addr(t, kv);
        for (int d = 0; d < HEAD_DIM; d++) begin
          case (fmt)
            KV_BF16: begin
              bf16_t value = random_bf16(2.0);
              mem.write_byte(addr + 2 * d, value[7:0]);
              mem.write_byte(addr + 2 * d + 1, value[15:8]);
            end
            KV_FP8:  mem.write_byte(addr + d, random_e4m3());
            default: mem.write_byte(addr + d, 8'($urandom_range(254, 0) - 127));
          endcase
        end
      end
    end

    write_inputs(mem);
  endfunction

  // Query, the constants of the kernel and the diagonal mask.
  function void write_inputs(elk_mem mem);
    for (int e = 0; e < HEAD_DIM * QHEADS; e++) begin
      bf16_t value = random_bf16(2.0);
      mem.write_byte(q_addr + 2 * e, value[7:0]);
      mem.write_byte(q_addr + 2 * e + 1, value[15:8]);
    end

    for (int e = 0; e < 4 * REG_BYTES / 4; e++)
    mem.write_word(const_addr + 4 * e, (e < 8) ? real_to_f32(126.0) : 32'h0);
    for (int e = 0; e < 64; e++)
    mem.write_word(mask_addr + 4 * e, (e / 8 == e % 8) ? F32_ONE : 32'h0);
  endfunction

  // PROGRAM
  function void emit(bit [63:0] word);
    words.push_back(word);
  endfunction

  function bit [63:0] cfg_vl(int vl);
    return enc_cfg_vl(vl, fmt);
  endfunction

  function bit [63:0] gather(int vd, bit is_v, int t0, int nt);
    return encode(
        OP_GATHER,
        .vd(vd),
        .n(4),
        .fields((36'(is_v) << 31) | (36'(kv_head) << 27) | (36'(nt) << 16) | 36'(t0))
    );
  endfunction

  function bit [63:0] sgather(int vd, bit is_v, int t0, int nt);
    return encode(OP_SGATHER, .vd(vd), .fields((36'(is_v) << 31) | (36'(nt) << 16) | 36'(t0)));
  endfunction

  function bit [63:0] cfg_seq();
    bit [63:0] word = encode(OP_CFG_SEQ);
    word[57:50] = seq_id;
    word[49:34] = ntokens;
    word[33:0]  = bt_base >> 6;
    return word;
  endfunction

  function void build_setup();
    emit(cfg_vl(8));
    emit(cfg_seq());
    emit(encode(
         OP_CFG_GEOM,
         .fields(36'(page_shift) | (36'(head_shift) << 8) | (36'(k_off) << 16) | (36'(v_off) << 24))
         ));
    emit(encode(OP_CFG_QOS, .fields(36'(qos))));
    emit(enc_cfg_rbase(0, out_base));
    emit(enc_cfg_rsize(0, out_size, out_wptr));
    emit(enc_cfg_rbase(3, stage_addr));
    emit(enc_cfg_rsize(3, 2048, 0));
    emit(enc_load(REG_NEG_MAX, 2, const_addr));
    if (fmt != KV_INT8) emit(enc_load(REG_K_SCALES, 2, const_addr + 2 * REG_BYTES));
    for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
      emit(enc_load(0, 4, q_addr + s * 4 * REG_BYTES));
      emit(encode(OP_QLOAD, .vs1(0), .n(4), .fields(36'(4 * s))));
    end
    emit(encode(OP_ACCCLR));
  endfunction

  // KV ITEMS AND THEIR GATHERS
  function void plan_items();
    int block_tokens = 4 * tokens_per_step;
    items.delete();
    for (int t0 = 0, b = 0; t0 < ntokens; t0 += block_tokens, b++) begin
      int nb = (ntokens - t0 < block_tokens) ? ntokens - t0 : block_tokens;
      for (int kv = 0; kv < 2; kv++)
      for (int g = 0; g * tokens_per_step < nb; g++) begin
        kv_item_t item;
        item.is_v  = kv;
        item.t0    = t0 + g * tokens_per_step;
        item.nt    = (nb - g * tokens_per_step < tokens_per_step) ? nb - g * tokens_per_step
                                                                  : tokens_per_step;
        item.block = b;
        item.group = g;
        items.push_back(item);
      end
    end
  endfunction

  function int item_base(int i);
    return 4 * (i % RING_GROUPS);
  endfunction

  function void gather_item(int i);
    if (i < items.size()) emit(gather(item_base(i), items[i].is_v, items[i].t0, items[i].nt));
  endfunction

  function int block_tokens_of(int b);
    int count = 0;
    foreach (items[i]) if (items[i].block == b && !items[i].is_v) count += items[i].nt;
    return count;
  endfunction

  // The scales of a block go into their register once the last reader of the previous
  // block's scales has been emitted.
  function void gather_scales(int b, bit is_v);
    int t0 = b * 4 * tokens_per_step;
    if (fmt != KV_INT8 || t0 >= ntokens) return;
    emit(sgather(is_v ? REG_V_SCALES : REG_K_SCALES, is_v, t0, block_tokens_of(b)));
  endfunction

  // ALU
  function void set_vl(int vl);
    if (vl == current_vl) return;
    emit(cfg_vl(vl));
    current_vl = vl;
  endfunction

  function void alu(elk_op_e op, int vd, int vs1, int vs2 = 0, int n = 1, f32_t imm = 0);
    emit(encode(op, .vd(vd), .vs1(vs1), .vs2(vs2), .n(n), .fields(36'(imm))));
  endfunction

  // Reduces each score register on its own tokens into temporaries and combines them
  // at vl 8, for formats whose score registers are only partly filled.
  function void reduce_each(elk_op_e op, elk_op_e combine, int groups, int nb);
    int parts[4] = '{REG_TEMP, REG_PROBS, REG_PROBS + 1, REG_PART};
    for (int g = 0; g < groups; g++) begin
      int nt = (nb - g * tokens_per_step < tokens_per_step) ? nb - g * tokens_per_step
                                                            : tokens_per_step;
      set_vl(8 * nt);
      alu(op, parts[g], REG_SCORES + g);
    end
    set_vl(8);
    if (groups >= 2) alu(combine, REG_TEMP, REG_TEMP, REG_PROBS);
    if (groups == 4) alu(combine, REG_PROBS + 1, REG_PROBS + 1, REG_PART);
    if (groups >= 3) alu(combine, REG_TEMP, REG_TEMP, REG_PROBS + 1);
  endfunction

  // Online softmax of one block. The running maximum is kept negated, and m comes back
  // into the part register each block, so -m' follows the new maximum in one step and
  // d = m - m' is formed beside the path to the exponents.
  function void softmax(int groups, int nb, bit packed_scores);
    if (packed_scores) begin
      set_vl(8 * nb);
      alu(OP_RMAX, REG_TEMP, REG_SCORES, .n(groups));
      set_vl(8);
    end else begin
      reduce_each(OP_RMAX, OP_VMAX, groups, nb);
    end

    // New running maximum, d and the rescale
    alu(OP_VMULI, REG_PART, REG_NEG_MAX, .imm(32'hbf80_0000));
    alu(OP_VMULI, REG_TEMP, REG_TEMP, .imm(LOG2E_RSQRT));
    alu(OP_CEIL, REG_TEMP, REG_TEMP);
    alu(OP_VMAX, REG_TEMP, REG_TEMP, REG_PART);
    alu(OP_VMULI, REG_NEG_MAX, REG_TEMP, .imm(32'hbf80_0000));
    alu(OP_VADD, REG_PART, REG_PART, REG_NEG_MAX);
    emit(encode(OP_RESCALE, .vs2(REG_PART)));

    // Probabilities
    if (packed_scores) begin
      set_vl(8 * nb);
      alu(OP_EXP2B, REG_PROBS, REG_SCORES, REG_NEG_MAX, groups, LOG2E_RSQRT);
    end else begin
      for (int g = 0; g < groups; g++) begin
        set_vl(8 * ((nb - g * tokens_per_step < tokens_per_step) ? nb - g * tokens_per_step
                                                                 : tokens_per_step));
        alu(OP_EXP2B, REG_SCORES + g, REG_SCORES + g, REG_NEG_MAX, 1, LOG2E_RSQRT);
      end
    end
    set_vl(8);
  endfunction

  // Running sum and the row sums. They follow the second PV of the block rather than the
  // exponents, because their results hold free registers from decode until they commit, and
  // ahead of the PVs they would keep the PVs and their refills from being decoded.
  function void softmax_sum(int groups, int nb, bit packed_scores);
    alu(OP_EXP2, REG_TEMP, REG_PART, REG_PART);
    alu(OP_VMUL, REG_SUM, REG_SUM, REG_TEMP);
    if (packed_scores) begin
      set_vl(8 * nb);
      alu(OP_RSUMB, REG_TEMP, REG_PROBS, .n((groups + 1) / 2));
      set_vl(8);
    end else begin
      reduce_each(OP_RSUMB, OP_VADD, groups, nb);
    end
    alu(OP_VADD, REG_SUM, REG_SUM, REG_TEMP);
  endfunction

  // SCORES
  virtual function void scores_start(int b);
  endfunction

  virtual function bit [63:0] qk_word(int i, int g);
    return enc_qk(REG_SCORES + g, item_base(i), 4, REG_K_SCALES, g * tokens_per_step);
  endfunction

  // Each KV group is read by one QK or PV, and the gather of the item prefetch places
  // ahead follows that instruction into the ring.
  function void build_loop();
    int scales[2] = '{REG_K_SCALES, REG_V_SCALES};
    int rows_per_reg = REG_BYTES / 16;  // BF16 probabilities of eight heads
    bit packed_scores = 8 * tokens_per_step == REG_BYTES / 4;
    if (prefetch < 1 || prefetch > RING_GROUPS)
      $fatal(1, "prefetch distance %0d outside 1 to %0d", prefetch, RING_GROUPS);
    plan_items();
    current_vl = 8;
    gather_scales(0, 0);
    gather_scales(0, 1);
    for (int i = 0; i < prefetch; i++) gather_item(i);

    for (int i = 0; i < items.size();) begin
      int b = items[i].block;
      int nb = block_tokens_of(b);
      int groups = (nb + tokens_per_step - 1) / tokens_per_step;

      scores_start(b);
      for (int g = 0; g < groups; g++, i++) begin
        emit(qk_word(i, g));
        gather_item(i + prefetch);
      end
      gather_scales(b + 1, 0);

      softmax(groups, nb, packed_scores);

      for (int g = 0; g < groups; g++, i++) begin
        int token = packed_scores ? g * tokens_per_step : 0;
        emit(encode(
             OP_PV,
             .vs1(item_base(i)),
             .n(4),
             .vs2(packed_scores ? REG_PROBS + token / rows_per_reg : REG_SCORES + g),
             .vs3(scales[1]),
             .fields((36'(token % rows_per_reg) << 8) | 36'(g * tokens_per_step))
             ));
        gather_item(i + prefetch);
        if (g == ((groups > 1) ? 1 : 0)) softmax_sum(groups, nb, packed_scores);
      end
      gather_scales(b + 1, 1);
    end
  endfunction

  // The accumulators hold l times the output. Each head's row goes to memory as a
  // BF16 token, and one more PV in BF16 with 1/l on the diagonal divides.
  function void build_readout();
    int row_regs = 512 / REG_BYTES;  // FP32 row of one head
    int mask_regs = 256 / REG_BYTES;  // 64 FP32 elements
    int bf16_tokens = 4 * REG_BYTES / 256;
    int rows_per_reg = REG_BYTES / 16;  // probability rows of eight heads
    emit(cfg_vl(8));
    emit(encode(OP_RECIP, .vd(REG_TEMP), .vs1(REG_SUM)));
    for (int h = 0; h < QHEADS; h++) begin
      if (row_regs <= 4) begin
        emit(encode(OP_ACCRD, .vd(0), .n(row_regs), .fields(36'(h * row_regs))));
        emit(cfg_vl(128));
        emit(encode(OP_CVTFB, .vd(8), .vs1(0), .n(row_regs)));
        emit(cfg_vl(REG_BYTES / 4));
        for (int r = 0; r < 256 / REG_BYTES; r++) emit(enc_scatter(8 + r, 3, 2));
      end else begin
        emit(encode(OP_ACCRD, .vd(0), .n(4), .fields(36'(h * row_regs))));
        emit(encode(OP_ACCRD, .vd(4), .n(4), .fields(36'(h * row_regs + 4))));
        emit(cfg_vl(64));
        emit(encode(OP_CVTFB, .vd(8), .vs1(0), .n(4)));
        emit(encode(OP_CVTFB, .vd(12), .vs1(4), .n(4)));
        emit(cfg_vl(REG_BYTES / 4));
        for (int r = 0; r < 4; r++) emit(enc_scatter((r < 2) ? 8 + r : 10 + r, 3, 2));
      end
      emit(cfg_vl(8));
    end
    emit(encode(OP_FENCE));

    // The scale register only fills an unused operand of the BF16 PV.
    emit(enc_cfg_vl(64, KV_BF16));
    emit(encode(OP_ACCCLR));
    emit(enc_load(16, mask_regs, mask_addr));
    emit(encode(OP_VMULR, .vd(16), .vs1(16), .vs2(REG_TEMP), .n(mask_regs)));
    emit(encode(OP_CVTFB, .vd(REG_SCORES), .vs1(16), .n(mask_regs)));
    for (int k = 0; k < QHEADS / bf16_tokens; k++) begin
      int first = k * bf16_tokens;
      emit(enc_load(0, 4, stage_addr + first * 256));
      emit(encode(
           OP_PV,
           .vs1(0),
           .n(4),
           .vs2(REG_SCORES + first / rows_per_reg),
           .vs3(REG_K_SCALES),
           .fields(36'(first % rows_per_reg) << 8)
           ));
    end

    emit(enc_cfg_vl(REG_BYTES / 4, KV_BF16));
    for (int g = 0; g < 4096 / (4 * REG_BYTES); g++) begin
      emit(encode(OP_ACCRD, .vd(0), .n(4), .fields(36'(4 * g))));
      for (int r = 0; r < 4; r++) emit(enc_scatter(r, 0, 2));
    end
    emit(encode(OP_FENCE));
  endfunction

  function void build_program();
    tokens_per_step = 4 * REG_BYTES / token_bytes();
    words.delete();
    build_setup();
    loop_first = words.size();
    build_loop();
    loop_end = words.size();
    build_readout();
  endfunction

  virtual function void dump_masks(int fd);
  endfunction

  // Inputs as the kernel sees them and the output read back from out, for the NumPy check.
  function bit dump(string path, elk_mem mem, elk_mem out);
    int fd = $fopen(path, "w");
    if (fd == 0) return 0;
    $fdisplay(fd, "attn %0d %0d %0d", c, fmt, ntokens);
    dump_masks(fd);
    for (int e = 0; e < HEAD_DIM * QHEADS; e++)
    $fdisplay(fd, "q %04h", {mem.read_byte(q_addr + 2 * e + 1), mem.read_byte(q_addr + 2 * e)});
    for (int t = 0; t < ntokens; t++) begin
      elk_bt_entry_t entry = mem.read_dword(bt_base + 8 * (t >> 4));
      for (int kv = 0; kv < 2; kv++) begin
        bit [7:0] bytes[];
        string line;
        mem.read_bytes(token_addr(t, kv), token_bytes(), bytes);
        line = $sformatf("%s %04h", kv ? "v" : "k", kv ? entry.v_scale : entry.k_scale);
        for (int d = 0; d < HEAD_DIM; d++)
        line = {line, $sformatf(" %04h", kv_elem(bytes, 0, d, fmt))};
        $fdisplay(fd, "%s", line);
      end
    end
    for (int e = 0; e < HEAD_DIM * QHEADS; e++) begin
      bit [31:0] value;
      for (int b = 0; b < 4; b++)
      value[8*b+:8] = out.read_byte(out_base + (out_wptr + 4 * e + b) % out_size);
      $fdisplay(fd, "o %08h", value);
    end
    $fclose(fd);
    return 1;
  endfunction
endclass
