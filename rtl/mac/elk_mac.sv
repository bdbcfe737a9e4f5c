// MAC array fed by one KV element group a cycle.
module elk_mac
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  logic                   mi_valid_i,
    input  elk_uop_t               mi_i,
    output logic     [NUM_CTX-1:0] mi_credit_o,

    // WRITTEN BITS
    input logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_i,
    input logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid_i,
    input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done_i,

    // KV READ PORT
    output logic                        kv_valid_o,
    output elk_vrf_addr_t               kv_addr_o,
    input  logic                        kv_gnt_i,
    input  logic                        kv_rvalid_i,
    input  logic          [GROUP_W-1:0] kv_rdata_i,

    // AUXILIARY READ PORT
    output logic                        aux_valid_o,
    output elk_vrf_addr_t               aux_addr_o,
    input  logic                        aux_gnt_i,
    input  logic                        aux_rvalid_i,
    input  logic          [GROUP_W-1:0] aux_rdata_i,

    // WRITE PORT
    output logic         wr_valid_o,
    output elk_vrf_ewr_t wr_o,
    input  logic         wr_ready_i,

    // COMPLETION, FLUSH AND EPOCHS
    output logic                                cpl_valid_o,
    output elk_cpl_t                            cpl_o,
    input  logic                                flush_valid_i,
    input  logic     [  CTX_W-1:0]              flush_ctx_i,
    input  logic     [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,

    // LANE CLOCKS
    output logic [NUM_LANE_GROUPS-1:0] lane_grp_req_o,
    input  logic [NUM_LANE_GROUPS-1:0] lane_grp_en_i,

    // COUNTERS
    output logic [$clog2(NUM_LANES*32+1)-1:0] cnt_macs_o,
    output logic                              cnt_busy_o,
    output logic                              cnt_wait_o,
    output logic                              cnt_kv_conflict_o
);

  `include "elk_assert.svh"

  localparam int unsigned RD_CREDITS = 8;
  localparam int unsigned LC_CREDITS = 4;

  // CONTROL
  mac_slot_t                        issue_slot;
  logic      [QHEADS-1:0][    15:0] issue_prob;
  logic      [      15:0]           issue_pscale;
  logic      [QHEADS-1:0][RK_W-1:0] issue_rk;
  logic                             ctrl_busy;
  logic                             ctrl_wait;
  logic                             out_busy;
  logic                             lanes_on;
  logic                             sbuf_free;
  logic      [SBUF_W-1:0]           sbuf_idx;
  logic                             sbuf_alloc;
  mac_slot_t                        sbuf_slot;
  logic      [   TOK_W:0]           sbuf_ntok;
  logic                             rd_ret;
  logic                             lc_ret;

  assign lanes_on = &lane_grp_en_i;

  elk_mac_ctrl #(
      .RD_CREDITS(RD_CREDITS),
      .LC_CREDITS(LC_CREDITS)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mi_valid_i     (mi_valid_i),
      .mi_i           (mi_i),
      .mi_credit_o    (mi_credit_o),
      .written_i      (written_i),
      .wr_done_valid_i(wr_done_valid_i),
      .wr_done_i      (wr_done_i),
      .aux_valid_o    (aux_valid_o),
      .aux_addr_o     (aux_addr_o),
      .aux_gnt_i      (aux_gnt_i),
      .aux_rvalid_i   (aux_rvalid_i),
      .aux_rdata_i    (aux_rdata_i),
      .kv_valid_o     (kv_valid_o),
      .kv_addr_o      (kv_addr_o),
      .kv_gnt_i       (kv_gnt_i),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .epoch_i        (epoch_i),
      .lanes_on_i     (lanes_on),
      .sbuf_free_i    (sbuf_free),
      .sbuf_idx_i     (sbuf_idx),
      .sbuf_alloc_o   (sbuf_alloc),
      .sbuf_slot_o    (sbuf_slot),
      .sbuf_ntok_o    (sbuf_ntok),
      .rd_ret_i       (rd_ret),
      .lc_ret_i       (lc_ret),
      .slot_o         (issue_slot),
      .prob_o         (issue_prob),
      .pscale_o       (issue_pscale),
      .rk_o           (issue_rk),
      .busy_o         (ctrl_busy),
      .wait_o         (ctrl_wait)
  );

  // SIDEBAND PIPELINE
  // Every slot keeps its place until the end, so that credits come back. A flush only clears live.
  mac_slot_t [NUM_STAGES:1] slot_q;
  mac_slot_t                issue_live;

  function automatic mac_slot_t kill(input mac_slot_t s, input logic flush,
                                     input logic [CTX_W-1:0] ctx);
    mac_slot_t r;
    r = s;
    if (flush && s.ctx == ctx) begin
      r.live = 1'b0;
    end
    return r;
  endfunction

  assign issue_live = kill(issue_slot, flush_valid_i, flush_ctx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q[1] <= issue_live;
      for (int s = 2; s <= NUM_STAGES; s++) begin
        slot_q[s] <= kill(slot_q[s-1], flush_valid_i, flush_ctx_i);
      end
    end
  end

  // Operands ride beside the slots: probabilities to the multiply, exponents to the accumulate.
  logic [    QHEADS-1:0][      15:0]           prob1_q;
  logic [          15:0]                       pscale1_q;
  logic [ST_MUL:ST_DATA][QHEADS-1:0][    31:0] prob32_q;
  logic [    ST_ALIGN:1][QHEADS-1:0][RK_W-1:0] rk_q;

  always_ff @(posedge clk_i) begin
    prob1_q   <= issue_prob;
    pscale1_q <= issue_pscale;
    for (int h = 0; h < QHEADS; h++) begin
      prob32_q[ST_DATA][h] <= (slot_q[1].fmt == KV_INT8) ?
          fp32_mul_bf16({prob1_q[h], 16'd0}, pscale1_q) : {prob1_q[h], 16'd0};
    end
    for (int s = ST_DATA + 1; s <= ST_MUL; s++) begin
      prob32_q[s] <= prob32_q[s-1];
    end
    rk_q[1] <= issue_rk;
    for (int s = 2; s <= ST_ALIGN; s++) begin
      rk_q[s] <= rk_q[s-1];
    end
  end

  // ELEMENT UNPACK
  logic [NUM_LANES-1:0][LANE_ELEMS-1:0][15:0] elem;
  logic [NUM_LANES-1:0][LANE_ELEMS-1:0]       mask;

  elk_mac_unpack u_unpack (
      .data_i(kv_rdata_i),
      .slot_i(slot_q[ST_DATA]),
      .elem_o(elem),
      .mask_o(mask)
  );

  // LANES
  logic [NUM_LANE_GROUPS-1:0]                                       lane_clk;
  logic [      NUM_LANES-1:0][    QHEADS-1:0][LANE_ELEMS-1:0][31:0] prod;
  logic [      NUM_LANES-1:0][    QHEADS-1:0][       X_W-1:0]       xmax;
  logic [      NUM_LANES-1:0][    QHEADS-1:0]                       nz;
  logic [      NUM_LANES-1:0][    QHEADS-1:0]                       spec;
  logic [      NUM_LANES-1:0][LANE_ELEMS-1:0][          31:0]       rd_word;

  for (genvar g = 0; g < NUM_LANE_GROUPS; g++) begin : g_lane_grp
    elk_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (lane_grp_en_i[g]),
        .test_en_i(1'b0),
        .clk_o    (lane_clk[g])
    );
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    elk_mac_lane u_lane (
        .clk_i       (lane_clk[l/LANES_PER_GROUP]),
        .rst_ni      (rst_ni),
        .elem_i      (elem[l]),
        .mask_i      (mask[l]),
        .data_slot_i (slot_q[ST_DATA]),
        .mul_slot_i  (slot_q[ST_MUL]),
        .prod_slot_i (slot_q[ST_PROD]),
        .align_slot_i(slot_q[ST_ALIGN]),
        .acc_slot_i  (slot_q[ST_ACC]),
        .prob_i      (prob32_q[ST_MUL]),
        .rk_i        (rk_q[ST_ALIGN]),
        .prod_o      (prod[l]),
        .xmax_o      (xmax[l]),
        .nz_o        (nz[l]),
        .spec_o      (spec[l]),
        .rd_o        (rd_word[l])
    );
  end

  // QK REDUCTION, ONE TREE A HEAD
  logic [QHEADS-1:0][31:0] gsum;

  for (genvar h = 0; h < QHEADS; h++) begin : g_head
    logic [NUM_LANES-1:0][LANE_ELEMS-1:0][31:0] head_rec;
    logic [NUM_LANES-1:0][       X_W-1:0]       head_xmax;
    logic [NUM_LANES-1:0]                       head_nz;
    logic [NUM_LANES-1:0]                       head_spec;

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_tap
      assign head_rec[l]  = prod[l][h];
      assign head_xmax[l] = xmax[l][h];
      assign head_nz[l]   = nz[l][h];
      assign head_spec[l] = spec[l][h];
    end

    elk_mac_reduce u_reduce (
        .clk_i (clk_i),
        .rec_i (head_rec),
        .xmax_i(head_xmax),
        .nz_i  (head_nz),
        .spec_i(head_spec),
        .sum_o (gsum[h])
    );
  end

  // SCORES
  // The tree of token sums takes the slot of each level's input, two stages apart.
  mac_slot_t    [TREE_LEVELS:0] tree_slot;
  logic                         score_valid;
  elk_vrf_ewr_t                 score_wr;
  logic         [    ROB_W-1:0] score_rob;
  logic                         score_last;
  logic                         score_ready;

  for (genvar k = 0; k <= TREE_LEVELS; k++) begin : g_tree_slot
    assign tree_slot[k] = slot_q[ST_GSUM+2*k];
  end

  elk_mac_score u_score (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gsum_i       (gsum),
      .tree_slot_i  (tree_slot),
      .free_o       (sbuf_free),
      .free_idx_o   (sbuf_idx),
      .alloc_i      (sbuf_alloc),
      .alloc_slot_i (sbuf_slot),
      .alloc_ntok_i (sbuf_ntok),
      .wreq_valid_o (score_valid),
      .wreq_o       (score_wr),
      .wreq_rob_o   (score_rob),
      .wreq_last_o  (score_last),
      .wreq_ready_i (score_ready),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i)
  );

  // WRITES AND COMPLETIONS
  elk_mac_out #(
      .RD_DEPTH(RD_CREDITS),
      .LC_DEPTH(LC_CREDITS)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_i         (rd_word),
      .rd_slot_i    (slot_q[ST_RD]),
      .lc_slot_i    (slot_q[ST_ALIGN]),
      .score_valid_i(score_valid),
      .score_i      (score_wr),
      .score_rob_i  (score_rob),
      .score_last_i (score_last),
      .score_ready_o(score_ready),
      .wr_valid_o   (wr_valid_o),
      .wr_o         (wr_o),
      .wr_ready_i   (wr_ready_i),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_o        (cpl_o),
      .rd_ret_o     (rd_ret),
      .lc_ret_o     (lc_ret),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .epoch_i      (epoch_i),
      .busy_o       (out_busy)
  );

  // LANE-GROUP REQUESTS
  // Every instruction uses every lane, so all groups are requested while anything is queued or
  // still in the lane stages.
  logic lanes_busy;

  always_comb begin
    lanes_busy = 1'b0;
    for (int s = 1; s <= ST_RD; s++) begin
      lanes_busy = lanes_busy | slot_q[s].valid;
    end
  end

  assign lane_grp_req_o = {NUM_LANE_GROUPS{mi_valid_i || ctrl_busy || lanes_busy}};

  // MAC COUNT
  assign cnt_macs_o = (slot_q[ST_MUL].valid && slot_q[ST_MUL].live &&
                       (slot_q[ST_MUL].kind == SLOT_QK || slot_q[ST_MUL].kind == SLOT_PV)) ?
      ((slot_q[ST_MUL].fmt == KV_BF16) ? $bits(
      cnt_macs_o
  )'(NUM_LANES * 2 * QHEADS) : $bits(
      cnt_macs_o
  )'(NUM_LANES * 4 * QHEADS)) : '0;

  // EVENT COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_busy_o        <= 1'b0;
      cnt_wait_o        <= 1'b0;
      cnt_kv_conflict_o <= 1'b0;
    end else begin
      cnt_busy_o        <= issue_slot.valid;
      cnt_wait_o        <= ctrl_wait;
      cnt_kv_conflict_o <= kv_valid_o && !kv_gnt_i;
    end
  end

  // ASSERTIONS
  logic kv_slot;
  logic lanes_in_use;

  assign kv_slot = slot_q[ST_DATA].valid && slot_q[ST_DATA].read;

  always_comb begin
    lanes_in_use = 1'b0;
    for (int s = ST_DATA; s <= ST_RD; s++) begin
      lanes_in_use = lanes_in_use | slot_q[s].valid;
    end
  end

  `ELK_ASSERT(KvIssue, kv_valid_o && kv_gnt_i |-> issue_slot.valid && issue_slot.read)
  `ELK_ASSERT(KvReturn, kv_rvalid_i == kv_slot)
  `ELK_ASSERT(
      KvSlotKind,
      issue_slot.valid && issue_slot.live && issue_slot.kind inside {SLOT_QK, SLOT_PV, SLOT_QLOAD} |-> issue_slot.read)
  `ELK_ASSERT(LaneEnable, lanes_in_use |-> lanes_on)
  `ELK_ASSERT(IssueEnable, issue_slot.valid |-> lanes_on)
  `ELK_ASSERT(RequestBeforeUse, lanes_on && issue_slot.valid |-> $past(&lane_grp_req_o))
  `ELK_ASSERT(NoWriteIdle, wr_valid_o |-> out_busy)
  `ELK_ASSERT_KNOWN(CplKnown, cpl_valid_o)
  `ELK_ASSERT_KNOWN(KvValidKnown, kv_valid_o)
  `ELK_ASSERT_KNOWN(CreditKnown, mi_credit_o)
  `ELK_COVER(
      CoverBackToBack,
      slot_q[1].valid && slot_q[1].read && issue_slot.valid && issue_slot.read && slot_q[1].ctx != issue_slot.ctx)

endmodule
