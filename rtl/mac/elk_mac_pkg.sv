// MAC array types and floating-point helpers.
package elk_mac_pkg;

  import elk_pkg::*;

  // GEOMETRY
  localparam int unsigned LANE_DIMS = HEAD_DIM / NUM_LANES;  // dimensions a lane holds per head
  localparam int unsigned LANE_ELEMS = 4;  // KV elements a lane takes per group (8-bit formats)
  localparam int unsigned TOKEN_GROUPS_MAX = 256 / GROUP_BYTES;  // BF16 token
  localparam int unsigned TGRP_W = (TOKEN_GROUPS_MAX > 1) ? $clog2(TOKEN_GROUPS_MAX) : 1;
  localparam int unsigned TREE_LEVELS = $clog2(TOKEN_GROUPS_MAX);  // token sums, deepest tree
  localparam int unsigned OFF_W = $clog2(GROUP_BYTES);
  localparam int unsigned MAX_TOKENS = MAX_GROUP_REGS * REG_BYTES / 128;
  localparam int unsigned TOK_W = (MAX_TOKENS > 1) ? $clog2(MAX_TOKENS) : 1;
  localparam int unsigned SLOT_CNT_W = $clog2(MAX_GROUP_REGS * GROUPS_PER_REG);
  localparam int unsigned NUM_SBUF = NUM_CTX + 2;  // score buffers
  localparam int unsigned SBUF_W = $clog2(NUM_SBUF);
  localparam int unsigned NUM_ENTRIES = NUM_CTX * MAC_SLOT_DEPTH;  // slot entries of all contexts
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned SLOT_PTR_W = $clog2(MAC_SLOT_DEPTH);
  localparam int unsigned RK_W = 9;  // rescale exponent, -255 to 255

  // ACCUMULATOR ROWS
  // A row holds one context's accumulators of all heads at LANE_ELEMS lane positions.
  localparam int unsigned ACC_ROWS = LANE_DIMS / LANE_ELEMS;  // rows of one context
  localparam int unsigned ROW_W = (ACC_ROWS > 1) ? $clog2(ACC_ROWS) : 1;
  localparam int unsigned POS_W = $clog2(LANE_ELEMS);

  // PIPELINE STAGES, CYCLES AFTER THE KV GRANT
  localparam int unsigned ST_DATA = VRF_RD_LAT;  // read data on the KV port
  localparam int unsigned ST_MUL = ST_DATA + 1;  // lane multiply, query load
  localparam int unsigned ST_PROD = ST_MUL + 1;  // product rounding, accumulator row read
  localparam int unsigned ST_ALIGN = ST_PROD + 1;  // forwarding and align
  localparam int unsigned ST_ACC = ST_ALIGN + 1;  // accumulator row write, readout
  localparam int unsigned ST_RD = ST_ACC + 1;  // readout words at the lane outputs
  localparam int unsigned ST_GSUM = ST_MUL + 8;  // group sums out of the reduction tree
  localparam int unsigned ST_TOKEN = ST_GSUM + 2 * TREE_LEVELS;  // tree roots, K scale
  localparam int unsigned NUM_STAGES = ST_TOKEN;

  // SLOTS
  // A slot is one KV or query group, or one step of a lane-state operation.
  typedef enum logic [2:0] {
    SLOT_QK      = 3'd0,
    SLOT_PV      = 3'd1,
    SLOT_QLOAD   = 3'd2,
    SLOT_RESCALE = 3'd3,
    SLOT_CLEAR   = 3'd4,
    SLOT_ACCRD   = 3'd5
  } mac_kind_e;

  typedef struct packed {
    logic               valid;
    logic               live;       // cleared by a flush of its context
    mac_kind_e          kind;
    logic [CTX_W-1:0]   ctx;
    logic [EPOCH_W-1:0] epoch;
    logic               read;       // carries a KV group
    elk_kv_fmt_e        fmt;        // lane layout in force
    logic [2:0]         head;       // query load and readout
    logic [TGRP_W-1:0]  grp;        // group of the token, or of the lane slots
    logic [OFF_W-1:0]   off;        // first element of the group inside the lane span
    logic [TOK_W-1:0]   token;
    logic               tok_first;
    logic               tok_last;
    logic               last;       // last slot of the instruction
    logic [SBUF_W-1:0]  sbuf;
    logic [ROB_W-1:0]   rob;
    logic [PREG_W-1:0]  preg;       // destination register of the slot
    logic [GRP_W-1:0]   dgroup;     // destination group of a readout slot
    logic [15:0]        kscale;     // INT8 K scale of the token
    logic [QHEADS-1:0]  mask;       // rows that keep the token's score
  } mac_slot_t;

  // Queued instruction
  typedef struct packed {
    mac_kind_e                             kind;
    logic [CTX_W-1:0]                      ctx;
    logic [EPOCH_W-1:0]                    epoch;
    logic [ROB_W-1:0]                      rob;
    elk_kv_fmt_e                           fmt;
    logic [2:0]                            nreg;
    logic [TOK_W:0]                        ntok;
    logic [5:0]                            slice;
    logic [6:0]                            so;
    logic [3:0]                            po;
    logic                                  mk;         // QK scores masked by vs2
    logic [7:0]                            mo;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] src;
    logic [PREG_W-1:0]                     prob_reg;
    logic [PREG_W-1:0]                     scale_reg;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] dst;
  } mac_instr_t;

  // Accumulator add between its two stages
  typedef enum logic [1:0] {
    MID_DONE = 2'd0,  // result already known, held in sign, exp and major
    MID_SUM  = 2'd1,  // far path, addition
    MID_DIFF = 2'd2,  // far path, subtraction
    MID_NEAR = 2'd3   // near path, exact difference
  } fadd_path_e;

  typedef struct packed {
    fadd_path_e  path;
    logic        sign;
    logic [7:0]  exp;    // exponent of the larger operand
    logic [22:0] major;  // fraction of the larger operand, or the near leading-zero count
    logic [26:0] minor;  // aligned and inverted for a subtraction, or the near difference
  } fadd_mid_t;

  // QK product record
  localparam int unsigned X_W = 10;
  typedef struct packed {
    logic           nz;
    logic           spec;
    logic           sign;
    logic [X_W-1:0] x;
    logic [15:0]    m;
  } qk_rec_t;

  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;

  // KV UNPACK
  function automatic logic [15:0] fp8_to_bf16(input logic [7:0] v);
    logic [15:0] r;
    logic [ 2:0] m;
    m = v[2:0];
    r = {v[7], 15'd0};
    if (v[6:0] == 7'h7f) begin
      r = BF16_QNAN;
    end else if (v[6:3] != 4'd0) begin
      r = {v[7], {4'd0, v[6:3]} + 8'd120, m, 4'd0};
    end else if (m[2]) begin
      r = {v[7], 8'd120, m[1:0], 5'd0};
    end else if (m[1]) begin
      r = {v[7], 8'd119, m[0], 6'd0};
    end else if (m[0]) begin
      r = {v[7], 8'd118, 7'd0};
    end
    return r;
  endfunction

  function automatic logic [15:0] int8_to_bf16(input logic [7:0] v);
    logic [ 7:0] mag;
    logic [15:0] r;
    mag = v[7] ? (~v + 8'd1) : v;
    r   = 16'd0;
    for (int p = 0; p < 8; p++) begin
      if (mag[p]) begin
        r = {v[7], 8'(127 + p), 7'(({8'd0, mag} << (7 - p)) & 16'h7f)};
      end
    end
    return r;
  endfunction

  // QK PRODUCT
  function automatic qk_rec_t qk_product(input logic [15:0] q, input logic [15:0] k);
    qk_rec_t r;
    r = '0;
    if (q[14:7] == 8'hff || k[14:7] == 8'hff) begin
      r.spec = 1'b1;
    end else if (q[14:7] != 8'd0 && k[14:7] != 8'd0) begin
      r.nz   = 1'b1;
      r.sign = q[15] ^ k[15];
      r.x    = X_W'({2'b00, q[14:7]} + {2'b00, k[14:7]} - 10'd268);
      r.m    = {8'd1, q[6:0]} * {8'd1, k[6:0]};
    end
    return r;
  endfunction

  // FP32 PACK WITH ROUNDING
  // The significand has its leading one in bit 23. The exponent is biased and may be out of range.
  // Rounding carries out only from an all-ones significand and leaves zeros behind, so the carry
  // is formed beside the increment and picks between range checks made on both exponents.
  function automatic logic [31:0] fp32_pack(input logic sign, input logic signed [11:0] exp,
                                            input logic [23:0] sig, input logic round_bit,
                                            input logic sticky);
    logic        inc;
    logic        carry;
    logic [22:0] rounded;
    logic [ 7:0] exp_up;
    inc     = round_bit && (sticky || sig[0]);
    carry   = inc && &sig;
    rounded = 23'(prefix_add(PREFIX_ADD_W'(sig), '0, inc));
    exp_up  = exp[7:0] + 8'd1;
    if (carry ? exp <= -12'sd1 : exp <= 12'sd0) begin
      return {sign, 31'd0};
    end else if (carry ? exp >= 12'sd254 : exp >= 12'sd255) begin
      return {sign, 8'hff, 23'd0};
    end
    return {sign, carry ? exp_up : exp[7:0], rounded};
  endfunction

  // FP32 TIMES BF16
  // The product is split in two stages: significand product, then normalize and round.
  typedef enum logic [1:0] {
    MUL_NORMAL = 2'd0,
    MUL_ZERO   = 2'd1,
    MUL_INF    = 2'd2,
    MUL_NAN    = 2'd3
  } mul_class_e;

  typedef struct packed {
    mul_class_e        cls;
    logic              sign;
    logic signed [9:0] exp;   // biased exponent of the product, before normalizing
    logic [31:0]       prod;
  } mul_raw_t;

  function automatic mul_raw_t fp32_mul_bf16_raw(input logic [31:0] a, input logic [15:0] b);
    mul_raw_t r;
    logic     a_zero;
    logic     b_zero;
    logic     a_inf;
    logic     b_inf;
    logic     a_nan;
    logic     b_nan;
    a_zero = a[30:23] == 8'd0;
    b_zero = b[14:7] == 8'd0;
    a_inf  = a[30:23] == 8'hff && a[22:0] == 23'd0;
    b_inf  = b[14:7] == 8'hff && b[6:0] == 7'd0;
    a_nan  = a[30:23] == 8'hff && a[22:0] != 23'd0;
    b_nan  = b[14:7] == 8'hff && b[6:0] != 7'd0;
    r.sign = a[31] ^ b[15];
    r.prod = {1'b1, a[22:0]} * {1'b1, b[6:0]};
    r.exp  = $signed({2'd0, a[30:23]}) + $signed({2'd0, b[14:7]}) - 10'sd127;
    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) begin
      r.cls = MUL_NAN;
    end else if (a_inf || b_inf) begin
      r.cls = MUL_INF;
    end else if (a_zero || b_zero) begin
      r.cls = MUL_ZERO;
    end else begin
      r.cls = MUL_NORMAL;
    end
    return r;
  endfunction

  function automatic logic [31:0] fp32_mul_round(input mul_raw_t r);
    logic signed [11:0] exp;
    exp = 12'(r.exp);
    unique case (r.cls)
      MUL_NAN:  return FP32_QNAN;
      MUL_INF:  return {r.sign, 8'hff, 23'd0};
      MUL_ZERO: return {r.sign, 31'd0};
      default:  ;
    endcase
    if (r.prod[31]) begin
      return fp32_pack(r.sign, exp + 12'sd1, r.prod[31:8], r.prod[7], |r.prod[6:0]);
    end
    return fp32_pack(r.sign, exp, r.prod[30:7], r.prod[6], |r.prod[5:0]);
  endfunction

  function automatic logic [31:0] fp32_mul_bf16(input logic [31:0] a, input logic [15:0] b);
    return fp32_mul_round(fp32_mul_bf16_raw(a, b));
  endfunction

  // FP32 ADD
  // Two-path adder with the results of a correctly rounded FP32 add that flushes results below
  // the normal range to zero. Both alignments and every near difference are formed before the
  // exponents pick one. The far path rounds by injection: each of its two sums already holds half
  // an ulp for one normalization, the top bit of the lower one picks between them, and a tie
  // clears the last bit. The near path takes a subtraction of operands at most one exponent apart
  // whose difference loses its top bit, which is exact.

  // The shift is applied from its low bit up, in the order its bits come out of the exponent
  // subtraction. A shift past the significand leaves the sticky bit alone. A subtrahend is
  // inverted before the shift, which then fills with ones, to keep the inversion off the adder's
  // input.
  function automatic logic [26:0] fp32_align(input logic [22:0] fraction, input logic [7:0] shift,
                                             input logic invert);
    logic [26:0] plain;
    logic [26:0] value;
    logic        sticky;
    plain  = {1'b1, fraction, 3'b000};
    value  = plain ^ {27{invert}};
    sticky = 1'b0;
    for (int i = 0; i < 5; i++) begin
      if (shift[i]) begin
        sticky = sticky | |(plain & ~('1 << (1 << i)));
        plain  = plain >> (1 << i);
        value  = (value >> (1 << i)) | ({27{invert}} & ~('1 >> (1 << i)));
      end
    end
    if (shift[7:5] != 3'd0) begin
      return {{26{invert}}, !invert};
    end
    return {value[26:1], invert ? value[0] && !sticky : value[0] || sticky};
  endfunction

  function automatic logic [4:0] lead_zeros25(input logic [24:0] value);
    logic [4:0] lead;
    lead = '0;
    for (int i = 0; i < 25; i++) begin
      if (value[i]) begin
        lead = 5'(24 - i);
      end
    end
    return lead;
  endfunction

  // The lanes split the two paths between the align and accumulate stages. The first stage
  // orders the operands by exponent, aligns the minor operand, and forms the near differences
  // with their leading-zero counts, so it already knows which path holds the result and keeps only
  // that path's fields. The second stage runs the far sums or the near shift.
  function automatic fadd_mid_t fp32_add_prepare(input logic [31:0] a, input logic [31:0] b);
    fadd_mid_t        r;
    logic             a_zero;
    logic             b_zero;
    logic             a_inf;
    logic             b_inf;
    logic             a_nan;
    logic             b_nan;
    logic             special;
    logic      [31:0] special_result;
    logic      [ 8:0] diff_ab;
    logic      [ 8:0] diff_ba;
    logic             b_above;
    logic             sub;
    logic      [26:0] minor;
    logic      [23:0] a_sig;
    logic      [23:0] b_sig;
    logic      [24:0] same_a;
    logic      [23:0] same_b;
    logic      [24:0] above_a;
    logic      [24:0] above_b;
    logic      [ 4:0] lead_sa;
    logic      [ 4:0] lead_sb;
    logic      [ 4:0] lead_aa;
    logic      [ 4:0] lead_ab;
    logic      [24:0] near_diff;
    logic             near_sign;
    logic      [ 4:0] lead;
    logic             near;

    // Special operands
    a_zero  = a[30:23] == 8'd0;
    b_zero  = b[30:23] == 8'd0;
    a_inf   = a[30:23] == 8'hff && a[22:0] == 23'd0;
    b_inf   = b[30:23] == 8'hff && b[22:0] == 23'd0;
    a_nan   = a[30:23] == 8'hff && a[22:0] != 23'd0;
    b_nan   = b[30:23] == 8'hff && b[22:0] != 23'd0;
    special = a_zero || b_zero || a[30:23] == 8'hff || b[30:23] == 8'hff;
    if (a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]))) begin
      special_result = FP32_QNAN;
    end else if (a_inf || (a_zero && !b_zero)) begin
      special_result = a_inf ? a : b;
    end else if (b_inf || !a_zero) begin
      special_result = b_inf ? b : a;
    end else begin
      special_result = {a[31] & b[31], 31'd0};
    end

    // Order by exponent and align
    a_sig = {1'b1, a[22:0]};
    b_sig = {1'b1, b[22:0]};
    diff_ab = {1'b0, a[30:23]} - {1'b0, b[30:23]};
    diff_ba = {1'b0, b[30:23]} - {1'b0, a[30:23]};
    b_above = diff_ab[8];
    sub = a[31] ^ b[31];
    minor = b_above ? fp32_align(a[22:0], diff_ba[7:0], sub) :
        fp32_align(b[22:0], diff_ab[7:0], sub);

    // Near differences, every order
    same_a = {1'b0, a_sig} - {1'b0, b_sig};
    same_b = b_sig - a_sig;
    above_a = {a_sig, 1'b0} - {1'b0, b_sig};
    above_b = {b_sig, 1'b0} - {1'b0, a_sig};
    lead_sa = lead_zeros25({same_a[23:0], 1'b0});
    lead_sb = lead_zeros25({same_b, 1'b0});
    lead_aa = lead_zeros25(above_a);
    lead_ab = lead_zeros25(above_b);
    if (diff_ab == 9'd1) begin
      near_diff = above_a;
      near_sign = a[31];
      lead      = lead_aa;
    end else if (diff_ba == 9'd1) begin
      near_diff = above_b;
      near_sign = b[31];
      lead      = lead_ab;
    end else if (!same_a[24]) begin
      near_diff = {same_a[23:0], 1'b0};
      near_sign = a[31];
      lead      = lead_sa;
    end else begin
      near_diff = {same_b, 1'b0};
      near_sign = b[31];
      lead      = lead_sb;
    end
    near  = sub && (diff_ab == 9'd0 || diff_ab == 9'd1 || diff_ba == 9'd1) && !near_diff[24];

    // Fields of the path taken
    // A near result has a clear top bit, so its difference fits the minor field below bit 24.
    r.exp = b_above ? b[30:23] : a[30:23];
    if (special) begin
      r.path = MID_DONE;
      {r.sign, r.exp, r.major} = special_result;
      r.minor = minor;
    end else if (near) begin
      r.path  = MID_NEAR;
      r.sign  = near_sign;
      r.major = 23'(lead);
      r.minor = 27'(near_diff[23:0]);
    end else begin
      r.path  = sub ? MID_DIFF : MID_SUM;
      r.sign  = b_above ? b[31] : a[31];
      r.major = b_above ? b[22:0] : a[22:0];
      r.minor = minor;
    end
    return r;
  endfunction

  // Finished value passed through the accumulate stage
  function automatic fadd_mid_t fp32_add_known(input logic [31:0] value);
    fadd_mid_t r;
    r = '0;
    r.path = MID_DONE;
    {r.sign, r.exp, r.major} = value;
    return r;
  endfunction

  // Far sums and near shift
  // Rounding is injected as half an ulp in the sums. The far exponent and its range checks are
  // formed for every normalization beside the sums, so the carries only pick among them.
  function automatic logic [31:0] fp32_add_complete(input fadd_mid_t m);
    logic                    sub;
    logic [PREFIX_ADD_W-1:0] minor_op;
    /* verilator lint_off UNUSEDSIGNAL */  // a normalization reads its own bits of each sum
    logic [PREFIX_ADD_W-1:0] sum_norm;
    logic [PREFIX_ADD_W-1:0] sum_alt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [             7:0] exp_up;
    logic [             7:0] exp_up2;
    logic [             7:0] exp_down;
    logic [            22:0] far_fraction;
    logic [            31:0] far_result;
    logic [             4:0] lead;
    logic [            22:0] near_fraction;
    logic [            31:0] near_result;

    // Far path sums
    sub      = m.path == MID_DIFF;
    minor_op = {{(PREFIX_ADD_W - 27) {sub}}, m.minor};
    sum_norm = prefix_add(PREFIX_ADD_W'({1'b1, m.major, 3'b100}), minor_op, sub);
    sum_alt  = prefix_add(PREFIX_ADD_W'({1'b1, m.major, sub ? 3'b010 : 3'b111}), minor_op, 1'b1);
    exp_up   = m.exp + 8'd1;
    exp_up2  = m.exp + 8'd2;
    exp_down = m.exp - 8'd1;

    // Far path normalize and round
    if (!sub && sum_norm[27]) begin
      far_fraction = {sum_alt[26:5], sum_alt[4] & |sum_alt[3:0]};
      if (m.exp == 8'd254 || (m.exp == 8'd253 && sum_alt[28])) begin
        far_result = {m.sign, 8'hff, 23'd0};
      end else begin
        far_result = {m.sign, sum_alt[28] ? exp_up2 : exp_up, far_fraction};
      end
    end else if (!sub || sum_alt[26]) begin
      far_fraction = {sum_norm[25:4], sum_norm[3] & |sum_norm[2:0]};
      far_result   = {m.sign, m.exp, far_fraction};
    end else begin
      far_fraction = {sum_alt[24:3], sum_alt[2] & |sum_alt[1:0]};
      far_result   = (m.exp == 8'd1) ? {m.sign, 31'd0} : {m.sign, exp_down, far_fraction};
    end

    // Near path normalize
    lead          = m.major[4:0];
    near_fraction = 23'((m.minor[23:0] << lead) >> 1);
    if (m.minor[23:0] == 24'd0) begin
      near_result = 32'd0;
    end else if ({3'b000, lead} >= m.exp) begin
      near_result = {m.sign, 31'd0};
    end else begin
      near_result = {m.sign, m.exp - {3'b000, lead}, near_fraction};
    end

    unique case (m.path)
      MID_DONE: return {m.sign, m.exp, m.major};
      MID_NEAR: return near_result;
      default:  return far_result;
    endcase
  endfunction

  // RESCALE
  function automatic logic [31:0] fp32_scale2(input logic [31:0] a,
                                              input logic signed [RK_W-1:0] k);
    logic signed [10:0] e;
    if (a[30:23] == 8'd0 || a[30:23] == 8'hff) begin
      return a;
    end
    e = $signed({3'd0, a[30:23]}) + 11'(k);
    if (e <= 0) begin
      return {a[31], 31'd0};
    end else if (e >= 255) begin
      return {a[31], 8'hff, 23'd0};
    end
    return {a[31], e[7:0], a[22:0]};
  endfunction

  // Rescale exponent from FP32, truncated toward zero and clamped to 255. NaN and zero give 0.
  function automatic logic signed [RK_W-1:0] fp32_to_rk(input logic [31:0] a);
    logic [8:0] mag;
    logic [7:0] e;
    e   = a[30:23];
    mag = 9'd0;
    if (e == 8'hff) begin
      mag = (a[22:0] == 23'd0) ? 9'd255 : 9'd0;
    end else if (e >= 8'd135) begin
      mag = 9'd255;
    end else if (e >= 8'd127) begin
      mag = 9'(({1'b1, a[22:0]}) >> (8'd150 - e));
    end
    return a[31] ? -$signed(mag) : $signed(mag);
  endfunction

endpackage
