// Power controller for lane clock enables, retention and the Q-channel.
module elk_power
  import elk_pkg::*;
#(
    parameter int unsigned DRAIN_LIMIT = 48,  // cycles the store side may take before a denial
    parameter int unsigned DRAIN_MIN   = 4    // cycles of quiescence before the idle check counts
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    input elk_idle_t idle_i,
    input logic      cmd_valid_i,
    input logic      psel_i,
    input logic      cmt_valid_i,

    input  logic [NUM_LANE_GROUPS-1:0] lane_grp_req_i,
    output logic [NUM_LANE_GROUPS-1:0] lane_grp_en_o,

    input  logic [         31:0] ret_idle_i,
    input  logic [         15:0] ret_wake_i,
    output logic [NUM_BANKS-1:0] ret_req_o,
    output logic                 issue_hold_o,
    output logic                 quiesce_o
);

  `include "elk_assert.svh"

  localparam int unsigned DRAIN_W = $clog2(DRAIN_LIMIT + 1);

  // Q-channel device states, local to this controller
  typedef enum logic [1:0] {
    Q_RUN,
    Q_DRAIN,    // quiescing, waiting for the store side
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  // IDLE STATE
  logic core_idle;
  logic block_idle;
  logic activity;

  assign core_idle  = idle_i.cmdq_empty && idle_i.rob_empty && idle_i.iq_empty && idle_i.reads_idle;
  assign block_idle = core_idle && idle_i.stores_idle;
  assign activity   = !block_idle || cmd_valid_i || psel_i || cmt_valid_i;

  // Q-CHANNEL REQUEST
  logic qreq_sync;  // low while the controller requests quiescence

  elk_sync #(
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreq_sync)
  );

  // Q-CHANNEL STATE
  q_state_e               state_q;
  q_state_e               state_d;
  logic     [DRAIN_W-1:0] drain_cnt_q;
  logic     [DRAIN_W-1:0] drain_cnt_d;

  always_comb begin
    state_d     = state_q;
    drain_cnt_d = '0;
    unique case (state_q)
      Q_RUN: begin
        if (!qreq_sync) begin
          state_d = (core_idle && !cmd_valid_i && !psel_i) ? Q_DRAIN : Q_DENIED;
        end
      end
      Q_DRAIN: begin
        drain_cnt_d = drain_cnt_q + DRAIN_W'(1);
        // A command accepted just before quiesce took effect shows up as a busy queue. An APB
        // transfer that starts here waits with PREADY low until the deny.
        if (!core_idle || psel_i) begin
          state_d = Q_DENIED;
        end else if (idle_i.stores_idle && drain_cnt_q >= DRAIN_W'(DRAIN_MIN)) begin
          state_d = Q_STOPPED;
        end else if (drain_cnt_q == DRAIN_W'(DRAIN_LIMIT)) begin
          state_d = Q_DENIED;
        end
      end
      Q_STOPPED: begin
        if (qreq_sync) begin
          state_d = Q_RUN;
        end
      end
      Q_DENIED: begin
        if (qreq_sync) begin
          state_d = Q_RUN;
        end
      end
      default: state_d = Q_RUN;
    endcase
  end

  // QACCEPTn and QDENY have flops of their own, loaded from the next state, because the power
  // controller samples them on its own clock and a decode of two state bits can glitch.
  logic qacceptn_q;
  logic qdeny_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= Q_RUN;
      drain_cnt_q <= '0;
      qacceptn_q  <= 1'b1;
      qdeny_q     <= 1'b0;
    end else begin
      state_q     <= state_d;
      drain_cnt_q <= drain_cnt_d;
      qacceptn_q  <= state_d != Q_STOPPED;
      qdeny_q     <= state_d == Q_DENIED;
    end
  end

  // IDLE RETENTION
  logic [31:0] idle_cnt_q;
  logic [31:0] idle_cnt_d;
  logic        idle_ret_d;
  logic        ret_q;
  logic        active_q;

  always_comb begin
    idle_cnt_d = idle_cnt_q;
    if (activity) begin
      idle_cnt_d = '0;
    end else if (idle_cnt_q != '1) begin
      idle_cnt_d = idle_cnt_q + 32'd1;
    end
  end

  assign idle_ret_d = !activity && ret_idle_i != '0 && idle_cnt_d >= ret_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cnt_q <= '0;
      ret_q      <= 1'b0;
      active_q   <= 1'b0;
    end else begin
      idle_cnt_q <= idle_cnt_d;
      ret_q      <= idle_ret_d || state_d == Q_STOPPED;
      active_q   <= !block_idle || cmd_valid_i || psel_i;
    end
  end

  // WAKE-UP HOLD
  // Issue and scheduler grants stay held for ret_wake_i cycles after ret_req_o falls, because
  // the banks are not readable until they have woken.
  logic [15:0] wake_cnt_q;
  logic        ret_fall;

  assign ret_fall = ret_q && !(idle_ret_d || state_d == Q_STOPPED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_cnt_q <= '0;
    end else if (ret_fall) begin
      wake_cnt_q <= ret_wake_i;
    end else if (wake_cnt_q != '0) begin
      wake_cnt_q <= wake_cnt_q - 16'd1;
    end
  end

  // LANE-GROUP ENABLES
  logic [NUM_LANE_GROUPS-1:0] lane_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_en_q <= '0;
    end else begin
      lane_en_q <= ret_q ? '0 : lane_grp_req_i;
    end
  end

  // OUTPUTS
  assign lane_grp_en_o = lane_en_q;
  assign ret_req_o     = {NUM_BANKS{ret_q}};
  assign qacceptn_o    = qacceptn_q;
  assign qdeny_o       = qdeny_q;
  assign issue_hold_o  = ret_q || wake_cnt_q != '0;
  // Command valid and PSEL reach qactive_o without a clock edge, so an offer to a stopped
  // block asks for the clock. These are the only port-to-port paths of the block.
  assign qactive_o     = rst_ni && (active_q || cmd_valid_i || psel_i);
  assign quiesce_o     = state_q == Q_DRAIN || state_q == Q_STOPPED;

  // ASSERTIONS
  // Checks that look one cycle back start one cycle after reset, because the cycle before
  // holds reset values.
  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  `ELK_ASSERT_KNOWN(a_qreqn_known, qreq_sync)
  `ELK_ASSERT_KNOWN(a_idle_known, idle_i)
  `ELK_ASSERT(a_accept_deny_exclusive, !(!qacceptn_o && qdeny_o))
  `ELK_ASSERT(a_outputs_follow_state,
              qacceptn_o == (state_q != Q_STOPPED) && qdeny_o == (state_q == Q_DENIED))
  `ELK_ASSERT(a_accept_fall_legal, check_q && $fell(qacceptn_o) |-> !$past(qreq_sync) && !$past
                                   (qdeny_o))
  `ELK_ASSERT(a_accept_rise_legal, check_q && $rose(qacceptn_o) |-> $past(qreq_sync))
  `ELK_ASSERT(a_deny_rise_legal, check_q && $rose(qdeny_o) |-> !$past(qreq_sync) && $past
                                 (qacceptn_o))
  `ELK_ASSERT(a_deny_fall_legal, check_q && $fell(qdeny_o) |-> $past(qreq_sync))
  // The controller holds its request until the device answers.
  `ELK_ASSERT(a_qreq_held, check_q && $rose(qreq_sync) |-> $past(!qacceptn_o || qdeny_o))
  `ELK_ASSERT(a_answer_bound, check_q && $fell(qreq_sync)
                              |-> ##[1:DRAIN_LIMIT+2] (!qacceptn_o || qdeny_o))
  `ELK_ASSERT(a_stopped_retained, !qacceptn_o |-> &ret_req_o && quiesce_o)
  `ELK_ASSERT(a_hold_while_retained, |ret_req_o |-> issue_hold_o)
  // No drain write can reach a bank in retention, because no read was outstanding.
  `ELK_ASSERT(a_ret_reads_idle, check_q && |ret_req_o |-> $past(idle_i.reads_idle))
  `ELK_ASSERT(a_hold_after_wake, check_q && $fell(ret_q) && ret_wake_i != '0 |-> issue_hold_o)
  `ELK_ASSERT(a_offer_active, check_q && (cmd_valid_i || psel_i) |-> qactive_o)
  `ELK_ASSERT(a_lane_en_follows, check_q && lane_grp_en_o != '0 |-> $past(lane_grp_req_i)
                                 == lane_grp_en_o)

  `ELK_COVER(c_accept, $fell(qacceptn_o))
  `ELK_COVER(c_deny, $rose(qdeny_o))
  `ELK_COVER(c_drain_timeout, state_q == Q_DRAIN && drain_cnt_q == DRAIN_W'(DRAIN_LIMIT))
  `ELK_COVER(c_idle_retention, ret_q && state_q == Q_RUN)
  `ELK_COVER(c_wake_hold, wake_cnt_q == 16'd1)
  `ELK_COVER(c_apb_deny, state_q == Q_DRAIN && psel_i)

endmodule
