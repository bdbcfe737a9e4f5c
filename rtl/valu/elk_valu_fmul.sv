// FP32 multiplier with flush to zero, two stages and a rounding stage.
module elk_valu_fmul
  import elk_valu_pkg::*;
(
    input  logic        clk_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  // STAGE 1: UNPACK AND PARTIAL PRODUCTS
  logic        a_zero;
  logic        b_zero;
  logic        a_inf;
  logic        b_inf;
  logic        a_nan;
  logic        b_nan;
  logic [23:0] a_man;
  logic [23:0] b_man;

  assign a_zero = a_i[30:23] == 8'd0;
  assign b_zero = b_i[30:23] == 8'd0;
  assign a_inf  = a_i[30:23] == 8'hff && a_i[22:0] == '0;
  assign b_inf  = b_i[30:23] == 8'hff && b_i[22:0] == '0;
  assign a_nan  = fp32_is_nan(a_i[30:0]);
  assign b_nan  = fp32_is_nan(b_i[30:0]);
  assign a_man  = {1'b1, a_i[22:0]};
  assign b_man  = {1'b1, b_i[22:0]};

  logic                         s1_nan_q;
  logic                         s1_inf_q;
  logic                         s1_zero_q;
  logic                         s1_sign_q;
  logic signed [9:0]            s1_exp_q;
  logic        [2:0][2:0][15:0] s1_part_q;  // bytes of a times bytes of b

  always_ff @(posedge clk_i) begin
    s1_nan_q  <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    s1_inf_q  <= a_inf || b_inf;
    s1_zero_q <= a_zero || b_zero;
    s1_sign_q <= a_i[31] ^ b_i[31];
    s1_exp_q  <= $signed({2'b00, a_i[30:23]}) + $signed({2'b00, b_i[30:23]}) - 10'sd127;
    for (int byte_a = 0; byte_a < 3; byte_a++) begin
      for (int byte_b = 0; byte_b < 3; byte_b++) begin
        s1_part_q[byte_a][byte_b] <= a_man[8*byte_a+:8] * b_man[8*byte_b+:8];
      end
    end
  end

  // STAGE 2: PRODUCT
  logic               s2_nan_q;
  logic               s2_inf_q;
  logic               s2_zero_q;
  logic               s2_sign_q;
  logic signed [ 9:0] s2_exp_q;
  logic        [47:0] s2_prod_q;
  logic        [47:0] prod;

  always_comb begin
    prod = '0;
    for (int byte_a = 0; byte_a < 3; byte_a++) begin
      for (int byte_b = 0; byte_b < 3; byte_b++) begin
        prod = prod + (48'(s1_part_q[byte_a][byte_b]) << (8 * (byte_a + byte_b)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_nan_q <= s1_nan_q;
    s2_inf_q <= s1_inf_q;
    s2_zero_q <= s1_zero_q;
    s2_sign_q <= s1_sign_q;
    s2_exp_q <= s1_exp_q;
    s2_prod_q <= prod;
  end

  // STAGE 3: NORMALIZE AND ROUND
  logic        [23:0] norm_man;
  logic               guard;
  logic               sticky;
  logic        [24:0] rounded;
  logic signed [ 9:0] exp_norm;
  logic signed [ 9:0] exp_final;

  always_comb begin
    if (s2_prod_q[47]) begin
      norm_man = s2_prod_q[47:24];
      guard    = s2_prod_q[23];
      sticky   = |s2_prod_q[22:0];
      exp_norm = s2_exp_q + 10'sd1;
    end else begin
      norm_man = s2_prod_q[46:23];
      guard    = s2_prod_q[22];
      sticky   = |s2_prod_q[21:0];
      exp_norm = s2_exp_q;
    end
    rounded   = {1'b0, norm_man} + 25'(guard && (sticky || norm_man[0]));
    exp_final = rounded[24] ? exp_norm + 10'sd1 : exp_norm;
  end

  always_comb begin
    if (s2_nan_q) begin
      y_o = FP32_QNAN;
    end else if (s2_inf_q || exp_final >= 10'sd255) begin
      y_o = {s2_sign_q, 8'hff, 23'd0};
    end else if (s2_zero_q || exp_final <= 10'sd0) begin
      y_o = {s2_sign_q, 31'd0};
    end else begin
      y_o = {s2_sign_q, exp_final[7:0], rounded[24] ? rounded[23:1] : rounded[22:0]};
    end
  end

endmodule
