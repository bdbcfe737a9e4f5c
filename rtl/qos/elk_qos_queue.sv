// Burst queue of one QoS class with removal of squashed bursts.
module elk_qos_queue
  import elk_pkg::*;
#(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned FREE_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enq_valid_i,
    input  elk_burst_t              enq_i,
    input  logic                    pop_i,
    input  logic                    cmt_valid_i,
    input  logic       [ CTX_W-1:0] cmt_ctx_i,
    input  logic       [ ROB_W-1:0] cmt_rob_i,
    input  logic                    flush_valid_i,
    input  logic       [ CTX_W-1:0] flush_ctx_i,
    output logic                    head_live_o,
    output logic                    head_valid_o,
    output elk_burst_t              head_o,
    output logic                    next_live_o,
    output logic                    next_valid_o,
    output elk_burst_t              next_o,
    output logic                    full_o,
    output logic       [FREE_W-1:0] free_o,
    output logic                    empty_o
);

  `include "elk_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  elk_burst_t [ DEPTH-1:0] slot_q;
  logic       [ DEPTH-1:0] live_q;
  logic       [ DEPTH-1:0] live_d;
  logic       [ DEPTH-1:0] committed_q;
  logic       [ DEPTH-1:0] committed_d;
  logic       [ DEPTH-1:0] cmt_hit;
  logic       [ DEPTH-1:0] kill;
  logic       [ PTR_W-1:0] head_q;
  logic       [ PTR_W-1:0] tail_q;
  logic       [ CNT_W-1:0] count_q;
  logic       [ CNT_W-1:0] count_d;
  logic       [FREE_W-1:0] free_q;

  logic                    enq_committed;
  logic                    enq_kill;
  logic                    enq_write;
  logic                    drain;
  logic                    pop;

  // COMMIT AND FLUSH MATCHES
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      cmt_hit[i] = live_q[i] && cmt_valid_i && (slot_q[i].ctx == cmt_ctx_i) && (slot_q[i].rob == cmt_rob_i);
      kill[i] = live_q[i] && flush_valid_i && (slot_q[i].ctx == flush_ctx_i) && !(committed_q[i] || cmt_hit[i]);
    end
  end

  // A burst arriving with its own context's flush is dropped unless it is committed.
  assign enq_committed = enq_i.committed ||
                         (cmt_valid_i && (enq_i.ctx == cmt_ctx_i) && (enq_i.rob == cmt_rob_i));
  assign enq_kill = flush_valid_i && (enq_i.ctx == flush_ctx_i) && !enq_committed;
  assign enq_write = enq_valid_i && !enq_kill;

  // HEAD
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CNT_W'(DEPTH));
  assign free_o = free_q;
  assign head_live_o = !empty_o && live_q[head_q];
  assign head_valid_o = head_live_o && !kill[head_q];
  assign drain = !empty_o && !live_q[head_q];
  assign pop = pop_i || drain;

  always_comb begin
    head_o = slot_q[head_q];
    head_o.committed = committed_q[head_q] || cmt_hit[head_q];
  end

  // SECOND ENTRY
  // The burst behind the head, which the pick takes while the head waits for its grant.
  logic [PTR_W-1:0] next_q;

  assign next_q       = head_q + PTR_W'(1);
  assign next_live_o  = (count_q > CNT_W'(1)) && live_q[next_q];
  assign next_valid_o = next_live_o && !kill[next_q];

  always_comb begin
    next_o = slot_q[next_q];
    next_o.committed = committed_q[next_q] || cmt_hit[next_q];
  end

  // NEXT STATE
  always_comb begin
    live_d = live_q & ~kill;
    committed_d = committed_q | cmt_hit;
    if (pop) begin
      live_d[head_q] = 1'b0;
    end
    if (enq_write) begin
      live_d[tail_q] = 1'b1;
      committed_d[tail_q] = enq_committed;
    end
    count_d = count_q + CNT_W'(enq_write) - CNT_W'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      committed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      free_q <= FREE_W'(DEPTH);
    end else begin
      live_q <= live_d;
      committed_q <= committed_d;
      count_q <= count_d;
      free_q <= FREE_W'(CNT_W'(DEPTH) - count_d);
      if (pop) begin
        head_q <= head_q + PTR_W'(1);
      end
      if (enq_write) begin
        tail_q <= tail_q + PTR_W'(1);
      end
    end
  end

  // Payload is data only; a slot is read only while its live bit is set.
  always_ff @(posedge clk_i) begin
    if (enq_write) begin
      slot_q[tail_q] <= enq_i;
    end
  end

  // ASSERTIONS
  `ELK_ASSERT_INIT(depth_pow2, (DEPTH & (DEPTH - 1)) == 0)
  `ELK_ASSERT(no_overflow, enq_valid_i |-> !full_o)
  `ELK_ASSERT(pop_live_head, pop_i |-> head_valid_o)
  `ELK_ASSERT(count_bound, count_q <= CNT_W'(DEPTH))
  `ELK_ASSERT(free_matches, CNT_W'(free_q) == CNT_W'(DEPTH) - count_q)
  `ELK_COVER(cover_drain, drain)
  `ELK_COVER(cover_full, full_o)

endmodule
