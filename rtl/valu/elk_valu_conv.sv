// Round up, register move and BF16 conversions of one element.
module elk_valu_conv
  import elk_valu_pkg::*;
(
    input valu_xfn_e fn_i,
    input logic [31:0] x_i,
    output logic [31:0] y_o
);

  logic        sign;
  logic [ 7:0] exponent;
  logic [22:0] mantissa;
  logic        is_nan;

  assign sign     = x_i[31];
  assign exponent = x_i[30:23];
  assign mantissa = x_i[22:0];
  assign is_nan   = fp32_is_nan(x_i[30:0]);

  // CEIL
  logic [31:0] ceil_result;
  logic [ 4:0] frac_bits;
  logic [22:0] frac_mask;

  always_comb begin
    frac_bits = 5'(8'd150 - exponent);
    frac_mask = (23'd1 << frac_bits) - 23'd1;
    if (is_nan) begin
      ceil_result = FP32_QNAN;
    end else if (exponent == 8'd0) begin
      ceil_result = {sign, 31'd0};
    end else if (exponent >= 8'd150) begin
      ceil_result = x_i;
    end else if (exponent < 8'd127) begin
      ceil_result = sign ? 32'h8000_0000 : 32'h3f80_0000;
    end else if ((mantissa & frac_mask) == '0 || sign) begin
      ceil_result = {sign, exponent, mantissa & ~frac_mask};
    end else begin
      // Setting the fraction bits and adding one rounds up. A carry out of the mantissa
      // moves into the exponent, which is the right result.
      ceil_result = {1'b0, exponent, mantissa | frac_mask} + 32'd1;
    end
  end

  // FP32 TO BF16
  logic        round_up;
  logic [15:0] bf16_result;

  always_comb begin
    round_up = x_i[15] && (x_i[14:0] != '0 || x_i[16]);
    if (is_nan) begin
      bf16_result = BF16_QNAN;
    end else if (exponent == 8'd0) begin
      bf16_result = {sign, 15'd0};
    end else begin
      bf16_result = x_i[31:16] + 16'(round_up);
    end
  end

  // BF16 TO FP32
  // The BF16 element arrives in the upper half of the word.
  logic [31:0] fp32_result;

  always_comb begin
    if (exponent == 8'hff && x_i[22:16] != '0) begin
      fp32_result = FP32_QNAN;
    end else if (exponent == 8'd0) begin
      fp32_result = {sign, 31'd0};
    end else begin
      fp32_result = {x_i[31:16], 16'd0};
    end
  end

  always_comb begin
    unique case (fn_i)
      XFN_CEIL:  y_o = ceil_result;
      XFN_CVTFB: y_o = {16'd0, bf16_result};
      XFN_CVTBF: y_o = fp32_result;
      default:   y_o = x_i;
    endcase
  end

endmodule
