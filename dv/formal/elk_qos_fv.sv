`ifndef ELK_FV_ALIGN
`define ELK_FV_ALIGN 0
`endif
`ifndef ELK_FV_TABLE
`define ELK_FV_TABLE 0
`endif

module elk_qos_fv
  import elk_pkg::*;
#(
    parameter int unsigned ACTIVE_CLASSES = 3,
    parameter int unsigned ALIGN_BITS = `ELK_FV_ALIGN  // nonzero: weights 1 to 128 in powers of two
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   bq_valid_i,
    input  logic [      CTX_W-1:0] bq_ctx_i,
    input  logic [            1:0] bq_rob_i,
    input  logic                   bq_committed_i,
    input  logic [    CLASS_W-1:0] bq_cls_i,        // classes past ACTIVE_CLASSES fold onto 0
    input  logic [     BEAT_W-1:0] bq_beats_m1_i,
    input  logic                   bq_mark_i,
    input  logic                   walk_valid_i,
    input  logic [     WALK_W-1:0] walk_id_i,
    input  logic                   cmt_valid_i,
    input  logic [      CTX_W-1:0] cmt_ctx_i,
    input  logic [            1:0] cmt_rob_i,
    input  logic                   cmt_gather_i,
    input  logic                   flush_valid_i,
    input  logic [      CTX_W-1:0] flush_ctx_i,
    input  logic                   tag_offer_i,
    input  logic [      TAG_W-1:0] tag_pick_i,
    input  logic                   beat_valid_i,
    input  logic [    CLASS_W-1:0] beat_class_i,
    input  logic                   slot_valid_i,
    input  logic [    CLASS_W-1:0] slot_class_i,
    input  logic                   arready_i,
    input  logic                   hold_i,
    input  logic                   table_mode_i,    // held from reset to reset
    input  logic                   reg_valid_i,
    input  logic [            1:0] reg_group_i,     // weight, quota, credit, none
    input  logic [    CLASS_W-1:0] reg_class_i,
    input  logic [           15:0] reg_wdata_i,
    output logic                   grant_valid_o,
    output logic [NUM_CLASSES-1:0] elig_o
);

  localparam logic [ADDR_W-1:0] MARK_ADDR = '1;

`ifdef FORMAL
  // RESET
  // Reset is held in the first cycle of every trace and never again.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (table_mode_i == (`ELK_FV_TABLE != 0));
  end
