// Speculative and committed configuration of every context.
module elk_cfg_state
  import elk_pkg::*;
  import elk_frontend_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // DECODE
    input logic [NUM_CTX-1:0] dec_fire_i,  // the head word left decode without a trap
    input logic [NUM_CTX-1:0][63:0] dec_word_i,
    output elk_ctx_cfg_t [NUM_CTX-1:0] spec_o,
    output logic [NUM_CTX-1:0] effect_room_o,

    // COMMIT AND FLUSH
    input logic                cmt_valid_i,
    input logic    [CTX_W-1:0] cmt_ctx_i,
    input elk_op_e             cmt_op_i,
    input logic                flush_valid_i,
    input logic    [CTX_W-1:0] flush_ctx_i
);

  `include "elk_assert.svh"

  localparam int unsigned EFFECT_COUNT_W = $clog2(EFFECT_DEPTH + 1);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    elk_ctx_cfg_t                      spec_q;
    elk_ctx_cfg_t                      spec_d;
    elk_ctx_cfg_t                      committed_q;
    elk_ctx_cfg_t                      committed_d;
    logic                              decode_here;
    logic                              commit_here;
    logic                              flush_here;
    logic                              push;
    logic                              pop;
    logic         [      EFFECT_W-1:0] effect_word;
    logic                              effect_empty;
    logic                              effect_full;
    logic         [EFFECT_COUNT_W-1:0] effect_count;

    assign decode_here = dec_fire_i[c];
    assign commit_here = cmt_valid_i && (cmt_ctx_i == CTX_W'(c));
    assign flush_here  = flush_valid_i && (flush_ctx_i == CTX_W'(c));
    assign push        = decode_here && op_has_effect(word_op(dec_word_i[c]));
    assign pop         = commit_here && op_has_effect(cmt_op_i);

    // PENDING EFFECTS
    // Commit reports only the opcode, so the payload of every configuration instruction and
    // scatter waits here in decode order until its commit.
    elk_frontend_fifo #(
        .DEPTH(EFFECT_DEPTH),
        .WIDTH(EFFECT_W)
    ) u_effects (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_here),
        .push_i (push),
        .data_i (dec_word_i[c][EFFECT_W-1:0]),
        .pop_i  (pop),
        .data_o (effect_word),
        .empty_o(effect_empty),
        .full_o (effect_full),
        .count_o(effect_count)
    );

    // COMMITTED AND SPECULATIVE COPIES
    // A scatter advances the committed pointer by the committed vl, which is the vl that was in
    // force at its decode because commit is in order.
    assign committed_d = commit_here ? cfg_apply(committed_q, cmt_op_i, effect_word) : committed_q;

    always_comb begin
      spec_d = spec_q;
      if (flush_here) begin
        spec_d = committed_d;
      end else if (decode_here) begin
        spec_d = cfg_apply(spec_q, word_op(dec_word_i[c]), dec_word_i[c][EFFECT_W-1:0]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spec_q      <= '0;
        committed_q <= '0;
      end else begin
        spec_q      <= spec_d;
        committed_q <= committed_d;
      end
    end

    assign spec_o[c]        = spec_q;
    assign effect_room_o[c] = !effect_full;

    // ASSERTIONS
    `ELK_ASSERT(a_pop_has_entry, pop |-> !effect_empty)
    `ELK_ASSERT(a_push_has_room, push && !flush_here |-> !effect_full || pop)
    `ELK_ASSERT(a_no_decode_on_flush, !(decode_here && flush_here))
    `ELK_ASSERT(a_fmt_legal, spec_q.fmt != elk_kv_fmt_e'(2'd3))
    `ELK_ASSERT(a_count_known, !$isunknown(effect_count))
    `ELK_COVER(c_effects_full, effect_full)
  end

endmodule
