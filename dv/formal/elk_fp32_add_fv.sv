// Equivalence of the one-cycle FP32 adder and the reference two-stage add.
module elk_fp32_add_fv
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic [31:0] a_i,
    input logic [31:0] b_i
);

  logic [31:0] reference;
  logic [31:0] result;
  logic [31:0] seeded;

  assign reference = elk_fp32_ref_pkg::fp32_add_finish(elk_fp32_ref_pkg::fp32_add_align(a_i, b_i));
  assign result    = fp32_add_dual(a_i, b_i);
  assign seeded    = fp32_add_dual(FP32_NEG_ZERO, b_i);

  // PROPERTIES
  always_comb begin
    assert (result == reference);
    assert (!fp32_canonical(b_i) || seeded == b_i);
  end

endmodule
