// Row-reduction partial sums, four per row of every context.
module elk_valu_reduce
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       [CTX_W-1:0]       ctx_i,
    input  valu_opnd_t [LANES-1:0]       opnd_i,
    input  logic                         init_max_i,  // reduction is RMAX
    output logic       [LANES-1:0][31:0] x_o,
    output logic       [LANES-1:0][31:0] y_o,

    input logic [CTX_W-1:0]              wb_ctx_i,
    input logic [LANES-1:0]              wb_i,
    input logic [LANES-1:0][CHAIN_W-1:0] wb_chain_i,
    input logic [LANES-1:0][       31:0] wb_value_i
);

  `include "elk_assert.svh"

  // Partial sums hold data only. One is read only after the current reduction of its context
  // wrote it, otherwise the initial value is selected, so they need no reset.
  logic [NUM_CTX-1:0][NUM_CHAINS-1:0][31:0] acc_q;
  logic [       31:0]                       init_value;

  assign init_value = init_max_i ? FP32_NEG_INF : 32'd0;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (wb_i[lane]) begin
        acc_q[wb_ctx_i][wb_chain_i[lane]] <= wb_value_i[lane];
      end
    end
  end

  // ASSERTIONS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      `ELK_ASSERT(a_one_writer_per_chain,
                  wb_i[lane] && wb_i[other] |-> wb_chain_i[lane] != wb_chain_i[other])
    end
  end

  // OPERAND SELECT
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!opnd_i[lane].x_acc) begin
        x_o[lane] = opnd_i[lane].x;
      end else if (opnd_i[lane].x_init) begin
        x_o[lane] = init_value;
      end else begin
        x_o[lane] = acc_q[ctx_i][opnd_i[lane].x_chain];
      end
      if (!opnd_i[lane].y_acc) begin
        y_o[lane] = opnd_i[lane].y;
      end else if (opnd_i[lane].y_init) begin
        y_o[lane] = init_value;
      end else begin
        y_o[lane] = acc_q[ctx_i][opnd_i[lane].y_chain];
      end
    end
  end

endmodule
