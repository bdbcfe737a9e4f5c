// Elkhorn-VPU top: unit instances and AXI channel fan-in and fan-out.
module elk_vpu
  import elk_pkg::*;
  import elk_mem_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // COMMAND PORT
  input  logic                      cmd_valid_i,
  input  logic [CTX_W-1:0]          cmd_ctx_i,
  input  logic [63:0]               cmd_word_i,
  output logic [NUM_CTX-1:0]        cmd_ready_o,

  // APB4 SLAVE
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [31:0]               pwdata_i,
  input  logic [3:0]                pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [31:0]               prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  // AXI4 MASTER
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,
  output logic [AXI_ID_W-1:0]       m_axi_arid_o,
  output logic [ADDR_W-1:0]         m_axi_araddr_o,
  output logic [7:0]                m_axi_arlen_o,
  output logic [2:0]                m_axi_arsize_o,
  output logic [1:0]                m_axi_arburst_o,
  output logic                      m_axi_arlock_o,
  output logic [3:0]                m_axi_arcache_o,
  output logic [2:0]                m_axi_arprot_o,
  output logic [3:0]                m_axi_arqos_o,
  input  logic                      m_axi_rvalid_i,
  output logic                      m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]       m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]                m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,
  output logic [AXI_ID_W-1:0]       m_axi_awid_o,
  output logic [ADDR_W-1:0]         m_axi_awaddr_o,
  output logic [7:0]                m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awlock_o,
  output logic [3:0]                m_axi_awcache_o,
  output logic [2:0]                m_axi_awprot_o,
  output logic [3:0]                m_axi_awqos_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]     m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]     m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]       m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,

  // INTERRUPT, Q-CHANNEL, RETENTION
  output logic                      irq_o,
  input  logic                      qreqn_i,
  output logic                      qacceptn_o,
  output logic                      qdeny_o,
  output logic                      qactive_o,
  output logic [NUM_BANKS-1:0]      ret_req_o
);

  // RESET
  logic rst_n;

  elk_reset_sync u_reset_sync (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rst_no  (rst_n)
  );

  // FRONT END TO RENAME
  logic                          dec_valid;
  elk_dec_t                      dec;
  logic                          dec_ready;

  // RENAME TO COMMIT, COMMIT TO ISSUE
  logic                          ren_valid;
  elk_ren_t                      ren;
  logic                          ren_ready;
  logic                          dsp_valid;
  elk_dsp_t                      dsp;
  elk_uop_t                      dsp_uop;
  logic                          dsp_ready;

  // ISSUE PORTS
  logic                          gi_valid;
  elk_uop_t                      gi;
  logic                          gi_ready;
  logic                          si_valid;
  elk_uop_t                      si;
  logic                          si_ready;
  logic                          mi_valid;
  elk_uop_t                      mi;
  logic [NUM_CTX-1:0]            mi_credit;
  logic                          ai_valid;
  elk_uop_t                      ai;
  logic [NUM_CTX-1:0]            ai_credit;
  logic                          issue_hold;

  // COMPLETION, COMMIT, FLUSH, TRAPS
  logic                          cpl_load_valid;
  elk_cpl_t                      cpl_load;
  logic                          cpl_store_valid;
  elk_cpl_t                      cpl_store;
  logic                          cpl_mac_valid;
  elk_cpl_t                      cpl_mac;
  logic                          cpl_alu_valid;
  elk_cpl_t                      cpl_alu;
  logic                          rd_err_valid;
  logic [CTX_W-1:0]              rd_err_ctx;
  logic [ADDR_W-1:0]             rd_err_info;
  logic                          wr_err_valid;
  logic [CTX_W-1:0]              wr_err_ctx;
  logic [ADDR_W-1:0]             wr_err_info;
  logic                          cmt_valid;
  elk_cmt_t                      cmt;
  logic                          map_valid;
  elk_cmt_t                      map;
  logic [3:0]                    read_done_valid;
  elk_srcs_t [3:0]               read_done;
  logic                          flush_valid;
  logic [CTX_W-1:0]              flush_ctx;
  logic                          trap_valid;
  logic [CTX_W-1:0]              trap_ctx;
  elk_trap_rec_t                 trap_rec;
  logic [NUM_CTX-1:0]            resume;
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_inum;
  logic [NUM_CTX-1:0][INUM_W-1:0] safe_inum;
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch;

  // POOL CAPS AND ROOM
  logic [NUM_CTX-1:0][7:0]       cap_rob;
  logic [NUM_CTX-1:0][7:0]       cap_iq;
  logic [NUM_CTX-1:0][7:0]       cap_preg;
  logic [NUM_CTX-1:0][7:0]       cap_store;
  logic [NUM_CTX-1:0]            rob_room;
  logic [NUM_CTX-1:0]            preg_room;
  logic [NUM_CTX-1:0]            head_valid;
  logic [NUM_CTX-1:0][2:0]       head_regs;
  logic [NUM_CTX-1:0]            head_take;
  logic [NUM_CTX-1:0]            load_room;
  logic [NUM_CTX-1:0]            store_room;
  logic [NUM_CTX-1:0]            arith_room;
  logic [NUM_CTX-1:0]            store_data_room;
  logic [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free;
  logic                          gq_done_valid;
  logic [CLASS_W-1:0]            gq_done_class;

  // WRITTEN BITS AND REGISTER RELEASE
  logic                          vrf_clr_valid;
  logic [MAX_GROUP_REGS-1:0]     vrf_clr_mask;
  logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] vrf_clr_preg;
  logic [NUM_PREGS-1:0]          preg_pending;
  logic [NUM_PREGS-1:0]          vrf_set;
  logic [NUM_PREGS-1:0][GROUPS_PER_REG-1:0] vrf_written;
  logic [NUM_PREGS-1:0]          vrf_reg_written;
  logic [NUM_VRF_WRITERS-1:0]    vrf_wr_done_valid;
  elk_vrf_addr_t [NUM_VRF_WRITERS-1:0] vrf_wr_done;

  // TRANSLATOR
  logic                          xl_req_valid;
  elk_xl_req_t                   xl_req;
  logic [BLOCK_W-1:0]            xl_req_last_block;
  logic                          xl_req_ready;
  logic                          xl_rsp_valid;
  elk_xl_rsp_t                   xl_rsp;
  logic                          walk_done_valid;
  logic [WALK_W-1:0]             walk_done;
  logic                          walk_valid;
  elk_walk_req_t                 walk;
  logic                          walk_ready;
  logic                          xl_inv_valid;
  logic [SEQ_ID_W-1:0]           xl_inv_seq;

  // CLAIM ENGINE
  elk_claim_regs_t               claim_regs;
  logic                          claim_head_adv;
  logic                          claim_result_valid;
  elk_claim_result_t             claim_result;
  logic                          claim_copy;
  logic                          claim_busy;
  logic [NUM_CTX-1:0]            fence_busy;
  logic                          cr_valid;
  elk_claim_rd_t                 cr;
  logic                          cr_ready;
  logic                          claim_inv_valid;
  logic [SEQ_ID_W-1:0]           claim_inv_seq;
  logic                          claim_inv_ready;

  // BURSTS, GRANTS, CREDITS
  logic                          bq_valid;
  elk_burst_t                    bq;
  logic                          bq_ready;
  logic                          grant_valid;
  elk_grant_t                    grant;
  logic                          tag_avail;
  logic [TAG_W-1:0]              tag_free_id;
  logic                          slot_ret_valid;
  logic [CLASS_W-1:0]            slot_ret_class;
  logic                          beat_ret_valid;
  logic [CLASS_W-1:0]            beat_ret_class;
  elk_reg_req_t                  qos_reg_req;
  logic [31:0]                   qos_reg_rdata;

  // STORE AND GATHER ORDERING
  elk_ord_g2s_t                  ord_g2s;
  elk_ord_s2g_t                  ord_s2g;

  // REGISTER FILE PORTS
  logic                          vrf_gw_valid;
  elk_vrf_wr_t                   vrf_gw;
  logic                          vrf_mw_valid;
  elk_vrf_ewr_t                  vrf_mw;
  logic                          vrf_mw_ready;
  logic                          vrf_aw_valid;
  elk_vrf_ewr_t                  vrf_aw;
  logic                          vrf_aw_ready;
  logic                          vrf_mkv_valid;
  elk_vrf_addr_t                 vrf_mkv_addr;
  logic                          vrf_mkv_gnt;
  logic                          vrf_mkv_rvalid;
  logic [GROUP_W-1:0]            vrf_mkv_rdata;
  logic                          vrf_max_valid;
  elk_vrf_addr_t                 vrf_max_addr;
  logic                          vrf_max_gnt;
  logic                          vrf_max_rvalid;
  logic [GROUP_W-1:0]            vrf_max_rdata;
  logic                          vrf_aa_valid;
  elk_vrf_addr_t                 vrf_aa_addr;
  logic                          vrf_aa_gnt;
  logic                          vrf_aa_rvalid;
  logic [GROUP_W-1:0]            vrf_aa_rdata;
  logic                          vrf_ab_valid;
  elk_vrf_addr_t                 vrf_ab_addr;
  logic                          vrf_ab_gnt;
  logic                          vrf_ab_rvalid;
  logic [GROUP_W-1:0]            vrf_ab_rdata;
  logic                          vrf_sc_valid;
  elk_vrf_addr_t                 vrf_sc_addr;
  logic                          vrf_sc_gnt;
  logic                          vrf_sc_rvalid;
  logic [GROUP_W-1:0]            vrf_sc_rdata;

  // POWER AND IDLE
  logic                          quiesce;
  elk_idle_t                     idle;
  logic [31:0]                   ret_idle;
  logic [NUM_LANE_GROUPS-1:0]    lane_grp_req;
  logic [NUM_LANE_GROUPS-1:0]    lane_grp_en;
  logic [15:0]                   ret_wake;

  // COUNTER EVENTS
  logic [$clog2(NUM_LANES*32+1)-1:0] cnt_macs;
  logic [2:0]                    cnt_vrf_rd;
  logic                          cnt_walk;
  logic                          cnt_xl_stall;
  logic [TAG_W:0]                cnt_tags_used;
  logic                          cnt_mac_busy;
  logic                          cnt_mac_wait;
  logic                          cnt_kv_conflict;
  logic [QSAT_W-1:0]             cnt_qsat;
  logic                          cnt_alu_busy;
  logic                          cnt_alu_wait;
  logic                          reads_idle;
  logic                          walks_idle;
  logic                          qos_idle;

  // AXI R PORT REGISTER
  // Every consumer of R takes the registered copy. Both units hold RREADY high out of reset,
  // so the register never has to stall.
  logic                          r_valid_q;
  logic [AXI_ID_W-1:0]           r_id_q;
  logic [AXI_DATA_W-1:0]         r_data_q;
  logic [1:0]                    r_resp_q;
  logic                          r_last_q;
  logic                          r_to_gather;
  logic                          r_to_walk;
  logic                          r_to_claim;
  logic [CLAIM_SLOT_W-1:0]       r_claim_slot;
  logic                          gather_rready;
  logic                          xlate_rready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
      r_id_q    <= m_axi_rid_i;
      r_resp_q  <= m_axi_rresp_i;
      r_last_q  <= m_axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_data_q <= m_axi_rdata_i;
  end

  // Tags to the gather unit, walks to the translator, claim reads to the scatter unit
  assign r_to_gather    = (r_id_q < AXI_ID_W'(WALK_ID_BASE));
  assign r_to_walk      = (r_id_q >= AXI_ID_W'(WALK_ID_BASE)) && (r_id_q < AXI_ID_W'(CLAIM_ID_BASE));
  assign r_to_claim     = (r_id_q >= AXI_ID_W'(CLAIM_ID_BASE));
  assign r_claim_slot   = CLAIM_SLOT_W'(r_id_q - AXI_ID_W'(CLAIM_ID_BASE));
  assign m_axi_rready_o = gather_rready & xlate_rready;

  logic                          cmdq_empty;
  logic                          rob_empty;
  logic                          iq_empty;
  logic                          stores_idle;

  assign idle = '{
    cmdq_empty:  cmdq_empty,
    rob_empty:   rob_empty,
    iq_empty:    iq_empty,
    reads_idle:  reads_idle & walks_idle & qos_idle & !claim_busy,
    stores_idle: stores_idle
  };

  // FRONT END
  elk_frontend u_frontend (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cmd_valid_i        (cmd_valid_i),
    .cmd_ctx_i          (cmd_ctx_i),
    .cmd_word_i         (cmd_word_i),
    .cmd_ready_o        (cmd_ready_o),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .irq_o              (irq_o),
    .quiesce_i          (quiesce),
    .rob_room_i         (rob_room),
    .preg_room_i        (preg_room),
    .head_valid_o       (head_valid),
    .head_regs_o        (head_regs),
    .head_take_o        (head_take),
    .load_room_i        (load_room),
    .store_room_i       (store_room),
    .arith_room_i       (arith_room),
    .store_data_room_i  (store_data_room),
    .dec_valid_o        (dec_valid),
    .dec_o              (dec),
    .dec_ready_i        (dec_ready),
    .cmt_valid_i        (cmt_valid),
    .cmt_i              (cmt),
    .flush_valid_i      (flush_valid),
    .flush_ctx_i        (flush_ctx),
    .trap_valid_i       (trap_valid),
    .trap_ctx_i         (trap_ctx),
    .trap_rec_i         (trap_rec),
    .resume_o           (resume),
    .qos_reg_req_o      (qos_reg_req),
    .qos_reg_rdata_i    (qos_reg_rdata),
    .xl_inv_valid_o     (xl_inv_valid),
    .xl_inv_seq_o       (xl_inv_seq),
    .cap_rob_o          (cap_rob),
    .cap_iq_o           (cap_iq),
    .cap_preg_o         (cap_preg),
    .cap_store_o        (cap_store),
    .ret_idle_o         (ret_idle),
    .ret_wake_o         (ret_wake),
    .claim_regs_o       (claim_regs),
    .claim_busy_i       (claim_busy),
    .claim_head_adv_i   (claim_head_adv),
    .claim_result_valid_i(claim_result_valid),
    .claim_result_i     (claim_result),
    .cnt_rbeat_i        (beat_ret_valid),
    .cnt_rbeat_class_i  (beat_ret_class),
    .cnt_rbusy_i        (r_valid_q),
    .cnt_macs_i         (cnt_macs),
    .cnt_vrf_rd_i       (cnt_vrf_rd),
    .cnt_walk_i         (cnt_walk),
    .cnt_xl_stall_i     (cnt_xl_stall),
    .cnt_tags_used_i    (cnt_tags_used),
    .cnt_mac_busy_i     (cnt_mac_busy),
    .cnt_mac_wait_i     (cnt_mac_wait),
    .cnt_alu_busy_i     (cnt_alu_busy),
    .cnt_alu_wait_i     (cnt_alu_wait),
    .cnt_kv_conflict_i  (cnt_kv_conflict),
    .cnt_qsat_i         (cnt_qsat),
    .cnt_copies_i       (claim_copy),
    .cmdq_empty_o       (cmdq_empty)
  );

  // RENAME
  elk_rename u_rename (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .dec_valid_i     (dec_valid),
    .dec_i           (dec),
    .dec_ready_o     (dec_ready),
    .ren_valid_o     (ren_valid),
    .ren_o           (ren),
    .ren_ready_i     (ren_ready),
    .cmt_valid_i     (cmt_valid),
    .cmt_i           (cmt),
    .map_valid_i     (map_valid),
    .map_i           (map),
    .flush_valid_i   (flush_valid),
    .flush_ctx_i     (flush_ctx),
    .preg_pending_i  (preg_pending),
    .read_done_valid_i(read_done_valid),
    .read_done_i     (read_done),
    .vrf_set_o       (vrf_set),
    .cap_preg_i      (cap_preg),
    .head_valid_i    (head_valid),
    .head_regs_i     (head_regs),
    .head_take_i     (head_take),
    .preg_room_o     (preg_room)
  );

  // COMMIT
  elk_commit u_commit (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ren_valid_i        (ren_valid),
    .ren_i              (ren),
    .ren_ready_o        (ren_ready),
    .dsp_valid_o        (dsp_valid),
    .dsp_o              (dsp),
    .dsp_ready_i        (dsp_ready),
    .cpl_load_valid_i   (cpl_load_valid),
    .cpl_load_i         (cpl_load),
    .cpl_store_valid_i  (cpl_store_valid),
    .cpl_store_i        (cpl_store),
    .cpl_mac_valid_i    (cpl_mac_valid),
    .cpl_mac_i          (cpl_mac),
    .cpl_alu_valid_i    (cpl_alu_valid),
    .cpl_alu_i          (cpl_alu),
    .slot_valid_i       ({ai_valid, mi_valid}),
    .slot_rob_i         ({ai.rob, mi.rob}),
    .rd_err_valid_i     (rd_err_valid),
    .rd_err_ctx_i       (rd_err_ctx),
    .rd_err_info_i      (rd_err_info),
    .wr_err_valid_i     (wr_err_valid),
    .wr_err_ctx_i       (wr_err_ctx),
    .wr_err_info_i      (wr_err_info),
    .cmt_valid_o        (cmt_valid),
    .cmt_o              (cmt),
    .map_valid_o        (map_valid),
    .map_o              (map),
    .read_done_valid_o  (read_done_valid),
    .read_done_o        (read_done),
    .flush_valid_o      (flush_valid),
    .flush_ctx_o        (flush_ctx),
    .trap_valid_o       (trap_valid),
    .trap_ctx_o         (trap_ctx),
    .trap_rec_o         (trap_rec),
    .resume_i           (resume),
    .cmt_inum_o         (cmt_inum),
    .safe_inum_o        (safe_inum),
    .cap_rob_i          (cap_rob),
    .rob_room_o         (rob_room),
    .rob_empty_o        (rob_empty),
    .epoch_o            (epoch)
  );

  // ISSUE
  assign dsp_uop = dsp_unpack(dsp);

  elk_issue u_issue (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .dsp_valid_i    (dsp_valid),
    .dsp_i          (dsp_uop),
    .dsp_ready_o    (dsp_ready),
    .gi_valid_o     (gi_valid),
    .gi_o           (gi),
    .gi_ready_i     (gi_ready),
    .si_valid_o     (si_valid),
    .si_o           (si),
    .si_ready_i     (si_ready),
    .fence_busy_i   (fence_busy),
    .mi_valid_o     (mi_valid),
    .mi_o           (mi),
    .mi_credit_i    (mi_credit),
    .ai_valid_o     (ai_valid),
    .ai_o           (ai),
    .ai_credit_i    (ai_credit),
    .flush_valid_i  (flush_valid),
    .flush_ctx_i    (flush_ctx),
    .cmt_inum_i     (cmt_inum),
    .safe_inum_i    (safe_inum),
    .reg_written_i  (vrf_reg_written),
    .vrf_clr_valid_o(vrf_clr_valid),
    .vrf_clr_mask_o (vrf_clr_mask),
    .vrf_clr_preg_o (vrf_clr_preg),
    .class_free_i   (class_free),
    .gq_done_valid_i(gq_done_valid),
    .gq_done_class_i(gq_done_class),
    .hold_i         (issue_hold),
    .cap_iq_i       (cap_iq),
    .load_room_o    (load_room),
    .store_room_o   (store_room),
    .arith_room_o   (arith_room),
    .iq_empty_o     (iq_empty)
  );

  // TRANSLATOR
  elk_xlate u_xlate (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .req_valid_i        (xl_req_valid),
    .req_i              (xl_req),
    .req_last_block_i   (xl_req_last_block),
    .req_ready_o        (xl_req_ready),
    .rsp_valid_o        (xl_rsp_valid),
    .rsp_o              (xl_rsp),
    .walk_done_valid_o  (walk_done_valid),
    .walk_done_o        (walk_done),
    .walk_valid_o       (walk_valid),
    .walk_o             (walk),
    .walk_ready_i       (walk_ready),
    .rvalid_i           (r_valid_q & r_to_walk),
    .rid_i              (r_id_q),
    .rdata_i            (r_data_q),
    .rresp_i            (r_resp_q),
    .rlast_i            (r_last_q),
    .rready_o           (xlate_rready),
    .inv_valid_i        (xl_inv_valid),
    .inv_seq_i          (xl_inv_seq),
    .claim_inv_valid_i  (claim_inv_valid),
    .claim_inv_seq_i    (claim_inv_seq),
    .claim_inv_ready_o  (claim_inv_ready),
    .flush_valid_i      (flush_valid),
    .flush_ctx_i        (flush_ctx),
    .cnt_walk_o         (cnt_walk),
    .idle_o             (walks_idle)
  );

  // GATHER
  elk_gather u_gather (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gi_valid_i         (gi_valid),
    .gi_i               (gi),
    .gi_ready_o         (gi_ready),
    .xl_req_valid_o     (xl_req_valid),
    .xl_req_o           (xl_req),
    .xl_req_last_block_o(xl_req_last_block),
    .xl_req_ready_i     (xl_req_ready),
    .xl_rsp_valid_i     (xl_rsp_valid),
    .xl_rsp_i           (xl_rsp),
    .walk_done_valid_i  (walk_done_valid),
    .walk_done_i        (walk_done),
    .bq_valid_o         (bq_valid),
    .bq_o               (bq),
    .bq_ready_i         (bq_ready),
    .grant_valid_i      (grant_valid),
    .grant_i            (grant),
    .tag_avail_o        (tag_avail),
    .tag_free_id_o      (tag_free_id),
    .slot_ret_valid_o   (slot_ret_valid),
    .slot_ret_class_o   (slot_ret_class),
    .beat_ret_valid_o   (beat_ret_valid),
    .beat_ret_class_o   (beat_ret_class),
    .rvalid_i           (r_valid_q & r_to_gather),
    .rid_i              (r_id_q),
    .rdata_i            (r_data_q),
    .rresp_i            (r_resp_q),
    .rlast_i            (r_last_q),
    .rready_o           (gather_rready),
    .vrf_wr_valid_o     (vrf_gw_valid),
    .vrf_wr_o           (vrf_gw),
    .cpl_valid_o        (cpl_load_valid),
    .cpl_o              (cpl_load),
    .rd_err_valid_o     (rd_err_valid),
    .rd_err_ctx_o       (rd_err_ctx),
    .rd_err_info_o      (rd_err_info),
    .preg_pending_o     (preg_pending),
    .cmt_valid_i        (cmt_valid),
    .cmt_i              (cmt),
    .flush_valid_i      (flush_valid),
    .flush_ctx_i        (flush_ctx),
    .ord_o              (ord_g2s),
    .ord_i              (ord_s2g),
    .gq_done_valid_o    (gq_done_valid),
    .gq_done_class_o    (gq_done_class),
    .cnt_xl_stall_o     (cnt_xl_stall),
    .cnt_tags_used_o    (cnt_tags_used),
    .idle_o             (reads_idle)
  );

  // QOS SCHEDULER
  elk_qos u_qos (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .bq_valid_i        (bq_valid),
    .bq_i              (bq),
    .bq_ready_o        (bq_ready),
    .walk_valid_i      (walk_valid),
    .walk_i            (walk),
    .walk_ready_o      (walk_ready),
    .cr_valid_i        (cr_valid),
    .cr_i              (cr),
    .cr_ready_o        (cr_ready),
    .cmt_valid_i       (cmt_valid),
    .cmt_i             (cmt),
    .flush_valid_i     (flush_valid),
    .flush_ctx_i       (flush_ctx),
    .tag_avail_i       (tag_avail),
    .tag_free_id_i     (tag_free_id),
    .grant_valid_o     (grant_valid),
    .grant_o           (grant),
    .slot_ret_valid_i  (slot_ret_valid),
    .slot_ret_class_i  (slot_ret_class),
    .beat_ret_valid_i  (beat_ret_valid),
    .beat_ret_class_i  (beat_ret_class),
    .arvalid_o         (m_axi_arvalid_o),
    .arready_i         (m_axi_arready_i),
    .arid_o            (m_axi_arid_o),
    .araddr_o          (m_axi_araddr_o),
    .arlen_o           (m_axi_arlen_o),
    .arsize_o          (m_axi_arsize_o),
    .arburst_o         (m_axi_arburst_o),
    .arlock_o          (m_axi_arlock_o),
    .arcache_o         (m_axi_arcache_o),
    .arprot_o          (m_axi_arprot_o),
    .arqos_o           (m_axi_arqos_o),
    .reg_req_i         (qos_reg_req),
    .reg_rdata_o       (qos_reg_rdata),
    .class_free_o      (class_free),
    .hold_i            (issue_hold),
    .idle_o            (qos_idle)
  );

  // SCATTER
  elk_scatter u_scatter (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .si_valid_i         (si_valid),
    .si_i               (si),
    .si_ready_o         (si_ready),
    .vrf_rd_valid_o     (vrf_sc_valid),
    .vrf_rd_addr_o      (vrf_sc_addr),
    .vrf_rd_ready_i     (vrf_sc_gnt),
    .vrf_rd_rvalid_i    (vrf_sc_rvalid),
    .vrf_rd_rdata_i     (vrf_sc_rdata),
    .cmt_valid_i        (cmt_valid),
    .cmt_i              (cmt),
    .flush_valid_i      (flush_valid),
    .flush_ctx_i        (flush_ctx),
    .awvalid_o          (m_axi_awvalid_o),
    .awready_i          (m_axi_awready_i),
    .awid_o             (m_axi_awid_o),
    .awaddr_o           (m_axi_awaddr_o),
    .awlen_o            (m_axi_awlen_o),
    .awsize_o           (m_axi_awsize_o),
    .awburst_o          (m_axi_awburst_o),
    .awlock_o           (m_axi_awlock_o),
    .awcache_o          (m_axi_awcache_o),
    .awprot_o           (m_axi_awprot_o),
    .awqos_o            (m_axi_awqos_o),
    .wvalid_o           (m_axi_wvalid_o),
    .wready_i           (m_axi_wready_i),
    .wdata_o            (m_axi_wdata_o),
    .wstrb_o            (m_axi_wstrb_o),
    .wlast_o            (m_axi_wlast_o),
    .bvalid_i           (m_axi_bvalid_i),
    .bready_o           (m_axi_bready_o),
    .bid_i              (m_axi_bid_i),
    .bresp_i            (m_axi_bresp_i),
    .cpl_valid_o        (cpl_store_valid),
    .cpl_o              (cpl_store),
    .wr_err_valid_o     (wr_err_valid),
    .wr_err_ctx_o       (wr_err_ctx),
    .wr_err_info_o      (wr_err_info),
    .ord_i              (ord_g2s),
    .ord_o              (ord_s2g),
    .cap_store_i        (cap_store),
    .store_data_room_o  (store_data_room),
    .qsat_o             (cnt_qsat),
    .quiesce_i          (quiesce),
    .idle_o             (stores_idle),
    .claim_regs_i       (claim_regs),
    .claim_head_adv_o   (claim_head_adv),
    .claim_result_valid_o(claim_result_valid),
    .claim_result_o     (claim_result),
    .claim_copy_o       (claim_copy),
    .claim_busy_o       (claim_busy),
    .fence_busy_o       (fence_busy),
    .cr_valid_o         (cr_valid),
    .cr_o               (cr),
    .cr_ready_i         (cr_ready),
    .cr_rvalid_i        (r_valid_q & r_to_claim),
    .cr_rslot_i         (r_claim_slot),
    .cr_rdata_i         (r_data_q),
    .cr_rresp_i         (r_resp_q),
    .cr_rlast_i         (r_last_q),
    .claim_inv_valid_o  (claim_inv_valid),
    .claim_inv_seq_o    (claim_inv_seq),
    .claim_inv_ready_i  (claim_inv_ready)
  );

  // REGISTER FILE
  elk_vrf u_vrf (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .clr_valid_i     (vrf_clr_valid),
    .clr_mask_i      (vrf_clr_mask),
    .clr_preg_i      (vrf_clr_preg),
    .set_i           (vrf_set),
    .flush_valid_i   (flush_valid),
    .flush_ctx_i     (flush_ctx),
    .epoch_i         (epoch),
    .gw_valid_i      (vrf_gw_valid),
    .gw_i            (vrf_gw),
    .mw_valid_i      (vrf_mw_valid),
    .mw_i            (vrf_mw),
    .mw_ready_o      (vrf_mw_ready),
    .aw_valid_i      (vrf_aw_valid),
    .aw_i            (vrf_aw),
    .aw_ready_o      (vrf_aw_ready),
    .mkv_valid_i     (vrf_mkv_valid),
    .mkv_addr_i      (vrf_mkv_addr),
    .mkv_gnt_o       (vrf_mkv_gnt),
    .mkv_rvalid_o    (vrf_mkv_rvalid),
    .mkv_rdata_o     (vrf_mkv_rdata),
    .max_valid_i     (vrf_max_valid),
    .max_addr_i      (vrf_max_addr),
    .max_gnt_o       (vrf_max_gnt),
    .max_rvalid_o    (vrf_max_rvalid),
    .max_rdata_o     (vrf_max_rdata),
    .aa_valid_i      (vrf_aa_valid),
    .aa_addr_i       (vrf_aa_addr),
    .aa_gnt_o        (vrf_aa_gnt),
    .aa_rvalid_o     (vrf_aa_rvalid),
    .aa_rdata_o      (vrf_aa_rdata),
    .ab_valid_i      (vrf_ab_valid),
    .ab_addr_i       (vrf_ab_addr),
    .ab_gnt_o        (vrf_ab_gnt),
    .ab_rvalid_o     (vrf_ab_rvalid),
    .ab_rdata_o      (vrf_ab_rdata),
    .sc_valid_i      (vrf_sc_valid),
    .sc_addr_i       (vrf_sc_addr),
    .sc_gnt_o        (vrf_sc_gnt),
    .sc_rvalid_o     (vrf_sc_rvalid),
    .sc_rdata_o      (vrf_sc_rdata),
    .written_o       (vrf_written),
    .reg_written_o   (vrf_reg_written),
    .wr_done_valid_o (vrf_wr_done_valid),
    .wr_done_o       (vrf_wr_done),
    .cnt_rd_o        (cnt_vrf_rd)
  );

  // MAC ARRAY
  elk_mac u_mac (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .mi_valid_i         (mi_valid),
    .mi_i               (mi),
    .mi_credit_o        (mi_credit),
    .kv_valid_o         (vrf_mkv_valid),
    .kv_addr_o          (vrf_mkv_addr),
    .kv_gnt_i           (vrf_mkv_gnt),
    .kv_rvalid_i        (vrf_mkv_rvalid),
    .kv_rdata_i         (vrf_mkv_rdata),
    .aux_valid_o        (vrf_max_valid),
    .aux_addr_o         (vrf_max_addr),
    .aux_gnt_i          (vrf_max_gnt),
    .aux_rvalid_i       (vrf_max_rvalid),
    .aux_rdata_i        (vrf_max_rdata),
    .wr_valid_o         (vrf_mw_valid),
    .wr_o               (vrf_mw),
    .wr_ready_i         (vrf_mw_ready),
    .written_i          (vrf_written),
    .wr_done_valid_i    (vrf_wr_done_valid),
    .wr_done_i          (vrf_wr_done),
    .epoch_i            (epoch),
    .cpl_valid_o        (cpl_mac_valid),
    .cpl_o              (cpl_mac),
    .flush_valid_i      (flush_valid),
    .flush_ctx_i        (flush_ctx),
    .lane_grp_req_o     (lane_grp_req),
    .lane_grp_en_i      (lane_grp_en),
    .cnt_macs_o         (cnt_macs),
    .cnt_busy_o         (cnt_mac_busy),
    .cnt_wait_o         (cnt_mac_wait),
    .cnt_kv_conflict_o  (cnt_kv_conflict)
  );

  // VECTOR ALU
  elk_valu u_valu (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .ai_valid_i     (ai_valid),
    .ai_i           (ai),
    .ai_credit_o    (ai_credit),
    .kv_valid_i     (vrf_mkv_valid),
    .kv_addr_i      (vrf_mkv_addr),
    .a_valid_o      (vrf_aa_valid),
    .a_addr_o       (vrf_aa_addr),
    .a_gnt_i        (vrf_aa_gnt),
    .a_rvalid_i     (vrf_aa_rvalid),
    .a_rdata_i      (vrf_aa_rdata),
    .b_valid_o      (vrf_ab_valid),
    .b_addr_o       (vrf_ab_addr),
    .b_gnt_i        (vrf_ab_gnt),
    .b_rvalid_i     (vrf_ab_rvalid),
    .b_rdata_i      (vrf_ab_rdata),
    .wr_valid_o     (vrf_aw_valid),
    .wr_o           (vrf_aw),
    .wr_ready_i     (vrf_aw_ready),
    .written_i      (vrf_written),
    .wr_done_valid_i(vrf_wr_done_valid),
    .wr_done_i      (vrf_wr_done),
    .epoch_i        (epoch),
    .cpl_valid_o    (cpl_alu_valid),
    .cpl_o          (cpl_alu),
    .flush_valid_i  (flush_valid),
    .flush_ctx_i    (flush_ctx),
    .cnt_busy_o     (cnt_alu_busy),
    .cnt_wait_o     (cnt_alu_wait)
  );

  // POWER
  elk_power u_power (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .qreqn_i         (qreqn_i),
    .qacceptn_o      (qacceptn_o),
    .qdeny_o         (qdeny_o),
    .qactive_o       (qactive_o),
    .idle_i          (idle),
    .cmd_valid_i     (cmd_valid_i),
    .psel_i          (psel_i),
    .cmt_valid_i     (cmt_valid),
    .lane_grp_req_i  (lane_grp_req),
    .lane_grp_en_o   (lane_grp_en),
    .ret_idle_i      (ret_idle),
    .ret_wake_i      (ret_wake),
    .ret_req_o       (ret_req_o),
    .issue_hold_o    (issue_hold),
    .quiesce_o       (quiesce)
  );

endmodule
