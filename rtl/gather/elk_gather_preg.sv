// Per-register burst counts, pending bits and read activity by context.
module elk_gather_preg
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                  init_valid_i,
    input logic [MAX_GROUP_REGS-1:0]             init_mask_i,
    input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] init_preg_i,
    input logic [         CTX_W-1:0]             init_ctx_i,
    input logic [         ROB_W-1:0]             init_rob_i,
    input logic [       NUM_CTX-1:0][ GEN_W-1:0] gen_i,
    input logic                                  accept_valid_i,
    input logic [        PREG_W-1:0]             accept_preg_i,
    input logic                                  grant_valid_i,
    input logic [        PREG_W-1:0]             grant_preg_i,
    input logic                                  free_valid_i,
    input logic [        PREG_W-1:0]             free_preg_i,

    input logic             cmt_valid_i,
    input logic [CTX_W-1:0] cmt_ctx_i,
    input logic [ROB_W-1:0] cmt_rob_i,
    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic [NUM_PREGS-1:0]               preg_pending_o,
    output logic [  NUM_CTX-1:0]               reads_busy_o,
    output logic [  NUM_CTX-1:0][NUM_GENS-1:0] gen_busy_o
);

  `include "elk_assert.svh"

  // The in-flight count falls when the tag is released, which is after the drain has written
  // or dropped the burst's last beat, so a register never leaves the pending set while a beat
  // for it still waits in the read reorder buffer.
  logic [NUM_PREGS-1:0][CTX_W-1:0] ctx_q;
  logic [NUM_PREGS-1:0][ROB_W-1:0] rob_q;
  logic [NUM_PREGS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_PREGS-1:0]            committed_q;
  logic [NUM_PREGS-1:0][CNT_W-1:0] queued_q;
  logic [NUM_PREGS-1:0][CNT_W-1:0] flight_q;

  logic [NUM_PREGS-1:0]            cmt_hit;
  logic [NUM_PREGS-1:0]            dead;

  always_comb begin
    for (int p = 0; p < NUM_PREGS; p++) begin
      cmt_hit[p] = cmt_valid_i && (ctx_q[p] == cmt_ctx_i) && (rob_q[p] == cmt_rob_i);
      dead[p]    = flush_valid_i && (ctx_q[p] == flush_ctx_i) && !(committed_q[p] || cmt_hit[p]);
    end
  end

  // REGISTER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q       <= '0;
      rob_q       <= '0;
      gen_q       <= '0;
      committed_q <= '0;
      queued_q    <= '0;
      flight_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_PREGS; p++) begin
        logic init;
        logic acc;
        logic grt;
        logic fre;
        logic [CNT_W-1:0] queued;
        logic [CNT_W-1:0] flight;

        init = 1'b0;
        for (int r = 0; r < MAX_GROUP_REGS; r++) begin
          if (init_valid_i && init_mask_i[r] && init_preg_i[r] == PREG_W'(p)) init = 1'b1;
        end
        acc = accept_valid_i && (accept_preg_i == PREG_W'(p));
        grt = grant_valid_i && (grant_preg_i == PREG_W'(p));
        fre = free_valid_i && (free_preg_i == PREG_W'(p));

        queued = queued_q[p] + CNT_W'(acc) - CNT_W'(grt);
        flight = flight_q[p] + CNT_W'(grt) - CNT_W'(fre);

        if (cmt_hit[p]) committed_q[p] <= 1'b1;

        // A flush removes the queued bursts of squashed gathers, and their tags drain as discards.
        if (dead[p]) begin
          queued = '0;
        end

        queued_q[p] <= queued;
        flight_q[p] <= flight;

        if (init) begin
          ctx_q[p]       <= init_ctx_i;
          rob_q[p]       <= init_rob_i;
          gen_q[p]       <= gen_i[init_ctx_i];
          committed_q[p] <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  logic [NUM_CTX-1:0]               reads_busy_d;
  logic [NUM_CTX-1:0][NUM_GENS-1:0] gen_busy_d;

  always_comb begin
    reads_busy_d = '0;
    gen_busy_d   = '0;
    for (int p = 0; p < NUM_PREGS; p++) begin
      preg_pending_o[p] = (queued_q[p] != '0) || (flight_q[p] != '0);
      if (preg_pending_o[p]) begin
        reads_busy_d[ctx_q[p]]         = 1'b1;
        gen_busy_d[ctx_q[p]][gen_q[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_busy_o <= '0;
      gen_busy_o   <= '0;
    end else begin
      reads_busy_o <= reads_busy_d;
      gen_busy_o   <= gen_busy_d;
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < NUM_PREGS; p++) begin : g_check
    `ELK_ASSERT(InitIdle,
                init_valid_i && (init_preg_i[0] == PREG_W'(p)) && init_mask_i[0] |->
                queued_q[p] == '0 && flight_q[p] == '0)
    `ELK_ASSERT(CountsInRange, queued_q[p] <= CNT_W'(4) && flight_q[p] <= CNT_W'(4))
  end
  `ELK_ASSERT(GrantQueued, grant_valid_i |-> queued_q[grant_preg_i] != '0)
  `ELK_ASSERT(FreeInFlight, free_valid_i |-> flight_q[free_preg_i] != '0)
  `ELK_ASSERT_KNOWN(PendingKnown, preg_pending_o)
  `ELK_COVER(CoverFlushQueued, flush_valid_i && (|preg_pending_o))

endmodule
