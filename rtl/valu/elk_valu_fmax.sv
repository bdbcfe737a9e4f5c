// FP32 maximum with flush to zero; NaN wins and +0 is above -0.
module elk_valu_fmax
  import elk_valu_pkg::*;
(
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] y_o
);

  logic [31:0] a_flushed;
  logic [31:0] b_flushed;
  logic [31:0] a_key;
  logic [31:0] b_key;

  assign a_flushed = fp32_ftz(a_i);
  assign b_flushed = fp32_ftz(b_i);

  // Sign-magnitude to an order-preserving unsigned key.
  assign a_key = a_flushed[31] ? ~a_flushed : {1'b1, a_flushed[30:0]};
  assign b_key = b_flushed[31] ? ~b_flushed : {1'b1, b_flushed[30:0]};

  always_comb begin
    if (fp32_is_nan(a_i[30:0]) || fp32_is_nan(b_i[30:0])) begin
      y_o = FP32_QNAN;
    end else if (a_key >= b_key) begin
      y_o = a_flushed;
    end else begin
      y_o = b_flushed;
    end
  end

endmodule
