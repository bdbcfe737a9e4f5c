package valu_ref_pkg;

  import elk_pkg::*;

  localparam int unsigned ELEMS = GROUP_W / 32;  // FP32 elements of one element group
  localparam int unsigned MAX_WORDS = MAX_GROUP_REGS * GROUPS_PER_REG * ELEMS;

  typedef bit [31:0] word_t;
  typedef word_t words_t[MAX_WORDS];

  class valu_ref;

    // FORMAT HELPERS
    static function bit is_nan(word_t value);
      return value[30:23] == 8'hff && value[22:0] != 0;
    endfunction

    static function bit is_inf(word_t value);
      return value[30:23] == 8'hff && value[22:0] == 0;
    endfunction

    static function bit is_zero(word_t value);  // zero or subnormal, read as zero
      return value[30:23] == 8'h00;
    endfunction

    static function word_t flushed(word_t value);
      return is_zero(value) ? {value[31], 31'd0} : value;
    endfunction

    // A finite FP32 input as a double, subnormals read as zero.
    static function real to_real(word_t value);
      bit [63:0] bits;
      if (is_zero(value)) begin
        return value[31] ? -0.0 : 0.0;
      end
      bits = {value[31], 11'(int'(value[30:23]) - 127 + 1023), value[22:0], 29'd0};
      return $bitstoreal(bits);
    endfunction

    // Round a nonzero double to FP32, nearest even with an unbounded exponent, then flush
    // results below 2^-126 and saturate results above the largest finite value to infinity.
    // The double is the exact result or its rounding to 53 bits, which cannot change the
    // FP32 rounding of a sum or product of two FP32 values.
    static function word_t round_real(real value);
      bit [63:0] bits;
      bit        sign;
      int        exponent;
      bit [52:0] significand;
      bit [23:0] kept;
      bit [28:0] rest;
      bit [24:0] rounded;
      bits        = $realtobits(value);
      sign        = bits[63];
      exponent    = int'(bits[62:52]) - 1023 + 127;
      significand = {1'b1, bits[51:0]};
      kept        = significand[52:29];
      rest        = significand[28:0];
      rounded     = {1'b0, kept};
      if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) begin
        rounded = rounded + 1;
      end
      if (rounded[24]) begin
        rounded  = rounded >> 1;
        exponent = exponent + 1;
      end
      if (exponent <= 0) begin
        return {sign, 31'd0};
      end
      if (exponent >= 255) begin
        return {sign, 8'hff, 23'd0};
      end
      return {sign, 8'(exponent), rounded[22:0]};
    endfunction

    // ARITHMETIC
    static function word_t add(word_t a, word_t b);
      real sum;
      if (is_nan(a) || is_nan(b)) return 32'h7fc0_0000;
      if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : 32'h7fc0_0000;
      if (is_inf(a)) return a;
      if (is_inf(b)) return b;
      if (is_zero(a) && is_zero(b)) return {a[31] & b[31], 31'd0};
      sum = to_real(a) + to_real(b);
      if (sum == 0.0) return 32'd0;
      return round_real(sum);
    endfunction

    static function word_t mul(word_t a, word_t b);
      bit sign;
      sign = a[31] ^ b[31];
      if (is_nan(a) || is_nan(b)) return 32'h7fc0_0000;
      if ((is_inf(a) && is_zero(b)) || (is_inf(b) && is_zero(a))) return 32'h7fc0_0000;
      if (is_inf(a) || is_inf(b)) return {sign, 8'hff, 23'd0};
      if (is_zero(a) || is_zero(b)) return {sign, 31'd0};
      return round_real(to_real(a) * to_real(b));
    endfunction

    static function word_t max(word_t a, word_t b);
      word_t fa;
      word_t fb;
      real   ra;
      real   rb;
      if (is_nan(a) || is_nan(b)) return 32'h7fc0_0000;
      fa = flushed(a);
      fb = flushed(b);
      if (is_inf(fa) || is_inf(fb)) begin
        if (fa == 32'h7f80_0000 || fb == 32'h7f80_0000) return 32'h7f80_0000;
        return (fa == 32'hff80_0000) ? fb : fa;
      end
      ra = to_real(fa);
      rb = to_real(fb);
      if (ra > rb) return fa;
      if (rb > ra) return fb;
      if (fa == 32'h0000_0000 || fb == 32'h0000_0000) return (ra == 0.0) ? 32'd0 : fa;
      return fa;
    endfunction

    static function longint exp2_table(int index);
      return longint'($floor($pow(2.0, real'(index) / 64.0) * 8388608.0 + 0.5));
    endfunction

    static function longint recip_table(int index);
      // round(2^31 / (128 + i)) with halves up, in integers
      return ((longint'(1) << 32) + longint'(128 + index)) / (2 * longint'(128 + index));
    endfunction

    static function word_t exp2(word_t y);
      real    ry;
      longint fixed;
      longint int_part;
      longint frac;
      longint index;
      longint rem;
      longint u;
      longint v;
      longint p;
      longint m;
      if (is_nan(y)) return 32'h7fc0_0000;
      if (is_inf(y)) return y[31] ? 32'd0 : 32'h7f80_0000;
      ry = to_real(y);
      if (ry >= 128.0) return 32'h7f80_0000;
      if (ry < -126.0) return 32'd0;
      fixed    = longint'($floor(ry * 65536.0));
      int_part = fixed >>> 16;
      frac     = fixed & 64'hffff;
      index    = frac >> 10;
      rem      = frac & 64'h3ff;
      u        = (rem * 11629080) >> 16;
      v        = (u * u) >> 25;
      p        = (longint'(1) << 24) + u + v;
      m        = (exp2_table(int'(index)) * p) >> 24;
      if (m > (longint'(1) << 24) - 1) m = (longint'(1) << 24) - 1;
      return {1'b0, 8'(int_part + 127), 23'(m - (longint'(1) << 23))};
    endfunction

    static function word_t recip(word_t x);
      longint        index;
      longint        rem;
      longint        table_value;
      longint        w;
      longint        q;
      longint        y;
      int            exponent;
      bit     [22:0] mantissa;
      if (is_nan(x)) return 32'h7fc0_0000;
      if (is_zero(x)) return {x[31], 8'hff, 23'd0};
      if (is_inf(x)) return {x[31], 31'd0};
      index       = x[22:16];
      rem         = x[15:0];
      table_value = recip_table(int'(index));
      w           = (rem * table_value) >> 23;
      q           = (w * w) >> 24;
      y           = (table_value * ((longint'(1) << 24) - w + q)) >> 24;
      if (y >= (longint'(1) << 24)) begin
        mantissa = 0;
        exponent = 254 - int'(x[30:23]);
      end else begin
        if (y < (longint'(1) << 23)) y = longint'(1) << 23;
        mantissa = 23'(y - (longint'(1) << 23));
        exponent = 253 - int'(x[30:23]);
      end
      if (exponent <= 0) return {x[31], 31'd0};
      return {x[31], 8'(exponent), mantissa};
    endfunction

    static function word_t ceil(word_t x);
      real rounded;
      if (is_nan(x)) return 32'h7fc0_0000;
      if (is_inf(x) || is_zero(x)) return flushed(x);
      if (x[30:23] >= 8'd150) return x;
      rounded = $ceil(to_real(x));
      if (rounded == 0.0) return x[31] ? 32'h8000_0000 : 32'd0;
      return round_real(rounded);
    endfunction

    static function bit [15:0] to_bf16(word_t x);
      bit [23:0] significand;
      bit [ 8:0] kept;
      int        exponent;
      if (is_nan(x)) return 16'h7fc0;
      if (is_zero(x)) return {x[31], 15'd0};
      if (is_inf(x)) return x[31:16];
      significand = {1'b1, x[22:0]};
      kept        = {1'b0, significand[23:16]};
      exponent    = x[30:23];
      if (significand[15:0] > 16'h8000 || (significand[15:0] == 16'h8000 && kept[0])) begin
        kept = kept + 1;
      end
      if (kept[8]) begin
        kept     = kept >> 1;
        exponent = exponent + 1;
      end
      if (exponent >= 255) return {x[31], 15'h7f80};
      return {x[31], 8'(exponent), kept[6:0]};
    endfunction

    static function word_t from_bf16(bit [15:0] value);
      if (value[14:7] == 8'hff && value[6:0] != 0) return 32'h7fc0_0000;
      if (value[14:7] == 8'h00) return {value[15], 31'd0};
      return {value, 16'd0};
    endfunction

    // INSTRUCTIONS
    // Registers of the destination group.
    static function int dest_regs(elk_op_e op, int n);
      if (op inside {OP_RMAX, OP_RSUM, OP_RSUMB}) return 1;
      if (op == OP_EXP2B) return (n + 1) / 2;
      return n;
    endfunction

    // Largest legal vl of a source group of n registers.
    static function int vl_limit(elk_op_e op, int n);
      if (op == OP_RSUMB) return n * GROUPS_PER_REG * ELEMS * 2;
      return n * GROUPS_PER_REG * ELEMS;
    endfunction

    // BF16 element e of a group of words.
    static function bit [15:0] bf16_element(const ref words_t src, input int e);
      return (e % 2) ? src[e/2][31:16] : src[e/2][15:0];
    endfunction

    // Result words of one ALU instruction over source groups of n registers.
    static function void execute(elk_op_e op, int vl, int n, const ref words_t src_a,
                                 const ref words_t src_b, input word_t imm, ref words_t dst);
      int    words;
      word_t sums[4];
      word_t row_max;
      word_t operand;
      words = n * GROUPS_PER_REG * ELEMS;
      for (int e = 0; e < MAX_WORDS; e++) dst[e] = 0;
      for (int e = 0; e < words; e++) begin
        if (e < vl) begin
          unique case (op)
            OP_VADD:  dst[e] = add(src_a[e], src_b[e]);
            OP_VMUL:  dst[e] = mul(src_a[e], src_b[e]);
            OP_VMAX:  dst[e] = max(src_a[e], src_b[e]);
            OP_VADDR: dst[e] = add(src_a[e], src_b[e%8]);
            OP_VMULR: dst[e] = mul(src_a[e], src_b[e%8]);
            OP_VMAXR: dst[e] = max(src_a[e], src_b[e%8]);
            OP_VADDI: dst[e] = add(src_a[e], imm);
            OP_VMULI: dst[e] = mul(src_a[e], imm);
            OP_VMAXI: dst[e] = max(src_a[e], imm);
            OP_EXP2:  dst[e] = exp2(add(mul(src_a[e], imm), src_b[e%8]));
            OP_RECIP: dst[e] = recip(src_a[e]);
            OP_CEIL:  dst[e] = ceil(src_a[e]);
            OP_VMOV:  dst[e] = src_a[e];
            OP_CVTBF: begin
              operand = src_a[e/2];
              dst[e]  = from_bf16(e % 2 ? operand[31:16] : operand[15:0]);
            end
            OP_CVTFB: begin
              if (e % 2 == 0) dst[e/2][15:0] = to_bf16(src_a[e]);
              else dst[e/2][31:16] = to_bf16(src_a[e]);
            end
            OP_EXP2B: begin
              operand = exp2(add(mul(src_a[e], imm), src_b[e%8]));
              if (e % 2 == 0) dst[e/2][15:0] = to_bf16(operand);
              else dst[e/2][31:16] = to_bf16(operand);
            end
            default:  ;
          endcase
        end
      end

      // Row reductions write the one register vd, rows in elements 0 to 7.
      if (op inside {OP_RSUM, OP_RMAX, OP_RSUMB}) begin
        for (int row = 0; row < QHEADS; row++) begin
          for (int k = 0; k < 4; k++) sums[k] = 0;
          row_max = 32'hff80_0000;
          for (int j = 0; row + 8 * j < vl; j++) begin
            if (op == OP_RSUMB) operand = from_bf16(bf16_element(src_a, row + 8 * j));
            else operand = src_a[row+8*j];
            sums[j%4] = add(sums[j%4], operand);
            row_max   = max(row_max, operand);
          end
          dst[row] = (op == OP_RMAX) ? row_max : add(add(sums[0], sums[1]), add(sums[2], sums[3]));
        end
      end
    endfunction

  endclass

endpackage
