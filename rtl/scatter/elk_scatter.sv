// Scatter unit with its store buffer, combining lines and AXI writes.
module elk_scatter
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     si_valid_i,
    input  elk_uop_t si_i,
    output logic     si_ready_o,

    output logic                        vrf_rd_valid_o,
    output elk_vrf_addr_t               vrf_rd_addr_o,
    input  logic                        vrf_rd_ready_i,
    input  logic                        vrf_rd_rvalid_i,
    input  logic          [GROUP_W-1:0] vrf_rd_rdata_i,

    input logic                 cmt_valid_i,
    // Stores match commits by context, entry and number only.
    /* verilator lint_off UNUSEDSIGNAL */
    input elk_cmt_t             cmt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 flush_valid_i,
    input logic     [CTX_W-1:0] flush_ctx_i,

    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [  AXI_ID_W-1:0] awid_o,
    output logic [    ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output logic [           2:0] awsize_o,
    output logic [           1:0] awburst_o,
    output logic                  awlock_o,
    output logic [           3:0] awcache_o,
    output logic [           2:0] awprot_o,
    output logic [           3:0] awqos_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    input  logic [  AXI_ID_W-1:0] bid_i,
    input  logic [           1:0] bresp_i,

    output logic                  cpl_valid_o,
    output elk_cpl_t              cpl_o,
    output logic                  wr_err_valid_o,
    output logic     [ CTX_W-1:0] wr_err_ctx_o,
    output logic     [ADDR_W-1:0] wr_err_info_o,

    input  elk_ord_g2s_t ord_i,
    output elk_ord_s2g_t ord_o,

    input  logic [NUM_CTX-1:0][7:0] cap_store_i,
    output logic [NUM_CTX-1:0]      store_data_room_o,
    input  logic                    quiesce_i,
    output logic [ QSAT_W-1:0]      qsat_o,
    output logic                    idle_o,

    input  elk_claim_regs_t                      claim_regs_i,
    output logic                                 claim_head_adv_o,
    output logic                                 claim_result_valid_o,
    output elk_claim_result_t                    claim_result_o,
    output logic                                 claim_copy_o,
    output logic                                 claim_busy_o,
    output logic              [     NUM_CTX-1:0] fence_busy_o,
    output logic                                 cr_valid_o,
    output elk_claim_rd_t                        cr_o,
    input  logic                                 cr_ready_i,
    input  logic                                 cr_rvalid_i,
    input  logic              [CLAIM_SLOT_W-1:0] cr_rslot_i,
    input  logic              [  AXI_DATA_W-1:0] cr_rdata_i,
    input  logic              [             1:0] cr_rresp_i,
    input  logic                                 cr_rlast_i,
    output logic                                 claim_inv_valid_o,
    output logic              [    SEQ_ID_W-1:0] claim_inv_seq_o,
    input  logic                                 claim_inv_ready_i
);

  `include "elk_assert.svh"

  // OUT OF RESET
  // Intake stays closed in the first cycle after reset, so no transfer meets logic in reset.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // INTAKE ROUTING
  // A CLAIM takes the fence slot of its context.
  logic            is_fence;
  logic            is_claim;
  logic            store_ready;
  logic            fence_ready;
  logic            cmt_store;
  logic            cmt_claim;
  elk_claim_args_t claim_args;

  assign is_claim = (si_i.dec.op == OP_CLAIM);
  assign is_fence = (si_i.dec.op == OP_FENCE) || is_claim;
  assign si_ready_o = run_q && si_valid_i && (is_fence ? fence_ready : store_ready);
  assign cmt_store = cmt_valid_i && (cmt_i.op inside {OP_SCATTER, OP_QSCATTER});
  assign cmt_claim = cmt_valid_i && (cmt_i.op == OP_CLAIM);

  assign claim_args = '{
          token: si_i.dec.word[TOKEN_W-1:0],
          seq: si_i.dec.cfg.seq,
          page_shift: si_i.dec.cfg.geom.page_shift
      };

  // STORE BUFFER
  logic                           store_cpl_valid;
  elk_cpl_t                       store_cpl;
  logic       [        GEN_W-1:0] cmt_gen;
  logic                           cmt_strict;
  logic                           mq_valid;
  elk_store_t                     mq_store;
  logic       [        GEN_W-1:0] mq_gen;
  logic                           mq_strict;
  logic                           mq_pop;
  logic                           m_re;
  logic       [STORE_ENTRY_W-1:0] m_raddr;
  logic       [      GROUP_W-1:0] m_rdata;
  logic                           merged;
  logic                           store_idle;

  elk_scatter_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .si_valid_i       (si_valid_i && run_q && !is_fence),
      .si_i             (si_i),
      .si_ready_o       (store_ready),
      .vrf_rd_valid_o   (vrf_rd_valid_o),
      .vrf_rd_addr_o    (vrf_rd_addr_o),
      .vrf_rd_ready_i   (vrf_rd_ready_i),
      .vrf_rd_rvalid_i  (vrf_rd_rvalid_i),
      .vrf_rd_rdata_i   (vrf_rd_rdata_i),
      .cmt_valid_i      (cmt_store),
      .cmt_ctx_i        (cmt_i.ctx),
      .cmt_rob_i        (cmt_i.rob),
      .cmt_gen_i        (cmt_gen),
      .cmt_strict_i     (cmt_strict),
      .flush_valid_i    (flush_valid_i),
      .flush_ctx_i      (flush_ctx_i),
      .cap_store_i      (cap_store_i),
      .store_data_room_o(store_data_room_o),
      .cpl_valid_o      (store_cpl_valid),
      .cpl_o            (store_cpl),
      .mq_valid_o       (mq_valid),
      .mq_store_o       (mq_store),
      .mq_gen_o         (mq_gen),
      .mq_strict_o      (mq_strict),
      .mq_pop_i         (mq_pop),
      .m_re_i           (m_re),
      .m_raddr_i        (m_raddr),
      .m_rdata_o        (m_rdata),
      .merged_i         (merged),
      .merge_busy_o     (ord_o.merge_busy),
      .qsat_o           (qsat_o),
      .idle_o           (store_idle)
  );

  // RING ADDRESSES
  logic       piece_valid;
  elk_piece_t piece;
  logic       piece_ready;
  logic       merge_idle;

  elk_scatter_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mq_valid_i   (mq_valid),
      .mq_store_i   (mq_store),
      .mq_gen_i     (mq_gen),
      .mq_strict_i  (mq_strict),
      .mq_pop_o     (mq_pop),
      .m_re_o       (m_re),
      .m_raddr_o    (m_raddr),
      .m_rdata_i    (m_rdata),
      .merged_o     (merged),
      .piece_valid_o(piece_valid),
      .piece_o      (piece),
      .piece_ready_i(piece_ready),
      .idle_o       (merge_idle)
  );

  // COMBINING LINES
  logic [     NUM_CTX-1:0] close_ctx;
  logic [     NUM_CTX-1:0] ctx_lines_busy;
  logic [     NUM_CTX-1:0] strict_wait;
  logic                    line_valid;
  logic [      LINE_W-1:0] line_idx;
  logic [      ADDR_W-1:0] line_addr;
  logic [     CLASS_W-1:0] line_cls;
  logic                    line_take;
  logic [      LINE_W-1:0] w_line;
  logic [8*LINE_BYTES-1:0] w_data;
  logic [  LINE_BYTES-1:0] w_mask;
  logic                    b_valid;
  logic [      LINE_W-1:0] b_line;
  logic [       CTX_W-1:0] b_ctx;
  logic [      ADDR_W-1:0] b_addr;
  logic                    lines_idle;

  elk_scatter_lines u_lines (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .piece_valid_i   (piece_valid),
      .piece_i         (piece),
      .piece_ready_o   (piece_ready),
      .probe_valid_i   (ord_i.probe_valid),
      .probe_ctx_i     (ord_i.probe_ctx),
      .probe_addr_i    (ord_i.probe_addr),
      .probe_beats_m1_i(ord_i.probe_beats_m1),
      .probe_lines_o   (ord_o.probe_lines),
      .lines_busy_o    (ord_o.lines_busy),
      .gen_busy_i      (ord_i.gen_busy),
      .gen_i           (ord_o.gen),
      .close_ctx_i     (close_ctx),
      .quiesce_i       (quiesce_i),
      .ctx_busy_o      (ctx_lines_busy),
      .strict_wait_o   (strict_wait),
      .aw_valid_o      (line_valid),
      .aw_line_o       (line_idx),
      .aw_addr_o       (line_addr),
      .aw_cls_o        (line_cls),
      .aw_take_i       (line_take),
      .w_line_i        (w_line),
      .w_data_o        (w_data),
      .w_mask_o        (w_mask),
      .b_valid_i       (b_valid),
      .b_line_i        (b_line),
      .b_ctx_o         (b_ctx),
      .b_addr_o        (b_addr),
      .idle_o          (lines_idle)
  );

  // CLAIM ENGINE
  logic                                claim_start;
  elk_claim_start_t                    claim_start_req;
  logic                                claim_idle;
  logic                                cw_valid;
  logic             [      ADDR_W-1:0] cw_addr;
  logic             [CLAIM_SLOT_W-1:0] cw_slot;
  logic                                cw_take;
  logic             [CLAIM_SLOT_W-1:0] cw_data_slot;
  logic             [8*LINE_BYTES-1:0] cw_data;
  logic             [  LINE_BYTES-1:0] cw_mask;
  logic                                cw_done;
  logic             [CLAIM_SLOT_W-1:0] cw_done_slot;
  logic                                cb_valid;
  logic                                cb_err;
  logic                                claim_err_valid;
  logic             [       CTX_W-1:0] claim_err_ctx;
  logic             [      ADDR_W-1:0] claim_err_info;
  logic                                claim_err_ready;
  logic                                claim_cpl_valid;
  elk_cpl_t                            claim_cpl;
  logic                                claim_cpl_ready;

  elk_scatter_claim u_claim (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (claim_start),
      .start_i       (claim_start_req),
      .idle_o        (claim_idle),
      .busy_o        (claim_busy_o),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .regs_i        (claim_regs_i),
      .head_adv_o    (claim_head_adv_o),
      .rd_valid_o    (cr_valid_o),
      .rd_o          (cr_o),
      .rd_ready_i    (cr_ready_i),
      .r_valid_i     (cr_rvalid_i),
      .r_slot_i      (cr_rslot_i),
      .r_data_i      (cr_rdata_i),
      .r_resp_i      (cr_rresp_i),
      .r_last_i      (cr_rlast_i),
      .wr_valid_o    (cw_valid),
      .wr_addr_o     (cw_addr),
      .wr_slot_o     (cw_slot),
      .wr_take_i     (cw_take),
      .w_slot_i      (cw_data_slot),
      .w_data_o      (cw_data),
      .w_mask_o      (cw_mask),
      .w_done_i      (cw_done),
      .w_done_slot_i (cw_done_slot),
      .b_valid_i     (cb_valid),
      .b_err_i       (cb_err),
      .err_valid_o   (claim_err_valid),
      .err_ctx_o     (claim_err_ctx),
      .err_info_o    (claim_err_info),
      .err_ready_i   (claim_err_ready),
      .inv_valid_o   (claim_inv_valid_o),
      .inv_seq_o     (claim_inv_seq_o),
      .inv_ready_i   (claim_inv_ready_i),
      .cpl_valid_o   (claim_cpl_valid),
      .cpl_o         (claim_cpl),
      .cpl_ready_i   (claim_cpl_ready),
      .cmt_valid_i   (cmt_claim),
      .cmt_ctx_i     (cmt_i.ctx),
      .cmt_inum_i    (cmt_i.inum),
      .result_valid_o(claim_result_valid_o),
      .result_o      (claim_result_o),
      .copy_o        (claim_copy_o)
  );

  // AXI WRITES
  logic axi_idle;

  elk_scatter_axi u_axi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .line_valid_i  (line_valid),
      .line_i        (line_idx),
      .line_addr_i   (line_addr),
      .line_cls_i    (line_cls),
      .line_take_o   (line_take),
      .w_line_o      (w_line),
      .w_data_i      (w_data),
      .w_mask_i      (w_mask),
      .b_valid_o     (b_valid),
      .b_line_o      (b_line),
      .b_ctx_i       (b_ctx),
      .b_addr_i      (b_addr),
      .cw_valid_i    (cw_valid),
      .cw_addr_i     (cw_addr),
      .cw_slot_i     (cw_slot),
      .cw_take_o     (cw_take),
      .cw_data_slot_o(cw_data_slot),
      .cw_data_i     (cw_data),
      .cw_mask_i     (cw_mask),
      .cw_done_o     (cw_done),
      .cw_done_slot_o(cw_done_slot),
      .cw_b_valid_o  (cb_valid),
      .cw_b_err_o    (cb_err),
      .cw_err_valid_i(claim_err_valid),
      .cw_err_ctx_i  (claim_err_ctx),
      .cw_err_info_i (claim_err_info),
      .cw_err_ready_o(claim_err_ready),
      .awvalid_o     (awvalid_o),
      .awready_i     (awready_i),
      .awid_o        (awid_o),
      .awaddr_o      (awaddr_o),
      .awlen_o       (awlen_o),
      .awsize_o      (awsize_o),
      .awburst_o     (awburst_o),
      .awlock_o      (awlock_o),
      .awcache_o     (awcache_o),
      .awprot_o      (awprot_o),
      .awqos_o       (awqos_o),
      .wvalid_o      (wvalid_o),
      .wready_i      (wready_i),
      .wdata_o       (wdata_o),
      .wstrb_o       (wstrb_o),
      .wlast_o       (wlast_o),
      .bvalid_i      (bvalid_i),
      .bready_o      (bready_o),
      .bid_i         (bid_i),
      .bresp_i       (bresp_i),
      .wr_err_valid_o(wr_err_valid_o),
      .wr_err_ctx_o  (wr_err_ctx_o),
      .wr_err_info_o (wr_err_info_o),
      .idle_o        (axi_idle)
  );

  // ORDER AND COMPLETION
  logic order_idle;

  elk_scatter_order u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fence_valid_i    (si_valid_i && run_q && is_fence),
      .fence_ctx_i      (si_i.dec.ctx),
      .fence_rob_i      (si_i.rob),
      .fence_inum_i     (si_i.dec.inum),
      .fence_claim_i    (is_claim),
      .fence_args_i     (claim_args),
      .fence_ready_o    (fence_ready),
      .fence_busy_o     (fence_busy_o),
      .cmt_valid_i      (cmt_valid_i),
      .cmt_ctx_i        (cmt_i.ctx),
      .cmt_inum_i       (cmt_i.inum),
      .cmt_store_i      (cmt_store),
      .cmt_gen_o        (cmt_gen),
      .cmt_strict_o     (cmt_strict),
      .flush_valid_i    (flush_valid_i),
      .flush_ctx_i      (flush_ctx_i),
      .reads_busy_i     (ord_i.reads_busy),
      .gen_busy_i       (ord_i.gen_busy),
      .merge_busy_i     (ord_o.merge_busy),
      .lines_busy_i     (ctx_lines_busy),
      .strict_wait_i    (strict_wait),
      .gen_o            (ord_o.gen),
      .close_ctx_o      (close_ctx),
      .store_cpl_valid_i(store_cpl_valid),
      .store_cpl_i      (store_cpl),
      .hold_i           (claim_regs_i.hold),
      .claim_idle_i     (claim_idle),
      .claim_start_o    (claim_start),
      .claim_o          (claim_start_req),
      .claim_cpl_valid_i(claim_cpl_valid),
      .claim_cpl_i      (claim_cpl),
      .claim_cpl_ready_o(claim_cpl_ready),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_o            (cpl_o),
      .idle_o           (order_idle)
  );

  assign idle_o = store_idle && merge_idle && lines_idle && axi_idle && order_idle && claim_idle;

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(SiReadyKnown, si_ready_o)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_ASSERT(BreadyOutOfReset, bready_o |=> bready_o)

endmodule
