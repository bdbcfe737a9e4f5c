// Store generations for read-before-write order and fences.
module elk_scatter_order
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                          fence_valid_i,
    input  logic            [  CTX_W-1:0] fence_ctx_i,
    input  logic            [  ROB_W-1:0] fence_rob_i,
    input  logic            [ INUM_W-1:0] fence_inum_i,
    input  logic                          fence_claim_i,
    input  elk_claim_args_t               fence_args_i,
    output logic                          fence_ready_o,
    output logic            [NUM_CTX-1:0] fence_busy_o,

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

    input  logic             store_cpl_valid_i,
    input  elk_cpl_t         store_cpl_i,
    input  logic             hold_i,
    input  logic             claim_idle_i,
    output logic             claim_start_o,
    output elk_claim_start_t claim_o,
    input  logic             claim_cpl_valid_i,
    input  elk_cpl_t         claim_cpl_i,
    output logic             claim_cpl_ready_o,
    output logic             cpl_valid_o,
    output elk_cpl_t         cpl_o,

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
  // pending merge and read of that context. A claim waits for the same and then for the engine.
  logic            [NUM_CTX-1:0]             fence_q;
  logic            [NUM_CTX-1:0]             claim_q;
  logic            [NUM_CTX-1:0]             started_q;  // claim given to the engine
  logic            [NUM_CTX-1:0][ ROB_W-1:0] fence_rob_q;
  logic            [NUM_CTX-1:0][INUM_W-1:0] fence_inum_q;
  elk_claim_args_t [NUM_CTX-1:0]             args_q;
  logic            [NUM_CTX-1:0]             oldest;
  logic            [NUM_CTX-1:0]             settled;
  logic            [NUM_CTX-1:0]             fence_done;
  logic            [NUM_CTX-1:0]             claim_ready;
  logic                                      fence_found;
  logic            [  CTX_W-1:0]             fence_pick;
  logic                                      fence_take;

  always_comb begin
    fence_found = 1'b0;
    fence_pick  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      oldest[c]      = fence_q[c] && (next_inum_q[c] == fence_inum_q[c]);
      settled[c]     = oldest[c] && !merge_busy_i[c] && !lines_busy_i[c] && !reads_busy_q[c];
      fence_done[c]  = settled[c] && !claim_q[c];
      claim_ready[c] = settled[c] && claim_q[c] && !started_q[c];
      close_ctx_o[c] = oldest[c] && !merge_busy_i[c];
      if (fence_done[c]) begin
        fence_found = 1'b1;
        fence_pick  = CTX_W'(c);
      end
    end
  end

  assign fence_ready_o = !fence_q[fence_ctx_i];
  assign fence_busy_o  = fence_q;

  // CLAIM START
  // Round robin over the contexts, from the one after the context served last.
  logic [CTX_W-1:0] last_ctx_q;
  logic             claim_found;
  logic [CTX_W-1:0] claim_pick;
  logic             claim_start;

  always_comb begin
    claim_found = 1'b0;
    claim_pick  = '0;
    for (int k = NUM_CTX; k >= 1; k--) begin
      if (claim_ready[last_ctx_q+CTX_W'(k)]) begin
        claim_found = 1'b1;
        claim_pick  = last_ctx_q + CTX_W'(k);
      end
    end
  end

  assign claim_start   = claim_found && claim_idle_i && !hold_i &&
                         !(flush_valid_i && flush_ctx_i == claim_pick);
  assign claim_start_o = claim_start;
  assign claim_o = '{ctx: claim_pick, rob: fence_rob_q[claim_pick], args: args_q[claim_pick]};

  // COMPLETIONS
  // Store completions go first, then the engine's, which waits in the engine, then fences.
  logic claim_cpl_take;
  logic claim_cpl_flushed;

  assign claim_cpl_ready_o = !store_cpl_valid_i;
  assign claim_cpl_take    = claim_cpl_valid_i && !store_cpl_valid_i;
  assign claim_cpl_flushed = flush_valid_i && flush_ctx_i == claim_cpl_i.ctx;
  assign fence_take        = fence_found && !store_cpl_valid_i && !claim_cpl_valid_i;

  always_comb begin
    if (store_cpl_valid_i) begin
      cpl_o = store_cpl_i;
    end else if (claim_cpl_valid_i) begin
      cpl_o = claim_cpl_i;
    end else begin
      cpl_o = '{ctx: fence_pick, rob: fence_rob_q[fence_pick], trap: TRAP_NONE, info: '0};
    end
  end
  assign cpl_valid_o = store_cpl_valid_i || (claim_cpl_take && !claim_cpl_flushed) ||
                       (fence_take && !(flush_valid_i && flush_ctx_i == fence_pick));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q      <= '0;
      claim_q      <= '0;
      started_q    <= '0;
      fence_rob_q  <= '0;
      fence_inum_q <= '0;
      args_q       <= '0;
      last_ctx_q   <= '0;
    end else begin
      if (fence_take) begin
        fence_q[fence_pick] <= 1'b0;
      end
      if (claim_cpl_take) begin
        fence_q[claim_cpl_i.ctx] <= 1'b0;
      end
      if (claim_start) begin
        started_q[claim_pick] <= 1'b1;
        last_ctx_q            <= claim_pick;
      end
      if (fence_valid_i && fence_ready_o && !(flush_valid_i && flush_ctx_i == fence_ctx_i)) begin
        fence_q[fence_ctx_i]      <= 1'b1;
        claim_q[fence_ctx_i]      <= fence_claim_i;
        started_q[fence_ctx_i]    <= 1'b0;
        fence_rob_q[fence_ctx_i]  <= fence_rob_i;
        fence_inum_q[fence_ctx_i] <= fence_inum_i;
        args_q[fence_ctx_i]       <= fence_args_i;
      end
      if (flush_valid_i) begin
        fence_q[flush_ctx_i] <= 1'b0;
      end
    end
  end

  assign idle_o = (fence_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic claim_cpl_held;

  assign claim_cpl_held = fence_q[claim_cpl_i.ctx] && claim_q[claim_cpl_i.ctx] &&
                          started_q[claim_cpl_i.ctx];

  `ELK_ASSERT(ClaimCplHeld, claim_cpl_valid_i |-> claim_cpl_held)
`endif
  `ELK_ASSERT(FenceSlotFree, fence_valid_i && fence_ready_o |-> !fence_q[fence_ctx_i])
  `ELK_ASSERT(StoreCplNotFlushed,
              store_cpl_valid_i |-> !(flush_valid_i && flush_ctx_i == store_cpl_i.ctx))
  `ELK_ASSERT(ClaimStartIdle, claim_start_o |-> claim_idle_i && !hold_i)
  `ELK_ASSERT_INIT(CtxPow2, (1 << CTX_W) == NUM_CTX)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_ASSERT_KNOWN(ClaimStartKnown, claim_start_o)
  `ELK_COVER(CoverFenceWaitsReads, oldest[0] && reads_busy_q[0])
  `ELK_COVER(CoverGenAdvance, |advance)
  `ELK_COVER(CoverStrict, cmt_valid_i && cmt_store_i && cmt_strict_o)
  `ELK_COVER(CoverClaimHeld, claim_found && !claim_idle_i)
  `ELK_COVER(CoverClaimCplBesideFence, claim_cpl_valid_i && fence_found)

endmodule
