// Packer that joins two converted QSCATTER source groups into one store-data entry.
module elk_scatter_pack
  import elk_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          in_valid_i,
    input logic           [8*QELEMS-1:0] in_data_i,
    input logic           [  QELEMS-1:0] in_sat_i,
    input elk_quant_tag_t                in_tag_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic                         wr_valid_o,
    output logic           [GROUP_W-1:0] wr_data_o,
    output logic           [  QELEM_W:0] wr_sat_o,    // saturated elements of the entry
    output elk_quant_tag_t               wr_tag_o,
    output logic                         busy_o
);

  `include "elk_assert.svh"

  // SATURATION COUNT
  logic [QELEM_W-1:0] in_sat_count;

  // Summed in pairs, level by level, as rename sums its reader matches, to keep a chain of 32
  // increments out of the entry write.
  always_comb begin
    logic [QELEMS-1:0][QELEM_W-1:0] sum;
    for (int i = 0; i < QELEMS; i++) begin
      sum[i] = QELEM_W'(in_sat_i[i]);
    end
    for (int span = 1; span < QELEMS; span *= 2) begin
      for (int i = 0; i + span < QELEMS; i += 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    in_sat_count = sum[0];
  end

  // LOWER HALF
  logic                          hold_valid_q;
  logic           [8*QELEMS-1:0] hold_data_q;
  logic           [ QELEM_W-1:0] hold_sat_q;
  // The logic reads only the context of the held group, and the assertions read the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_quant_tag_t                hold_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          hold_take;
  logic                          hold_flush;

  assign hold_take  = in_valid_i && !in_tag_i.half && !in_tag_i.last;
  assign hold_flush = flush_valid_i && (flush_ctx_i == hold_tag_q.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (hold_take) begin
      hold_valid_q <= 1'b1;
    end else if (hold_flush || (in_valid_i && in_tag_i.half)) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_take) begin
      hold_data_q <= in_data_i;
      hold_sat_q  <= in_sat_count;
      hold_tag_q  <= in_tag_i;
    end
  end

  // ENTRY WRITE
  // An upper half is written with the held lower half, and a last group that is a lower half is
  // written alone. The upper bytes are then past vl, so their value does not matter.
  assign wr_valid_o = in_valid_i && (in_tag_i.half || in_tag_i.last);
  assign wr_data_o = in_tag_i.half ? {in_data_i, hold_data_q} : {in_data_i, in_data_i};
  assign wr_sat_o   = (QELEM_W + 1)'(in_sat_count) +
                      (in_tag_i.half ? (QELEM_W + 1)'(hold_sat_q) : '0);
  assign wr_tag_o = in_tag_i;
  assign busy_o = hold_valid_q;

  // ASSERTIONS
  `ELK_ASSERT(
      UpperFindsLower,
      in_valid_i && in_tag_i.half |-> hold_valid_q && hold_tag_q.sid == in_tag_i.sid && hold_tag_q.ctx == in_tag_i.ctx && hold_tag_q.epoch == in_tag_i.epoch && hold_tag_q.entry == in_tag_i.entry)
  `ELK_ASSERT(LowerFindsRoom, in_valid_i && !in_tag_i.half |-> !hold_valid_q || hold_flush)
  `ELK_ASSERT_KNOWN(WriteValidKnown, wr_valid_o)
  `ELK_COVER(CoverFlushHalf, hold_valid_q && hold_flush)
  `ELK_COVER(CoverLowerAlone, wr_valid_o && !in_tag_i.half)

endmodule
