// Block-table translator and its walks.
module elk_xlate
  import elk_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           req_valid_i,
    input  elk_xl_req_t                    req_i,
    input  logic          [   BLOCK_W-1:0] req_last_block_i,   // last block of the sequence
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
    input  logic                           claim_inv_valid_i,
    input  logic          [  SEQ_ID_W-1:0] claim_inv_seq_i,
    output logic                           claim_inv_ready_o,
    input  logic                           flush_valid_i,
    input  logic          [     CTX_W-1:0] flush_ctx_i,
    output logic                           cnt_walk_o,
    output logic                           idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned BT_ENTRY_BYTES = 8;
  localparam int unsigned LINE_ENTRIES = BT_LINE_BYTES / BT_ENTRY_BYTES;
  localparam int unsigned ENTRY_IDX_W = $clog2(XLATE_ENTRIES);
  localparam int unsigned OFFSET_W = $clog2(LINE_ENTRIES);
  localparam int unsigned LINE_IDX_W = BLOCK_W - OFFSET_W;  // line number inside a block table
  localparam int unsigned LINE_BITS = BT_LINE_BYTES * 8;
  localparam int unsigned BEAT_CNT_W = (WALK_BEATS > 1) ? $clog2(WALK_BEATS) : 1;
  localparam int unsigned BASE_W = ADDR_W - 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [2:0] {
    WALK_FREE,
    WALK_ISSUE,    // waiting for the AR channel
    WALK_DATA,     // AR sent, waiting for R beats
    WALK_INSTALL,  // line received, entries going in one a cycle
    WALK_FINISH    // installed; walk_done is high
  } walk_state_e;

  typedef enum logic [1:0] {
    PIN_NONE,
    PIN_PENDING,  // entry not yet installed by the walk
    PIN_HELD
  } pin_state_e;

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

  // INVALIDATE REQUESTS
  // An APB invalidate goes first, and the claim engine holds its request until it is taken.
  logic                inv_valid;
  logic [SEQ_ID_W-1:0] inv_seq;

  assign claim_inv_ready_o = run_q && !inv_valid_i;
  assign inv_valid = inv_valid_i || (claim_inv_valid_i && claim_inv_ready_o);
  assign inv_seq = inv_valid_i ? inv_seq_i : claim_inv_seq_i;

  // ENTRIES
  logic [XLATE_ENTRIES-1:0] ent_valid_q;
  logic [XLATE_ENTRIES-1:0] ent_fresh_q;  // not yet hit since install
  logic [XLATE_ENTRIES-1:0][SEQ_ID_W-1:0] ent_seq_q;
  logic [XLATE_ENTRIES-1:0][BLOCK_W-1:0] ent_block_q;
  xl_entry_t [XLATE_ENTRIES-1:0] ent_data_q;

  // WALK SLOTS
  walk_state_e [NUM_WALKS-1:0] walk_state_q;
  logic [NUM_WALKS-1:0][SEQ_ID_W-1:0] walk_seq_q;
  logic [NUM_WALKS-1:0][LINE_IDX_W-1:0] walk_line_q;
  logic [NUM_WALKS-1:0][ADDR_W-1:0] walk_addr_q;
  logic [NUM_WALKS-1:0][OFFSET_W-1:0] walk_last_q;  // last entry of the sequence
  logic [NUM_WALKS-1:0] walk_killed_q;
  logic [NUM_WALKS-1:0] walk_err_q;
  logic [NUM_WALKS-1:0][LINE_ENTRIES-1:0] walk_wanted_q;  // asked for by a miss
  logic [NUM_WALKS-1:0][LINE_ENTRIES-1:0] walk_taken_q;  // passed to the install stage
  logic [NUM_WALKS-1:0][BEAT_CNT_W-1:0] walk_beat_q;
  logic [NUM_WALKS-1:0][LINE_BITS-1:0] walk_buf_q;
  logic [NUM_WALKS-1:0][NUM_WALKS-1:0] older_q;  // older_q[i][j]: i allocated before j

  // LOOKUP REQUEST
  // The request is registered and compared in the next cycle, which is also the cycle of its
  // response.
  logic lk_valid_q;
  elk_xl_req_t lk_req_q;
  logic [BLOCK_W-1:0] lk_last_q;
  logic lk_flushed_q;  // its context was flushed in the cycle it was taken
  logic lookup;
  logic [LINE_IDX_W-1:0] lk_line;
  logic [OFFSET_W-1:0] lk_offset;
  logic [LINE_IDX_W-1:0] last_line;

  assign lookup = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q   <= 1'b0;
      lk_req_q     <= '0;
      lk_last_q    <= '0;
      lk_flushed_q <= 1'b0;
    end else begin
      lk_valid_q <= lookup;
      if (lookup) begin
        lk_req_q     <= req_i;
        lk_last_q    <= req_last_block_i;
        lk_flushed_q <= flush_valid_i && (flush_ctx_i == req_i.ctx);
      end
    end
  end

  assign lk_line   = lk_req_q.block[BLOCK_W-1:OFFSET_W];
  assign lk_offset = lk_req_q.block[OFFSET_W-1:0];
  assign last_line = lk_last_q[BLOCK_W-1:OFFSET_W];

  // TAG COMPARE
  logic      [XLATE_ENTRIES-1:0] hit_vec;
  logic      [XLATE_ENTRIES-1:0] next_vec;
  logic                          hit;
  logic      [  ENTRY_IDX_W-1:0] hit_idx;
  xl_entry_t                     hit_entry;
  logic                          hit_fresh;
  logic                          next_cached;
  logic      [   LINE_IDX_W-1:0] next_line;

  assign next_line = lk_line + LINE_IDX_W'(1);

  always_comb begin
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      hit_vec[e] = lk_valid_q && ent_valid_q[e] && (ent_seq_q[e] == lk_req_q.seq_id) &&
                   (ent_block_q[e] == lk_req_q.block);
      next_vec[e] = ent_valid_q[e] && (ent_seq_q[e] == lk_req_q.seq_id) &&
                    (ent_block_q[e][BLOCK_W-1:OFFSET_W] == next_line);
    end
    hit = |hit_vec;
    hit_fresh = |(hit_vec & ent_fresh_q);
    next_cached = |next_vec;
    hit_idx = '0;
    hit_entry = '0;
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      hit_idx |= hit_vec[e] ? ENTRY_IDX_W'(e) : '0;
      hit_entry |= hit_vec[e] ? ent_data_q[e] : '0;
    end
  end

  // WALK CHOICE
  logic [NUM_WALKS-1:0] walk_finish_now;
  logic [NUM_WALKS-1:0] walk_open;  // will still pulse walk_done after this cycle
  logic [NUM_WALKS-1:0] walk_live;
  logic [NUM_WALKS-1:0] join_vec;
  logic [NUM_WALKS-1:0] walk_free;
  logic                 join_walk;
  logic [   WALK_W-1:0] join_id;
  logic                 any_free;
  logic                 two_free;
  logic [   WALK_W-1:0] free_id;
  logic [   WALK_W-1:0] wait_id;
  logic                 next_walked;

  always_comb begin
    next_walked = 1'b0;
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_open[w] = (walk_state_q[w] == WALK_ISSUE) || (walk_state_q[w] == WALK_DATA) ||
                     ((walk_state_q[w] == WALK_INSTALL) && !walk_finish_now[w]);
      walk_live[w] = walk_open[w] && !walk_killed_q[w];
      join_vec[w] = lk_valid_q && !hit && walk_live[w] && (walk_seq_q[w] == lk_req_q.seq_id) &&
                    (walk_line_q[w] == lk_line);
      next_walked |= walk_live[w] && (walk_seq_q[w] == lk_req_q.seq_id) &&
                     (walk_line_q[w] == next_line);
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

  // With every slot busy, a miss names the oldest walk that will still pulse its done, and the
  // gather retries after it.
  always_comb begin
    logic oldest;
    wait_id = '0;
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      oldest = 1'b1;
      for (int unsigned j = 0; j < NUM_WALKS; j++) begin
        if (j != i && walk_open[j] && !older_q[i][j]) begin
          oldest = 1'b0;
        end
      end
      if (walk_open[i] && oldest) begin
        wait_id = WALK_W'(i);
      end
    end
  end

  // NEXT-LINE FETCH
  // The first hit on an entry fetches the following line of the same table. It needs two free
  // slots, so a prefetch never takes the last slot from a demand miss, and the next line must
  // hold an entry of the sequence, so a fetch never reads past the end of a block table.
  logic demand_alloc;
  logic prefetch;

  assign demand_alloc = lk_valid_q && !hit && !join_walk && any_free;
  assign prefetch = hit && hit_fresh && (lk_line < last_line) &&
                    !next_cached && !next_walked && two_free;

  // WALK ALLOCATION
  logic                  alloc;
  logic [LINE_IDX_W-1:0] alloc_line;
  logic [    ADDR_W-1:0] alloc_addr;
  logic [  OFFSET_W-1:0] alloc_last;

  assign alloc = demand_alloc || prefetch;
  assign alloc_line = prefetch ? next_line : lk_line;
  assign alloc_addr = {lk_req_q.bt_base + BASE_W'(alloc_line), 6'b0};
  assign alloc_last = (alloc_line == last_line) ? lk_last_q[OFFSET_W-1:0] : '1;

  // RESPONSE
  always_comb begin
    rsp_o = '0;
    if (hit) begin
      rsp_o.status  = hit_entry.fault ? XL_FAULT : XL_HIT;
      rsp_o.frame   = hit_entry.frame;
      rsp_o.k_scale = hit_entry.k_scale;
      rsp_o.v_scale = hit_entry.v_scale;
    end else begin
      rsp_o.status = XL_MISS;
      rsp_o.walk   = join_walk ? join_id : (any_free ? free_id : wait_id);
    end
  end

  assign rsp_valid_o = lk_valid_q;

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
  logic [LINE_BITS-1:0] r_line;

  assign r_walk = WALK_W'(rid_i - AXI_ID_W'(WALK_ID_BASE));

  always_comb begin
    r_line = walk_buf_q[r_walk];
    if (WALK_BEATS > 1) begin
      r_line[walk_beat_q[r_walk]*AXI_DATA_W+:AXI_DATA_W] = rdata_i;
    end else begin
      r_line[AXI_DATA_W-1:0] = rdata_i;
    end
  end

  // INSTALL SELECT
  // One walk at a time passes its entries to the install stage, one a cycle. An entry goes in
  // if it is valid and inside the sequence, or if a miss asked for it, and after an error
  // response only the entries that were asked for go in, as faults.
  logic                                      inst_active_q;
  logic [      WALK_W-1:0]                   inst_walk_q;
  logic [   NUM_WALKS-1:0][LINE_ENTRIES-1:0] walk_pending;
  logic [LINE_ENTRIES-1:0]                   inst_pending;
  logic                                      inst_start;
  logic [      WALK_W-1:0]                   inst_start_id;
  logic                                      inst_take;
  logic [    OFFSET_W-1:0]                   inst_offset;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      for (int unsigned k = 0; k < LINE_ENTRIES; k++) begin
        walk_pending[w][k] = !walk_killed_q[w] && !walk_taken_q[w][k] &&
                             (walk_wanted_q[w][k] || (!walk_err_q[w] &&
                              walk_buf_q[w][64*k+31] && (OFFSET_W'(k) <= walk_last_q[w])));
      end
    end
    inst_pending = walk_pending[inst_walk_q];
    inst_start = 1'b0;
    inst_start_id = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (walk_state_q[w] == WALK_INSTALL) begin
        inst_start = !inst_active_q;
        inst_start_id = WALK_W'(w);
      end
    end
    inst_take   = inst_active_q && (inst_pending != '0);
    inst_offset = '0;
    for (int k = LINE_ENTRIES - 1; k >= 0; k--) begin
      if (inst_pending[k]) begin
        inst_offset = OFFSET_W'(k);
      end
    end
  end

  // The reserved bits of an entry are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xl_entry_t decode_entry(input elk_bt_entry_t raw, input logic err);
    decode_entry.fault   = err || !raw.valid;
    decode_entry.frame   = (err || !raw.valid) ? '0 : raw.frame;
    decode_entry.k_scale = (err || !raw.valid) ? '0 : raw.k_scale;
    decode_entry.v_scale = (err || !raw.valid) ? '0 : raw.v_scale;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INSTALL STAGE
  logic                     ins_valid_q;
  logic      [  WALK_W-1:0] ins_walk_q;
  logic      [OFFSET_W-1:0] ins_offset_q;
  logic      [SEQ_ID_W-1:0] ins_seq_q;
  logic      [ BLOCK_W-1:0] ins_block_q;
  xl_entry_t                ins_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_active_q <= 1'b0;
      inst_walk_q   <= '0;
      ins_valid_q   <= 1'b0;
      ins_walk_q    <= '0;
      ins_offset_q  <= '0;
      ins_seq_q     <= '0;
      ins_block_q   <= '0;
    end else begin
      if (inst_start) begin
        inst_active_q <= 1'b1;
        inst_walk_q   <= inst_start_id;
      end else if (walk_finish_now[inst_walk_q]) begin
        inst_active_q <= 1'b0;
      end
      ins_valid_q <= inst_take;
      if (inst_take) begin
        ins_walk_q   <= inst_walk_q;
        ins_offset_q <= inst_offset;
        ins_seq_q    <= walk_seq_q[inst_walk_q];
        ins_block_q  <= {walk_line_q[inst_walk_q], inst_offset};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_take) begin
      ins_data_q <=
          decode_entry(walk_buf_q[inst_walk_q][64*inst_offset+:64], walk_err_q[inst_walk_q]);
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_finish_now[w] = inst_active_q && (inst_walk_q == WALK_W'(w)) && (inst_pending == '0) &&
                           !(ins_valid_q && (ins_walk_q == WALK_W'(w)));
    end
  end

  // PINS
  // Each gather number owns one pin record. A miss writes the record of its gather, and the
  // gather's own retry releases it, so a parked gather keeps its entries whatever other gathers
  // look up meanwhile. Replacement never takes a pinned entry.
  logic [XL_GATHERS-1:0] pin_valid_q;
  logic [XL_GATHERS-1:0][CTX_W-1:0] pin_ctx_q;
  logic [XL_GATHERS-1:0][SEQ_ID_W-1:0] pin_seq_q;
  logic [XL_GATHERS-1:0][BLOCK_W-1:0] pin_block_q;  // released by a lookup of this block
  logic [XL_GATHERS-1:0][WALK_W-1:0] pin_walk_q;
  logic [XL_GATHERS-1:0] pin_ended_q;  // walk_done seen
  pin_state_e [XL_GATHERS-1:0] pin_miss_q;
  logic [XL_GATHERS-1:0][OFFSET_W-1:0] pin_offset_q;
  logic [XL_GATHERS-1:0][ENTRY_IDX_W-1:0] pin_miss_idx_q;
  logic [XL_GATHERS-1:0] pin_other_q;
  logic [XL_GATHERS-1:0][ENTRY_IDX_W-1:0] pin_other_idx_q;

  // last lookup of each gather
  logic [XL_GATHERS-1:0] last_hit_q;
  logic [XL_GATHERS-1:0] last_kept_q;  // its hit entry not replaced since
  logic [XL_GATHERS-1:0][ENTRY_IDX_W-1:0] last_hit_idx_q;
  logic [XL_GATHERS-1:0] last_pin_q;  // it wrote the record
  logic [XLATE_ENTRIES-1:0] prev_hit_vec_q;
  logic prev_valid_q;
  logic [XL_GATHER_W-1:0] prev_gather_q;

  logic [XL_GATHER_W-1:0] lk_gather;
  logic run_next;
  logic lk_dropped;
  logic [XL_GATHERS-1:0] last_replaced;
  logic other_kept;
  logic pin_new;
  logic pin_extend;
  logic pin_release;
  logic [XLATE_ENTRIES-1:0] pinned;

  assign lk_gather = lk_req_q.gather;
  assign run_next = lk_valid_q && !lk_req_q.first;
  assign lk_dropped = lk_flushed_q || (flush_valid_i && (flush_ctx_i == lk_req_q.ctx)) ||
                      (inv_valid && (inv_seq == lk_req_q.seq_id));

  // A miss after a non-hit of the same pass needs no pin, because the gather stopped at the
  // earlier block and retries from its first one.
  assign pin_new = lk_valid_q && !hit && !lk_dropped && !(run_next && !last_hit_q[lk_gather]);
  assign pin_extend = hit && run_next && last_pin_q[lk_gather] && pin_valid_q[lk_gather] &&
                      !pin_other_q[lk_gather];
  assign pin_release = lk_valid_q && pin_valid_q[lk_gather] && pin_ended_q[lk_gather] &&
                       (pin_block_q[lk_gather] == lk_req_q.block);

  always_comb begin
    pinned = '0;
    for (int unsigned g = 0; g < XL_GATHERS; g++) begin
      if (pin_valid_q[g] && pin_miss_q[g] == PIN_HELD) begin
        pinned[pin_miss_idx_q[g]] = 1'b1;
      end
      if (pin_valid_q[g] && pin_other_q[g]) begin
        pinned[pin_other_idx_q[g]] = 1'b1;
      end
    end
  end

  // VICTIM
  // An invalid entry is taken first, lowest first. Otherwise the victim is an entry that is
  // neither pinned, hit in this or the last cycle, nor installed by the walk now installing.
  // Entries used since their install go before entries not yet used, and within each group the
  // most idle goes first, then the lowest. Gathers use a block in a short burst, so a line
  // fetched ahead stays until it is used.
  localparam int unsigned AGE_W = 3;
  localparam int unsigned AGE_STEP_W = 4;  // an age step is 16 lookups

  logic [XLATE_ENTRIES-1:0][AGE_W-1:0] ent_age_q;
  logic [XLATE_ENTRIES-1:0]            ent_batch_q;  // installed by the walk now installing
  logic [   AGE_STEP_W-1:0]            age_step_q;
  logic                                age_tick;
  logic [XLATE_ENTRIES-1:0]            victim_free;
  logic [XLATE_ENTRIES-1:0]            victim_cand;
  logic [XLATE_ENTRIES-1:0]            victim_used;
  logic [XLATE_ENTRIES-1:0]            victim_unused;
  logic [XLATE_ENTRIES-1:0]            victim_pool;
  logic [XLATE_ENTRIES-1:0]            victim_vec;
  logic                                victim_found;

  assign age_tick = lk_valid_q && (age_step_q == '1);

  function automatic logic [XLATE_ENTRIES-1:0] most_idle(
      input logic [XLATE_ENTRIES-1:0] group, input logic [XLATE_ENTRIES-1:0][AGE_W-1:0] age);
    logic [XLATE_ENTRIES-1:0] at_age;
    most_idle = '0;
    for (int a = 0; a < 2 ** AGE_W; a++) begin
      for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
        at_age[e] = group[e] && (age[e] == AGE_W'(a));
      end
      if (at_age != '0) begin
        most_idle = at_age;
      end
    end
  endfunction

  always_comb begin
    victim_free   = ~ent_valid_q;
    victim_cand   = ent_valid_q & ~pinned & ~hit_vec & ~prev_hit_vec_q & ~ent_batch_q;
    victim_used   = most_idle(victim_cand & ~ent_fresh_q, ent_age_q);
    victim_unused = most_idle(victim_cand & ent_fresh_q, ent_age_q);
    if (victim_free != '0) begin
      victim_pool = victim_free;
    end else if (victim_used != '0) begin
      victim_pool = victim_used;
    end else begin
      victim_pool = victim_unused;
    end
    victim_found = (victim_pool != '0);
    victim_vec   = victim_pool & ~(victim_pool - XLATE_ENTRIES'(1));
  end

  // INSTALL WRITE
  // An entry already cached under the same tag is written in place, so no tag is held twice.
  logic [XLATE_ENTRIES-1:0] ins_match_vec;
  logic                     ins_match;
  logic                     ins_kill;
  logic                     ins_write;
  logic [XLATE_ENTRIES-1:0] ins_target;
  logic [  ENTRY_IDX_W-1:0] ins_target_idx;

  always_comb begin
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      ins_match_vec[e] = ent_valid_q[e] && (ent_seq_q[e] == ins_seq_q) &&
                         (ent_block_q[e] == ins_block_q);
    end
    ins_match = |ins_match_vec;
    ins_kill = walk_killed_q[ins_walk_q] || (inv_valid && (inv_seq == ins_seq_q));
    ins_write = ins_valid_q && !ins_kill;
    ins_target = ins_match ? ins_match_vec : victim_vec;
    ins_target_idx = '0;
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      ins_target_idx |= ins_target[e] ? ENTRY_IDX_W'(e) : '0;
    end
  end

  // ENTRY UPDATE
  logic [XLATE_ENTRIES-1:0] inv_vec;

  always_comb begin
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      inv_vec[e] = inv_valid && (ent_seq_q[e] == inv_seq);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_fresh_q <= '0;
      ent_seq_q   <= '0;
      ent_block_q <= '0;
      ent_age_q   <= '0;
      ent_batch_q <= '0;
      age_step_q  <= '0;
    end else begin
      if (inst_start) begin
        ent_batch_q <= '0;
      end else if (ins_write) begin
        ent_batch_q <= ent_batch_q | ins_target;
      end
      if (lk_valid_q) begin
        age_step_q <= age_step_q + AGE_STEP_W'(1);
      end
      for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
        if (hit_vec[e] || (ins_write && ins_target[e])) begin
          ent_age_q[e] <= '0;
        end else if (age_tick && ent_age_q[e] != '1) begin
          ent_age_q[e] <= ent_age_q[e] + AGE_W'(1);
        end
      end
      ent_valid_q <= ent_valid_q & ~inv_vec;
      ent_fresh_q <= ent_fresh_q & ~hit_vec;
      if (ins_write) begin
        for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
          if (ins_target[e]) begin
            ent_valid_q[e] <= 1'b1;
            ent_fresh_q[e] <= 1'b1;
            ent_seq_q[e]   <= ins_seq_q;
            ent_block_q[e] <= ins_block_q;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < XLATE_ENTRIES; e++) begin
      if (ins_write && ins_target[e]) begin
        ent_data_q[e] <= ins_data_q;
      end
    end
  end

  // PIN UPDATE
  // An install into the entry that a gather hit last clears its kept bit, so a later miss of the
  // gather does not pin an entry that now holds another tag. The victim is tested in its one-hot
  // form at the registered index, which keeps the encoder and a compare off the path from the
  // pins through the victim pick into the pin records.
  logic [ENTRY_IDX_W-1:0] other_idx;

  always_comb begin
    for (int unsigned g = 0; g < XL_GATHERS; g++) begin
      last_replaced[g] = ins_write && !ins_match && victim_vec[last_hit_idx_q[g]];
    end
  end

  assign other_idx = last_hit_idx_q[lk_gather];
  assign other_kept = last_kept_q[lk_gather] && ent_valid_q[other_idx] &&
                      !(ins_write && !ins_match && victim_vec[other_idx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q     <= '0;
      pin_ctx_q       <= '0;
      pin_seq_q       <= '0;
      pin_block_q     <= '0;
      pin_walk_q      <= '0;
      pin_ended_q     <= '0;
      pin_miss_q      <= {XL_GATHERS{PIN_NONE}};
      pin_offset_q    <= '0;
      pin_miss_idx_q  <= '0;
      pin_other_q     <= '0;
      pin_other_idx_q <= '0;
      last_hit_q      <= '0;
      last_kept_q     <= '0;
      last_hit_idx_q  <= '0;
      last_pin_q      <= '0;
      prev_hit_vec_q  <= '0;
      prev_valid_q    <= 1'b0;
      prev_gather_q   <= '0;
    end else begin
      for (int unsigned g = 0; g < XL_GATHERS; g++) begin
        if (walk_done_valid_o && (walk_done_o == pin_walk_q[g])) begin
          pin_ended_q[g] <= 1'b1;
        end
        if (ins_write && (pin_miss_q[g] == PIN_PENDING) && (pin_walk_q[g] == ins_walk_q) &&
            (pin_offset_q[g] == ins_offset_q)) begin
          pin_miss_q[g]     <= PIN_HELD;
          pin_miss_idx_q[g] <= ins_target_idx;
        end
        if (last_replaced[g]) begin
          last_kept_q[g] <= 1'b0;
        end
      end
      if (pin_release) begin
        pin_valid_q[lk_gather] <= 1'b0;
      end
      if (pin_extend) begin
        pin_other_q[lk_gather]     <= 1'b1;
        pin_other_idx_q[lk_gather] <= hit_idx;
        pin_block_q[lk_gather]     <= lk_req_q.block;
      end
      if (pin_new) begin
        pin_valid_q[lk_gather]     <= 1'b1;
        pin_ctx_q[lk_gather]       <= lk_req_q.ctx;
        pin_seq_q[lk_gather]       <= lk_req_q.seq_id;
        pin_block_q[lk_gather]     <= lk_req_q.block;
        pin_walk_q[lk_gather]      <= rsp_o.walk;
        pin_ended_q[lk_gather]     <= 1'b0;
        pin_miss_q[lk_gather]      <= (join_walk || any_free) ? PIN_PENDING : PIN_NONE;
        pin_offset_q[lk_gather]    <= lk_offset;
        pin_other_q[lk_gather]     <= run_next && last_hit_q[lk_gather] && other_kept;
        pin_other_idx_q[lk_gather] <= last_hit_idx_q[lk_gather];
      end
      // A record written in this cycle holds the fields of an old one until the edge.
      for (int unsigned g = 0; g < XL_GATHERS; g++) begin
        if (pin_valid_q[g] && ((inv_valid && (pin_seq_q[g] == inv_seq)) ||
                               (flush_valid_i && (pin_ctx_q[g] == flush_ctx_i)))) begin
          pin_valid_q[g] <= 1'b0;
        end
      end
      if (lk_valid_q) begin
        last_hit_q[lk_gather]     <= hit;
        last_kept_q[lk_gather]    <= hit;
        last_hit_idx_q[lk_gather] <= hit_idx;
        last_pin_q[lk_gather]     <= pin_new;
      end
      prev_hit_vec_q <= hit_vec;
      prev_valid_q   <= lk_valid_q;
      prev_gather_q  <= lk_gather;
    end
  end

  // WALK UPDATE
  logic [NUM_WALKS-1:0] walk_inv;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_inv[w] = inv_valid && (walk_seq_q[w] == inv_seq);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q  <= {NUM_WALKS{WALK_FREE}};
      walk_seq_q    <= '0;
      walk_line_q   <= '0;
      walk_addr_q   <= '0;
      walk_last_q   <= '0;
      walk_killed_q <= '0;
      walk_err_q    <= '0;
      walk_wanted_q <= '0;
      walk_taken_q  <= '0;
      walk_beat_q   <= '0;
      older_q       <= '0;
    end else begin
      walk_killed_q <= walk_killed_q | walk_inv;
      for (int unsigned w = 0; w < NUM_WALKS; w++) begin
        if (walk_state_q[w] == WALK_FINISH) begin
          walk_state_q[w] <= WALK_FREE;
        end
        if (walk_finish_now[w]) begin
          walk_state_q[w] <= WALK_FINISH;
        end
      end
      if (inst_take) begin
        walk_taken_q[inst_walk_q][inst_offset] <= 1'b1;
      end
      if (join_walk) begin
        walk_wanted_q[join_id][lk_offset] <= 1'b1;
        walk_taken_q[join_id][lk_offset]  <= 1'b0;
      end
      if (issue_pop) begin
        walk_state_q[issue_fifo_q[0]] <= WALK_DATA;
      end
      if (rvalid_i) begin
        walk_err_q[r_walk]  <= walk_err_q[r_walk] || (rresp_i != RESP_OKAY);
        walk_beat_q[r_walk] <= walk_beat_q[r_walk] + BEAT_CNT_W'(1);
        if (rlast_i) begin
          walk_state_q[r_walk] <= WALK_INSTALL;
        end
      end
      if (alloc) begin
        walk_state_q[free_id]  <= WALK_ISSUE;
        walk_seq_q[free_id]    <= lk_req_q.seq_id;
        walk_line_q[free_id]   <= alloc_line;
        walk_addr_q[free_id]   <= alloc_addr;
        walk_last_q[free_id]   <= alloc_last;
        walk_killed_q[free_id] <= 1'b0;
        walk_err_q[free_id]    <= 1'b0;
        walk_wanted_q[free_id] <= prefetch ? '0 : LINE_ENTRIES'(1) << lk_offset;
        walk_taken_q[free_id]  <= '0;
        walk_beat_q[free_id]   <= '0;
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

  // DONE AND COUNTER
  logic cnt_walk_q;

  always_comb begin
    walk_done_valid_o = 1'b0;
    walk_done_o = '0;
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      if (walk_state_q[w] == WALK_FINISH) begin
        walk_done_valid_o = 1'b1;
        walk_done_o = WALK_W'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_walk_q <= 1'b0;
    end else begin
      cnt_walk_q <= issue_pop;
    end
  end

  assign cnt_walk_o = cnt_walk_q;

  always_comb begin
    idle_o = 1'b1;
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      idle_o &= (walk_state_q[w] == WALK_FREE);
    end
  end

  // ASSERTIONS
  logic                  dup_entry;
  logic                  dup_walk;
  logic                  finish_multi;
  logic [ ENTRY_IDX_W:0] pinned_count;
  logic [XL_GATHERS-1:0] pin_ended_and_pending;
  logic [XL_GATHERS-1:0] pin_kept_vec;

  always_comb begin
    dup_entry = 1'b0;
    dup_walk = 1'b0;
    finish_multi = 1'b0;
    pinned_count = '0;
    for (int unsigned g = 0; g < XL_GATHERS; g++) begin
      pin_ended_and_pending[g] = pin_ended_q[g] && (pin_miss_q[g] == PIN_PENDING);
      pin_kept_vec[g] = lk_valid_q && (XL_GATHER_W'(g) != lk_gather) && pin_valid_q[g] &&
                        pin_ended_q[g] && (pin_ctx_q[g] == lk_req_q.ctx) &&
                        (pin_seq_q[g] == lk_req_q.seq_id) && (pin_block_q[g] == lk_req_q.block);
    end
    for (int unsigned i = 0; i < XLATE_ENTRIES; i++) begin
      pinned_count += (ENTRY_IDX_W + 1)'(pinned[i]);
      for (int unsigned j = i + 1; j < XLATE_ENTRIES; j++) begin
        dup_entry |= ent_valid_q[i] && ent_valid_q[j] && (ent_seq_q[i] == ent_seq_q[j]) &&
                     (ent_block_q[i] == ent_block_q[j]);
      end
    end
    for (int unsigned i = 0; i < NUM_WALKS; i++) begin
      for (int unsigned j = i + 1; j < NUM_WALKS; j++) begin
        dup_walk |= walk_live[i] && walk_live[j] && (walk_seq_q[i] == walk_seq_q[j]) &&
                    (walk_line_q[i] == walk_line_q[j]);
        finish_multi |= (walk_state_q[i] == WALK_FINISH) && (walk_state_q[j] == WALK_FINISH);
      end
    end
  end

  `ELK_ASSERT(no_duplicate_entry, !dup_entry)
  `ELK_ASSERT(no_duplicate_walk, !dup_walk)
  `ELK_ASSERT(one_finishing, !finish_multi)
  `ELK_ASSERT(pinned_entry_kept, ins_write && !ins_match |-> (victim_vec & pinned) == '0)
  `ELK_ASSERT(pinned_entries_valid, (pinned & ~ent_valid_q) == '0)
  `ELK_ASSERT(pinned_at_most_half, pinned_count <= (ENTRY_IDX_W + 1)'(XLATE_ENTRIES / 2))
  `ELK_ASSERT(install_has_victim, ins_write && !ins_match |-> victim_found)
  `ELK_ASSERT(pin_installed_before_done, (pin_ended_and_pending & pin_valid_q) == '0)
  `ELK_ASSERT(
      r_for_active_walk,
      rvalid_i |-> (rid_i >= AXI_ID_W'(WALK_ID_BASE)) && (rid_i < AXI_ID_W'(WALK_ID_BASE + NUM_WALKS)) && (walk_state_q[r_walk] == WALK_DATA))
  `ELK_ASSERT(r_last_on_count,
              rvalid_i |-> (rlast_i == (walk_beat_q[r_walk] == BEAT_CNT_W'(WALK_BEATS - 1))))
  `ELK_ASSERT(issue_fifo_bound, issue_count_q <= (WALK_W + 1)'(NUM_WALKS))
  `ELK_ASSERT(issue_head_waiting, walk_valid_o |-> walk_state_q[issue_fifo_q[0]] == WALK_ISSUE)
  `ELK_ASSERT(alloc_has_slot, alloc |-> walk_free[free_id])
  `ELK_ASSERT(miss_names_open_walk,
              rsp_valid_o && rsp_o.status == XL_MISS && !any_free |-> walk_open[rsp_o.walk])
  `ELK_ASSERT_HS(walk_stable, walk_valid_o, walk_ready_i, walk_o)
  `ELK_ASSERT_HS(claim_inv_hold, claim_inv_valid_i, claim_inv_ready_o, claim_inv_seq_i)
  `ELK_ASSERT_KNOWN(outputs_known, {rsp_valid_o, walk_valid_o, walk_done_valid_o, idle_o})
  `ELK_ASSERT_INIT(line_fits_beats, (BT_LINE_BYTES % GROUP_BYTES) == 0 && LINE_ENTRIES == 8)
  `ELK_ASSERT(prefetch_in_table, prefetch |-> next_line <= last_line)
  `ELK_ASSERT(lookup_in_table, lk_valid_q |-> lk_req_q.block <= lk_last_q)
  `ELK_COVER(cover_prefetch, prefetch)
  `ELK_COVER(cover_prefetch_at_end, hit && hit_fresh && lk_line == last_line)
  `ELK_COVER(cover_join, join_walk)
  `ELK_COVER(cover_join_installing, join_walk && walk_state_q[join_id] == WALK_INSTALL)
  `ELK_COVER(cover_no_slot, lk_valid_q && !hit && !join_walk && !any_free)
  `ELK_COVER(cover_killed_install, ins_valid_q && ins_kill)
  `ELK_COVER(cover_unused_victim, ins_write && !ins_match && victim_free == '0 && victim_used == '0)
  `ELK_COVER(cover_pin_extend, pin_extend)
  `ELK_COVER(cover_pin_release, pin_release)
  `ELK_COVER(cover_pin_extend_apart, pin_extend && !(prev_valid_q && prev_gather_q == lk_gather))
  `ELK_COVER(cover_pin_kept_for_other, |pin_kept_vec)
  `ELK_COVER(cover_rewrite_in_place, ins_write && ins_match)
  `ELK_COVER(cover_inv_both, inv_valid_i && claim_inv_valid_i)

endmodule
