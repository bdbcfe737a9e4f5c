// One element lane of the vector ALU.
module elk_valu_lane
  import elk_valu_pkg::*;
(
    input logic clk_i,

    input logic [31:0] s0_raw_x_i,  // issue-stage operands, for the multiplier and function unit
    input logic [31:0] s0_raw_y_i,
    input logic [31:0] s0_x_i,      // the same with partial sums selected
    input logic [31:0] s0_y_i,
    input logic [31:0] s0_z_i,

    input logic      a_take_s0_i,  // the beat entering the adder comes from the issue stage
    input valu_afn_e a_fn_in_i,
    input valu_afn_e a_fn_out_i,
    input logic      x_take_s0_i,
    input valu_xfn_e x_fn_in_i,
    input valu_xfn_e x_fn_out_i,

    output logic [31:0] a_result_o,  // adder stage result, one cycle before it is registered
    output logic [31:0] result_o
);

  // MULTIPLY STAGES
  logic [31:0] mul_result;
  logic [31:0] z_m1_q;
  logic [31:0] z_m2_q;
  logic [31:0] m3_prod_q;
  logic [31:0] m3_z_q;

  elk_valu_fmul u_fmul (
      .clk_i(clk_i),
      .a_i  (s0_raw_x_i),
      .b_i  (s0_raw_y_i),
      .y_o  (mul_result)
  );

  always_ff @(posedge clk_i) begin
    z_m1_q    <= s0_z_i;
    z_m2_q    <= z_m1_q;
    m3_prod_q <= mul_result;
    m3_z_q    <= z_m2_q;
  end

  // ADD AND MAX STAGES
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] add_result;
  logic [31:0] max_result;
  logic [31:0] alt_a1_q;
  logic [31:0] alt_a2_q;
  logic [31:0] a3_q;

  assign add_a = a_take_s0_i ? s0_x_i : m3_prod_q;
  assign add_b = a_take_s0_i ? s0_y_i : m3_z_q;

  elk_valu_fadd u_fadd (
      .clk_i(clk_i),
      .a_i  (add_a),
      .b_i  (add_b),
      .y_o  (add_result)
  );

  elk_valu_fmax u_fmax (
      .a_i(add_a),
      .b_i(add_b),
      .y_o(max_result)
  );

  assign a_result_o = (a_fn_out_i == AFN_ADD) ? add_result : alt_a2_q;

  always_ff @(posedge clk_i) begin
    alt_a1_q <= (a_fn_in_i == AFN_MAX) ? max_result : add_a;
    alt_a2_q <= alt_a1_q;
    a3_q     <= a_result_o;
  end

  // FUNCTION AND CONVERSION STAGES
  logic [31:0] func_result;
  logic [31:0] conv_result;
  logic [31:0] alt_x1_q;
  logic [31:0] alt_x2_q;
  logic [31:0] alt_x3_q;
  logic [31:0] alt_x4_q;
  logic [31:0] x5_inv_q;  // result, inverted

  // exp2 always follows the adder and a reciprocal always enters from the issue stage, where
  // it never reads a partial sum, so the function unit needs no input select.

  elk_valu_func u_func (
      .clk_i    (clk_i),
      .exp_x_i  (a3_q),
      .recip_x_i(s0_raw_x_i),
      .recip_i  (x_fn_in_i == XFN_RECIP),
      .y_o      (func_result)
  );

  elk_valu_conv u_conv (
      .fn_i(x_fn_in_i),
      .x_i (s0_raw_x_i),
      .y_o (conv_result)
  );

  always_ff @(posedge clk_i) begin
    // Conversions always enter from the issue stage, and only a move reads a partial sum.
    if (!x_take_s0_i) begin
      alt_x1_q <= a3_q;
    end else if (x_fn_in_i == XFN_MOV) begin
      alt_x1_q <= s0_x_i;
    end else begin
      alt_x1_q <= conv_result;
    end
    alt_x2_q <= alt_x1_q;
    alt_x3_q <= alt_x2_q;
    alt_x4_q <= alt_x3_q;
    x5_inv_q <= ~((x_fn_out_i == XFN_EXP2 || x_fn_out_i == XFN_RECIP) ? func_result : alt_x4_q);
  end

  // The last register holds the result inverted, so the output leaves straight from the
  // inverting output of the cell library's flops, without an inverter at the port.
  assign result_o = ~x5_inv_q;

endmodule
