// Token dot products, INT8 K scale, score buffers and their register writes.
module elk_mac_score
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // GROUP SUMS
    input logic      [   QHEADS-1:0][31:0] gsum_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input mac_slot_t [TREE_LEVELS:0]       tree_slot_i, // slot at each level, root last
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
  // A token's group sums are added as a pairwise tree in group order, a level every two stages.
  // Level k takes the nodes whose groups below bit k are all ones. With bit k clear the node is a
  // left half and waits for its context, and with bit k set it is added to that left half. A
  // token of a shallower tree passes its unused levels through the same registers as a known
  // value, so every root leaves the last level at one stage, and the K scale and the score write
  // take one token a cycle. The sideband is the slot pipeline of the array beside the tree.
  localparam int unsigned LEVELS = TREE_LEVELS;

  logic      [NUM_CTX-1:0][LEVELS-1:0][QHEADS-1:0][31:0] left_q;
  logic      [NUM_CTX-1:0][LEVELS-1:0]                   wait_q;  // a left half waits
  fadd_mid_t [ LEVELS-1:0][QHEADS-1:0]                   mid_q;
  logic      [ LEVELS-1:0][QHEADS-1:0][      31:0]       node_q;
  logic      [ LEVELS-1:0]                               mid_valid_q;
  logic      [ LEVELS-1:0]                               node_valid_q;
  logic      [   LEVELS:0][QHEADS-1:0][      31:0]       node_in;
  logic      [   LEVELS:0]                               reach;  // the slot's node is at the level
  logic      [ LEVELS-1:0]                               left;
  logic      [ LEVELS-1:0]                               right;
  logic      [ LEVELS-1:0]                               pass;

  function automatic int unsigned tree_depth(input elk_kv_fmt_e fmt);
    return (fmt == KV_BF16) ? $clog2(256 / GROUP_BYTES) : $clog2(128 / GROUP_BYTES);
  endfunction

  assign node_in[0] = gsum_i;
  for (genvar k = 1; k <= LEVELS; k++) begin : g_node_in
    assign node_in[k] = node_q[k-1];
  end

  // Level decode
  always_comb begin
    for (int k = 0; k <= LEVELS; k++) begin
      int unsigned              depth;
      logic        [TGRP_W-1:0] below;
      depth = tree_depth(tree_slot_i[k].fmt);
      below = TGRP_W'((1 << ((k < depth) ? k : depth)) - 1);
      reach[k] = tree_slot_i[k].valid && tree_slot_i[k].kind == SLOT_QK &&
          (tree_slot_i[k].grp & below) == below;
      if (k < LEVELS) begin
        pass[k]  = reach[k] && k >= depth;
        left[k]  = reach[k] && k < depth && !tree_slot_i[k].grp[k];
        right[k] = reach[k] && k < depth && tree_slot_i[k].grp[k];
      end
    end
  end

  // Adders, prepare then complete
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < LEVELS; k++) begin
      if (left[k] && tree_slot_i[k].live) begin
        left_q[tree_slot_i[k].ctx][k] <= node_in[k];
      end
      if (right[k] || pass[k]) begin
        for (int h = 0; h < QHEADS; h++) begin
          mid_q[k][h] <= pass[k] ? fp32_add_known(node_in[k][h]) :
              fp32_add_prepare(left_q[tree_slot_i[k].ctx][k][h], node_in[k][h]);
        end
      end
      if (mid_valid_q[k]) begin
        for (int h = 0; h < QHEADS; h++) begin
          node_q[k][h] <= fp32_add_complete(mid_q[k][h]);
        end
      end
    end
  end

  // A flush drops its context's waiting halves. Its sums in flight go on beside slots that are no
  // longer live, and the scale stage drops them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      mid_valid_q  <= '0;
      node_valid_q <= '0;
    end else begin
      mid_valid_q  <= right | pass;
      node_valid_q <= mid_valid_q;
      for (int k = 0; k < LEVELS; k++) begin
        if (tree_slot_i[k].live && (left[k] || right[k])) begin
          wait_q[tree_slot_i[k].ctx][k] <= left[k];
        end
      end
      if (flush_valid_i) begin
        wait_q[flush_ctx_i] <= '0;
      end
    end
  end

  // SCORES
  // The K scale is multiplied in its own stage and the score is written a cycle later. The
  // buffer turns ready with that write, and a flush of the context drops it.
  logic      [NUM_SBUF-1:0][SCORES-1:0][31:0] score_q;
  logic                                       token_done;
  logic                                       scale_valid_q;
  logic                                       scale_last_q;
  logic      [  SBUF_W-1:0]                   scale_sbuf_q;
  logic      [   TOK_W-1:0]                   scale_token_q;
  logic      [   CTX_W-1:0]                   scale_ctx_q;
  logic      [  QHEADS-1:0]                   scale_int8_q;  // rows that take the scaled score
  mul_raw_t  [  QHEADS-1:0]                   scale_raw_q;  // INT8 score times the K scale
  logic      [  QHEADS-1:0][      31:0]       scale_plain_q;  // score of another format

  /* verilator lint_off UNUSEDSIGNAL */  // the scale stage reads only its own fields
  mac_slot_t                                  token_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign token_slot = tree_slot_i[LEVELS];
  assign token_done = reach[LEVELS] && token_slot.live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      scale_last_q  <= 1'b0;
      scale_sbuf_q  <= '0;
      scale_token_q <= '0;
      scale_ctx_q   <= '0;
      scale_int8_q  <= '0;
    end else begin
      scale_valid_q <= token_done && !(flush_valid_i && flush_ctx_i == token_slot.ctx);
      if (token_done) begin
        scale_last_q  <= token_slot.last;
        scale_sbuf_q  <= token_slot.sbuf;
        scale_token_q <= token_slot.token;
        scale_ctx_q   <= token_slot.ctx;
        scale_int8_q  <= {QHEADS{token_slot.fmt == KV_INT8}} & token_slot.mask;
      end
    end
  end

  // The product is rounded in the write cycle, because the whole multiply in one cycle was the
  // latest path of the array. A masked row is settled here as the plain value, which keeps the
  // mask out of the write select.
  always_ff @(posedge clk_i) begin
    if (token_done) begin
      for (int h = 0; h < QHEADS; h++) begin
        scale_raw_q[h]   <= fp32_mul_bf16_raw(node_in[LEVELS][h], token_slot.kscale);
        scale_plain_q[h] <= token_slot.mask[h] ? node_in[LEVELS][h] : FP32_NEG_INF;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      for (int h = 0; h < QHEADS; h++) begin
        score_q[scale_sbuf_q][32'(scale_token_q)*QHEADS+h] <= scale_int8_q[h] ?
            fp32_mul_round(scale_raw_q[h]) : scale_plain_q[h];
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
  `ELK_ASSERT(TokenBusy, token_done |-> state_q[token_slot.sbuf] == BUF_BUSY)
  `ELK_ASSERT(
      TokenOwner,
      token_done |-> ctx_q[token_slot.sbuf] == token_slot.ctx && epoch_q[token_slot.sbuf] == token_slot.epoch)
  `ELK_ASSERT(
      ScaleBusy,
      scale_valid_q |-> state_q[scale_sbuf_q] == BUF_BUSY && ctx_q[scale_sbuf_q] == scale_ctx_q)

  for (genvar k = 0; k < LEVELS; k++) begin : g_level_check
    `ELK_ASSERT(RightAfterLeft, right[k] && tree_slot_i[k].live |-> wait_q[tree_slot_i[k].ctx][k])
    `ELK_ASSERT(LeftOnce, left[k] && tree_slot_i[k].live |-> !wait_q[tree_slot_i[k].ctx][k])
    `ELK_ASSERT(NodeBesideSlot, node_valid_q[k] == reach[k+1])
  end

`ifndef SYNTHESIS
  // Tokens of a buffer reach the scale stage once each and in order.
  logic [NUM_SBUF-1:0][TOK_W:0] tokens_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else begin
      if (alloc_i) begin
        tokens_q[free_idx_o] <= '0;
      end
      if (token_done) begin
        tokens_q[token_slot.sbuf] <= tokens_q[token_slot.sbuf] + 1'b1;
      end
    end
  end

  // A NaN or infinite root under a clear mask bit
  logic [QHEADS-1:0] mask_special;

  for (genvar h = 0; h < QHEADS; h++) begin : g_mask_special
    assign mask_special[h] = !token_slot.mask[h] && node_in[LEVELS][h][30:23] == 8'hff;
  end

  `ELK_COVER(CoverMaskedSpecial, token_done && mask_special != '0)
  `ELK_COVER(CoverMaskedInt8, token_done && token_slot.fmt == KV_INT8 && token_slot.mask != '1)

  `ELK_ASSERT(TokenOrder,
              token_done |-> (TOK_W + 1)'(token_slot.token) == tokens_q[token_slot.sbuf])
  `ELK_ASSERT(TokenCount,
              scale_valid_q && scale_last_q |-> tokens_q[scale_sbuf_q] == ntok_q[scale_sbuf_q])
`endif
  `ELK_ASSERT_INIT(TreeDepth, TREE_LEVELS >= 1 && TREE_LEVELS <= TGRP_W)

endmodule
