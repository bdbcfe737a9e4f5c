// Two-stage FP32 add of the first lanes, kept as the reference of the adder proofs.
package elk_fp32_ref_pkg;

  import elk_pkg::*;
  import elk_mac_pkg::FP32_QNAN;
  import elk_mac_pkg::fp32_pack;

  localparam int unsigned ADD_W = 28;

  typedef struct packed {
    logic        done;   // result already known, held in sign, exp and big
    logic        sign;
    logic [7:0]  exp;
    logic [23:0] major;
    logic [26:0] minor;  // aligned, with sticky in bit 0
    logic        sub;
  } fadd_mid_t;

  // FP32 ADD, FIRST HALF
  function automatic fadd_mid_t fp32_add_align(input logic [31:0] a, input logic [31:0] b);
    fadd_mid_t        r;
    logic             a_zero;
    logic             b_zero;
    logic             a_nan;
    logic             b_nan;
    logic             a_inf;
    logic             b_inf;
    logic             swap;
    logic      [31:0] x;
    logic      [31:0] y;
    logic      [ 7:0] diff;
    logic      [26:0] ys;
    logic      [26:0] mask;
    r      = '0;
    a_zero = a[30:23] == 8'd0;
    b_zero = b[30:23] == 8'd0;
    a_inf  = a[30:23] == 8'hff && a[22:0] == 23'd0;
    b_inf  = b[30:23] == 8'hff && b[22:0] == 23'd0;
    a_nan  = a[30:23] == 8'hff && a[22:0] != 23'd0;
    b_nan  = b[30:23] == 8'hff && b[22:0] != 23'd0;
    if (a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]))) begin
      r.done = 1'b1;
      {r.sign, r.exp, r.major[22:0]} = FP32_QNAN;
    end else if (a_inf || (a_zero && !b_zero)) begin
      r.done = 1'b1;
      {r.sign, r.exp, r.major[22:0]} = a_inf ? a : b;
    end else if (b_inf || b_zero) begin
      r.done = 1'b1;
      if (b_inf) begin
        {r.sign, r.exp, r.major[22:0]} = b;
      end else if (!a_zero) begin
        {r.sign, r.exp, r.major[22:0]} = a;
      end else begin
        {r.sign, r.exp, r.major[22:0]} = {a[31] & b[31], 31'd0};
      end
    end else begin
      swap    = b[30:0] > a[30:0];
      x       = swap ? b : a;
      y       = swap ? a : b;
      diff    = x[30:23] - y[30:23];
      ys      = {1'b1, y[22:0], 3'b000};
      mask    = (diff >= 8'd27) ? '1 : ~('1 << diff);
      r.sign  = x[31];
      r.exp   = x[30:23];
      r.major = {1'b1, x[22:0]};
      r.minor = (diff >= 8'd27) ? 27'd1 : ((ys >> diff) | 27'(|(ys & mask)));
      r.sub   = x[31] ^ y[31];
    end
    return r;
  endfunction

  // FP32 ADD, SECOND HALF
  // A difference that loses more than one leading bit comes from operands at most one exponent
  // apart, so it is exact and needs no rounding. That case is normalized apart from the others,
  // which shift by at most one bit, to keep the leading-zero count and the rounding in parallel.
  function automatic logic [31:0] fp32_add_finish(input fadd_mid_t m);
    logic        [27:0] sum;
    logic        [26:0] norm;
    logic signed [11:0] exp;
    logic        [ 4:0] shift;
    if (m.done) begin
      return {m.sign, m.exp, m.major[22:0]};
    end
    exp = $signed({4'd0, m.exp});
    if (m.sub) begin
      sum = ADD_W'(prefix_add(PREFIX_ADD_W'({1'b0, m.major, 3'b000}),
                              ~PREFIX_ADD_W'({1'b0, m.minor}), 1'b1));
      if (sum == 28'd0) begin
        return 32'd0;
      end else if (sum[26]) begin
        return fp32_pack(m.sign, exp, sum[26:3], sum[2], |sum[1:0]);
      end else if (sum[25]) begin
        return fp32_pack(m.sign, exp - 12'sd1, sum[25:2], sum[1], sum[0]);
      end

      // Exact difference
      shift = '0;
      for (int i = 0; i < 25; i++) begin
        if (sum[i]) begin
          shift = 5'(26 - i);
        end
      end
      norm = sum[26:0] << shift;
      exp  = exp - 12'(shift);
      if (exp <= 0) begin
        return {m.sign, 31'd0};
      end
      return {m.sign, exp[7:0], norm[25:3]};
    end
    sum = ADD_W
        '(prefix_add(PREFIX_ADD_W'({1'b0, m.major, 3'b000}), PREFIX_ADD_W'({1'b0, m.minor}), 1'b0));
    if (sum[27]) begin
      norm = {sum[27:2], sum[1] | sum[0]};
      exp  = exp + 12'sd1;
    end else begin
      norm = sum[26:0];
    end
    return fp32_pack(m.sign, exp, norm[26:3], norm[2], |norm[1:0]);
  endfunction

endpackage
