module elk_gather_fv
  import elk_pkg::*;
  import elk_mem_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               grant_req_i,
    input  logic [  CTX_W-1:0] grant_ctx_i,
    input  logic [        1:0] grant_rob_i,
    input  logic               grant_committed_i,
    input  logic [CLASS_W-1:0] grant_cls_i,
    input  logic [ PREG_W-1:0] grant_preg_i,
    input  logic [  GRP_W-1:0] grant_group_i,
    input  logic [ BEAT_W-1:0] grant_beats_m1_i,
    input  logic               r_req_i,
    input  logic [  TAG_W-1:0] r_tag_i,
    input  logic               r_err_i,
    input  logic               dw_valid_i,
    input  logic [  CTX_W-1:0] dw_ctx_i,
    input  logic [ PREG_W-1:0] dw_preg_i,
    input  logic               cmt_valid_i,
    input  logic [  CTX_W-1:0] cmt_ctx_i,
    input  logic [        1:0] cmt_rob_i,
    input  logic               flush_valid_i,
    input  logic [  CTX_W-1:0] flush_ctx_i,
    output logic               grant_valid_o,
    output logic               vrf_wr_valid_o
);

  localparam int unsigned BC_W = BEAT_W + 1;

`ifdef FORMAL
  // RESET
  // Reset is held in the first cycle of every trace and never again.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end
`endif

  // GRANTS
  // The scheduler takes the offered tag whenever a tag is offered.
  logic                   tag_avail;
  logic       [TAG_W-1:0] tag_free_id;
  logic                   grant_valid;
  elk_grant_t             grant;

  assign grant_valid = grant_req_i && tag_avail;

  always_comb begin
    grant                 = '0;
    grant.tag             = tag_free_id;
    grant.burst.ctx       = grant_ctx_i;
    grant.burst.rob       = ROB_W'(grant_rob_i);
    grant.burst.committed = grant_committed_i;
    grant.burst.cls       = grant_cls_i;
    grant.burst.preg      = grant_preg_i;
    grant.burst.group     = grant_group_i;
    grant.burst.beats_m1  = grant_beats_m1_i;
  end

  // MEMORY
  // Memory answers any granted tag in any order, the beats of one tag in order.
  logic [NUM_TAGS-1:0][BC_W-1:0] mem_owed_q;
  logic                          rvalid;
  logic                          rready;
  logic                          rlast;

  assign rvalid = r_req_i && (mem_owed_q[r_tag_i] != '0);
  assign rlast  = (mem_owed_q[r_tag_i] == BC_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_owed_q <= '0;
    end else begin
      if (rvalid && rready) begin
        mem_owed_q[r_tag_i] <= mem_owed_q[r_tag_i] - BC_W'(1);
      end
      if (grant_valid) begin
        mem_owed_q[grant.tag] <= BC_W'(grant.burst.beats_m1) + BC_W'(1);
      end
    end
  end

  // ZERO AND SCALE WRITES
  elk_vrf_wr_t dw;

  always_comb begin
    dw      = '0;
    dw.preg = dw_preg_i;
  end

  // READ TAGS
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_ret_valid;
  logic [CLASS_W-1:0] slot_ret_class;
  logic beat_ret_valid;
  logic [CLASS_W-1:0] beat_ret_class;
  logic dw_ready;
  elk_vrf_wr_t vrf_wr;
  logic rd_err_valid;
  logic [CTX_W-1:0] rd_err_ctx;
  logic [ADDR_W-1:0] rd_err_info;
  logic tags_idle;
  logic [TAG_W:0] tags_used;
  logic [NUM_CTX-1:0] reads_busy;
  logic [NUM_CTX-1:0][NUM_GENS-1:0] gen_busy;
  logic [NUM_PREGS-1:0] preg_pending;  // read by the bound checks through the hierarchy
  /* verilator lint_on UNUSEDSIGNAL */
  logic free_valid;
  logic [PREG_W-1:0] free_preg;

  elk_gather_tags u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_valid_i   (grant_valid),
      .grant_i         (grant),
      .tag_avail_o     (tag_avail),
      .tag_free_id_o   (tag_free_id),
      .slot_ret_valid_o(slot_ret_valid),
      .slot_ret_class_o(slot_ret_class),
      .beat_ret_valid_o(beat_ret_valid),
      .beat_ret_class_o(beat_ret_class),
      .rvalid_i        (rvalid),
      .rid_i           (AXI_ID_W'(r_tag_i)),
      .rdata_i         ('0),
      .rresp_i         ({r_err_i, 1'b0}),
      .rlast_i         (rlast),
      .rready_o        (rready),
      .dw_valid_i      (dw_valid_i),
      .dw_ctx_i        (dw_ctx_i),
      .dw_i            (dw),
      .dw_ready_o      (dw_ready),
      .vrf_wr_valid_o  (vrf_wr_valid_o),
      .vrf_wr_o        (vrf_wr),
      .free_valid_o    (free_valid),
      .free_preg_o     (free_preg),
      .rd_err_valid_o  (rd_err_valid),
      .rd_err_ctx_o    (rd_err_ctx),
      .rd_err_info_o   (rd_err_info),
      .cmt_valid_i     (cmt_valid_i),
      .cmt_ctx_i       (cmt_ctx_i),
      .cmt_rob_i       (ROB_W'(cmt_rob_i)),
      .flush_valid_i   (flush_valid_i),
      .flush_ctx_i     (flush_ctx_i),
      .cnt_tags_used_o (tags_used),
      .idle_o          (tags_idle)
  );

  // REGISTER COUNTS
  // Only grants and releases reach the counts, each grant accepted in its own cycle, so the
  // pending bit of a register is exactly its bursts holding a tag.
  elk_gather_preg u_preg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_valid_i   (1'b0),
      .init_mask_i    ('0),
      .init_preg_i    ('0),
      .init_ctx_i     ('0),
      .init_rob_i     ('0),
      .gen_i          ('0),
      .accept_valid_i (grant_valid),
      .accept_preg_i  (grant.burst.preg),
      .grant_valid_i  (grant_valid),
      .grant_preg_i   (grant.burst.preg),
      .free_valid_i   (free_valid),
      .free_preg_i    (free_preg),
      .cmt_valid_i    (cmt_valid_i),
      .cmt_ctx_i      (cmt_ctx_i),
      .cmt_rob_i      (ROB_W'(cmt_rob_i)),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .preg_pending_o (preg_pending),
      .reads_busy_o   (reads_busy),
      .gen_busy_o     (gen_busy)
  );

  assign grant_valid_o = grant_valid;

  // ENVIRONMENT AGAINST THE UNIT
  // Memory owes the beats that the tag has not received, less a beat held in the R register, and
  // each register counts the busy tags that write it.
  logic env_sane;

  always_comb begin
    env_sane = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      env_sane &= mem_owed_q[t] + BC_W'(u_tags.beat_q && u_tags.rtag == TAG_W'(t)) ==
                  (u_tags.busy_q[t] ? u_tags.beats_q[t] - u_tags.rcv_q[t] : '0);
    end
    for (int unsigned p = 0; p < NUM_PREGS; p++) begin
      logic [2:0] holders;
      holders = '0;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        holders += 3'(u_tags.busy_q[t] && u_tags.preg_q[t] == PREG_W'(p));
      end
      env_sane &= (u_preg.queued_q[p] == '0) && (u_preg.flight_q[p] == holders);
    end
  end

`ifdef FORMAL
  environment_matches :
  assert property (@(posedge clk_i) !rst_ni || env_sane);
`else
  int unsigned failures = 0;

  environment_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_sane)
  else begin
    failures++;
    $error("environment_matches");
  end
`endif

endmodule

bind elk_gather_tags elk_gather_tag_props #(
    .BC_W(BC_W)
) u_tag_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_valid_i (grant_valid_i),
    .grant_i       (grant_i),
    .beat_in_i     (beat_in),
    .rtag_i        (rtag),
    .rrob_we_i     (beat_in && !discard_now[rtag]),
    .busy_i        (busy_q),
    .discard_i     (discard_q),
    .beats_i       (beats_q),
    .rcv_i         (rcv_q),
    .iss_i         (iss_q),
    .out_i         (out_q),
    .preg_i        (preg_q),
    .release_i     (rel_found),
    .release_tag_i (rel_tag),
    .take_drain_i  (take_drain),
    .drain_tag_i   (drain_tag),
    .sa_valid_i    (sa_valid_q),
    .sa_drain_i    (sa_drain_q),
    .sa_tag_i      (sa_tag_q),
    .sa_preg_i     (sa_wr_q.preg),
    .sb_valid_i    (sb_valid_q),
    .sb_drain_i    (sb_drain_q),
    .sb_tag_i      (sb_tag_q),
    .sb_preg_i     (sb_wr_q.preg),
    .sc_valid_i    (sc_valid_q),
    .sc_drain_i    (sc_drain_q),
    .sc_preg_i     (sc_wr_q.preg),
    .vrf_wr_valid_i(vrf_wr_valid_o),
    .pending_i     (u_preg.preg_pending_o)
);
