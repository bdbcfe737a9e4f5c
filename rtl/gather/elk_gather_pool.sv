// Burst pool ahead of the scheduler.
module elk_gather_pool
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   push_valid_i,
    input  elk_burst_t             push_i,
    input  logic       [CPL_W-1:0] push_cpl_i,
    output logic                   push_ready_o,

    output logic                 probe_valid_o,
    output logic [    CTX_W-1:0] probe_ctx_o,
    output logic [   ADDR_W-1:0] probe_addr_o,
    output logic [   BEAT_W-1:0] probe_beats_m1_o,
    input  logic [NUM_LINES-1:0] probe_lines_i,
    input  logic [NUM_LINES-1:0] lines_busy_i,
    input  logic [  NUM_CTX-1:0] merge_busy_i,

    output logic                   bq_valid_o,
    output elk_burst_t             bq_o,
    input  logic                   bq_ready_i,
    output logic                   accept_valid_o,
    output logic       [CPL_W-1:0] accept_cpl_o,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned SLOT_W = $clog2(POOL_SLOTS);

  elk_pool_state_e [POOL_SLOTS-1:0]                state_q;
  elk_burst_t      [POOL_SLOTS-1:0]                burst_q;
  logic            [POOL_SLOTS-1:0][    CPL_W-1:0] cpl_q;
  logic            [POOL_SLOTS-1:0][NUM_LINES-1:0] wait_q;
  logic                                            lock_q;
  logic            [    SLOT_W-1:0]                lock_slot_q;

  // PICKERS
  logic                                            free_valid;
  logic            [    SLOT_W-1:0]                free_slot;
  logic                                            probe_pick_valid;
  logic            [    SLOT_W-1:0]                probe_pick;
  logic                                            ready_valid;
  logic            [    SLOT_W-1:0]                ready_slot;
  logic            [    SLOT_W-1:0]                offer_slot;
  logic            [POOL_SLOTS-1:0]                flush_hit;

  always_comb begin
    free_valid       = 1'b0;
    free_slot        = '0;
    probe_pick_valid = 1'b0;
    probe_pick       = '0;
    ready_valid      = 1'b0;
    ready_slot       = '0;
    for (int i = POOL_SLOTS - 1; i >= 0; i--) begin
      flush_hit[i] = flush_valid_i && (state_q[i] != PS_FREE) && (burst_q[i].ctx == flush_ctx_i);
      if (state_q[i] == PS_FREE) begin
        free_valid = 1'b1;
        free_slot  = SLOT_W'(i);
      end
      // A burst is probed only once its context has no committed store still moving into lines.
      if (state_q[i] == PS_NEW && !merge_busy_i[burst_q[i].ctx] && !flush_hit[i]) begin
        probe_pick_valid = 1'b1;
        probe_pick       = SLOT_W'(i);
      end
      if (state_q[i] == PS_READY) begin
        ready_valid = 1'b1;
        ready_slot  = SLOT_W'(i);
      end
    end
  end

  assign push_ready_o     = free_valid;

  assign probe_valid_o    = probe_pick_valid;
  assign probe_ctx_o      = burst_q[probe_pick].ctx;
  assign probe_addr_o     = burst_q[probe_pick].addr;
  assign probe_beats_m1_o = burst_q[probe_pick].beats_m1;

  // SCHEDULER HAND-OFF
  // The offered slot is locked until it is taken, so the payload stays stable.
  assign offer_slot       = lock_q ? lock_slot_q : ready_slot;
  assign bq_o             = burst_q[offer_slot];
  // An offer stays up in the cycle of a flush of its context, and the scheduler drops a burst it
  // takes then. The slot is freed by the flush, so the offer ends in the next cycle.
  assign bq_valid_o       = lock_q || ready_valid;

  assign accept_valid_o   = bq_valid_o && bq_ready_i;
  assign accept_cpl_o     = cpl_q[offer_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: PS_FREE};
      burst_q     <= '0;
      cpl_q       <= '0;
      wait_q      <= '0;
      lock_q      <= 1'b0;
      lock_slot_q <= '0;
    end else begin
      for (int i = 0; i < POOL_SLOTS; i++) begin
        unique case (state_q[i])
          PS_PROBED: begin
            wait_q[i] <= probe_lines_i & lines_busy_i;
            if ((probe_lines_i & lines_busy_i) == '0) begin
              state_q[i] <= PS_READY;
            end else begin
              state_q[i] <= PS_WAIT;
            end
          end
          PS_WAIT: begin
            wait_q[i] <= wait_q[i] & lines_busy_i;
            if ((wait_q[i] & lines_busy_i) == '0) begin
              state_q[i] <= PS_READY;
            end
          end
          default: ;
        endcase
      end

      if (probe_pick_valid) begin
        state_q[probe_pick] <= PS_PROBED;
      end

      if (bq_valid_o && !bq_ready_i) begin
        lock_q      <= 1'b1;
        lock_slot_q <= offer_slot;
      end else begin
        lock_q <= 1'b0;
      end
      if (accept_valid_o) begin
        state_q[offer_slot] <= PS_FREE;
      end

      for (int i = 0; i < POOL_SLOTS; i++) begin
        if (flush_hit[i]) begin
          state_q[i] <= PS_FREE;
        end
      end
      if (push_valid_i && free_valid) begin
        state_q[free_slot] <= PS_NEW;
        burst_q[free_slot] <= push_i;
        cpl_q[free_slot]   <= push_cpl_i;
      end

      if (flush_hit[offer_slot]) begin
        lock_q <= 1'b0;
      end
    end
  end

  always_comb begin
    idle_o = 1'b1;
    for (int i = 0; i < POOL_SLOTS; i++) begin
      if (state_q[i] != PS_FREE) idle_o = 1'b0;
    end
  end

  // ASSERTIONS
  // The flush of the burst's context is the one case where an offer is withdrawn.
  `ELK_ASSERT(
      BqStable,
      bq_valid_o && !bq_ready_i && !(flush_valid_i && bq_o.ctx == flush_ctx_i) |=> bq_valid_o && $stable
      (bq_o))
  `ELK_ASSERT(LockIsReady, lock_q |-> state_q[lock_slot_q] == PS_READY)
  `ELK_ASSERT_KNOWN(BqValidKnown, bq_valid_o)
  `ELK_ASSERT_KNOWN(ProbeValidKnown, probe_valid_o)
  `ELK_COVER(CoverLineWait, state_q[0] == PS_WAIT)
  `ELK_COVER(CoverMergeHold, state_q[0] == PS_NEW && merge_busy_i[burst_q[0].ctx])

endmodule
