// Gather unit.
module elk_gather
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     gi_valid_i,
    input  elk_uop_t gi_i,
    output logic     gi_ready_o,

    output logic                     xl_req_valid_o,
    output elk_xl_req_t              xl_req_o,
    output logic        [BLOCK_W-1:0] xl_req_last_block_o,
    input  logic                     xl_req_ready_i,
    input  logic                     xl_rsp_valid_i,
    input  elk_xl_rsp_t              xl_rsp_i,
    input  logic                     walk_done_valid_i,
    input  logic        [WALK_W-1:0] walk_done_i,

    output logic                     bq_valid_o,
    output elk_burst_t               bq_o,
    input  logic                     bq_ready_i,
    input  logic                     grant_valid_i,
    input  elk_grant_t               grant_i,
    output logic                     tag_avail_o,
    output logic       [  TAG_W-1:0] tag_free_id_o,
    output logic                     slot_ret_valid_o,
    output logic       [CLASS_W-1:0] slot_ret_class_o,
    output logic                     beat_ret_valid_o,
    output logic       [CLASS_W-1:0] beat_ret_class_o,

    input  logic                  rvalid_i,
    input  logic [  AXI_ID_W-1:0] rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rlast_i,
    output logic                  rready_o,

    output logic                        vrf_wr_valid_o,
    output elk_vrf_wr_t                 vrf_wr_o,
    output logic                        cpl_valid_o,
    output elk_cpl_t                    cpl_o,
    output logic                        rd_err_valid_o,
    output logic        [    CTX_W-1:0] rd_err_ctx_o,
    output logic        [   ADDR_W-1:0] rd_err_info_o,
    output logic        [NUM_PREGS-1:0] preg_pending_o,

    input logic                 cmt_valid_i,
    // Gathers match commits by context and reorder-buffer entry only.
    /* verilator lint_off UNUSEDSIGNAL */
    input elk_cmt_t             cmt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 flush_valid_i,
    input logic     [CTX_W-1:0] flush_ctx_i,

    output elk_ord_g2s_t ord_o,
    input  elk_ord_s2g_t ord_i,

    output logic               gq_done_valid_o,
    output logic [CLASS_W-1:0] gq_done_class_o,

    output logic           cnt_xl_stall_o,
    output logic [TAG_W:0] cnt_tags_used_o,
    output logic           idle_o
);

  `include "elk_assert.svh"

  // OUT OF RESET
  // Intake stays closed in the first cycle after reset, so no transfer meets logic in reset.
  logic run_q;
  logic xlt_gi_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign gi_ready_o = run_q && xlt_gi_ready;

  // COMMITS OF READS
  logic cmt_read;

  assign cmt_read = cmt_valid_i && (cmt_i.op == OP_GATHER || cmt_i.op == OP_LOAD ||
                                    cmt_i.op == OP_SGATHER);

  // TRANSLATION
  logic         job_valid;
  elk_gjob_t    job;
  elk_gblocks_t blocks;
  logic         job_ready;
  logic         xlt_idle;
  logic [NUM_CLASSES-1:0][2:0] xlt_read_end;

  elk_gather_xlt u_xlt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gi_valid_i       (gi_valid_i && run_q),
      .gi_i             (gi_i),
      .gi_ready_o       (xlt_gi_ready),
      .xl_req_valid_o   (xl_req_valid_o),
      .xl_req_o         (xl_req_o),
      .xl_req_last_block_o(xl_req_last_block_o),
      .xl_req_ready_i   (xl_req_ready_i),
      .xl_rsp_valid_i   (xl_rsp_valid_i),
      .xl_rsp_i         (xl_rsp_i),
      .walk_done_valid_i(walk_done_valid_i),
      .walk_done_i      (walk_done_i),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .blocks_o         (blocks),
      .job_ready_i      (job_ready),
      .flush_valid_i    (flush_valid_i),
      .flush_ctx_i      (flush_ctx_i),
      .read_end_o       (xlt_read_end),
      .stall_o          (cnt_xl_stall_o),
      .idle_o           (xlt_idle)
  );

  // ADDRESS GENERATION
  logic                                         burst_valid;
  elk_burst_t                                   burst;
  logic        [         CPL_W-1:0]             burst_cpl;
  logic                                         burst_ready;
  logic                                         accept_valid;
  logic        [         CPL_W-1:0]             accept_cpl;
  logic                                         dw_valid;
  logic        [         CTX_W-1:0]             dw_ctx;
  elk_vrf_wr_t                                  dw;
  logic                                         dw_ready;
  logic                                         init_valid;
  logic        [MAX_GROUP_REGS-1:0]             init_mask;
  logic        [MAX_GROUP_REGS-1:0][PREG_W-1:0] init_preg;
  logic        [         CTX_W-1:0]             init_ctx;
  logic        [         ROB_W-1:0]             init_rob;
  logic        [   NUM_CLASSES-1:0][   CPL_W:0] agen_read_end;
  logic                                         agen_idle;

  elk_gather_agen u_agen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_i         (job),
      .blocks_i      (blocks),
      .job_ready_o   (job_ready),
      .burst_valid_o (burst_valid),
      .burst_o       (burst),
      .burst_cpl_o   (burst_cpl),
      .burst_ready_i (burst_ready),
      .accept_valid_i(accept_valid),
      .accept_cpl_i  (accept_cpl),
      .dw_valid_o    (dw_valid),
      .dw_ctx_o      (dw_ctx),
      .dw_o          (dw),
      .dw_ready_i    (dw_ready),
      .init_valid_o  (init_valid),
      .init_mask_o   (init_mask),
      .init_preg_o   (init_preg),
      .init_ctx_o    (init_ctx),
      .init_rob_o    (init_rob),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_o         (cpl_o),
      .read_end_o    (agen_read_end),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .idle_o        (agen_idle)
  );

  // BURST POOL AND ORDERING PROBE
  logic pool_idle;

  elk_gather_pool u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (burst_valid),
      .push_i          (burst),
      .push_cpl_i      (burst_cpl),
      .push_ready_o    (burst_ready),
      .probe_valid_o   (ord_o.probe_valid),
      .probe_ctx_o     (ord_o.probe_ctx),
      .probe_addr_o    (ord_o.probe_addr),
      .probe_beats_m1_o(ord_o.probe_beats_m1),
      .probe_lines_i   (ord_i.probe_lines),
      .lines_busy_i    (ord_i.lines_busy),
      .merge_busy_i    (ord_i.merge_busy),
      .bq_valid_o      (bq_valid_o),
      .bq_o            (bq_o),
      .bq_ready_i      (bq_ready_i),
      .accept_valid_o  (accept_valid),
      .accept_cpl_o    (accept_cpl),
      .flush_valid_i   (flush_valid_i),
      .flush_ctx_i     (flush_ctx_i),
      .idle_o          (pool_idle)
  );

  // READ TAGS AND DRAIN
  logic              free_valid;
  logic [PREG_W-1:0] free_preg;
  logic              tags_idle;

  elk_gather_tags u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_valid_i   (grant_valid_i),
      .grant_i         (grant_i),
      .tag_avail_o     (tag_avail_o),
      .tag_free_id_o   (tag_free_id_o),
      .slot_ret_valid_o(slot_ret_valid_o),
      .slot_ret_class_o(slot_ret_class_o),
      .beat_ret_valid_o(beat_ret_valid_o),
      .beat_ret_class_o(beat_ret_class_o),
      .rvalid_i        (rvalid_i),
      .rid_i           (rid_i),
      .rdata_i         (rdata_i),
      .rresp_i         (rresp_i),
      .rlast_i         (rlast_i),
      .rready_o        (rready_o),
      .dw_valid_i      (dw_valid),
      .dw_ctx_i        (dw_ctx),
      .dw_i            (dw),
      .dw_ready_o      (dw_ready),
      .vrf_wr_valid_o  (vrf_wr_valid_o),
      .vrf_wr_o        (vrf_wr_o),
      .free_valid_o    (free_valid),
      .free_preg_o     (free_preg),
      .rd_err_valid_o  (rd_err_valid_o),
      .rd_err_ctx_o    (rd_err_ctx_o),
      .rd_err_info_o   (rd_err_info_o),
      .cmt_valid_i     (cmt_read),
      .cmt_ctx_i       (cmt_i.ctx),
      .cmt_rob_i       (cmt_i.rob),
      .flush_valid_i   (flush_valid_i),
      .flush_ctx_i     (flush_ctx_i),
      .cnt_tags_used_o (cnt_tags_used_o),
      .idle_o          (tags_idle)
  );

  // REGISTER COUNTS
  elk_gather_preg u_preg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_valid_i   (init_valid),
      .init_mask_i    (init_mask),
      .init_preg_i    (init_preg),
      .init_ctx_i     (init_ctx),
      .init_rob_i     (init_rob),
      .gen_i          (ord_i.gen),
      .accept_valid_i (accept_valid),
      .accept_preg_i  (bq_o.preg),
      .grant_valid_i  (grant_valid_i),
      .grant_preg_i   (grant_i.burst.preg),
      .free_valid_i   (free_valid),
      .free_preg_i    (free_preg),
      .cmt_valid_i    (cmt_read),
      .cmt_ctx_i      (cmt_i.ctx),
      .cmt_rob_i      (cmt_i.rob),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .preg_pending_o (preg_pending_o),
      .reads_busy_o   (ord_o.reads_busy),
      .gen_busy_o     (ord_o.gen_busy)
  );

  // ENDED READS
  // Every gather or load taken at the intake ends exactly once, when its last burst is queued,
  // when it traps, or when a flush drops it. Several can end in one cycle, so each class keeps
  // a count of ends not yet reported, and one is reported a cycle.
  localparam int unsigned OWED_W = 5;

  logic [NUM_CLASSES-1:0][OWED_W-1:0] owed_q;
  logic [NUM_CLASSES-1:0]             owed_any;
  logic                               report;
  logic [CLASS_W-1:0]                 report_class;
  logic                               gq_done_q;
  logic [CLASS_W-1:0]                 gq_done_class_q;

  always_comb begin
    report       = 1'b0;
    report_class = '0;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      owed_any[k] = (owed_q[k] != '0);
      if (owed_any[k]) begin
        report       = 1'b1;
        report_class = CLASS_W'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q          <= '0;
      gq_done_q       <= 1'b0;
      gq_done_class_q <= '0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        owed_q[k] <= owed_q[k] + OWED_W'(xlt_read_end[k]) + OWED_W'(agen_read_end[k]) -
                     OWED_W'(report && (report_class == CLASS_W'(k)));
      end
      gq_done_q       <= report;
      gq_done_class_q <= report_class;
    end
  end

  assign gq_done_valid_o = gq_done_q;
  assign gq_done_class_o = gq_done_class_q;

  assign idle_o = xlt_idle && agen_idle && pool_idle && tags_idle && (owed_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reads taken at the intake and not yet reported
  int live_reads[NUM_CLASSES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_CLASSES; k++) live_reads[k] <= 0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        live_reads[k] <= live_reads[k] +
            ((gi_valid_i && gi_ready_o && (gi_i.dec.op inside {OP_GATHER, OP_LOAD}) &&
              (gi_i.dec.cfg.qos_class == CLASS_W'(k))) ? 1 : 0) -
            ((gq_done_q && (gq_done_class_q == CLASS_W'(k))) ? 1 : 0);
      end
    end
  end

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_class_check
    `ELK_ASSERT(ReadsReportedOnce, live_reads[k] >= 0)
    `ELK_ASSERT(OwedInRange, owed_q[k] < OWED_W'(1 << (OWED_W - 1)))
  end
`endif

  `ELK_ASSERT_KNOWN(BqValidKnown, bq_valid_o)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_ASSERT_KNOWN(GqDoneKnown, gq_done_valid_o)
  `ELK_ASSERT(NoBurstWhenIdle, idle_o |-> !bq_valid_o && !vrf_wr_valid_o)

endmodule
