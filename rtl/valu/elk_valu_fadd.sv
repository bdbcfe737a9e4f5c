// FP32 adder with flush to zero, two register stages and a rounding stage.
module elk_valu_fadd
  import elk_valu_pkg::*;
(
    input  logic        clk_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  // STAGE 1: UNPACK, ORDER AND ALIGN
  logic        a_zero;
  logic        b_zero;
  logic        a_inf;
  logic        b_inf;
  logic        a_nan;
  logic        b_nan;
  logic        a_exp_greater;
  logic        exp_equal;
  logic        a_larger;
  logic [23:0] a_man;
  logic [23:0] b_man;
  logic [ 7:0] shift;
  logic [26:0] align_in;
  logic [26:0] aligned;
  logic        lost;
  logic [ 7:0] big_exp;
  logic [23:0] big_man;
  logic        big_sign;
  logic [26:0] small_aligned;

  assign a_zero        = a_i[30:23] == 8'd0;
  assign b_zero        = b_i[30:23] == 8'd0;
  assign a_inf         = a_i[30:23] == 8'hff && a_i[22:0] == '0;
  assign b_inf         = b_i[30:23] == 8'hff && b_i[22:0] == '0;
  assign a_nan         = fp32_is_nan(a_i[30:0]);
  assign b_nan         = fp32_is_nan(b_i[30:0]);
  assign a_exp_greater = a_i[30:23] > b_i[30:23];
  assign exp_equal     = a_i[30:23] == b_i[30:23];
  assign a_larger      = a_exp_greater || (exp_equal && a_i[22:0] >= b_i[22:0]);
  assign a_man         = a_zero ? 24'd0 : {1'b1, a_i[22:0]};
  assign b_man         = b_zero ? 24'd0 : {1'b1, b_i[22:0]};

  // The shift depends on the exponents alone, so it runs beside the mantissa compare that
  // only orders operands of equal exponent.
  always_comb begin
    shift    = a_exp_greater ? a_i[30:23] - b_i[30:23] : b_i[30:23] - a_i[30:23];
    align_in = a_exp_greater ? {b_man, 3'd0} : {a_man, 3'd0};
    if (shift >= 8'd27) begin
      aligned = '0;
      lost    = align_in != '0;
    end else begin
      aligned = align_in >> shift;
      lost    = (align_in & ((27'd1 << shift) - 27'd1)) != '0;
    end

    big_exp  = a_larger ? a_i[30:23] : b_i[30:23];
    big_man  = a_larger ? {1'b1, a_i[22:0]} : {1'b1, b_i[22:0]};
    big_sign = a_larger ? a_i[31] : b_i[31];
    if (exp_equal) begin
      small_aligned = a_larger ? {b_man, 3'd0} : {a_man, 3'd0};
    end else begin
      small_aligned = {aligned[26:1], aligned[0] | lost};
    end
  end

  logic        s1_nan_q;
  logic        s1_inf_q;
  logic        s1_inf_sign_q;
  logic        s1_both_zero_q;
  logic        s1_zero_sign_q;
  logic        s1_sub_q;
  logic        s1_sign_q;
  logic [ 7:0] s1_exp_q;
  logic [23:0] s1_big_q;
  logic [26:0] s1_small_q;

  always_ff @(posedge clk_i) begin
    s1_nan_q       <= a_nan || b_nan || (a_inf && b_inf && a_i[31] != b_i[31]);
    s1_inf_q       <= a_inf || b_inf;
    s1_inf_sign_q  <= a_inf ? a_i[31] : b_i[31];
    s1_both_zero_q <= a_zero && b_zero;
    s1_zero_sign_q <= a_i[31] && b_i[31];
    s1_sub_q       <= a_i[31] != b_i[31];
    s1_sign_q      <= big_sign;
    s1_exp_q       <= big_exp;
    s1_big_q       <= big_man;
    s1_small_q     <= small_aligned;
  end

  // STAGE 2: ADD AND COUNT LEADING ZEROS
  logic [27:0] sum;
  logic [ 4:0] lead_zeros;

  always_comb begin
    if (s1_sub_q) begin
      sum = {1'b0, s1_big_q, 3'd0} - {1'b0, s1_small_q};
    end else begin
      sum = {1'b0, s1_big_q, 3'd0} + {1'b0, s1_small_q};
    end
    lead_zeros = 5'd27;
    for (int bit_index = 0; bit_index < 27; bit_index++) begin
      if (sum[bit_index]) begin
        lead_zeros = 5'(26 - bit_index);
      end
    end
  end

  logic        s2_nan_q;
  logic        s2_inf_q;
  logic        s2_inf_sign_q;
  logic        s2_both_zero_q;
  logic        s2_zero_sign_q;
  logic        s2_sign_q;
  logic [ 7:0] s2_exp_q;
  logic [27:0] s2_sum_q;
  logic [ 4:0] s2_lead_zeros_q;

  always_ff @(posedge clk_i) begin
    s2_nan_q        <= s1_nan_q;
    s2_inf_q        <= s1_inf_q;
    s2_inf_sign_q   <= s1_inf_sign_q;
    s2_both_zero_q  <= s1_both_zero_q;
    s2_zero_sign_q  <= s1_zero_sign_q;
    s2_sign_q       <= s1_sign_q;
    s2_exp_q        <= s1_exp_q;
    s2_sum_q        <= sum;
    s2_lead_zeros_q <= lead_zeros;
  end

  // STAGE 3: NORMALIZE AND ROUND
  // The carry out of the rounding increment is formed beside the increment, and the result is
  // packed for both outcomes, so the carry only chooses between two finished words.
  function automatic logic [31:0] pack(input logic sign, input logic signed [9:0] exponent,
                                       input logic [22:0] mantissa);
    if (exponent >= 10'sd255) begin
      return {sign, 8'hff, 23'd0};
    end else if (exponent <= 10'sd0) begin
      return {sign, 31'd0};
    end
    return {sign, exponent[7:0], mantissa};
  endfunction

  logic        [26:0] shifted;
  logic        [23:0] norm_man;
  logic               guard;
  logic               sticky;
  logic               round_up;
  logic               carry;
  logic        [22:0] rounded;
  logic signed [ 9:0] exp_norm;
  logic        [31:0] y_kept;
  logic        [31:0] y_carried;

  always_comb begin
    shifted = s2_sum_q[26:0] << s2_lead_zeros_q;
    if (s2_sum_q[27]) begin
      norm_man = s2_sum_q[27:4];
      guard    = s2_sum_q[3];
      sticky   = |s2_sum_q[2:0];
      exp_norm = $signed({2'b00, s2_exp_q}) + 10'sd1;
    end else begin
      norm_man = shifted[26:3];
      guard    = shifted[2];
      sticky   = |shifted[1:0];
      exp_norm = $signed({2'b00, s2_exp_q}) - $signed({5'd0, s2_lead_zeros_q});
    end
    round_up  = guard && (sticky || norm_man[0]);
    carry     = round_up && &norm_man;
    rounded   = norm_man[22:0] + 23'(round_up);
    y_kept    = pack(s2_sign_q, exp_norm, rounded);
    y_carried = pack(s2_sign_q, exp_norm + 10'sd1, 23'd0);
  end

  always_comb begin
    if (s2_nan_q) begin
      y_o = FP32_QNAN;
    end else if (s2_inf_q) begin
      y_o = {s2_inf_sign_q, 8'hff, 23'd0};
    end else if (s2_both_zero_q) begin
      y_o = {s2_zero_sign_q, 31'd0};
    end else if (s2_sum_q == '0) begin
      y_o = 32'd0;
    end else begin
      y_o = carry ? y_carried : y_kept;
    end
  end

endmodule
