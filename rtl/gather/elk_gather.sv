// Gather unit: translation, burst generation, read tags and the drain into the register file.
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
    output logic                        gdat_valid_o,
    output logic        [   PREG_W-1:0] gdat_preg_o,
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

    output logic cnt_xl_stall_o,
    output logic idle_o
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

  elk_gather_xlt u_xlt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gi_valid_i       (gi_valid_i && run_q),
      .gi_i             (gi_i),
      .gi_ready_o       (xlt_gi_ready),
      .xl_req_valid_o   (xl_req_valid_o),
      .xl_req_o         (xl_req_o),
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
  logic                                         close_valid;
  logic        [        PREG_W-1:0]             close_preg;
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
      .close_valid_o (close_valid),
      .close_preg_o  (close_preg),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_o         (cpl_o),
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
  logic              arrived_valid;
  logic [PREG_W-1:0] arrived_preg;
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
      .arrived_valid_o (arrived_valid),
      .arrived_preg_o  (arrived_preg),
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
      .close_valid_i  (close_valid),
      .close_preg_i   (close_preg),
      .push_valid_i   (burst_valid && burst_ready),
      .push_preg_i    (burst.preg),
      .accept_valid_i (accept_valid),
      .accept_preg_i  (bq_o.preg),
      .grant_valid_i  (grant_valid_i),
      .grant_preg_i   (grant_i.burst.preg),
      .arrived_valid_i(arrived_valid),
      .arrived_preg_i (arrived_preg),
      .free_valid_i   (free_valid),
      .free_preg_i    (free_preg),
      .cmt_valid_i    (cmt_read),
      .cmt_ctx_i      (cmt_i.ctx),
      .cmt_rob_i      (cmt_i.rob),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .gdat_valid_o   (gdat_valid_o),
      .gdat_preg_o    (gdat_preg_o),
      .preg_pending_o (preg_pending_o),
      .reads_busy_o   (ord_o.reads_busy),
      .gen_busy_o     (ord_o.gen_busy)
  );

  assign idle_o = xlt_idle && agen_idle && pool_idle && tags_idle;

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(BqValidKnown, bq_valid_o)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_ASSERT_KNOWN(GdatValidKnown, gdat_valid_o)
  `ELK_ASSERT(GdatNotPending, gdat_valid_o |-> 1'b1)
  `ELK_ASSERT(NoBurstWhenIdle, idle_o |-> !bq_valid_o && !vrf_wr_valid_o)

endmodule
