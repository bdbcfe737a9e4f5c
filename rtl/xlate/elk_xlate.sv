// Block-table translator: a cache of block-table lines and the walks that fill it.
module elk_xlate
  import elk_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           req_valid_i,
    // The context of a lookup does not change its translation.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_xl_req_t                    req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   BLOCK_W-1:0] req_last_block_i,  // last block of the sequence
    output logic                           req_ready_o,
    output logic                           rsp_valid_o,
    output elk_xl_rsp_t                    rsp_o,
    output logic                           walk_done_valid_o,
    output logic          [    WALK_W-1:0] walk_done_o,
    output logic                           walk_valid_o,
    output elk_walk_req_t                  walk_o,
    input  logic                           walk_ready_i,
    input  logic                           rvalid_i,
    input  logic          [  AXI_ID_W-1:0] rid_i,
    input  logic          [AXI_DATA_W-1:0] rdata_i,
    input  logic          [           1:0] rresp_i,
    input  logic                           rlast_i,
    output logic                           rready_o,
    input  logic                           inv_valid_i,
    input  logic          [  SEQ_ID_W-1:0] inv_seq_i,
    // The context flush is not used yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           flush_valid_i,
    input  logic          [     CTX_W-1:0] flush_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           cnt_walk_o,
    output logic                           idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned BT_ENTRY_BYTES = 8;
  localparam int unsigned LINE_ENTRIES = BT_LINE_BYTES / BT_ENTRY_BYTES;
  localparam int unsigned NUM_LINES = XLATE_ENTRIES / LINE_ENTRIES;
  localparam int unsigned LINE_SEL_W = $clog2(NUM_LINES);
  localparam int unsigned ENTRY_W = $clog2(LINE_ENTRIES);
  localparam int unsigned LINE_IDX_W = BLOCK_W - ENTRY_W;  // line number inside a block table
  localparam int unsigned LINE_BITS = BT_LINE_BYTES * 8;
  localparam int unsigned BEAT_CNT_W = (WALK_BEATS > 1) ? $clog2(WALK_BEATS) : 1;
  localparam int unsigned BASE_W = ADDR_W - 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [1:0] {
    WALK_FREE,
    WALK_ISSUE,  // waiting for the AR channel
    WALK_DATA,   // AR sent, waiting for R beats
    WALK_FINISH  // installed; walk_done follows next cycle
  } walk_state_e;

  typedef struct packed {
    logic               fault;
    logic [FRAME_W-1:0] frame;
    logic [15:0]        k_scale;
    logic [15:0]        v_scale;
  } xl_entry_t;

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

  assign req_ready_o = run_q;
  assign rready_o = run_q;

  // CACHE LINES
  logic        [ NUM_LINES-1:0]                   line_valid_q;
  logic        [ NUM_LINES-1:0]                   line_fresh_q;  // not yet hit since install
  logic        [ NUM_LINES-1:0][    SEQ_ID_W-1:0] line_seq_q;
  logic        [ NUM_LINES-1:0][  LINE_IDX_W-1:0] line_idx_q;
  xl_entry_t   [ NUM_LINES-1:0][LINE_ENTRIES-1:0] line_entry_q;
  logic        [ NUM_LINES-2:0]                   plru_q;

  // WALK SLOTS
  walk_state_e [ NUM_WALKS-1:0]                   walk_state_q;
  logic        [ NUM_WALKS-1:0][    SEQ_ID_W-1:0] walk_seq_q;
  logic        [ NUM_WALKS-1:0][  LINE_IDX_W-1:0] walk_idx_q;
  logic        [ NUM_WALKS-1:0][      ADDR_W-1:0] walk_addr_q;
  logic        [ NUM_WALKS-1:0]                   walk_killed_q;
  logic        [ NUM_WALKS-1:0]                   walk_err_q;
  logic        [ NUM_WALKS-1:0]                   walk_spec_q;  // next-line fetch, no gather waits
  logic        [ NUM_WALKS-1:0][  BEAT_CNT_W-1:0] walk_beat_q;
  logic        [ NUM_WALKS-1:0][   LINE_BITS-1:0] walk_buf_q;
  logic        [ NUM_WALKS-1:0][   NUM_WALKS-1:0] older_q;  // older_q[i][j]: i allocated before j

  // LOOKUP
  logic                                           lookup;
  logic        [LINE_IDX_W-1:0]                   req_line;
  logic        [   ENTRY_W-1:0]                   req_entry;
  logic                                           req_inv;
  logic        [ NUM_LINES-1:0]                   hit_vec;
  logic                                           hit;
  logic        [LINE_SEL_W-1:0]                   hit_line;
  xl_entry_t                                      hit_entry;
  logic        [ NUM_WALKS-1:0]                   walk_live;
  logic        [ NUM_WALKS-1:0]                   join_vec;
  logic                                           join_walk;
  logic        [    WALK_W-1:0]                   join_id;
  logic        [ NUM_WALKS-1:0]                   walk_free;
  logic                                           any_free;
  logic                                           two_free;
  logic        [    WALK_W-1:0]                   free_id;
  logic        [    WALK_W-1:0]                   wait_id;
  logic                                           demand_alloc;

  assign lookup = req_valid_i && req_ready_o;
  assign req_line = req_i.block[BLOCK_W-1:ENTRY_W];
  assign req_entry = req_i.block[ENTRY_W-1:0];

  // A lookup in the cycle of an invalidate of its sequence is ordered after the invalidate.
  assign req_inv = inv_valid_i && (inv_seq_i == req_i.seq_id);

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      hit_vec[l] = line_valid_q[l] && (line_seq_q[l] == req_i.seq_id) &&
                   (line_idx_q[l] == req_line) && !req_inv;
    end
    hit = |hit_vec;
    hit_line = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (hit_vec[l]) begin
        hit_line = LINE_SEL_W'(l);
      end
    end
    hit_entry = line_entry_q[hit_line][req_entry];
  end

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_live[w] = (walk_state_q[w] == WALK_ISSUE || walk_state_q[w] == WALK_DATA) &&
                     !walk_killed_q[w];
      join_vec[w] = walk_live[w] && (walk_seq_q[w] == req_i.seq_id) &&
                    (walk_idx_q[w] == req_line) && !req_inv;
      walk_free[w] = (walk_state_q[w] == WALK_FREE);
    end
    join_walk = |join_vec;
    join_id   = '0;
    free_id   = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (join_vec[w]) begin
        join_id = WALK_W'(w);
      end
      if (walk_free[w]) begin
        free_id = WALK_W'(w);
      end
    end
    any_free = |walk_free;
    two_free = 1'b0;
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      for (int unsigned j = i + 1; j < NUM_WALKS; j++) begin
        two_free |= walk_free[i] && walk_free[j];
      end
    end
  end

  // With every slot busy, a miss names the oldest walk still waiting for data, and the gather
  // retries after its done. A walk already installed is never named, because its done pulse
  // would coincide with the miss response.
  logic [NUM_WALKS-1:0] walk_pending;

  always_comb begin
    logic oldest;
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      walk_pending[i] = (walk_state_q[i] == WALK_ISSUE) || (walk_state_q[i] == WALK_DATA);
    end
    wait_id = '0;
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      oldest = 1'b1;
      for (int unsigned j = 0; j < NUM_WALKS; j++) begin
        if (j != i && walk_pending[j] && !older_q[i][j]) begin
          oldest = 1'b0;
        end
      end
      if (walk_pending[i] && oldest) begin
        wait_id = WALK_W'(i);
      end
    end
  end

  assign demand_alloc = lookup && !hit && !join_walk && any_free;

  // NEXT-LINE FETCH
  // The first hit on a line fetches the following line of the same table. It needs two free
  // slots, so a prefetch never takes the last slot from a demand miss.
  logic [LINE_IDX_W-1:0] next_line;
  logic                  next_cached;
  logic                  next_walked;
  logic                  prefetch;

  assign next_line = req_line + LINE_IDX_W'(1);

  always_comb begin
    next_cached = 1'b0;
    next_walked = 1'b0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      next_cached |= line_valid_q[l] && (line_seq_q[l] == req_i.seq_id) &&
                     (line_idx_q[l] == next_line);
    end
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      next_walked |= walk_live[w] && (walk_seq_q[w] == req_i.seq_id) &&
                     (walk_idx_q[w] == next_line);
    end
  end

  // The next line must hold an entry of the sequence, so that a fetch never reads past the end
  // of a block table.
  logic [LINE_IDX_W-1:0] last_line;

  assign last_line = req_last_block_i[BLOCK_W-1:ENTRY_W];
  assign prefetch = lookup && hit && line_fresh_q[hit_line] && (req_line < last_line) &&
                    !next_cached && !next_walked && two_free;

  // WALK ALLOCATION
  logic                  alloc;
  logic [LINE_IDX_W-1:0] alloc_line;
  logic [    ADDR_W-1:0] alloc_addr;

  assign alloc = demand_alloc || prefetch;
  assign alloc_line = prefetch ? next_line : req_line;
  assign alloc_addr = {req_i.bt_base + BASE_W'(alloc_line), 6'b0};

  // AR ORDER
  logic [NUM_WALKS-1:0][WALK_W-1:0] issue_fifo_q;
  logic [     WALK_W:0]             issue_count_q;
  logic                             issue_pop;

  assign walk_valid_o = (issue_count_q != '0);
  assign walk_o.walk = issue_fifo_q[0];
  assign walk_o.addr = walk_addr_q[issue_fifo_q[0]];
  assign issue_pop = walk_valid_o && walk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_fifo_q  <= '0;
      issue_count_q <= '0;
    end else begin
      if (issue_pop) begin
        for (int unsigned i = 0; i + 1 < NUM_WALKS; i++) begin
          issue_fifo_q[i] <= issue_fifo_q[i+1];
        end
      end
      if (alloc) begin
        issue_fifo_q[issue_count_q-(WALK_W+1)'(issue_pop)] <= free_id;
      end
      issue_count_q <= issue_count_q + (WALK_W + 1)'(alloc) - (WALK_W + 1)'(issue_pop);
    end
  end

  // R BEATS
  logic [   WALK_W-1:0] r_walk;
  logic                 r_last;
  logic [LINE_BITS-1:0] r_line;
  logic                 r_err;
  logic                 r_kill;
  logic                 install;

  assign r_walk  = WALK_W'(rid_i - AXI_ID_W'(WALK_ID_BASE));
  assign r_last  = rvalid_i && rlast_i;
  assign r_err   = walk_err_q[r_walk] || (rresp_i != RESP_OKAY);
  assign r_kill  = walk_killed_q[r_walk] || (inv_valid_i && (inv_seq_i == walk_seq_q[r_walk]));

  // A next-line fetch that no gather has joined and that got an error response installs
  // nothing. The error is then seen only by a gather that walks the line itself.
  logic r_spec_err;

  assign r_spec_err = walk_spec_q[r_walk] && !(lookup && join_vec[r_walk]) && r_err;
  assign install = r_last && !r_kill && !r_spec_err;

  always_comb begin
    r_line = walk_buf_q[r_walk];
    if (WALK_BEATS > 1) begin
      r_line[walk_beat_q[r_walk]*AXI_DATA_W+:AXI_DATA_W] = rdata_i;
    end else begin
      r_line[AXI_DATA_W-1:0] = rdata_i;
    end
  end

  // VICTIM
  logic [ NUM_LINES-1:0] inv_lines;
  logic [ NUM_LINES-1:0] kept_lines;
  logic [LINE_SEL_W-1:0] victim;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      inv_lines[l] = inv_valid_i && (line_seq_q[l] == inv_seq_i);
    end
    kept_lines = line_valid_q & ~inv_lines;
    victim = plru_victim(plru_q);
    for (int l = NUM_LINES - 1; l >= 0; l--) begin
      if (!kept_lines[l]) begin
        victim = LINE_SEL_W'(l);
      end
    end
  end

  // Tree pseudo-LRU: node n has children 2n+1 and 2n+2, and a set bit points right.
  function automatic logic [LINE_SEL_W-1:0] plru_victim(input logic [NUM_LINES-2:0] tree);
    int unsigned node = 0;
    logic [LINE_SEL_W-1:0] line = '0;
    for (int unsigned level = 0; level < LINE_SEL_W; level++) begin
      line = {line[LINE_SEL_W-2:0], tree[node]};
      node = 2 * node + 1 + int'(tree[node]);
    end
    return line;
  endfunction

  function automatic logic [NUM_LINES-2:0] plru_touch(input logic [NUM_LINES-2:0] tree,
                                                      input logic [LINE_SEL_W-1:0] line);
    int unsigned node = 0;
    logic [NUM_LINES-2:0] result = tree;
    for (int unsigned level = 0; level < LINE_SEL_W; level++) begin
      result[node] = !line[LINE_SEL_W-1-level];
      node = 2 * node + 1 + int'(line[LINE_SEL_W-1-level]);
    end
    return result;
  endfunction

  // The reserved bits of an entry are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xl_entry_t decode_entry(input elk_bt_entry_t raw, input logic err);
    decode_entry.fault   = err || !raw.valid;
    decode_entry.frame   = (err || !raw.valid) ? '0 : raw.frame;
    decode_entry.k_scale = (err || !raw.valid) ? '0 : raw.k_scale;
    decode_entry.v_scale = (err || !raw.valid) ? '0 : raw.v_scale;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CACHE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_fresh_q <= '0;
      line_seq_q <= '0;
      line_idx_q <= '0;
      plru_q <= '0;
    end else begin
      logic [NUM_LINES-2:0] plru_d;
      plru_d = plru_q;
      line_valid_q <= kept_lines;
      if (lookup && hit) begin
        line_fresh_q[hit_line] <= 1'b0;
        plru_d = plru_touch(plru_d, hit_line);
      end
      if (install) begin
        line_valid_q[victim] <= 1'b1;
        line_fresh_q[victim] <= 1'b1;
        line_seq_q[victim]   <= walk_seq_q[r_walk];
        line_idx_q[victim]   <= walk_idx_q[r_walk];
        plru_d = plru_touch(plru_d, victim);
      end
      plru_q <= plru_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
        line_entry_q[victim][e] <= decode_entry(r_line[e*64+:64], r_err);
      end
    end
  end

  // WALK UPDATE
  logic [NUM_WALKS-1:0] walk_inv;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_inv[w] = inv_valid_i && (walk_seq_q[w] == inv_seq_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= {NUM_WALKS{WALK_FREE}};
      walk_seq_q <= '0;
      walk_idx_q <= '0;
      walk_addr_q <= '0;
      walk_killed_q <= '0;
      walk_err_q <= '0;
      walk_spec_q <= '0;
      walk_beat_q <= '0;
      older_q <= '0;
    end else begin
      walk_killed_q <= walk_killed_q | walk_inv;
      if (lookup && join_walk) begin
        walk_spec_q[join_id] <= 1'b0;
      end
      for (int unsigned w = 0; w < NUM_WALKS; w++) begin
        if (walk_state_q[w] == WALK_FINISH) begin
          walk_state_q[w] <= WALK_FREE;
        end
      end
      if (issue_pop) begin
        walk_state_q[issue_fifo_q[0]] <= WALK_DATA;
      end
      if (rvalid_i) begin
        walk_err_q[r_walk]  <= r_err;
        walk_beat_q[r_walk] <= walk_beat_q[r_walk] + BEAT_CNT_W'(1);
        if (rlast_i) begin
          walk_state_q[r_walk] <= WALK_FINISH;
        end
      end
      if (alloc) begin
        walk_state_q[free_id] <= WALK_ISSUE;
        walk_seq_q[free_id] <= req_i.seq_id;
        walk_idx_q[free_id] <= alloc_line;
        walk_addr_q[free_id] <= alloc_addr;
        walk_killed_q[free_id] <= 1'b0;
        walk_err_q[free_id] <= 1'b0;
        walk_spec_q[free_id] <= prefetch;
        walk_beat_q[free_id] <= '0;
        for (int unsigned j = 0; j < NUM_WALKS; j++) begin
          older_q[free_id][j] <= 1'b0;
          older_q[j][free_id] <= (WALK_W'(j) != free_id);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      walk_buf_q[r_walk] <= r_line;
    end
  end

  // RESPONSE AND DONE
  logic                     rsp_valid_q;
  elk_xl_rsp_t              rsp_q;
  logic                     done_valid_q;
  logic        [WALK_W-1:0] done_q;
  logic                     cnt_walk_q;
  logic                     finishing;
  logic        [WALK_W-1:0] finishing_id;

  always_comb begin
    finishing = 1'b0;
    finishing_id = '0;
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      if (walk_state_q[w] == WALK_FINISH) begin
        finishing = 1'b1;
        finishing_id = WALK_W'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      done_valid_q <= 1'b0;
      done_q <= '0;
      cnt_walk_q <= 1'b0;
    end else begin
      rsp_valid_q <= lookup;
      if (lookup) begin
        rsp_q <= '0;
        if (hit) begin
          rsp_q.status  <= hit_entry.fault ? XL_FAULT : XL_HIT;
          rsp_q.frame   <= hit_entry.frame;
          rsp_q.k_scale <= hit_entry.k_scale;
          rsp_q.v_scale <= hit_entry.v_scale;
        end else begin
          rsp_q.status <= XL_MISS;
          rsp_q.walk   <= join_walk ? join_id : (any_free ? free_id : wait_id);
        end
      end
      done_valid_q <= finishing;
      done_q <= finishing_id;
      cnt_walk_q <= issue_pop;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign walk_done_valid_o = done_valid_q;
  assign walk_done_o = done_q;
  assign cnt_walk_o = cnt_walk_q;

  always_comb begin
    idle_o = 1'b1;
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      idle_o &= (walk_state_q[w] == WALK_FREE);
    end
  end

  // ASSERTIONS
  logic dup_line;
  logic dup_walk;
  logic finish_multi;

  always_comb begin
    dup_line = 1'b0;
    dup_walk = 1'b0;
    finish_multi = 1'b0;
    for (int unsigned i = 0; i < NUM_LINES; i++) begin
      for (int unsigned j = i + 1; j < NUM_LINES; j++) begin
        dup_line |= line_valid_q[i] && line_valid_q[j] && (line_seq_q[i] == line_seq_q[j]) &&
                    (line_idx_q[i] == line_idx_q[j]);
      end
    end
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      for (int unsigned j = i + 1; j < NUM_WALKS; j++) begin
        dup_walk |= walk_live[i] && walk_live[j] && (walk_seq_q[i] == walk_seq_q[j]) &&
                    (walk_idx_q[i] == walk_idx_q[j]);
        finish_multi |= (walk_state_q[i] == WALK_FINISH) && (walk_state_q[j] == WALK_FINISH);
      end
    end
  end

  `ELK_ASSERT(no_duplicate_line, !dup_line)
  `ELK_ASSERT(no_duplicate_walk, !dup_walk)
  `ELK_ASSERT(one_finishing, !finish_multi)
  `ELK_ASSERT(
      r_for_active_walk,
      rvalid_i |-> (rid_i >= AXI_ID_W'(WALK_ID_BASE)) && (rid_i < AXI_ID_W'(WALK_ID_BASE + NUM_WALKS)) && (walk_state_q[r_walk] == WALK_DATA))
  `ELK_ASSERT(r_last_on_count,
              rvalid_i |-> (rlast_i == (walk_beat_q[r_walk] == BEAT_CNT_W'(WALK_BEATS - 1))))
  `ELK_ASSERT(issue_fifo_bound, issue_count_q <= (WALK_W + 1)'(NUM_WALKS))
  `ELK_ASSERT(issue_head_waiting, walk_valid_o |-> walk_state_q[issue_fifo_q[0]] == WALK_ISSUE)
  `ELK_ASSERT(alloc_has_slot, alloc |-> walk_free[free_id])
  `ELK_ASSERT_HS(walk_stable, walk_valid_o, walk_ready_i, walk_o)
  `ELK_ASSERT_KNOWN(outputs_known, {rsp_valid_o, walk_valid_o, walk_done_valid_o, idle_o})
  `ELK_ASSERT_INIT(line_fits_beats, (BT_LINE_BYTES % GROUP_BYTES) == 0 && LINE_ENTRIES == 8)
  `ELK_ASSERT(prefetch_in_table, prefetch |-> next_line <= last_line)
  `ELK_ASSERT(lookup_in_table, lookup |-> req_i.block <= req_last_block_i)
  `ELK_COVER(cover_prefetch, prefetch)
  `ELK_COVER(cover_prefetch_at_end, lookup && hit && line_fresh_q[hit_line] && req_line == last_line)
  `ELK_COVER(cover_prefetch_error_dropped, r_last && r_spec_err)
  `ELK_COVER(cover_join, lookup && join_walk)
  `ELK_COVER(cover_no_slot, lookup && !hit && !join_walk && !any_free)
  `ELK_COVER(cover_killed_finish, r_last && r_kill)

endmodule
