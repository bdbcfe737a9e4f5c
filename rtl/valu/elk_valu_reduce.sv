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

  // Partial sum k is written only by lane k mod LANES, so each register has one source lane.
  always_ff @(posedge clk_i) begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (wb_i[chain%LANES] && wb_chain_i[chain%LANES] == CHAIN_W'(chain)) begin
        acc_q[wb_ctx_i][chain] <= wb_value_i[chain%LANES];
      end
    end
  end

  // ASSERTIONS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert
    `ELK_ASSERT(a_own_chain, wb_i[lane] |-> 32'(wb_chain_i[lane]) % LANES == lane)
    `ELK_ASSERT(a_reads_x, opnd_i[lane].x_acc |-> lane_reads_x(lane, 32'(opnd_i[lane].x_chain)))
    `ELK_ASSERT(a_reads_y, opnd_i[lane].y_acc |-> lane_reads_y(lane, 32'(opnd_i[lane].y_chain)))
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      `ELK_ASSERT(a_one_writer_per_chain,
                  wb_i[lane] && wb_i[other] |-> wb_chain_i[lane] != wb_chain_i[other])
    end
  end

  // OPERAND SELECT
  logic [LANES-1:0][31:0] x_sum;
  logic [LANES-1:0][31:0] y_sum;

  always_comb begin
    x_sum = '0;
    y_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int chain = 0; chain < NUM_CHAINS; chain++) begin
          if (lane_reads_x(lane, chain) && 32'(ctx_i) == ctx
              && 32'(opnd_i[lane].x_chain) == chain) begin
            x_sum[lane] |= acc_q[ctx][chain];
          end
          if (lane_reads_y(lane, chain) && 32'(ctx_i) == ctx
              && 32'(opnd_i[lane].y_chain) == chain) begin
            y_sum[lane] |= acc_q[ctx][chain];
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!opnd_i[lane].x_acc) begin
        x_o[lane] = opnd_i[lane].x;
      end else if (opnd_i[lane].x_init) begin
        x_o[lane] = init_value;
      end else begin
        x_o[lane] = x_sum[lane];
      end
      if (!opnd_i[lane].y_acc) begin
        y_o[lane] = opnd_i[lane].y;
      end else if (opnd_i[lane].y_init) begin
        y_o[lane] = init_value;
      end else begin
        y_o[lane] = y_sum[lane];
      end
    end
  end

endmodule
