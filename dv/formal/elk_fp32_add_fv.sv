// Equivalence of the two-stage FP32 add and the reference add.
module elk_fp32_add_fv
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic [31:0] a_i,
    input logic [31:0] b_i
);

  logic [31:0] reference;
  logic [31:0] result;
  logic [31:0] known;

  assign reference = elk_fp32_ref_pkg::fp32_add_finish(elk_fp32_ref_pkg::fp32_add_align(a_i, b_i));
  assign result    = fp32_add_complete(fp32_add_prepare(a_i, b_i));
  assign known     = fp32_add_complete(fp32_add_known(a_i));

  // PROPERTIES
  always_comb begin
    assert (result == reference);
    assert (known == a_i);
  end

endmodule
