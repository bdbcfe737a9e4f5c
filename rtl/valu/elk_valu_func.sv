// exp2 and reciprocal by table and polynomial.
module elk_valu_func
  import elk_valu_pkg::*;
  import elk_valu_tables_pkg::*;
(
    input  logic        clk_i,
    input  logic [31:0] exp_x_i,    // exp2 arguments come from the adder
    input  logic [31:0] recip_x_i,  // reciprocal operands come from the issue stage
    input  logic        recip_i,    // reciprocal, otherwise exp2
    output logic [31:0] y_o
);

  localparam logic [23:0] LN2_Q24 = 24'd11629080;

  // STAGE 1: SPECIAL CASES, FIXED POINT AND TABLES
  logic        sign;
  logic [ 7:0] exponent;
  logic [22:0] mantissa;
  logic        is_nan;
  logic        recip_sign;
  logic [ 7:0] recip_exp;
  logic [22:0] recip_man;
  logic        recip_nan;
  logic        recip_inf;
  logic [24:0] recip_table;

  assign sign        = exp_x_i[31];
  assign exponent    = exp_x_i[30:23];
  assign mantissa    = exp_x_i[22:0];
  assign is_nan      = fp32_is_nan(exp_x_i[30:0]);
  assign recip_sign  = recip_x_i[31];
  assign recip_exp   = recip_x_i[30:23];
  assign recip_man   = recip_x_i[22:0];
  assign recip_nan   = fp32_is_nan(recip_x_i[30:0]);
  assign recip_inf   = recip_exp == 8'hff && recip_man == '0;
  assign recip_table = recip_seed(recip_man[22:16]);

  // exp2 argument to fixed point with 16 fraction bits, rounded toward minus infinity
  logic          [23:0] fixed_man;
  logic          [ 7:0] fixed_shift;
  logic          [22:0] fixed_mag;
  logic                 fixed_lost;
  logic signed   [24:0] fixed_arg;
  valu_special_e        exp_special;
  valu_special_e        recip_special;

  always_comb begin
    fixed_man   = (exponent == 8'd0) ? 24'd0 : {1'b1, mantissa};
    fixed_shift = 8'd134 - exponent;
    if (exponent > 8'd133) begin
      fixed_mag  = '0;
      fixed_lost = 1'b0;
    end else if (fixed_shift >= 8'd24) begin
      fixed_mag  = '0;
      fixed_lost = fixed_man != '0;
    end else begin
      fixed_mag  = 23'(fixed_man >> fixed_shift);
      fixed_lost = (fixed_man & ((24'd1 << fixed_shift) - 24'd1)) != '0;
    end
    if (sign) begin
      fixed_arg = -$signed({2'b00, fixed_mag}) - $signed({24'd0, fixed_lost});
    end else begin
      fixed_arg = $signed({2'b00, fixed_mag});
    end

    if (is_nan) begin
      exp_special = SPECIAL_NAN;
    end else if (!sign && exponent >= 8'd134) begin
      exp_special = SPECIAL_INF;
    end else if (sign && (exponent > 8'd133 || (exponent == 8'd133 && mantissa > 23'h7c0000))) begin
      exp_special = SPECIAL_ZERO;
    end else begin
      exp_special = SPECIAL_NONE;
    end

    if (recip_nan) begin
      recip_special = SPECIAL_NAN;
    end else if (recip_exp == 8'd0) begin
      recip_special = SPECIAL_INF;
    end else if (recip_inf) begin
      recip_special = SPECIAL_ZERO;
    end else begin
      recip_special = SPECIAL_NONE;
    end
  end

  logic s1_recip_q;
  valu_special_e s1_special_q;
  logic s1_sign_q;
  logic [7:0] s1_exp_q;
  logic signed [8:0] s1_int_q;
  logic [9:0] s1_frac_q;  // fraction of the exp2 argument below the table index
  logic [24:0] s1_factor_q;  // table value
  logic [1:0][1:0][20:0] s1_recip_part_q;  // mantissa bytes times table halves

  always_ff @(posedge clk_i) begin
    s1_recip_q <= recip_i;
    s1_special_q <= recip_i ? recip_special : exp_special;
    s1_sign_q <= recip_i ? recip_sign : sign;
    s1_exp_q <= recip_i ? recip_exp : exponent;
    s1_int_q <= fixed_arg[24:16];
    s1_frac_q <= fixed_arg[9:0];
    s1_factor_q <= recip_i ? recip_table : {1'b0, exp2_seed(fixed_arg[15:10])};
    for (int byte_index = 0; byte_index < 2; byte_index++) begin
      s1_recip_part_q[byte_index][0] <= recip_man[8*byte_index+:8] * recip_table[12:0];
      s1_recip_part_q[byte_index][1] <= recip_man[8*byte_index+:8] * recip_table[24:13];
    end
  end

  // STAGE 2: LINEAR TERM
  // The low product bits are dropped by the exp2 and reciprocal definitions.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [33:0] exp_prod;
  logic [40:0] recip_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  assign exp_prod = s1_frac_q * LN2_Q24;
  assign recip_prod = {20'd0, s1_recip_part_q[0][0]} + {7'd0, s1_recip_part_q[0][1], 13'd0}
      + {12'd0, s1_recip_part_q[1][0], 8'd0} + {s1_recip_part_q[1][1][19:0], 21'd0};

  logic                 s2_recip_q;
  valu_special_e        s2_special_q;
  logic                 s2_sign_q;
  logic          [ 7:0] s2_exp_q;
  logic signed   [ 8:0] s2_int_q;
  logic          [17:0] s2_lin_q;
  logic          [24:0] s2_factor_q;

  always_ff @(posedge clk_i) begin
    s2_recip_q   <= s1_recip_q;
    s2_special_q <= s1_special_q;
    s2_sign_q    <= s1_sign_q;
    s2_exp_q     <= s1_exp_q;
    s2_int_q     <= s1_int_q;
    s2_lin_q     <= s1_recip_q ? 18'(recip_prod >> 23) : exp_prod[33:16];
    s2_factor_q  <= s1_factor_q;
  end

  // STAGE 3: SQUARE TERM
  /* verilator lint_off UNUSEDSIGNAL */
  logic [35:0] square;  // low bits dropped by definition
  /* verilator lint_on UNUSEDSIGNAL */
  logic [24:0] second;

  always_comb begin
    square = s2_lin_q * s2_lin_q;
    if (s2_recip_q) begin
      second = 25'h100_0000 - 25'(s2_lin_q) + 25'(square[35:24]);
    end else begin
      second = 25'h100_0000 + 25'(s2_lin_q) + 25'(square[35:25]);
    end
  end

  logic                 s3_recip_q;
  valu_special_e        s3_special_q;
  logic                 s3_sign_q;
  logic          [ 7:0] s3_exp_q;
  logic signed   [ 8:0] s3_int_q;
  logic          [24:0] s3_factor_q;
  logic          [24:0] s3_second_q;

  always_ff @(posedge clk_i) begin
    s3_recip_q   <= s2_recip_q;
    s3_special_q <= s2_special_q;
    s3_sign_q    <= s2_sign_q;
    s3_exp_q     <= s2_exp_q;
    s3_int_q     <= s2_int_q;
    s3_factor_q  <= s2_factor_q;
    s3_second_q  <= second;
  end

  // STAGE 4: PARTIAL PRODUCTS

  logic                           s4_recip_q;
  valu_special_e                  s4_special_q;
  logic                           s4_sign_q;
  logic          [7:0]            s4_exp_q;
  // The integer part lies in -126 to 127, so its biased exponent fits the low eight bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed   [8:0]            s4_int_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [1:0][1:0][25:0] s4_part_q;  // 13-bit slices of the two factors multiplied

  always_ff @(posedge clk_i) begin
    s4_recip_q      <= s3_recip_q;
    s4_special_q    <= s3_special_q;
    s4_sign_q       <= s3_sign_q;
    s4_exp_q        <= s3_exp_q;
    s4_int_q        <= s3_int_q;
    s4_part_q[0][0] <= s3_factor_q[12:0] * s3_second_q[12:0];
    s4_part_q[0][1] <= 26'(s3_factor_q[12:0] * s3_second_q[24:13]);
    s4_part_q[1][0] <= 26'(s3_factor_q[24:13] * s3_second_q[12:0]);
    s4_part_q[1][1] <= 26'(s3_factor_q[24:13] * s3_second_q[24:13]);
  end

  // STAGE 5: FINAL PRODUCT AND PACK
  /* verilator lint_off UNUSEDSIGNAL */
  logic [49:0] final_prod;  // low bits dropped by definition
  /* verilator lint_on UNUSEDSIGNAL */
  logic [25:0] product;

  assign final_prod = {24'd0, s4_part_q[0][0]} + {11'd0, s4_part_q[0][1], 13'd0}
      + {11'd0, s4_part_q[1][0], 13'd0} + {s4_part_q[1][1][23:0], 26'd0};
  assign product = final_prod[49:24];

  logic        [22:0] exp_result_man;
  logic        [ 7:0] exp_biased;
  logic        [22:0] recip_result_man;
  logic signed [ 9:0] recip_biased;
  logic        [31:0] normal;

  always_comb begin
    exp_result_man    = (product >= 26'h100_0000) ? 23'h7f_ffff : product[22:0];
    exp_biased = 8'(s4_int_q) + 8'd127;
    if (product >= 26'h100_0000) begin
      recip_result_man    = '0;
      recip_biased = 10'sd254 - $signed({2'b00, s4_exp_q});
    end else begin
      recip_result_man    = (product < 26'h80_0000) ? 23'd0 : product[22:0];
      recip_biased = 10'sd253 - $signed({2'b00, s4_exp_q});
    end
    if (!s4_recip_q) begin
      normal = {1'b0, exp_biased, exp_result_man};
    end else if (recip_biased <= 10'sd0) begin
      normal = {s4_sign_q, 31'd0};
    end else begin
      normal = {s4_sign_q, recip_biased[7:0], recip_result_man};
    end
  end

  always_comb begin
    unique case (s4_special_q)
      SPECIAL_NAN:  y_o = FP32_QNAN;
      SPECIAL_INF:  y_o = {s4_recip_q && s4_sign_q, 8'hff, 23'd0};
      SPECIAL_ZERO: y_o = {s4_recip_q && s4_sign_q, 31'd0};
      default:      y_o = normal;
    endcase
  end

endmodule
