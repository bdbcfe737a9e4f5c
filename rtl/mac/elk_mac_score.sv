// Token dot products, INT8 K scale, score buffers and their register writes.
module elk_mac_score
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // GROUP SUMS
    input logic      [QHEADS-1:0][31:0] gsum_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input mac_slot_t                    pre_slot_i,
    input mac_slot_t                    gsum_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input mac_slot_t                    token_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // BUFFER ALLOCATION
    output logic                   free_o,
    output logic      [SBUF_W-1:0] free_idx_o,
    input  logic                   alloc_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input  mac_slot_t              alloc_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [   TOK_W:0] alloc_ntok_i,

    // WRITE REQUEST
    output logic                     wreq_valid_o,
    output elk_vrf_ewr_t             wreq_o,
    output logic         [ROB_W-1:0] wreq_rob_o,
    output logic                     wreq_last_o,
    input  logic                     wreq_ready_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i
);

  `include "elk_assert.svh"

  localparam int unsigned SCORES = MAX_TOKENS * QHEADS;
  localparam int unsigned GROUP_SCORES = GROUP_BYTES / 4;

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_BUSY  = 2'd1,
    BUF_READY = 2'd2
  } buf_state_e;

  // TOKEN SUMS
  // Each context keeps its own partial sums, because the groups of one token may be interleaved
  // with other contexts' groups. The next group of the same token can follow in the next cycle,
  // so the chain is one FP32 adder a cycle. The step's partial sum is selected one stage ahead,
  // and the sum written in that cycle is forwarded into that select, so the adder's input needs
  // no multiplexer. A token's first group is added to -0 selected there, which returns every
  // group sum of the reduction tree unchanged and keeps a select off the adder's output.
  logic [NUM_CTX-1:0][QHEADS-1:0][31:0] token_q;
  logic [ QHEADS-1:0][      31:0]       chain_q;  // last sum of the chain, of any context
  logic [ QHEADS-1:0][      31:0]       select_q;
  logic [ QHEADS-1:0][      31:0]       sum;
  logic                                 same;
  logic [NUM_CTX-1:0]                   open_q;  // a token of the context is partly summed
  logic                                 gsum_live;

  assign gsum_live = gsum_slot_i.valid && gsum_slot_i.live && gsum_slot_i.kind == SLOT_QK;
  assign same = gsum_live && gsum_slot_i.ctx == pre_slot_i.ctx;

  always_comb begin
    for (int h = 0; h < QHEADS; h++) begin
      sum[h] = fp32_add_dual(select_q[h], gsum_i[h]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < QHEADS; h++) begin
      if (pre_slot_i.tok_first) begin
        select_q[h] <= FP32_NEG_ZERO;
      end else begin
        select_q[h] <= same ? sum[h] : token_q[pre_slot_i.ctx][h];
      end
    end
    if (gsum_live) begin
      token_q[gsum_slot_i.ctx] <= sum;
      chain_q <= sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (gsum_live) begin
        open_q[gsum_slot_i.ctx] <= !gsum_slot_i.tok_last;
      end
      if (flush_valid_i) begin
        open_q[flush_ctx_i] <= 1'b0;
      end
    end
  end

  // SCORES
  // The K scale is multiplied in its own stage and the score is written a cycle later. The
  // buffer turns ready with that write, and a flush of the context drops it.
  logic [NUM_SBUF-1:0][SCORES-1:0][31:0] score_q;
  logic                                  token_done;
  logic                                  scale_valid_q;
  logic                                  scale_last_q;
  logic [  SBUF_W-1:0]                   scale_sbuf_q;
  logic [   TOK_W-1:0]                   scale_token_q;
  logic [   CTX_W-1:0]                   scale_ctx_q;
  logic                                  scale_int8_q;
  mul_raw_t [QHEADS-1:0]                 scale_raw_q;  // INT8 score times the K scale
  logic [  QHEADS-1:0][      31:0]       scale_plain_q;  // score of another format

  // The token's last sum left the chain in the cycle before, so chain_q holds it.
  assign token_done = token_slot_i.valid && token_slot_i.live && token_slot_i.kind == SLOT_QK &&
      token_slot_i.tok_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      scale_last_q  <= 1'b0;
      scale_sbuf_q  <= '0;
      scale_token_q <= '0;
      scale_ctx_q   <= '0;
      scale_int8_q  <= 1'b0;
    end else begin
      scale_valid_q <= token_done && !(flush_valid_i && flush_ctx_i == token_slot_i.ctx);
      if (token_done) begin
        scale_last_q  <= token_slot_i.last;
        scale_sbuf_q  <= token_slot_i.sbuf;
        scale_token_q <= token_slot_i.token;
        scale_ctx_q   <= token_slot_i.ctx;
        scale_int8_q  <= token_slot_i.fmt == KV_INT8;
      end
    end
  end

  // The product is rounded in the write cycle, because the whole multiply in one cycle was the
  // latest path of the array.
  always_ff @(posedge clk_i) begin
    if (token_done) begin
      for (int h = 0; h < QHEADS; h++) begin
        scale_raw_q[h]   <= fp32_mul_bf16_raw(chain_q[h], token_slot_i.kscale);
        scale_plain_q[h] <= chain_q[h];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      for (int h = 0; h < QHEADS; h++) begin
        score_q[scale_sbuf_q][32'(scale_token_q)*QHEADS+h] <=
            scale_int8_q ? fp32_mul_round(scale_raw_q[h]) : scale_plain_q[h];
      end
    end
  end

  // BUFFER STATE
  buf_state_e [NUM_SBUF-1:0]              state_q;
  logic       [NUM_SBUF-1:0][  CTX_W-1:0] ctx_q;
  logic       [NUM_SBUF-1:0][EPOCH_W-1:0] epoch_q;
  logic       [NUM_SBUF-1:0][  ROB_W-1:0] rob_q;
  logic       [NUM_SBUF-1:0][ PREG_W-1:0] preg_q;
  logic       [NUM_SBUF-1:0][    TOK_W:0] ntok_q;
  logic                                   active_q;
  logic       [  SBUF_W-1:0]              wbuf_q;
  logic       [   GRP_W-1:0]              wgrp_q;
  logic                                   pick;
  logic       [  SBUF_W-1:0]              pick_idx;
  logic                                   accept;

  // WRITE BUFFER SELECT
  // The buffer index has spare codes when NUM_SBUF is not a power of two. Each spare code reads
  // a buffer (code_entry), so the select is defined for every code and needs no range guard.
  // Neither wbuf_q nor pick_idx ever holds a spare code.
  localparam int unsigned SBUF_CODES = 1 << SBUF_W;

  logic [SBUF_CODES-1:0][  CTX_W-1:0]       wctx;
  logic [SBUF_CODES-1:0][EPOCH_W-1:0]       wepoch;
  logic [SBUF_CODES-1:0][  ROB_W-1:0]       wrob;
  logic [SBUF_CODES-1:0][ PREG_W-1:0]       wpreg;
  logic [SBUF_CODES-1:0][    TOK_W:0]       wntok;
  logic [SBUF_CODES-1:0][ SCORES-1:0][31:0] wscore;

  for (genvar code = 0; code < SBUF_CODES; code++) begin : g_wbuf
    localparam int unsigned BUFFER = code_entry(code, NUM_SBUF);

    assign wctx[code]   = ctx_q[BUFFER];
    assign wepoch[code] = epoch_q[BUFFER];
    assign wrob[code]   = rob_q[BUFFER];
    assign wpreg[code]  = preg_q[BUFFER];
    assign wntok[code]  = ntok_q[BUFFER];
    assign wscore[code] = score_q[BUFFER];
  end

  // FREE AND READY BUFFERS
  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    pick = 1'b0;
    pick_idx = '0;
    for (int b = NUM_SBUF - 1; b >= 0; b--) begin
      if (state_q[b] == BUF_FREE) begin
        free_o = 1'b1;
        free_idx_o = SBUF_W'(b);
      end
      if (state_q[b] == BUF_READY) begin
        pick = 1'b1;
        pick_idx = SBUF_W'(b);
      end
    end
  end

  assign accept = wreq_valid_o && wreq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NUM_SBUF{BUF_FREE}};
      ctx_q <= '0;
      epoch_q <= '0;
      rob_q <= '0;
      preg_q <= '0;
      ntok_q <= '0;
      active_q <= 1'b0;
      wbuf_q <= '0;
      wgrp_q <= '0;
    end else begin
      if (alloc_i) begin
        state_q[free_idx_o] <= BUF_BUSY;
        ctx_q[free_idx_o]   <= alloc_slot_i.ctx;
        epoch_q[free_idx_o] <= alloc_slot_i.epoch;
        rob_q[free_idx_o]   <= alloc_slot_i.rob;
        preg_q[free_idx_o]  <= alloc_slot_i.preg;
        ntok_q[free_idx_o]  <= alloc_ntok_i;
      end
      if (scale_valid_q && scale_last_q) begin
        state_q[scale_sbuf_q] <= BUF_READY;
      end

      if (!active_q && pick) begin
        active_q <= 1'b1;
        wbuf_q   <= pick_idx;
        wgrp_q   <= '0;
      end else if (accept) begin
        wgrp_q <= wgrp_q + GRP_W'(1);
        if (wgrp_q == GRP_W'(GROUPS_PER_REG - 1)) begin
          active_q <= 1'b0;
          state_q[wbuf_q] <= BUF_FREE;
        end
      end

      // Flush frees the context's buffers at once and stops a write in progress. A beat already
      // in the write register keeps its old epoch and is dropped by the register file.
      if (flush_valid_i) begin
        for (int b = 0; b < NUM_SBUF; b++) begin
          if (ctx_q[b] == flush_ctx_i && state_q[b] != BUF_FREE) begin
            state_q[b] <= BUF_FREE;
          end
        end
        if (active_q ? wctx[wbuf_q] == flush_ctx_i : wctx[pick_idx] == flush_ctx_i) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // WRITE DATA
  // Scores past the instruction's tokens are written as zero.
  always_comb begin
    wreq_o.ctx      = wctx[wbuf_q];
    wreq_o.epoch    = wepoch[wbuf_q];
    wreq_o.wr.preg  = wpreg[wbuf_q];
    wreq_o.wr.group = wgrp_q;
    for (int e = 0; e < GROUP_SCORES; e++) begin
      int idx;
      idx = 32'(wgrp_q) * GROUP_SCORES + e;
      if (idx < 32'(wntok[wbuf_q]) * QHEADS) begin
        wreq_o.wr.data[e*32+:32] = wscore[wbuf_q][idx];
      end else begin
        wreq_o.wr.data[e*32+:32] = '0;
      end
    end
  end

  assign wreq_valid_o = active_q;
  assign wreq_rob_o   = wrob[wbuf_q];
  assign wreq_last_o  = wgrp_q == GRP_W'(GROUPS_PER_REG - 1);

  // ASSERTIONS
  `ELK_ASSERT(AllocFree, alloc_i |-> free_o)
  `ELK_ASSERT(WriteBufRange, 32'(wbuf_q) < NUM_SBUF)
  `ELK_ASSERT(ActiveReady, active_q |-> state_q[wbuf_q] == BUF_READY)
  `ELK_ASSERT(TokenBusy, token_done |-> state_q[token_slot_i.sbuf] == BUF_BUSY)
  `ELK_ASSERT(
      TokenOwner,
      token_done |-> ctx_q[token_slot_i.sbuf] == token_slot_i.ctx && epoch_q[token_slot_i.sbuf] == token_slot_i.epoch)
  `ELK_ASSERT(
      ScaleBusy,
      scale_valid_q |-> state_q[scale_sbuf_q] == BUF_BUSY && ctx_q[scale_sbuf_q] == scale_ctx_q)
  `ELK_ASSERT(TokenOpen, gsum_live && !gsum_slot_i.tok_first |-> open_q[gsum_slot_i.ctx])

  for (genvar h = 0; h < QHEADS; h++) begin : g_head_check
    `ELK_ASSERT(GroupSumCanonical, gsum_live |-> fp32_canonical(gsum_i[h]))
  end

endmodule