`endif

  // BURST OFFER
  // An offer that is not taken is held, unless its context was flushed in that cycle.
  logic       bq_valid;
  elk_burst_t bq;
  logic       bq_ready;
  elk_burst_t bq_fresh;
  logic       bq_hold_q;
  elk_burst_t bq_held_q;
  logic       mark_sent_q;

  always_comb begin
    bq_fresh           = '0;
    bq_fresh.ctx       = bq_ctx_i;
    bq_fresh.rob       = ROB_W'(bq_rob_i);
    bq_fresh.committed = bq_committed_i;
    bq_fresh.cls       = (bq_cls_i < CLASS_W'(ACTIVE_CLASSES)) ? bq_cls_i : '0;
    bq_fresh.beats_m1  = bq_beats_m1_i;
    bq_fresh.addr      = (bq_mark_i && !mark_sent_q) ? MARK_ADDR : '0;
  end

  assign bq_valid = bq_hold_q || bq_valid_i;
  assign bq       = bq_hold_q ? bq_held_q : bq_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_hold_q   <= 1'b0;
      bq_held_q   <= '0;
      mark_sent_q <= 1'b0;
    end else begin
      bq_hold_q   <= bq_valid && !bq_ready && !(flush_valid_i && bq.ctx == flush_ctx_i);
      bq_held_q   <= bq;
      mark_sent_q <= mark_sent_q || (bq_valid && bq_ready && bq.addr == MARK_ADDR);
    end
  end

  // WALK OFFER
  logic          walk_valid;
  elk_walk_req_t walk;
  logic          walk_ready;
  logic          walk_hold_q;
  elk_walk_req_t walk_held_q;

  assign walk_valid = walk_hold_q || walk_valid_i;

  always_comb begin
    walk      = '0;
    walk.walk = walk_id_i;
    if (walk_hold_q) begin
      walk = walk_held_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_hold_q <= 1'b0;
      walk_held_q <= '0;
    end else begin
      walk_hold_q <= walk_valid && !walk_ready;
      walk_held_q <= walk;
    end
  end

  // COMMITS
  elk_cmt_t cmt;

  always_comb begin
    cmt     = '0;
    cmt.ctx = cmt_ctx_i;
    cmt.rob = ROB_W'(cmt_rob_i);
    cmt.op  = cmt_gather_i ? OP_GATHER : OP_CFG_QOS;
  end

  // READ TAGS
  // Tags are counted per class, and the classes together hold at most every tag. A beat returns
  // while the class owes beats, and a tag is freed while the beats still owed fit in its other
  // tags.
  localparam int unsigned USED_W = TAG_W + 1;
  localparam int unsigned FLIGHT_W = TAG_W + BEAT_W + 1;

  logic                                       tag_avail;
  logic                                       grant_valid;
  // The tag of a grant only matters to the read-tag unit.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_grant_t                                 grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       beat_ret_valid;
  logic                                       slot_ret_valid;
  logic       [NUM_CLASSES-1:0][  USED_W-1:0] held_q;
  logic       [NUM_CLASSES-1:0][FLIGHT_W-1:0] owed_q;
  logic       [NUM_CLASSES-1:0][  USED_W-1:0] held_d;
  logic       [NUM_CLASSES-1:0][FLIGHT_W-1:0] owed_d;
  logic                                       tag_room;
  logic                                       pool_sane;
  logic       [  USED_W+2:0]                  total_held;  // wide enough for every class full

  assign tag_avail = tag_offer_i && tag_room;
  assign beat_ret_valid = beat_valid_i && (owed_q[beat_class_i] != '0);
  assign slot_ret_valid = slot_valid_i && (held_q[slot_class_i] != '0) &&
                          (FLIGHT_W'(owed_q[slot_class_i]) <=
                           FLIGHT_W'(held_q[slot_class_i] - USED_W'(1)) * FLIGHT_W'(BURST_BEATS));

  always_comb begin
    held_d    = held_q;
    owed_d    = owed_q;
    pool_sane  = 1'b1;
    total_held = '0;
    if (beat_ret_valid) begin
      owed_d[beat_class_i] -= FLIGHT_W'(1);
    end
    if (slot_ret_valid) begin
      held_d[slot_class_i] -= USED_W'(1);
    end
    if (grant_valid) begin
      held_d[grant.burst.cls] += USED_W'(1);
      owed_d[grant.burst.cls] += FLIGHT_W'(grant.burst.beats_m1) + FLIGHT_W'(1);
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      total_held += (USED_W + 3)'(held_q[c]);
      pool_sane &= (held_q[c] <= USED_W'(NUM_TAGS)) &&
                   (owed_q[c] <= FLIGHT_W'(held_q[c]) * FLIGHT_W'(BURST_BEATS));
    end
    tag_room = total_held < (USED_W + 3)'(NUM_TAGS);
    pool_sane &= (total_held <= (USED_W + 3)'(NUM_TAGS)) &&
                 ((USED_W + 3)'(u_qos.tags_held_q) == total_held);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owed_q <= '0;
    end else begin
      held_q <= held_d;
      owed_q <= owed_d;
    end
  end

  // REGISTER WRITES
  // In WFQ mode the mode and tables are never written, and a weight only while its class is not
  // eligible. In table mode the mode is set in the first cycle after reset, and the fourth group
  // writes the first entries of either table or the high-priority limit.
  localparam int unsigned TABLE_WRITTEN = 4;  // entries of each table the environment writes

  elk_reg_req_t reg_req;
  logic         weight_ok;
  logic         table_q;

  assign weight_ok = !elig_o[reg_class_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= 1'b0;
    end else begin
      table_q <= table_mode_i;
    end
  end

  always_comb begin
    reg_req       = '0;
    reg_req.valid = reg_valid_i && (reg_group_i != 2'd3) && (reg_group_i != 2'd0 || weight_ok);
    reg_req.write = 1'b1;
    reg_req.addr  = {5'h0, reg_group_i, reg_class_i, 2'b00};
    reg_req.wdata = 32'(reg_wdata_i);
    if (ALIGN_BITS != 0 && reg_group_i == 2'd0) begin
      reg_req.wdata = 32'(1) << reg_wdata_i[2:0];
    end
    if (table_mode_i) begin
      reg_req.valid = reg_valid_i;
      if (!table_q) begin
        reg_req.valid = 1'b1;
        reg_req.addr  = QOS_MODE;
        reg_req.wdata = 32'd1;
      end else if (reg_group_i == 2'd3 && reg_class_i[2]) begin
        reg_req.addr  = QOS_HP_LIMIT;
        reg_req.wdata = 32'(reg_wdata_i[7:0]);
      end else if (reg_group_i == 2'd3) begin
        reg_req.addr = (reg_wdata_i[15] ? QOS_HIGH_TBL : QOS_LOW_TBL) +
                       REG_ADDR_W'({reg_wdata_i[9:8], 2'b00});
        reg_req.wdata = {
          16'h0,
          6'h0,
          reg_wdata_i[13:12],
          5'h0,
          (reg_wdata_i[2:0] < CLASS_W'(ACTIVE_CLASSES)) ? reg_wdata_i[2:0] : 3'd0
        };
      end
    end
  end

  // SCHEDULER
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     arvalid;
  logic [   AXI_ID_W-1:0]                   arid;
  logic [     ADDR_W-1:0]                   araddr;
  logic [            7:0]                   arlen;
  logic [            2:0]                   arsize;
  logic [            1:0]                   arburst;
  logic                                     arlock;
  logic [            3:0]                   arcache;
  logic [            2:0]                   arprot;
  logic [            3:0]                   arqos;
  logic [           31:0]                   reg_rdata;
  logic [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free;
  logic                                     idle;
  /* verilator lint_on UNUSEDSIGNAL */

  elk_qos u_qos (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bq_valid_i      (bq_valid),
      .bq_i            (bq),
      .bq_ready_o      (bq_ready),
      .walk_valid_i    (walk_valid),
      .walk_i          (walk),
      .walk_ready_o    (walk_ready),
      .cr_valid_i      (1'b0),
      .cr_i            ('0),
      .cr_ready_o      (),
      .cmt_valid_i     (cmt_valid_i),
      .cmt_i           (cmt),
      .flush_valid_i   (flush_valid_i),
      .flush_ctx_i     (flush_ctx_i),
      .tag_avail_i     (tag_avail),
      .tag_free_id_i   (tag_pick_i),
      .grant_valid_o   (grant_valid),
      .grant_o         (grant),
      .slot_ret_valid_i(slot_ret_valid),
      .slot_ret_class_i(slot_class_i),
      .beat_ret_valid_i(beat_ret_valid),
      .beat_ret_class_i(beat_class_i),
      .arvalid_o       (arvalid),
      .arready_i       (arready_i),
      .arid_o          (arid),
      .araddr_o        (araddr),
      .arlen_o         (arlen),
      .arsize_o        (arsize),
      .arburst_o       (arburst),
      .arlock_o        (arlock),
      .arcache_o       (arcache),
      .arprot_o        (arprot),
      .arqos_o         (arqos),
      .reg_req_i       (reg_req),
      .reg_rdata_o     (reg_rdata),
      .hold_i          (hold_i),
      .class_free_o    (class_free),
      .idle_o          (idle)
  );

  assign grant_valid_o = grant_valid;
  assign elig_o        = u_qos.elig_kept;

  // POOL AGAINST THE SCHEDULER'S COUNTERS
  // Classes that are never offered a burst keep empty queues, which leaves only the active
  // classes to the finish-tag arithmetic of the proofs.
  logic [NUM_CLASSES-1:0] class_quiet;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_quiet
    if (c < ACTIVE_CLASSES) begin : g_active
      assign class_quiet[c] = !bq_hold_q || (bq_held_q.cls < CLASS_W'(ACTIVE_CLASSES));
    end else begin : g_idle
      assign class_quiet[c] = (u_qos.g_queue[c].u_queue.count_q == '0) &&
                              (u_qos.g_queue[c].u_queue.live_q == '0);
    end
  end

`ifdef FORMAL
  idle_classes_empty :
  assert property (@(posedge clk_i) !rst_ni || (&class_quiet));

  mode_as_chosen :
  assert property (@(posedge clk_i) !rst_ni || table_mode_i ||
                   (!u_qos.mode_q && !u_qos.pick_table_q));

  pool_matches :
  assert property (@(posedge clk_i) !rst_ni ||
                   (pool_sane &&
                    u_qos.used_q == held_q && u_qos.flight_q == owed_q));
