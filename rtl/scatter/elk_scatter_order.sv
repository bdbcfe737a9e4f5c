// Store generations for read-before-write order and fences.
module elk_scatter_order
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              fence_valid_i,
    input  logic [ CTX_W-1:0] fence_ctx_i,
    input  logic [ ROB_W-1:0] fence_rob_i,
    input  logic [INUM_W-1:0] fence_inum_i,
    output logic              fence_ready_o,

    input  logic              cmt_valid_i,
    input  logic [ CTX_W-1:0] cmt_ctx_i,
    input  logic [INUM_W-1:0] cmt_inum_i,
    input  logic              cmt_store_i,
    output logic [ GEN_W-1:0] cmt_gen_o,
    output logic              cmt_strict_o,
    input  logic              flush_valid_i,
    input  logic [ CTX_W-1:0] flush_ctx_i,

    input  logic [NUM_CTX-1:0]               reads_busy_i,
    input  logic [NUM_CTX-1:0][NUM_GENS-1:0] gen_busy_i,
    input  logic [NUM_CTX-1:0]               merge_busy_i,
    input  logic [NUM_CTX-1:0]               lines_busy_i,
    input  logic [NUM_CTX-1:0]               strict_wait_i,
    output logic [NUM_CTX-1:0][   GEN_W-1:0] gen_o,
    output logic [NUM_CTX-1:0]               close_ctx_o,

    input  logic     store_cpl_valid_i,
    input  elk_cpl_t store_cpl_i,
    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    output logic idle_o
);

  `include "elk_assert.svh"

  // GENERATIONS
  // A context moves to a new generation when its current one holds reads and the next one
  // is empty, so a line never counts a gather younger than its stores as older.
  logic [NUM_CTX-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CTX-1:0]            advance;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      advance[c] = gen_busy_i[c][gen_q[c]] && !gen_busy_i[c][gen_q[c]+GEN_W'(1)] &&
                   ((cmt_valid_i && cmt_store_i && cmt_ctx_i == CTX_W'(c)) || strict_wait_i[c]);
    end
  end

  assign gen_o        = gen_q;
  assign cmt_gen_o    = advance[cmt_ctx_i] ? gen_q[cmt_ctx_i] + GEN_W'(1) : gen_q[cmt_ctx_i];
  assign cmt_strict_o = !advance[cmt_ctx_i] && gen_busy_i[cmt_ctx_i][gen_q[cmt_ctx_i]];

  // INSTRUCTION NUMBERS
  logic [NUM_CTX-1:0][INUM_W-1:0] next_inum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q       <= '0;
      next_inum_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (advance[c]) gen_q[c] <= gen_q[c] + GEN_W'(1);
      end
      if (cmt_valid_i) begin
        next_inum_q[cmt_ctx_i] <= cmt_inum_i + INUM_W'(1);
      end
    end
  end

  // FENCES
  // The read activity from the gather unit is registered once more to keep the path from the
  // gather's counts to the completion port inside one cycle. A fence is only delayed by it,
  // because no younger gather can add reads before the fence commits.
  logic [NUM_CTX-1:0] reads_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_busy_q <= '0;
    end else begin
      reads_busy_q <= reads_busy_i;
    end
  end

  // A fence waits until it is the oldest instruction of its context, then for every line,
  // pending merge and read of that context.
  logic [NUM_CTX-1:0]             fence_q;
  logic [NUM_CTX-1:0][ ROB_W-1:0] fence_rob_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] fence_inum_q;
  logic [NUM_CTX-1:0]             oldest;
  logic [NUM_CTX-1:0]             fence_done;
  logic                           fence_found;
  logic [  CTX_W-1:0]             fence_pick;
  logic                           fence_take;

  always_comb begin
    fence_found = 1'b0;
    fence_pick  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      oldest[c]      = fence_q[c] && (next_inum_q[c] == fence_inum_q[c]);
      fence_done[c]  = oldest[c] && !merge_busy_i[c] && !lines_busy_i[c] && !reads_busy_q[c];
      close_ctx_o[c] = oldest[c] && !merge_busy_i[c];
      if (fence_done[c]) begin
        fence_found = 1'b1;
        fence_pick  = CTX_W'(c);
      end
    end
  end

  assign fence_ready_o = !fence_q[fence_ctx_i];
  assign fence_take    = fence_found && !store_cpl_valid_i;

  always_comb begin
    if (store_cpl_valid_i) begin
      cpl_o = store_cpl_i;
    end else begin
      cpl_o = '{ctx: fence_pick, rob: fence_rob_q[fence_pick], trap: TRAP_NONE, info: '0};
    end
  end
  assign cpl_valid_o = store_cpl_valid_i ||
                       (fence_take && !(flush_valid_i && flush_ctx_i == fence_pick));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q      <= '0;
      fence_rob_q  <= '0;
      fence_inum_q <= '0;
    end else begin
      if (fence_take) begin
        fence_q[fence_pick] <= 1'b0;
      end
      if (fence_valid_i && fence_ready_o && !(flush_valid_i && flush_ctx_i == fence_ctx_i)) begin
        fence_q[fence_ctx_i]      <= 1'b1;
        fence_rob_q[fence_ctx_i]  <= fence_rob_i;
        fence_inum_q[fence_ctx_i] <= fence_inum_i;
      end
      if (flush_valid_i) begin
        fence_q[flush_ctx_i] <= 1'b0;
      end
    end
  end

  assign idle_o = (fence_q == '0);

  // ASSERTIONS
  `ELK_ASSERT(FenceSlotFree, fence_valid_i && fence_ready_o |-> !fence_q[fence_ctx_i])
  `ELK_ASSERT(StoreCplNotFlushed,
              store_cpl_valid_i |-> !(flush_valid_i && flush_ctx_i == store_cpl_i.ctx))
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_COVER(CoverFenceWaitsReads, oldest[0] && reads_busy_q[0])
  `ELK_COVER(CoverGenAdvance, |advance)
  `ELK_COVER(CoverStrict, cmt_valid_i && cmt_store_i && cmt_strict_o)

endmodule
