// Memory QoS scheduler: per-class burst queues and the AR channel arbiter.
module elk_qos
  import elk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            bq_valid_i,
    input  elk_burst_t                      bq_i,
    output logic                            bq_ready_o,
    input  logic                            walk_valid_i,
    input  elk_walk_req_t                   walk_i,
    output logic                            walk_ready_o,
    input  logic                            cmt_valid_i,
    // Only the context, reorder-buffer entry and opcode of a commit are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_cmt_t                        cmt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            flush_valid_i,
    input  logic          [      CTX_W-1:0] flush_ctx_i,
    input  logic                            tag_avail_i,
    input  logic          [      TAG_W-1:0] tag_free_id_i,
    output logic                            grant_valid_o,
    output elk_grant_t                      grant_o,
    input  logic                            slot_ret_valid_i,
    input  logic          [    CLASS_W-1:0] slot_ret_class_i,
    input  logic                            beat_ret_valid_i,
    input  logic          [    CLASS_W-1:0] beat_ret_class_i,
    output logic                            arvalid_o,
    input  logic                            arready_i,
    output logic          [   AXI_ID_W-1:0] arid_o,
    output logic          [     ADDR_W-1:0] araddr_o,
    output logic          [            7:0] arlen_o,
    output logic          [            2:0] arsize_o,
    output logic          [            1:0] arburst_o,
    output logic                            arlock_o,
    output logic          [            3:0] arcache_o,
    output logic          [            2:0] arprot_o,
    output logic          [            3:0] arqos_o,
    input  elk_reg_req_t                    reg_req_i,
    output logic          [           31:0] reg_rdata_o,
    output logic          [NUM_CLASSES-1:0] class_room_o,
    output logic                            idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_ROOM = 8;  // bursts of one four-register gather
  localparam int unsigned STRIDE_W = 21;
  localparam int unsigned VTAG_W = 26;  // finish tags, compared modulo 2^26
  localparam int unsigned USED_W = TAG_W + 1;
  localparam int unsigned FLIGHT_W = TAG_W + BEAT_W + 1;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned BYTES_W = $clog2(BURST_BYTES + 1);
  localparam int unsigned TBL_ENTRIES = 64;
  localparam int unsigned TBL_IDX_W = 6;
  localparam logic [STRIDE_W-1:0] STRIDE_ONE = STRIDE_W'(65536);
  localparam logic [2:0] AR_SIZE = 3'($clog2(GROUP_BYTES));
  localparam logic [7:0] WALK_LEN = 8'(WALK_BEATS - 1);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam logic [3:0] QOS_WALK = 4'hf;

  // OUT OF RESET
  // Readies rise one cycle after reset is released, so nothing is taken while the state behind
  // them is still in reset.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // REGISTER WRITES
  logic                                 reg_wr;
  logic                                 reg_wr_ctrl;
  logic [            2:0]               reg_group;
  logic [    CLASS_W-1:0]               reg_class;
  logic [   STRIDE_W-1:0]               rom_stride;
  logic [NUM_CLASSES-1:0][         7:0] weight_q;
  logic [NUM_CLASSES-1:0][STRIDE_W-1:0] stride_q;
  logic [NUM_CLASSES-1:0][         7:0] quota_q;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit_q;
  logic [            7:0]               hp_limit_q;
  logic                                 mode_q;
  logic                                 tbl_wr;
  logic                                 tbl_high;

  assign reg_wr = reg_req_i.valid && reg_req_i.write;
  assign reg_wr_ctrl = reg_wr && (reg_req_i.addr[11:8] == 4'h0);
  assign reg_group = reg_req_i.addr[7:5];
  assign reg_class = reg_req_i.addr[4:2];
  assign tbl_wr = reg_wr && (reg_req_i.addr[11:8] == 4'h1 || reg_req_i.addr[11:8] == 4'h2);
  assign tbl_high = reg_req_i.addr[8];

  elk_qos_stride_rom u_stride_rom (
      .weight_i(reg_req_i.wdata[7:0]),
      .stride_o(rom_stride)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= {NUM_CLASSES{8'd1}};
      stride_q <= {NUM_CLASSES{STRIDE_ONE}};
      quota_q <= {NUM_CLASSES{8'(NUM_TAGS)}};
      credit_q <= {NUM_CLASSES{CREDIT_W'(NUM_TAGS * BURST_BEATS)}};
      hp_limit_q <= '0;
      mode_q <= 1'b0;
    end else if (reg_wr_ctrl) begin
      unique case (reg_group)
        3'd0: begin
          weight_q[reg_class] <= reg_req_i.wdata[7:0];
          stride_q[reg_class] <= rom_stride;
        end
        3'd1: quota_q[reg_class] <= reg_req_i.wdata[7:0];
        3'd2: credit_q[reg_class] <= reg_req_i.wdata[CREDIT_W-1:0];
        3'd3: begin
          if (reg_class == 3'd0) begin
            hp_limit_q <= reg_req_i.wdata[7:0];
          end
          if (reg_class == 3'd1) begin
            mode_q <= reg_req_i.wdata[0];
          end
        end
        default: ;
      endcase
    end
  end

  // CLASS QUEUES
  logic       [NUM_CLASSES-1:0] head_valid;
  elk_burst_t [NUM_CLASSES-1:0] head;
  logic       [NUM_CLASSES-1:0] queue_full;
  logic       [NUM_CLASSES-1:0] queue_room;
  logic       [NUM_CLASSES-1:0] queue_empty;
  logic       [NUM_CLASSES-1:0] pop;
  logic                         cmt_gather;

  assign cmt_gather = cmt_valid_i && (cmt_i.op == OP_GATHER || cmt_i.op == OP_LOAD);
  assign bq_ready_o = run_q && !queue_full[bq_i.cls];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    elk_qos_queue #(
        .DEPTH(QUEUE_DEPTH),
        .ROOM (QUEUE_ROOM)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enq_valid_i  (bq_valid_i && bq_ready_o && (bq_i.cls == CLASS_W'(c))),
        .enq_i        (bq_i),
        .pop_i        (pop[c]),
        .cmt_valid_i  (cmt_gather),
        .cmt_ctx_i    (cmt_i.ctx),
        .cmt_rob_i    (cmt_i.rob),
        .flush_valid_i(flush_valid_i),
        .flush_ctx_i  (flush_ctx_i),
        .head_valid_o (head_valid[c]),
        .head_o       (head[c]),
        .full_o       (queue_full[c]),
        .room_o       (queue_room[c]),
        .empty_o      (queue_empty[c])
    );
  end

  assign class_room_o = {NUM_CLASSES{run_q}} & queue_room;

  // CREDITS AND ELIGIBILITY
  logic [NUM_CLASSES-1:0][  USED_W-1:0] used_q;
  logic [NUM_CLASSES-1:0][FLIGHT_W-1:0] flight_q;
  logic [NUM_CLASSES-1:0][    BEAT_W:0] head_beats;
  logic [NUM_CLASSES-1:0]               slot_ok;
  logic [NUM_CLASSES-1:0]               fabric_ok;
  logic [NUM_CLASSES-1:0]               elig;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      head_beats[c] = {1'b0, head[c].beats_m1} + (BEAT_W + 1)'(1);
      slot_ok[c] = (8'(used_q[c]) < quota_q[c]);
      fabric_ok[c] = (CREDIT_W'(flight_q[c]) + CREDIT_W'(head_beats[c]) <= credit_q[c]);
      elig[c] = head_valid[c] && slot_ok[c] && fabric_ok[c];
    end
  end

  // WFQ FINISH TAGS
  // A class that is not eligible is marked stale and, in the first cycle it is eligible again,
  // starts from the virtual time rather than from its own last finish tag. Blocked time thus
  // earns no service.
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] start_q;
  logic [NUM_CLASSES-1:0]                  stale_q;
  logic [     VTAG_W-1:0]                  vtime_q;
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] start_eff;
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] cost;
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] finish;
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] not_after;  // finish i <= finish j, modulo 2^26
  logic [NUM_CLASSES-1:0]                  wfq_win;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      unique case (head[c].beats_m1)
        2'd0: cost[c] = VTAG_W'(stride_q[c]);
        2'd1: cost[c] = VTAG_W'(stride_q[c]) << 1;
        2'd2: cost[c] = VTAG_W'(stride_q[c]) + (VTAG_W'(stride_q[c]) << 1);
        default: cost[c] = VTAG_W'(stride_q[c]) << 2;
      endcase
      start_eff[c] = stale_q[c] ? vtime_q : start_q[c];
      finish[c] = start_eff[c] + cost[c];
    end
  end

  // Ties go to the lower class number.
  always_comb begin
    logic [VTAG_W-1:0] diff;
    not_after = '0;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      for (int unsigned j = i + 1; j < NUM_CLASSES; j++) begin
        diff = finish[i] + ~finish[j];
        not_after[i][j] = diff[VTAG_W-1];
        not_after[j][i] = !diff[VTAG_W-1];
      end
    end
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      wfq_win[i] = elig[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        if (j != i) begin
          wfq_win[i] &= !elig[j] || not_after[i][j];
        end
      end
    end
  end

  // TWO-LEVEL TABLE
  logic               tbl_pick_valid;
  logic [CLASS_W-1:0] tbl_pick_class;
  logic [CLASS_W-1:0] tbl_rd_class;
  logic [        7:0] tbl_rd_weight;
  logic [BYTES_W-1:0] grant_bytes;

  elk_qos_table #(
      .ENTRIES(TBL_ENTRIES),
      .BYTES_W(BYTES_W)
  ) u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (mode_q),
      .wr_valid_i   (tbl_wr),
      .wr_high_i    (tbl_high),
      .wr_index_i   (reg_req_i.addr[TBL_IDX_W+1:2]),
      .wr_class_i   (reg_req_i.wdata[CLASS_W-1:0]),
      .wr_weight_i  (reg_req_i.wdata[15:8]),
      .rd_high_i    (reg_req_i.addr[8]),
      .rd_index_i   (reg_req_i.addr[TBL_IDX_W+1:2]),
      .rd_class_o   (tbl_rd_class),
      .rd_weight_o  (tbl_rd_weight),
      .hp_limit_i   (hp_limit_q),
      .elig_i       (elig),
      .pick_valid_o (tbl_pick_valid),
      .pick_class_o (tbl_pick_class),
      .grant_i      (grant_valid_o),
      .grant_bytes_i(grant_bytes)
  );

  // GRANT
  logic                         ar_free;
  logic                         walk_take;
  logic                         sel_valid;
  logic       [NUM_CLASSES-1:0] sel;
  elk_burst_t                   sel_burst;
  logic       [     VTAG_W-1:0] sel_finish;

  assign ar_free = !arvalid_o || arready_i;
  assign walk_take = run_q && walk_valid_i && ar_free;
  assign walk_ready_o = run_q && ar_free;

  always_comb begin
    if (mode_q) begin
      sel_valid = tbl_pick_valid;
      sel = '0;
      sel[tbl_pick_class] = tbl_pick_valid;
    end else begin
      sel_valid = |elig;
      sel = wfq_win;
    end
  end

  always_comb begin
    sel_burst  = '0;
    sel_finish = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (sel[c]) begin
        sel_burst |= head[c];
        sel_finish |= finish[c];
      end
    end
  end

  assign grant_valid_o = run_q && ar_free && !walk_valid_i && tag_avail_i && sel_valid;
  assign pop = {NUM_CLASSES{grant_valid_o}} & sel;
  assign grant_bytes = BYTES_W'({1'b0, sel_burst.beats_m1} + 1) * BYTES_W'(GROUP_BYTES);

  always_comb begin
    grant_o.tag   = tag_free_id_i;
    grant_o.burst = sel_burst;
  end

  // WFQ STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      stale_q <= '1;
      vtime_q <= '0;
    end else if (mode_q) begin
      stale_q <= '1;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (pop[c]) begin
          start_q[c] <= finish[c];
          stale_q[c] <= 1'b0;
        end else if (!elig[c]) begin
          stale_q[c] <= 1'b1;
        end else if (stale_q[c]) begin
          start_q[c] <= vtime_q;
          stale_q[c] <= 1'b0;
        end
      end
      if (grant_valid_o) begin
        vtime_q <= sel_finish;
      end
    end
  end

  // CREDIT COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      flight_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        used_q[c] <= used_q[c] + USED_W'(pop[c])
                   - USED_W'(slot_ret_valid_i && (slot_ret_class_i == CLASS_W'(c)));
        flight_q[c] <= flight_q[c] + (pop[c] ? FLIGHT_W'(head_beats[c]) : '0)
                     - FLIGHT_W'(beat_ret_valid_i && (beat_ret_class_i == CLASS_W'(c)));
      end
    end
  end

  // AR REGISTER
  logic [AXI_ID_W-1:0] arid_q;
  logic [  ADDR_W-1:0] araddr_q;
  logic [         7:0] arlen_q;
  logic [         3:0] arqos_q;
  logic                arvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      arid_q <= '0;
      araddr_q <= '0;
      arlen_q <= '0;
      arqos_q <= '0;
    end else if (walk_take) begin
      arvalid_q <= 1'b1;
      arid_q <= AXI_ID_W'(WALK_ID_BASE) + AXI_ID_W'(walk_i.walk);
      araddr_q <= walk_i.addr;
      arlen_q <= WALK_LEN;
      arqos_q <= QOS_WALK;
    end else if (grant_valid_o) begin
      arvalid_q <= 1'b1;
      arid_q <= AXI_ID_W'(tag_free_id_i);
      araddr_q <= sel_burst.addr;
      arlen_q <= 8'(sel_burst.beats_m1);
      arqos_q <= {1'b0, sel_burst.cls};
    end else if (arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign arvalid_o = arvalid_q;
  assign arid_o = arid_q;
  assign araddr_o = araddr_q;
  assign arlen_o = arlen_q;
  assign arsize_o = AR_SIZE;
  assign arburst_o = BURST_INCR;
  assign arlock_o = 1'b0;
  assign arcache_o = CACHE_MODIFIABLE;
  assign arprot_o = 3'b000;
  assign arqos_o = arqos_q;

  assign idle_o = (&queue_empty) && !arvalid_q;

  // REGISTER READS
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;

  always_comb begin
    rdata_d = '0;
    unique case (reg_req_i.addr[11:8])
      4'h0: begin
        unique case (reg_group)
          3'd0: rdata_d = 32'(weight_q[reg_class]);
          3'd1: rdata_d = 32'(quota_q[reg_class]);
          3'd2: rdata_d = 32'(credit_q[reg_class]);
          3'd3: begin
            if (reg_class == 3'd0) begin
              rdata_d = 32'(hp_limit_q);
            end
            if (reg_class == 3'd1) begin
              rdata_d = 32'(mode_q);
            end
          end
          default: ;
        endcase
      end
      4'h1, 4'h2: rdata_d = {16'h0, tbl_rd_weight, 5'h0, tbl_rd_class};
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (reg_req_i.valid && !reg_req_i.write) begin
      rdata_q <= rdata_d;
    end
  end

  assign reg_rdata_o = rdata_q;

  // ASSERTIONS
  `ELK_ASSERT_HS(ar_stable, arvalid_o, arready_i, {arid_o, araddr_o, arlen_o, arsize_o, arburst_o,
                                                   arcache_o, arqos_o})
  // A burst offer may be withdrawn in the cycle after a flush of its context.
  `ELK_ASSERT(
      bq_hold,
      bq_valid_i && !bq_ready_o && !(flush_valid_i && bq_i.ctx == flush_ctx_i) |=> bq_valid_i && $stable
      (bq_i))
  `ELK_ASSERT_HS(walk_hold, walk_valid_i, walk_ready_o, walk_i)
  `ELK_ASSERT(grant_loads_ar, grant_valid_o |=> arvalid_o && (arid_o == AXI_ID_W'($past
                              (tag_free_id_i))))
  `ELK_ASSERT(grant_needs_free_ar, grant_valid_o |-> ar_free && !walk_take)
  `ELK_ASSERT(grant_needs_tag, grant_valid_o |-> tag_avail_i)
  `ELK_ASSERT(grant_eligible, grant_valid_o |-> $onehot(sel) && ((sel & elig) == sel))
  `ELK_ASSERT(grant_class, grant_valid_o |-> sel[grant_o.burst.cls])
  `ELK_ASSERT(wfq_one_winner, !mode_q |-> $onehot0(wfq_win))
  `ELK_ASSERT(wfq_work_conserving, !mode_q && (|elig) |-> (|wfq_win))
  `ELK_ASSERT_KNOWN(ar_known, {arvalid_o, grant_valid_o, walk_ready_o})
  `ELK_ASSERT(bq_ready_known, bq_valid_i |-> !$isunknown(bq_ready_o))
  `ELK_ASSERT_INIT(tag_ids_fit, WALK_ID_BASE + NUM_WALKS <= (1 << AXI_ID_W))
  `ELK_COVER(cover_walk_over_grant, walk_take && tag_avail_i && sel_valid)
  `ELK_COVER(cover_table_grant, mode_q && grant_valid_o)
  `ELK_COVER(cover_restamp, !mode_q && (|(stale_q & elig)))

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit_check
    `ELK_ASSERT(slot_return_owed,
                slot_ret_valid_i && (slot_ret_class_i == CLASS_W'(c)) |-> (used_q[c] != '0))
    `ELK_ASSERT(beat_return_owed,
                beat_ret_valid_i && (beat_ret_class_i == CLASS_W'(c)) |-> (flight_q[c] != '0))
    `ELK_ASSERT(slot_credit, pop[c] |-> slot_ok[c] && fabric_ok[c])
  end

endmodule