`else
  int unsigned failures = 0;

  idle_classes_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &class_quiet)
  else begin
    failures++;
    $error("idle_classes_empty");
  end
  pool_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_sane && u_qos.used_q == held_q && u_qos.flight_q == owed_q)
  else begin
    failures++;
    $error("pool_matches");
  end
  mode_as_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   table_mode_i || (!u_qos.mode_q && !u_qos.pick_table_q))
  else begin
    failures++;
    $error("mode_as_chosen");
  end
`endif

endmodule

bind elk_qos elk_qos_props #(
    .STRIDE_W   (STRIDE_W),
    .VTAG_W     (VTAG_W),
    .USED_W     (USED_W),
    .FLIGHT_W   (FLIGHT_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ALIGN_BITS (`ELK_FV_ALIGN),
    .MARK_ADDR  ('1)
) u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .bq_valid_i      (bq_valid_i),
    .bq_ready_i      (bq_ready_o),
    .bq_i            (bq_i),
    .grant_valid_i   (grant_valid_o),
    .grant_i         (grant_o),
    .slot_ret_valid_i(slot_ret_valid_i),
    .slot_ret_class_i(slot_ret_class_i),
    .beat_ret_valid_i(beat_ret_valid_i),
    .beat_ret_class_i(beat_ret_class_i),
    .reg_req_i       (reg_req_i),
    .mode_i          (mode_q),
    .hold_i          (hold_i),
    .head_live_i     (head_live),
    .head_valid_i    (head_valid),
    .head_i          (head),
    .next_live_i     (next_live),
    .next_i          (next),
    .elig_i          (elig_kept),
    .contend_i       (contend),
    .weighted_i      (weighted_q),
    .pick_i          (pick_fire),
    .pick_sel_i      (sel),
    .pick_pending_i  (pick_valid_q),
    .pick_waiting_i  (waiting_q),
    .pick_class_i    (pick_class_q),
    .cancel_i        (cancel),
    .stride_i        (stride_q),
    .quota_i         (quota_q),
    .credit_i        (credit_q),
    .used_i          (used_q),
    .flight_i        (flight_q),
    .stale_i         (stale_now),
    .start_i         (start_now),
    .vtime_i         (vtime_now),
    .vtime0_i        (vtime0_now),
    .stale_q_i       (stale_q),
    .start_q_i       (start_q),
    .vtime_q_i       (vtime_q),
    .vtime0_q_i      (vtime0_q),
    .pick_table_i    (pick_table_q),
    .saved_start_i   (saved_start_q),
    .saved_vtime_i   (saved_vtime_q),
    .saved_vtime0_i  (saved_vtime0_q),
    .hp_limit_i      (hp_limit_q),
    .tbl_level_i     (u_table.level),
    .tbl_load_i      (u_table.advance & u_table.next_found_q),
    .tbl_load_index_i(u_table.next_index_q)
);
