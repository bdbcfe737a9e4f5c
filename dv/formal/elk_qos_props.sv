module elk_qos_props
  import elk_pkg::*;
#(
    parameter int unsigned              STRIDE_W    = 21,
    parameter int unsigned              VTAG_W      = 26,
    parameter int unsigned              USED_W      = TAG_W + 1,
    parameter int unsigned              FLIGHT_W    = TAG_W + BEAT_W + 1,
    parameter int unsigned              QUEUE_DEPTH = 16,
    parameter int unsigned              ALIGN_BITS  = 0,
    parameter logic        [ADDR_W-1:0] MARK_ADDR   = '1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         bq_valid_i,
    input logic                                         bq_ready_i,
    // Only the fields that the checks name are read from bursts and grants.
    /* verilator lint_off UNUSEDSIGNAL */
    input elk_burst_t                                   bq_i,
    input logic                                         grant_valid_i,
    input elk_grant_t                                   grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         slot_ret_valid_i,
    input logic         [    CLASS_W-1:0]               slot_ret_class_i,
    input logic                                         beat_ret_valid_i,
    input logic         [    CLASS_W-1:0]               beat_ret_class_i,
    input elk_reg_req_t                                 reg_req_i,
    input logic                                         mode_i,
    input logic                                         hold_i,
    input logic         [NUM_CLASSES-1:0]               head_live_i,
    input logic         [NUM_CLASSES-1:0]               head_valid_i,
    input elk_burst_t   [NUM_CLASSES-1:0]               head_i,
    input logic         [NUM_CLASSES-1:0]               next_live_i,
    input elk_burst_t   [NUM_CLASSES-1:0]               next_i,
    input logic         [NUM_CLASSES-1:0]               elig_i,
    input logic         [NUM_CLASSES-1:0]               contend_i,
    input logic         [NUM_CLASSES-1:0]               weighted_i,
    input logic                                         pick_i,
    input logic         [NUM_CLASSES-1:0]               pick_sel_i,
    input logic                                         pick_pending_i,
    input logic         [NUM_CLASSES-1:0]               pick_waiting_i,
    input logic         [    CLASS_W-1:0]               pick_class_i,
    input logic                                         cancel_i,
    input logic         [NUM_CLASSES-1:0][STRIDE_W-1:0] stride_i,
    input logic         [NUM_CLASSES-1:0][         7:0] quota_i,
    input logic         [NUM_CLASSES-1:0][        15:0] credit_i,
    input logic         [NUM_CLASSES-1:0][  USED_W-1:0] used_i,
    input logic         [NUM_CLASSES-1:0][FLIGHT_W-1:0] flight_i,
    // Tags as they stand after a cancelled pick has given back its charge
    input logic         [NUM_CLASSES-1:0]               stale_i,
    input logic         [NUM_CLASSES-1:0][  VTAG_W-1:0] start_i,
    input logic         [     VTAG_W-1:0]               vtime_i,
    input logic         [     VTAG_W-1:0]               vtime0_i,
    // Registered tags and what the pick in flight saved, for the invariants of the pipeline
    input logic         [NUM_CLASSES-1:0]               stale_q_i,
    input logic         [NUM_CLASSES-1:0][  VTAG_W-1:0] start_q_i,
    input logic         [     VTAG_W-1:0]               vtime_q_i,
    input logic         [     VTAG_W-1:0]               vtime0_q_i,
    input logic                                         pick_table_i,
    input logic         [     VTAG_W-1:0]               saved_start_i,
    input logic         [     VTAG_W-1:0]               saved_vtime_i,
    input logic         [     VTAG_W-1:0]               saved_vtime0_i,
    // Table mode
    input logic         [            7:0]               hp_limit_i,
    input logic                                         tbl_level_i,
    input logic         [            1:0]               tbl_load_i,
    input logic         [            1:0][         5:0] tbl_load_index_i
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [VTAG_W-1:0] HALF_RANGE = VTAG_W'(1) << (VTAG_W - 1);
  localparam logic [VTAG_W-1:0] GRID_MASK = (VTAG_W'(1) << ALIGN_BITS) - VTAG_W'(1);

  // REGISTER SHADOWS
  logic                         reg_wr;
  logic [    CLASS_W-1:0]       reg_class;
  logic [NUM_CLASSES-1:0][ 7:0] quota_q;
  logic [NUM_CLASSES-1:0][15:0] credit_q;

  assign reg_wr    = reg_req_i.valid && reg_req_i.write;
  assign reg_class = reg_req_i.addr[4:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q  <= {NUM_CLASSES{8'(NUM_TAGS)}};
      credit_q <= {NUM_CLASSES{16'(NUM_TAGS * BURST_BEATS)}};
    end else if (reg_wr) begin
      if (reg_req_i.addr[11:5] == QOS_QUOTA[11:5]) begin
        quota_q[reg_class] <= reg_req_i.wdata[7:0];
      end
      if (reg_req_i.addr[11:5] == QOS_CREDIT[11:5]) begin
        credit_q[reg_class] <= reg_req_i.wdata[15:0];
      end
    end
  end

  // TAGS AND BEATS OWED
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] held_q;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] owed_q;
  logic [    CLASS_W-1:0]              grant_class;
  logic [       BEAT_W:0]              grant_beats;

  assign grant_class = grant_i.burst.cls;
  assign grant_beats = {1'b0, grant_i.burst.beats_m1} + (BEAT_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owed_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        held_q[c] <= held_q[c]
                   + COUNT_W'(grant_valid_i && grant_class == CLASS_W'(c))
                   - COUNT_W'(slot_ret_valid_i && slot_ret_class_i == CLASS_W'(c));
        owed_q[c] <= owed_q[c]
                   + ((grant_valid_i && grant_class == CLASS_W'(c)) ? COUNT_W'(grant_beats) : '0)
                   - COUNT_W'(beat_ret_valid_i && beat_ret_class_i == CLASS_W'(c));
      end
    end
  end

  // ELIGIBILITY AND COST
  // The head is within the class's credits when it can be granted. A class is eligible on its
  // head, or, while a pick of the class waits for a grant that is not cancelled, on the burst
  // behind the head with the waiting burst counted.
  logic [NUM_CLASSES-1:0][  BEAT_W:0] head_beats;
  logic [NUM_CLASSES-1:0][  BEAT_W:0] next_beats;
  logic [NUM_CLASSES-1:0][  BEAT_W:0] cand_beats;
  logic [NUM_CLASSES-1:0]             in_flight;  // class of the pick waiting for its grant
  logic [NUM_CLASSES-1:0]             waiting;
  logic [NUM_CLASSES-1:0]             head_ok;
  logic [NUM_CLASSES-1:0]             spec_elig;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] cost;
  logic                               stride_fits;  // weights 0 and 1 have the largest, 2^16

  always_comb begin
    stride_fits = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      stride_fits &= stride_i[c] <= STRIDE_W'(1 << 16);
      stride_fits &= (stride_i[c] & STRIDE_W'(GRID_MASK)) == '0;
      in_flight[c] = pick_pending_i && pick_class_i == CLASS_W'(c);
      waiting[c] = in_flight[c] && !cancel_i;
      head_beats[c] = {1'b0, head_i[c].beats_m1} + (BEAT_W + 1)'(1);
      next_beats[c] = {1'b0, next_i[c].beats_m1} + (BEAT_W + 1)'(1);
      cand_beats[c] = waiting[c] ? next_beats[c] : head_beats[c];
      head_ok[c] = head_live_i[c] && (held_q[c] < COUNT_W'(quota_q[c])) &&
                   (16'(owed_q[c]) + 16'(head_beats[c]) <= credit_q[c]);
      spec_elig[c] = waiting[c] ?
          (next_live_i[c] && (held_q[c] + COUNT_W'(1) < COUNT_W'(quota_q[c])) &&
           (16'(owed_q[c]) + 16'(head_beats[c]) + 16'(next_beats[c]) <= credit_q[c])) :
          head_ok[c];
      cost[c] = '0;
      for (int unsigned b = 0; b <= BEAT_W; b++) begin
        if (cand_beats[c][b]) begin
          cost[c] += VTAG_W'(stride_i[c]) << b;
        end
      end
    end
  end

  // MARKED BURST
  // The environment marks at most one accepted burst by its address, and its slot is tracked.
  logic                                    mark_in;
  logic                                    mark_out;
  logic                                    mark_enq_q;
  logic                                    mark_grant_q;
  logic [    CLASS_W-1:0]                  mark_class_q;
  logic [      PTR_W-1:0]                  mark_slot_q;
  logic [NUM_CLASSES-1:0][QUEUE_DEPTH-1:0] queue_live;
  logic [NUM_CLASSES-1:0][QUEUE_DEPTH-1:0] queue_window;
  logic [NUM_CLASSES-1:0][QUEUE_DEPTH-1:0] queue_foreign;  // live slot of another class
  logic [NUM_CLASSES-1:0][QUEUE_DEPTH-1:0] queue_stray;  // marked slot other than the tracked one
  logic [NUM_CLASSES-1:0][      PTR_W-1:0] queue_head;
  logic [NUM_CLASSES-1:0][      PTR_W-1:0] queue_tail;
  logic [NUM_CLASSES-1:0][     QCNT_W-1:0] queue_count;
  logic [NUM_CLASSES-1:0]                  queue_sane;

  assign mark_in  = bq_valid_i && bq_ready_i && (bq_i.addr == MARK_ADDR);
  assign mark_out = grant_valid_i && (grant_i.burst.addr == MARK_ADDR);

  // Queue state is read through the hierarchy, for the invariants that induction needs.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue_tap
    assign queue_live[c]  = g_queue[c].u_queue.live_q;
    assign queue_head[c]  = g_queue[c].u_queue.head_q;
    assign queue_tail[c]  = g_queue[c].u_queue.tail_q;
    assign queue_count[c] = g_queue[c].u_queue.count_q;
    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_slot
      logic [PTR_W-1:0] offset;  // place of the slot behind the head
      assign offset = PTR_W'(i) - queue_head[c];
      assign queue_window[c][i] = QCNT_W'(offset) < queue_count[c];
      assign queue_foreign[c][i] = g_queue[c].u_queue.slot_q[i].cls != CLASS_W'(c);
      assign queue_stray[c][i] = (g_queue[c].u_queue.slot_q[i].addr == MARK_ADDR) &&
                                 !(mark_enq_q && !mark_grant_q &&
                                   mark_class_q == CLASS_W'(c) && mark_slot_q == PTR_W'(i));
    end
    assign queue_sane[c] = (queue_count[c] <= QCNT_W'(QUEUE_DEPTH)) &&
                           (queue_tail[c] == queue_head[c] + PTR_W'(queue_count[c])) &&
                           ((queue_live[c] & ~queue_window[c]) == '0) &&
                           ((queue_live[c] & queue_foreign[c]) == '0) &&
                           ((queue_live[c] & queue_stray[c]) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_enq_q   <= 1'b0;
      mark_grant_q <= 1'b0;
      mark_class_q <= '0;
      mark_slot_q  <= '0;
    end else begin
      mark_enq_q   <= mark_enq_q || mark_in;
      mark_grant_q <= mark_grant_q || mark_out;
      if (mark_in) begin
        mark_class_q <= bq_i.cls;
        mark_slot_q  <= queue_tail[bq_i.cls];
      end
    end
  end

  // FINISH TAGS
  // Each class is timed against the virtual time of its own tier, weighted or of weight 0.
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] tier_vtime;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] finish;
  logic [    CLASS_W-1:0]             pick_class;
  logic [     VTAG_W-1:0]             pick_cost_q;

  always_comb begin
    pick_class = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      tier_vtime[c] = weighted_i[c] ? vtime_i : vtime0_i;
      finish[c] = (stale_i[c] ? tier_vtime[c] : start_i[c]) + cost[c];
      if (pick_sel_i[c]) begin
        pick_class = CLASS_W'(c);
      end
    end
  end

  // SERVICE SINCE RETURN
  // Origin is the virtual time of the first eligible cycle, served the cost picked since then.
  // A cancelled pick takes its cost back.
  logic [NUM_CLASSES-1:0]             elig_prev_q;
  logic [NUM_CLASSES-1:0]             back;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] origin_q;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] origin;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] served_q;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] served;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] kept;  // served before this cycle, less a cancelled pick
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] lead;  // virtual time the class has not used
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] ahead;  // finish tag above the virtual time
  logic [NUM_CLASSES-1:0]             on_grid;  // tags are multiples of the smallest stride

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      back[c] = elig_i[c] && !elig_prev_q[c];
      kept[c] = served_q[c];
      if (cancel_i && pick_class_i == CLASS_W'(c)) begin
        kept[c] -= pick_cost_q;
      end
      origin[c] = back[c] ? tier_vtime[c] : origin_q[c];
      served[c] = back[c] ? '0 : kept[c];
      if (pick_i && pick_sel_i[c]) begin
        served[c] += cost[c];
      end
      lead[c] = tier_vtime[c] - origin_q[c] - kept[c];
      on_grid[c] = ((start_i[c] | origin_q[c] | served_q[c]) & GRID_MASK) == '0;
      ahead[c] = finish[c] - tier_vtime[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_prev_q <= '0;
      origin_q    <= '0;
      served_q    <= '0;
      pick_cost_q <= '0;
    end else begin
      elig_prev_q <= elig_i;
      origin_q    <= origin;
      served_q    <= served;
      if (pick_i) begin
        pick_cost_q <= cost[pick_class];
      end
    end
  end

  // FINISH ORDER
  logic [NUM_CLASSES-1:0] first;  // contending and ahead of every other contender
  logic [NUM_CLASSES-1:0] least;  // contending with no contender nearer its virtual time

  always_comb begin
    logic [VTAG_W-1:0] diff;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      least[i] = contend_i[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        if (j != i && contend_i[j]) begin
          least[i] &= ahead[i] <= ahead[j];
        end
      end
    end
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      first[i] = contend_i[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        diff = finish[i] - finish[j];
        if (j != i && contend_i[j]) begin
          first[i] &= (i < j) ? (diff == '0 || diff >= HALF_RANGE) : (diff >= HALF_RANGE);
        end
      end
    end
  end

  // PICK IN FLIGHT
  // A WFQ pick waiting for its grant has charged its class and moved the virtual time of its tier
  // to the new start tag, and left the other tier alone.
  logic                   wfq_pending;
  logic                   pick_weighted;
  logic                   pick_charged;
  logic [NUM_CLASSES-1:0] restored_share;
  logic [     VTAG_W-1:0] saved_tier_vtime;
  logic                   saved_on_grid;

  assign wfq_pending = pick_pending_i && !pick_table_i && !mode_i;
  assign pick_weighted = weighted_i[pick_class_i];
  assign saved_tier_vtime = pick_weighted ? saved_vtime_i : saved_vtime0_i;
  assign pick_charged = !stale_q_i[pick_class_i] &&
                        start_q_i[pick_class_i] == saved_start_i + pick_cost_q &&
                        (pick_weighted ? vtime_q_i : vtime0_q_i) == start_q_i[pick_class_i] &&
                        (pick_weighted ? vtime0_q_i == saved_vtime0_i : vtime_q_i == saved_vtime_i);
  assign saved_on_grid = ((saved_start_i | saved_vtime_i | saved_vtime0_i | pick_cost_q |
                           vtime_q_i | vtime0_q_i) & GRID_MASK) == '0;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      restored_share[c] = !elig_prev_q[c] || weighted_i[c] != pick_weighted ||
                          (saved_tier_vtime - origin_q[c] - served_q[c] +
                           ((pick_class_i == CLASS_W'(c)) ? pick_cost_q : '0)) < HALF_RANGE;
    end
  end

  // TABLE MODE
  // The environment writes only the first entries of each table, and the checker keeps its own
  // copy of them. High-priority bytes are counted from the grants, and the bytes picked from each
  // level from the cycle its current entry was loaded.
  localparam int unsigned TABLE_WRITTEN = 4;
  localparam int unsigned HP_W = 21;
  localparam int unsigned SPENT_W = 16;

  logic [1:0][TABLE_WRITTEN-1:0][CLASS_W-1:0] tbl_class_q;
  logic [1:0][TABLE_WRITTEN-1:0][7:0] tbl_weight_q;
  logic tbl_wr;
  logic tbl_wr_level;
  logic [5:0] tbl_wr_index;
  logic [NUM_CLASSES-1:0] low_listed;
  logic low_waiting;  // a listed low-table class is eligible
  logic pick_high_q;
  logic [HP_W-1:0] hp_bytes_q;
  logic [SPENT_W-1:0] pick_bytes;
  logic [1:0][SPENT_W-1:0] spent_q;
  logic [1:0][SPENT_W-1:0] allowed_q;
  logic high_within_limit;
  logic [SPENT_W-1:0] pick_cost_bytes_q;

  assign tbl_wr = reg_wr && (reg_req_i.addr[11:8] == 4'h1 || reg_req_i.addr[11:8] == 4'h2);
  assign tbl_wr_level = reg_req_i.addr[8];
  assign tbl_wr_index = reg_req_i.addr[7:2];
  assign pick_bytes = SPENT_W'(cand_beats[pick_class]) * SPENT_W'(GROUP_BYTES);

  always_comb begin
    low_listed = '0;
    for (int unsigned e = 0; e < TABLE_WRITTEN; e++) begin
      if (tbl_weight_q[0][e] != '0) begin
        low_listed[tbl_class_q[0][e]] = 1'b1;
      end
    end
  end

  assign low_waiting = |(low_listed & elig_i);
  assign high_within_limit = hp_limit_i == 8'hff || hp_bytes_q < (HP_W'(hp_limit_i) << 12);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_class_q  <= '0;
      tbl_weight_q <= '0;
      pick_high_q  <= 1'b0;
      hp_bytes_q   <= '0;
      spent_q      <= '0;
      allowed_q    <= '0;
    end else begin
      if (tbl_wr && tbl_wr_index < 6'(TABLE_WRITTEN)) begin
        tbl_class_q[tbl_wr_level][tbl_wr_index[1:0]]  <= reg_req_i.wdata[CLASS_W-1:0];
        tbl_weight_q[tbl_wr_level][tbl_wr_index[1:0]] <= reg_req_i.wdata[15:8];
      end
      if (pick_i) begin
        pick_high_q <= tbl_level_i;
      end
      if (grant_valid_i && mode_i) begin
        if (!pick_high_q) begin
          hp_bytes_q <= '0;
        end else begin
          hp_bytes_q <= (hp_bytes_q > ~HP_W'(grant_beats) * HP_W'(GROUP_BYTES)) ? '1 :
                        hp_bytes_q + HP_W'(grant_beats) * HP_W'(GROUP_BYTES);
        end
      end
      for (int unsigned l = 0; l < 2; l++) begin
        if (tbl_load_i[l]) begin
          spent_q[l]   <= '0;
          allowed_q[l] <= SPENT_W'(tbl_weight_q[l][tbl_load_index_i[l][1:0]]) * 16'd64;
        end else if (pick_i && mode_i && tbl_level_i == l[0]) begin
          spent_q[l] <= spent_q[l] + pick_bytes;
        end else if (cancel_i && pick_high_q == l[0]) begin
          spent_q[l] <= spent_q[l] - SPENT_W'(pick_cost_bytes_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_cost_bytes_q <= '0;
    end else if (pick_i) begin
      pick_cost_bytes_q <= pick_bytes;
    end
  end

  // CONTENTION
  // A class of weight 0 contends exactly when no weighted class is eligible.
  logic [NUM_CLASSES-1:0] spec_contend;

  assign spec_contend = (|(elig_i & weighted_i)) ? (elig_i & weighted_i) : elig_i;

`ifdef FORMAL
  // FORMAL CHECKS
  // The proof engines take one clocked expression per assertion.
  mark_unique :
  assume property (@(posedge clk_i) !rst_ni || !(mark_in && mark_enq_q));

  grant_within_credit :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || head_ok[grant_class]);
  grant_within_quota :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || held_q[grant_class] < COUNT_W'(quota_q[grant_class]));
  grant_within_fabric_credit :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || 16'(owed_q[grant_class]) + 16'(grant_beats) <= credit_q[grant_class]);
  grant_takes_head :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || (head_valid_i[grant_class] && grant_i.burst == head_i[grant_class]));
  grant_of_pick :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || (pick_pending_i && pick_class_i == grant_class));
  no_grant_on_hold :
  assert property (@(posedge clk_i) !rst_ni || !hold_i || (!grant_valid_i && !pick_i));
  pick_first_finish :
  assert property (@(posedge clk_i) !rst_ni || mode_i || !pick_i || first[pick_class]);
  pick_least_ahead :
  assert property (@(posedge clk_i) !rst_ni || mode_i || !pick_i || least[pick_class]);
  pick_one_class :
  assert property (@(posedge clk_i) !rst_ni || !pick_i || (pick_sel_i != '0 && (pick_sel_i & (pick_sel_i - 1'b1)) == '0));
  pick_behind_grant :
  assert property (@(posedge clk_i) !rst_ni || !pick_i || !pick_pending_i || grant_valid_i);
  waiting_class :
  assert property (@(posedge clk_i) !rst_ni || pick_waiting_i == in_flight);
  contend_as_specified :
  assert property (@(posedge clk_i) !rst_ni || cancel_i || contend_i == spec_contend);
  eligible_as_specified :
  assert property (@(posedge clk_i) !rst_ni || elig_i == spec_elig);
  grant_once :
  assert property (@(posedge clk_i) !rst_ni || !mark_out || (mark_enq_q && !mark_grant_q));
  granted_after_enqueue :
  assert property (@(posedge clk_i) !rst_ni || !mark_grant_q || mark_enq_q);
  limits_as_written :
  assert property (@(posedge clk_i) !rst_ni || (quota_i == quota_q && credit_i == credit_q));
  strides_in_range :
  assert property (@(posedge clk_i) !rst_ni || stride_fits);

  pick_charged_in_flight :
  assert property (@(posedge clk_i) !rst_ni || !wfq_pending || pick_charged);
  saved_tags_on_grid :
  assert property (@(posedge clk_i) !rst_ni || saved_on_grid);
  table_writes_in_range :
  assert property (@(posedge clk_i) !rst_ni || !tbl_wr || tbl_wr_index < 6'(TABLE_WRITTEN));
  table_high_limit :
  assert property (@(posedge clk_i) !rst_ni || !(pick_i && mode_i && tbl_level_i && low_waiting) ||
                   high_within_limit);
  table_low_no_accrual :
  assert property (@(posedge clk_i) !rst_ni || !mode_i || spent_q[0] < allowed_q[0] + 16'(BURST_BYTES));
  table_high_no_accrual :
  assert property (@(posedge clk_i) !rst_ni || !mode_i || spent_q[1] < allowed_q[1] + 16'(BURST_BYTES));
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    queue_consistent :
    assert property (@(posedge clk_i) !rst_ni || queue_sane[c]);
    tags_counted :
    assert property (@(posedge clk_i) !rst_ni || COUNT_W'(used_i[c]) == held_q[c]);
    beats_counted :
    assert property (@(posedge clk_i) !rst_ni || COUNT_W'(flight_i[c]) == owed_q[c]);
    stale_when_blocked :
    assert property (@(posedge clk_i) !rst_ni || mode_i || stale_i[c] == !elig_prev_q[c]);
    restamp_on_return :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !back[c] || finish[c] == tier_vtime[c] + cost[c]);
    finish_near_vtime :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !elig_i[c] || ahead[c] <= cost[c]);
    start_from_origin :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !elig_prev_q[c] ||
                     start_i[c] == origin_q[c] + kept[c]);
    service_within_share :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !elig_prev_q[c] || lead[c] < HALF_RANGE);
    tags_on_grid :
    assert property (@(posedge clk_i) !rst_ni || (on_grid[c] && (tier_vtime[c] & GRID_MASK) == '0));
    share_within_restored :
    assert property (@(posedge clk_i) !rst_ni || !wfq_pending || restored_share[c]);
  end
`else
  // SIMULATION CHECKS
  int unsigned failures = 0;

  mark_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_enq_q |-> !mark_in)
  else begin
    failures++;
    $error("mark_unique");
  end
  grant_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> head_ok[grant_class])
  else begin
    failures++;
    $error("grant_within_credit");
  end
  grant_within_quota :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> held_q[grant_class] < COUNT_W'(quota_q[grant_class]))
  else begin
    failures++;
    $error("grant_within_quota");
  end
  grant_within_fabric_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> 16'(owed_q[grant_class]) + 16'(grant_beats) <= credit_q[grant_class])
  else begin
    failures++;
    $error("grant_within_fabric_credit");
  end
  grant_takes_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> head_valid_i[grant_class] && grant_i.burst == head_i[grant_class])
  else begin
    failures++;
    $error("grant_takes_head");
  end
  grant_of_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> pick_pending_i && pick_class_i == grant_class)
  else begin
    failures++;
    $error("grant_of_pick");
  end
  no_grant_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !grant_valid_i && !pick_i)
  else begin
    failures++;
    $error("no_grant_on_hold");
  end
  pick_first_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i && !mode_i |-> first[pick_class])
  else begin
    failures++;
    $error("pick_first_finish");
  end
  pick_least_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i && !mode_i |-> least[pick_class])
  else begin
    failures++;
    $error("pick_least_ahead");
  end
  pick_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i |-> (pick_sel_i != '0 && (pick_sel_i & (pick_sel_i - 1'b1)) == '0))
  else begin
    failures++;
    $error("pick_one_class");
  end
  pick_behind_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i && pick_pending_i |-> grant_valid_i)
  else begin
    failures++;
    $error("pick_behind_grant");
  end
  waiting_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_waiting_i == in_flight)
  else begin
    failures++;
    $error("waiting_class");
  end
  contend_as_specified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cancel_i |-> contend_i == spec_contend)
  else begin
    failures++;
    $error("contend_as_specified");
  end
  eligible_as_specified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elig_i == spec_elig)
  else begin
    failures++;
    $error("eligible_as_specified");
  end
  grant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_out |-> mark_enq_q && !mark_grant_q)
  else begin
    failures++;
    $error("grant_once");
  end
  granted_after_enqueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_grant_q |-> mark_enq_q)
  else begin
    failures++;
    $error("granted_after_enqueue");
  end
  limits_as_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quota_i == quota_q && credit_i == credit_q)
  else begin
    failures++;
    $error("limits_as_written");
  end
  strides_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stride_fits)
  else begin
    failures++;
    $error("strides_in_range");
  end

  pick_charged_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfq_pending |-> pick_charged)
  else begin
    failures++;
    $error("pick_charged_in_flight");
  end
  saved_tags_on_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) saved_on_grid)
  else begin
    failures++;
    $error("saved_tags_on_grid");
  end
  table_writes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_wr |-> tbl_wr_index < 6'(TABLE_WRITTEN))
  else begin
    failures++;
    $error("table_writes_in_range");
  end
  table_high_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_i && mode_i && tbl_level_i && low_waiting |-> high_within_limit)
  else begin
    failures++;
    $error("table_high_limit");
  end
  table_low_no_accrual :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_i |-> spent_q[0] < allowed_q[0] + 16'(BURST_BYTES))
  else begin
    failures++;
    $error("table_low_no_accrual");
  end
  table_high_no_accrual :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_i |-> spent_q[1] < allowed_q[1] + 16'(BURST_BYTES))
  else begin
    failures++;
    $error("table_high_no_accrual");
  end
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    queue_consistent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_sane[c])
    else begin
      failures++;
      $error("queue_consistent %0d", c);
    end
    tags_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) COUNT_W'(used_i[c]) == held_q[c])
    else begin
      failures++;
      $error("tags_counted %0d", c);
    end
    beats_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) COUNT_W'(flight_i[c]) == owed_q[c])
    else begin
      failures++;
      $error("beats_counted %0d", c);
    end
    stale_when_blocked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_i |-> stale_i[c] == !elig_prev_q[c])
    else begin
      failures++;
      $error("stale_when_blocked %0d", c);
    end
    restamp_on_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni) back[c] && !mode_i |-> finish[c] == tier_vtime[c] + cost[c])
    else begin
      failures++;
      $error("restamp_on_return %0d", c);
    end
    finish_near_vtime :
    assert property (@(posedge clk_i) disable iff (!rst_ni) elig_i[c] && !mode_i |-> ahead[c] <= cost[c])
    else begin
      failures++;
      $error("finish_near_vtime %0d", c);
    end
    start_from_origin :
    assert property (@(posedge clk_i) disable iff (!rst_ni) elig_prev_q[c] && !mode_i |-> start_i[c] == origin_q[c] + kept[c])
    else begin
      failures++;
      $error("start_from_origin %0d", c);
    end
    service_within_share :
    assert property (@(posedge clk_i) disable iff (!rst_ni) elig_prev_q[c] && !mode_i |-> lead[c] < HALF_RANGE)
    else begin
      failures++;
      $error("service_within_share %0d", c);
    end
    tags_on_grid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) on_grid[c] && (tier_vtime[c] & GRID_MASK) == '0)
    else begin
      failures++;
      $error("tags_on_grid %0d", c);
    end
    share_within_restored :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wfq_pending |-> restored_share[c])
    else begin
      failures++;
      $error("share_within_restored %0d", c);
    end
  end
`endif

endmodule
