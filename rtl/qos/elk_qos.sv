// Memory QoS scheduler: per-class burst queues and the AR channel arbiter.
module elk_qos
  import elk_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              bq_valid_i,
    input  elk_burst_t                                        bq_i,
    output logic                                              bq_ready_o,
    input  logic                                              walk_valid_i,
    input  elk_walk_req_t                                     walk_i,
    output logic                                              walk_ready_o,
    input  logic                                              cr_valid_i,
    input  elk_claim_rd_t                                     cr_i,
    output logic                                              cr_ready_o,
    input  logic                                              cmt_valid_i,
    // Only the context, reorder-buffer entry and opcode of a commit are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_cmt_t                                          cmt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              flush_valid_i,
    input  logic          [      CTX_W-1:0]                   flush_ctx_i,
    input  logic                                              tag_avail_i,
    input  logic          [      TAG_W-1:0]                   tag_free_id_i,
    output logic                                              grant_valid_o,
    output elk_grant_t                                        grant_o,
    input  logic                                              slot_ret_valid_i,
    input  logic          [    CLASS_W-1:0]                   slot_ret_class_i,
    input  logic                                              beat_ret_valid_i,
    input  logic          [    CLASS_W-1:0]                   beat_ret_class_i,
    output logic                                              arvalid_o,
    input  logic                                              arready_i,
    output logic          [   AXI_ID_W-1:0]                   arid_o,
    output logic          [     ADDR_W-1:0]                   araddr_o,
    output logic          [            7:0]                   arlen_o,
    output logic          [            2:0]                   arsize_o,
    output logic          [            1:0]                   arburst_o,
    output logic                                              arlock_o,
    output logic          [            3:0]                   arcache_o,
    output logic          [            2:0]                   arprot_o,
    output logic          [            3:0]                   arqos_o,
    input  elk_reg_req_t                                      reg_req_i,
    output logic          [           31:0]                   reg_rdata_o,
    input  logic                                              hold_i,
    output logic          [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free_o,
    output logic                                              idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned QUEUE_DEPTH = CLASS_Q_DEPTH;
  localparam int unsigned STRIDE_W = 21;
  localparam int unsigned VTAG_W = 26;  // finish tags, compared modulo 2^26
  localparam int unsigned USED_W = TAG_W + 1;
  localparam int unsigned FLIGHT_W = TAG_W + BEAT_W + 1;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned BYTES_W = $clog2(BURST_BYTES + 1);
  localparam int unsigned TBL_ENTRIES = 64;
  localparam int unsigned TBL_IDX_W = 6;
  localparam int unsigned AR_DEPTH = 3;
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
  logic [NUM_CLASSES-1:0]               weighted_q;  // weight is not zero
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
      weighted_q <= '1;
      quota_q <= {NUM_CLASSES{8'(NUM_TAGS)}};
      credit_q <= {NUM_CLASSES{CREDIT_W'(NUM_TAGS * BURST_BEATS)}};
      hp_limit_q <= '0;
      mode_q <= 1'b0;
    end else if (reg_wr_ctrl) begin
      unique case (reg_group)
        3'd0: begin
          weight_q[reg_class]   <= reg_req_i.wdata[7:0];
          stride_q[reg_class]   <= rom_stride;
          weighted_q[reg_class] <= (reg_req_i.wdata[7:0] != '0);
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
  logic       [NUM_CLASSES-1:0]                   head_live;
  logic       [NUM_CLASSES-1:0]                   head_valid;
  elk_burst_t [NUM_CLASSES-1:0]                   head;
  logic       [NUM_CLASSES-1:0]                   next_live;
  logic       [NUM_CLASSES-1:0]                   next_valid;
  elk_burst_t [NUM_CLASSES-1:0]                   next;
  logic       [NUM_CLASSES-1:0]                   queue_full;
  logic       [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] queue_free;
  logic       [NUM_CLASSES-1:0]                   queue_empty;
  logic       [NUM_CLASSES-1:0]                   pop;
  logic                                           cmt_gather;

  assign cmt_gather = cmt_valid_i && (cmt_i.op == OP_GATHER || cmt_i.op == OP_LOAD);
  assign bq_ready_o = run_q && !queue_full[bq_i.cls];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    elk_qos_queue #(
        .DEPTH (QUEUE_DEPTH),
        .FREE_W(CLASS_FREE_W)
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
        .head_live_o  (head_live[c]),
        .head_valid_o (head_valid[c]),
        .head_o       (head[c]),
        .next_live_o  (next_live[c]),
        .next_valid_o (next_valid[c]),
        .next_o       (next[c]),
        .full_o       (queue_full[c]),
        .free_o       (queue_free[c]),
        .empty_o      (queue_empty[c])
    );
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      class_free_o[c] = run_q ? queue_free[c] : '0;
    end
  end

  // ELIGIBILITY
  // Taken from registered state only. A head removed by a flush in this cycle can still be
  // picked, and its grant is then cancelled in the next cycle. The class of a pick that waits for
  // its grant is judged on the burst behind its head, with the waiting burst's tag and beats
  // counted, so that a pick can be made in every cycle.
  logic       [NUM_CLASSES-1:0][  USED_W-1:0] used_q;
  logic       [NUM_CLASSES-1:0][FLIGHT_W-1:0] flight_q;
  logic       [NUM_CLASSES-1:0]               waiting_q;  // class of the pick in flight
  logic       [       BEAT_W:0]               pick_beats;
  logic       [NUM_CLASSES-1:0]               cand_live;
  elk_burst_t [NUM_CLASSES-1:0]               cand;
  logic       [NUM_CLASSES-1:0][    BEAT_W:0] cand_beats;
  logic       [NUM_CLASSES-1:0]               slot_ok;
  logic       [NUM_CLASSES-1:0]               fabric_ok;
  logic       [NUM_CLASSES-1:0]               elig;
  logic       [NUM_CLASSES-1:0]               contend;  // weight 0 only if alone

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      cand_live[c] = waiting_q[c] ? next_live[c] : head_live[c];
      cand[c] = waiting_q[c] ? next[c] : head[c];
      cand_beats[c] = {1'b0, cand[c].beats_m1} + (BEAT_W + 1)'(1);
      slot_ok[c] = waiting_q[c] ? (8'(used_q[c]) + 8'd1 < quota_q[c]) :
                                  (8'(used_q[c]) < quota_q[c]);
      fabric_ok[c] = (CREDIT_W'(flight_q[c]) + (waiting_q[c] ? CREDIT_W'(pick_beats) : '0) +
                      CREDIT_W'(cand_beats[c]) <= credit_q[c]);
      elig[c] = cand_live[c] && slot_ok[c] && fabric_ok[c];
    end
    contend = (|(elig & weighted_q)) ? (elig & weighted_q) : elig;
  end

  // PICK STAGE STATE
  logic                      pick_valid_q;
  logic       [ CLASS_W-1:0] pick_class_q;
  elk_burst_t                pick_burst_q;
  logic                      pick_live_q;
  logic                      pick_table_q;  // picked in table mode
  logic       [  VTAG_W-1:0] saved_start_q;  // start tag the picked class had before the pick
  logic       [  VTAG_W-1:0] saved_vtime_q;
  logic       [  VTAG_W-1:0] saved_vtime0_q;
  logic       [AR_DEPTH-1:0] ar_used_q;  // one bit per occupied AR buffer entry, filled from bit 0
  logic                      ar_room;
  logic                      ar_spare;  // room for two grants
  logic       [  USED_W-1:0] tags_held_q;  // of all classes
  logic                      tag_ok;
  logic                      pick_ok;
  logic                      grant_ok;
  logic                      cancel;
  logic                      pick_within;  // within quota and credit

  assign ar_room  = !ar_used_q[AR_DEPTH-1];
  assign ar_spare = !ar_used_q[AR_DEPTH-2];

  // WFQ FINISH TAGS
  // A class that is not eligible is marked stale and, in the first cycle it is eligible again,
  // starts from the virtual time rather than from its own last finish tag. Blocked time thus
  // earns no service. Classes of weight 0 keep their own virtual time, which moves only when
  // one of them is picked, so their tags stay near it however long they wait behind the
  // others. A cancelled pick restores the tags it charged before this cycle's update.
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] start_q;
  logic [NUM_CLASSES-1:0]                  stale_q;
  logic [     VTAG_W-1:0]                  vtime_q;
  logic [     VTAG_W-1:0]                  vtime0_q;  // of the classes of weight 0
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] start_now;
  logic [NUM_CLASSES-1:0]                  stale_now;
  logic [     VTAG_W-1:0]                  vtime_now;
  logic [     VTAG_W-1:0]                  vtime0_now;
  logic [NUM_CLASSES-1:0]                  tier_change;  // weight written across zero
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] start_eff;
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] cost;
  logic [NUM_CLASSES-1:0][     VTAG_W-1:0] finish;
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] not_after;  // finish i <= finish j, modulo 2^26
  logic [NUM_CLASSES-1:0]                  wfq_win;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      unique case (cand[c].beats_m1)
        2'd0: cost[c] = VTAG_W'(stride_q[c]);
        2'd1: cost[c] = VTAG_W'(stride_q[c]) << 1;
        2'd2: cost[c] = VTAG_W'(stride_q[c]) + (VTAG_W'(stride_q[c]) << 1);
        default: cost[c] = VTAG_W'(stride_q[c]) << 2;
      endcase
      start_eff[c] = !stale_q[c] ? start_q[c] : weighted_q[c] ? vtime_q : vtime0_q;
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
      wfq_win[i] = contend[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        if (j != i) begin
          wfq_win[i] &= !contend[j] || not_after[i][j];
        end
      end
    end
  end

  // TWO-LEVEL TABLE
  logic               tbl_pick_valid;
  logic [CLASS_W-1:0] tbl_pick_class;
  logic [CLASS_W-1:0] tbl_rd_class;
  logic [        7:0] tbl_rd_weight;
  logic [BYTES_W-1:0] pick_bytes;
  logic               pick_fire;

  elk_qos_table #(
      .ENTRIES(TBL_ENTRIES),
      .BYTES_W(BYTES_W)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (mode_q),
      .wr_valid_i  (tbl_wr),
      .wr_high_i   (tbl_high),
      .wr_index_i  (reg_req_i.addr[TBL_IDX_W+1:2]),
      .wr_class_i  (reg_req_i.wdata[CLASS_W-1:0]),
      .wr_weight_i (reg_req_i.wdata[15:8]),
      .rd_high_i   (reg_req_i.addr[8]),
      .rd_index_i  (reg_req_i.addr[TBL_IDX_W+1:2]),
      .rd_class_o  (tbl_rd_class),
      .rd_weight_o (tbl_rd_weight),
      .hp_limit_i  (hp_limit_q),
      .elig_i      (elig),
      .pick_valid_o(tbl_pick_valid),
      .pick_class_o(tbl_pick_class),
      .pick_i      (pick_fire && mode_q),
      .pick_bytes_i(pick_bytes),
      .cancel_i    (cancel && pick_table_q)
  );

  // PICK
  // A pick can be made while the previous one waits for its grant. It then needs a second free
  // tag, counted here from grants and slot returns because the read-tag unit offers one tag, and
  // a second free AR entry. A pick made in the cycle of a cancel is dropped, because the charge
  // given back by the cancel was taken before the pick.
  logic                         sel_valid;
  logic       [NUM_CLASSES-1:0] sel;
  elk_burst_t                   sel_burst;
  logic       [     VTAG_W-1:0] sel_finish;
  logic       [     VTAG_W-1:0] sel_start;
  logic                         sel_live;
  logic                         sel_weighted;

  always_comb begin
    if (mode_q) begin
      sel_valid = tbl_pick_valid;
      sel = '0;
      sel[tbl_pick_class] = tbl_pick_valid;
    end else begin
      sel_valid = |contend;
      sel = wfq_win;
    end
  end

  always_comb begin
    sel_burst = '0;
    sel_finish = '0;
    sel_start = '0;
    sel_live = 1'b0;
    sel_weighted = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (sel[c]) begin
        sel_burst |= cand[c];
        sel_finish |= finish[c];
        sel_start |= start_eff[c];
        sel_live |= waiting_q[c] ? next_valid[c] : head_valid[c];
        sel_weighted |= weighted_q[c];
      end
    end
  end

  assign tag_ok = tag_avail_i && (!pick_valid_q || (tags_held_q < USED_W'(NUM_TAGS - 1)));
  assign pick_ok = run_q && !cancel && !hold_i && tag_ok && (pick_valid_q ? ar_spare : ar_room);
  assign pick_fire = pick_ok && sel_valid;
  assign pick_bytes = BYTES_W'({1'b0, sel_burst.beats_m1} + 1) * BYTES_W'(GROUP_BYTES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      waiting_q <= '0;
      pick_class_q <= '0;
      pick_live_q <= 1'b0;
      pick_table_q <= 1'b0;
      saved_start_q <= '0;
      saved_vtime_q <= '0;
      saved_vtime0_q <= '0;
    end else begin
      pick_valid_q <= pick_fire;
      waiting_q <= pick_fire ? sel : '0;
      if (pick_fire) begin
        pick_class_q <= sel_burst.cls;
        pick_live_q <= sel_live;
        pick_table_q <= mode_q;
        saved_start_q <= sel_start;
        saved_vtime_q <= vtime_q;
        saved_vtime0_q <= vtime0_q;
      end
    end
  end

  // Payload of a pick, read only while pick_valid_q is set.
  always_ff @(posedge clk_i) begin
    if (pick_fire) begin
      pick_burst_q <= sel_burst;
    end
  end

  // AR BUFFER ENTRIES
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [3:0]          qos;
  } ar_entry_t;

  // CLAIM READS
  // A claim read waits in a register of its own and goes to AR after the translator's walks.
  // Its AR entry is formed on intake, so the AR select sees only registered claim fields.
  logic      claim_valid_q;
  ar_entry_t claim_q;
  logic      claim_take;

  assign cr_ready_o = run_q && !claim_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
    end else if (cr_valid_i && cr_ready_o) begin
      claim_valid_q <= 1'b1;
    end else if (claim_take) begin
      claim_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cr_valid_i && cr_ready_o) begin
      claim_q.id   <= AXI_ID_W'(CLAIM_ID_BASE) + AXI_ID_W'(cr_i.slot);
      claim_q.addr <= cr_i.addr;
      claim_q.len  <= WALK_LEN;
      claim_q.qos  <= QOS_WALK;
    end
  end

  // GRANT
  // The pick is checked again against this cycle's counters, removals, tag, hold and AR room,
  // and dropped without effect if any fails. Walks take AR first, then claim reads.
  logic       pick_committed;
  logic       pick_killed;
  logic       walk_take;
  elk_burst_t grant_burst;

  assign pick_beats = {1'b0, pick_burst_q.beats_m1} + (BEAT_W + 1)'(1);
  assign pick_committed = pick_burst_q.committed ||
                          (cmt_gather && cmt_i.ctx == pick_burst_q.ctx && cmt_i.rob == pick_burst_q.rob);
  assign pick_killed = flush_valid_i && (flush_ctx_i == pick_burst_q.ctx) && !pick_committed;

  assign walk_take = run_q && walk_valid_i && ar_room;
  assign walk_ready_o = run_q && ar_room;
  assign claim_take = run_q && claim_valid_q && !walk_valid_i && ar_room;

  assign pick_within = (8'(used_q[pick_class_q]) < quota_q[pick_class_q]) &&
                       (CREDIT_W'(flight_q[pick_class_q]) + CREDIT_W'(pick_beats) <=
                        credit_q[pick_class_q]);
  assign grant_ok = pick_live_q && !pick_killed && pick_within && tag_avail_i && !hold_i &&
                    ar_room && !walk_valid_i && !claim_valid_q;
  assign grant_valid_o = pick_valid_q && grant_ok;
  assign cancel = pick_valid_q && !grant_ok;

  always_comb begin
    grant_burst = pick_burst_q;
    grant_burst.committed = pick_committed;
    pop = '0;
    pop[pick_class_q] = grant_valid_o;
  end

  always_comb begin
    grant_o.tag   = tag_free_id_i;
    grant_o.burst = grant_burst;
  end

  // WFQ STATE
  // In the cycle of a cancel the class of the cancelled pick is judged on its head again, since
  // its burst stays queued, so a head removed in the pick cycle still leaves the class stale.
  logic [NUM_CLASSES-1:0] elig_kept;
  logic [       BEAT_W:0] kept_beats;

  assign kept_beats = {1'b0, head[pick_class_q].beats_m1} + (BEAT_W + 1)'(1);

  always_comb begin
    elig_kept = elig;
    if (cancel) begin
      elig_kept[pick_class_q] = head_live[pick_class_q] &&
                                (8'(used_q[pick_class_q]) < quota_q[pick_class_q]) &&
                                (CREDIT_W'(flight_q[pick_class_q]) + CREDIT_W'(kept_beats) <=
                                 credit_q[pick_class_q]);
    end
  end

  always_comb begin
    tier_change = '0;
    if (reg_wr_ctrl && reg_group == 3'd0) begin
      tier_change[reg_class] = (reg_req_i.wdata[7:0] == '0) == weighted_q[reg_class];
    end
  end

  always_comb begin
    start_now  = start_q;
    stale_now  = stale_q;
    vtime_now  = vtime_q;
    vtime0_now = vtime0_q;
    if (cancel && !pick_table_q) begin
      start_now[pick_class_q] = saved_start_q;
      stale_now[pick_class_q] = 1'b0;
      vtime_now = saved_vtime_q;
      vtime0_now = saved_vtime0_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= '0;
      stale_q  <= '1;
      vtime_q  <= '0;
      vtime0_q <= '0;
    end else if (mode_q) begin
      stale_q  <= '1;
      vtime_q  <= vtime_now;
      vtime0_q <= vtime0_now;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (tier_change[c]) begin
          start_q[c] <= start_now[c];
          stale_q[c] <= 1'b1;
        end else if (pick_fire && sel[c]) begin
          start_q[c] <= finish[c];
          stale_q[c] <= 1'b0;
        end else if (!elig_kept[c]) begin
          start_q[c] <= start_now[c];
          stale_q[c] <= 1'b1;
        end else if (stale_now[c]) begin
          start_q[c] <= weighted_q[c] ? vtime_now : vtime0_now;
          stale_q[c] <= 1'b0;
        end else begin
          start_q[c] <= start_now[c];
          stale_q[c] <= 1'b0;
        end
      end
      vtime_q  <= (pick_fire && sel_weighted) ? sel_finish : vtime_now;
      vtime0_q <= (pick_fire && !sel_weighted) ? sel_finish : vtime0_now;
    end
  end

  // CREDIT COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      flight_q    <= '0;
      tags_held_q <= '0;
    end else begin
      tags_held_q <= tags_held_q + USED_W'(grant_valid_o) - USED_W'(slot_ret_valid_i);
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        used_q[c] <= used_q[c] + USED_W'(pop[c])
                   - USED_W'(slot_ret_valid_i && (slot_ret_class_i == CLASS_W'(c)));
        flight_q[c] <= flight_q[c] + (pop[c] ? FLIGHT_W'(pick_beats) : '0)
                     - FLIGHT_W'(beat_ret_valid_i && (beat_ret_class_i == CLASS_W'(c)));
      end
    end
  end

  // AR BUFFER
  // Three entries, so a grant or walk is taken whenever one is free in the registered state and
  // never waits on ARREADY in the same cycle, and a grant a cycle can go on while AR accepts one
  // a cycle. The entry written is an AND-OR of three one-hot sources selected by the valids
  // alone, because an offered walk or claim read always keeps the grant out. The grant's path is
  // then no deeper than a two-way select.
  ar_entry_t [AR_DEPTH-1:0] ar_q;
  ar_entry_t                ar_in;
  ar_entry_t                walk_in;
  ar_entry_t                grant_in;
  logic                     walk_sel;
  logic                     claim_sel;
  logic                     grant_sel;
  logic                     ar_push;
  logic                     ar_pop;

  assign walk_sel  = walk_valid_i;
  assign claim_sel = !walk_valid_i && claim_valid_q;
  assign grant_sel = !walk_valid_i && !claim_valid_q;

  always_comb begin
    walk_in.id = AXI_ID_W'(WALK_ID_BASE) + AXI_ID_W'(walk_i.walk);
    walk_in.addr = walk_i.addr;
    walk_in.len = WALK_LEN;
    walk_in.qos = QOS_WALK;
    grant_in.id = AXI_ID_W'(tag_free_id_i);
    grant_in.addr = pick_burst_q.addr;
    grant_in.len = 8'(pick_burst_q.beats_m1);
    grant_in.qos = {1'b0, pick_burst_q.cls};
    ar_in = ({$bits(ar_entry_t) {walk_sel}} & walk_in) |
        ({$bits(ar_entry_t) {claim_sel}} & claim_q) | ({$bits(ar_entry_t) {grant_sel}} & grant_in);
  end

  assign ar_push = walk_take || claim_take || grant_valid_o;
  assign ar_pop  = ar_used_q[0] && arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_used_q <= '0;
    end else begin
      unique case ({
        ar_push, ar_pop
      })
        2'b10:   ar_used_q <= {ar_used_q[AR_DEPTH-2:0], 1'b1};
        2'b01:   ar_used_q <= {1'b0, ar_used_q[AR_DEPTH-1:1]};
        default: ;
      endcase
    end
  end

  // Entry 0 is the head. Payload only, read while its used bit is set.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < AR_DEPTH; i++) begin
      logic last;  // entry i is the last occupied one
      logic free;  // entry i is the first free one
      last = ar_used_q[i] && ((i == AR_DEPTH - 1) || !ar_used_q[(i+1)%AR_DEPTH]);
      free = !ar_used_q[i] && ((i == 0) || ar_used_q[(i+AR_DEPTH-1)%AR_DEPTH]);
      if (ar_pop) begin
        if (ar_push && last) begin
          ar_q[i] <= ar_in;
        end else if (i < AR_DEPTH - 1) begin
          ar_q[i] <= ar_q[(i+1)%AR_DEPTH];
        end
      end else if (ar_push && free) begin
        ar_q[i] <= ar_in;
      end
    end
  end

  assign arvalid_o = ar_used_q[0];
  assign arid_o = ar_q[0].id;
  assign araddr_o = ar_q[0].addr;
  assign arlen_o = ar_q[0].len;
  assign arsize_o = AR_SIZE;
  assign arburst_o = BURST_INCR;
  assign arlock_o = 1'b0;
  assign arcache_o = CACHE_MODIFIABLE;
  assign arprot_o = 3'b000;
  assign arqos_o = ar_q[0].qos;

  assign idle_o = (&queue_empty) && !ar_used_q[0] && !pick_valid_q && !claim_valid_q;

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
  `ELK_ASSERT(ar_fifo_shape, ar_used_q inside {3'b000, 3'b001, 3'b011, 3'b111})
  `ELK_ASSERT(ar_no_overflow, ar_push |-> ar_room)
  `ELK_ASSERT(one_ar_push, $onehot0({walk_take, claim_take, grant_valid_o}))
  `ELK_ASSERT_HS(claim_hold, cr_valid_i, cr_ready_o, cr_i)
  `ELK_ASSERT(
      claim_id_range,
      claim_valid_q |-> claim_q.id >= AXI_ID_W'(CLAIM_ID_BASE) && claim_q.id < AXI_ID_W'(CLAIM_ID_BASE + CLAIM_SLOTS))
  `ELK_ASSERT(grant_after_pick, grant_valid_o |-> $past(pick_fire))
  `ELK_ASSERT(grant_needs_tag, grant_valid_o |-> tag_avail_i && !hold_i)
  `ELK_ASSERT(
      grant_takes_head,
      grant_valid_o |-> head_valid[pick_class_q] && (head[pick_class_q].addr == pick_burst_q.addr))
  `ELK_ASSERT(grant_class, grant_valid_o |-> pick_class_q == grant_o.burst.cls)
  `ELK_ASSERT(pick_one_class, pick_fire |-> $onehot(sel) && ((sel & elig) == sel))
  `ELK_ASSERT(pick_behind_grant, pick_fire && pick_valid_q |-> grant_valid_o)
  `ELK_ASSERT(waiting_matches, waiting_q == (pick_valid_q ? NUM_CLASSES'(1) << pick_class_q : '0))
  `ELK_ASSERT(tags_held_sum, tags_held_q <= USED_W'(NUM_TAGS))
  `ELK_ASSERT(wfq_one_winner, !mode_q |-> $onehot0(wfq_win))
  `ELK_ASSERT(wfq_work_conserving, !mode_q && (|elig) |-> (|wfq_win))
  `ELK_ASSERT(wfq_zero_weight_last,
              !mode_q && pick_fire && !(|(sel & weighted_q)) |-> !(|(elig & weighted_q)))
  `ELK_ASSERT(no_grant_on_hold, hold_i |-> !grant_valid_o && !pick_fire)
  `ELK_ASSERT_KNOWN(ar_known, {arvalid_o, grant_valid_o, walk_ready_o, cr_ready_o})
  `ELK_ASSERT(bq_ready_known, bq_valid_i |-> !$isunknown(bq_ready_o))
  `ELK_ASSERT_INIT(
      tag_ids_fit,
      CLAIM_ID_BASE == WALK_ID_BASE + NUM_WALKS && CLAIM_ID_BASE + CLAIM_SLOTS <= (1 << AXI_ID_W))
  `ELK_COVER(cover_walk_over_grant, walk_valid_i && pick_valid_q && pick_live_q)
  `ELK_COVER(cover_walk_over_claim, walk_valid_i && claim_valid_q && ar_room)
  `ELK_COVER(cover_claim_over_grant, claim_take && pick_valid_q && pick_live_q)
  `ELK_COVER(cover_table_grant, mode_q && grant_valid_o)
  `ELK_COVER(cover_restamp, !mode_q && (|(stale_q & contend)))
  `ELK_COVER(cover_cancel, cancel)
  `ELK_COVER(cover_ar_full, ar_used_q[AR_DEPTH-1] && !arready_i)
  `ELK_COVER(cover_back_to_back, pick_fire && pick_valid_q)
  `ELK_COVER(cover_same_class_twice, pick_fire && pick_valid_q && sel[pick_class_q])

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit_check
    `ELK_ASSERT(slot_return_owed,
                slot_ret_valid_i && (slot_ret_class_i == CLASS_W'(c)) |-> (used_q[c] != '0))
    `ELK_ASSERT(beat_return_owed,
                beat_ret_valid_i && (beat_ret_class_i == CLASS_W'(c)) |-> (flight_q[c] != '0))
    `ELK_ASSERT(within_quota, pop[c] |-> 8'(used_q[c]) < quota_q[c])
    `ELK_ASSERT(within_credit,
                pop[c] |-> CREDIT_W'(flight_q[c]) + CREDIT_W'(pick_beats) <= credit_q[c])
  end

endmodule
