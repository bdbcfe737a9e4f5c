// Checks of the scheduler's byte-metered WFQ mode, bound into elk_qos.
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
    input logic         [NUM_CLASSES-1:0]               head_valid_i,
    input elk_burst_t   [NUM_CLASSES-1:0]               head_i,
    input logic         [NUM_CLASSES-1:0]               elig_i,
    input logic         [NUM_CLASSES-1:0][STRIDE_W-1:0] stride_i,
    input logic         [NUM_CLASSES-1:0][         7:0] quota_i,
    input logic         [NUM_CLASSES-1:0][        15:0] credit_i,
    input logic         [NUM_CLASSES-1:0][  USED_W-1:0] used_i,
    input logic         [NUM_CLASSES-1:0][FLIGHT_W-1:0] flight_i,
    input logic         [NUM_CLASSES-1:0]               stale_i,
    input logic         [NUM_CLASSES-1:0][  VTAG_W-1:0] start_i,
    input logic         [NUM_CLASSES-1:0][  VTAG_W-1:0] finish_i,
    input logic         [     VTAG_W-1:0]               vtime_i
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
  logic [NUM_CLASSES-1:0][  BEAT_W:0] head_beats;
  logic [NUM_CLASSES-1:0]             spec_elig;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] cost;
  logic                               stride_fits;  // weight 0 has the largest stride, 2^20

  always_comb begin
    stride_fits = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      stride_fits &= stride_i[c] <= STRIDE_W'(1 << 20);
      stride_fits &= (stride_i[c] & STRIDE_W'(GRID_MASK)) == '0;
      head_beats[c] = {1'b0, head_i[c].beats_m1} + (BEAT_W + 1)'(1);
      spec_elig[c] = head_valid_i[c] && (held_q[c] < COUNT_W'(quota_q[c])) &&
                     (16'(owed_q[c]) + 16'(head_beats[c]) <= credit_q[c]);
      cost[c] = '0;
      for (int unsigned b = 0; b <= BEAT_W; b++) begin
        if (head_beats[c][b]) begin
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

  // SERVICE SINCE RETURN
  // Origin is the virtual time of the first eligible cycle, served the cost granted since then.
  logic [NUM_CLASSES-1:0]             elig_prev_q;
  logic [NUM_CLASSES-1:0]             back;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] origin_q;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] origin;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] served_q;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] served;
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] lead;  // virtual time the class has not used
  logic [NUM_CLASSES-1:0][VTAG_W-1:0] ahead;  // finish tag above the virtual time
  logic [NUM_CLASSES-1:0]             on_grid;  // tags are multiples of the smallest stride

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      back[c]   = elig_i[c] && !elig_prev_q[c];
      origin[c] = back[c] ? vtime_i : origin_q[c];
      served[c] = back[c] ? '0 : served_q[c];
      if (grant_valid_i && grant_class == CLASS_W'(c)) begin
        served[c] += cost[c];
      end
      lead[c] = vtime_i - origin_q[c] - served_q[c];
      on_grid[c] = ((start_i[c] | origin_q[c] | served_q[c]) & GRID_MASK) == '0;
      ahead[c] = finish_i[c] - vtime_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_prev_q <= '0;
      origin_q    <= '0;
      served_q    <= '0;
    end else begin
      elig_prev_q <= elig_i;
      origin_q    <= origin;
      served_q    <= served;
    end
  end

  // FINISH ORDER
  logic [NUM_CLASSES-1:0] first;  // eligible and ahead of every other eligible class
  logic [NUM_CLASSES-1:0] least;  // eligible with no eligible class nearer the virtual time

  always_comb begin
    logic [VTAG_W-1:0] diff;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      least[i] = elig_i[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        if (j != i && elig_i[j]) begin
          least[i] &= ahead[i] <= ahead[j];
        end
      end
    end
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      first[i] = elig_i[i];
      for (int unsigned j = 0; j < NUM_CLASSES; j++) begin
        diff = finish_i[i] - finish_i[j];
        if (j != i && elig_i[j]) begin
          first[i] &= (i < j) ? (diff == '0 || diff >= HALF_RANGE) : (diff >= HALF_RANGE);
        end
      end
    end
  end

`ifdef FORMAL
  // FORMAL CHECKS
  // The proof engines take one clocked expression per assertion.
  mark_unique :
  assume property (@(posedge clk_i) !rst_ni || !(mark_in && mark_enq_q));

  grant_within_credit :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i || spec_elig[grant_class]);
  grant_takes_head :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i ||
                   (head_valid_i[grant_class] && grant_i.burst == head_i[grant_class]));
  grant_first_finish :
  assert property (@(posedge clk_i) !rst_ni || mode_i || !grant_valid_i || first[grant_class]);
  grant_least_ahead :
  assert property (@(posedge clk_i) !rst_ni || mode_i || !grant_valid_i || least[grant_class]);
  eligible_as_specified :
  assert property (@(posedge clk_i) !rst_ni || elig_i == spec_elig);
  grant_once :
  assert property (@(posedge clk_i) !rst_ni || !mark_out || (mark_enq_q && !mark_grant_q));
  granted_after_enqueue :
  assert property (@(posedge clk_i) !rst_ni || !mark_grant_q || mark_enq_q);
  wfq_mode :
  assert property (@(posedge clk_i) !rst_ni || !mode_i);
  limits_as_written :
  assert property (@(posedge clk_i) !rst_ni || (quota_i == quota_q && credit_i == credit_q));
  strides_in_range :
  assert property (@(posedge clk_i) !rst_ni || stride_fits);
  stale_when_blocked :
  assert property (@(posedge clk_i) !rst_ni || stale_i == ~elig_prev_q);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    queue_consistent :
    assert property (@(posedge clk_i) !rst_ni || queue_sane[c]);
    tags_counted :
    assert property (@(posedge clk_i) !rst_ni || COUNT_W'(used_i[c]) == held_q[c]);
    beats_counted :
    assert property (@(posedge clk_i) !rst_ni || COUNT_W'(flight_i[c]) == owed_q[c]);
    restamp_on_return :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !back[c] ||
                     finish_i[c] == vtime_i + cost[c]);
    finish_near_vtime :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !elig_i[c] || ahead[c] <= cost[c]);
    start_from_origin :
    assert property (@(posedge clk_i) !rst_ni || !elig_prev_q[c] ||
                     start_i[c] == origin_q[c] + served_q[c]);
    service_within_share :
    assert property (@(posedge clk_i) !rst_ni || mode_i || !elig_prev_q[c] || lead[c] < HALF_RANGE);
    tags_on_grid :
    assert property (@(posedge clk_i) !rst_ni || (on_grid[c] && (vtime_i & GRID_MASK) == '0));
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> spec_elig[grant_class])
  else begin
    failures++;
    $error("grant_within_credit");
  end
  grant_takes_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_i |-> head_valid_i[grant_class] && grant_i.burst == head_i[grant_class])
  else begin
    failures++;
    $error("grant_takes_head");
  end
  grant_first_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_i && !mode_i |-> first[grant_class])
  else begin
    failures++;
    $error("grant_first_finish");
  end
  grant_least_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_i && !mode_i |-> least[grant_class])
  else begin
    failures++;
    $error("grant_least_ahead");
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
  wfq_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_i)
  else begin
    failures++;
    $error("wfq_mode");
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
  stale_when_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> stale_i == ~$past(elig_i))
  else begin
    failures++;
    $error("stale_when_blocked");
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
    restamp_on_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !elig_i[c] ##1 elig_i[c] && !mode_i |-> finish_i[c] == vtime_i + cost[c])
    else begin
      failures++;
      $error("restamp_on_return %0d", c);
    end
    finish_near_vtime :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     elig_i[c] && !mode_i |-> ahead[c] <= cost[c])
    else begin
      failures++;
      $error("finish_near_vtime %0d", c);
    end
    start_from_origin :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     elig_i[c] |=> start_i[c] == origin_q[c] + served_q[c])
    else begin
      failures++;
      $error("start_from_origin %0d", c);
    end
    service_within_share :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     elig_i[c] && !mode_i |=> lead[c] < HALF_RANGE)
    else begin
      failures++;
      $error("service_within_share %0d", c);
    end
    tags_on_grid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     on_grid[c] && (vtime_i & GRID_MASK) == '0)
    else begin
      failures++;
      $error("tags_on_grid %0d", c);
    end
  end
`endif

endmodule
