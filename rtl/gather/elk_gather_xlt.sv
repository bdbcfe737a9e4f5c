// Gather intake and block translation.
module elk_gather_xlt
  import elk_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     gi_valid_i,
    // Only the fields of gathers, loads and scale gathers are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_uop_t gi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     gi_ready_o,

    output logic                      xl_req_valid_o,
    output elk_xl_req_t               xl_req_o,
    output logic        [BLOCK_W-1:0] xl_req_last_block_o,
    input  logic                      xl_req_ready_i,
    input  logic                      xl_rsp_valid_i,
    input  elk_xl_rsp_t               xl_rsp_i,
    input  logic                      walk_done_valid_i,
    input  logic        [ WALK_W-1:0] walk_done_i,

    output logic         job_valid_o,
    output elk_gjob_t    job_o,
    output elk_gblocks_t blocks_o,
    input  logic         job_ready_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic [NUM_CLASSES-1:0][2:0] read_end_o,  // reads of each class dropped this cycle
    output logic stall_o,
    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned TOK_SHIFT_NARROW = 7;
  localparam int unsigned TOK_SHIFT_WIDE = 8;

  // INTAKE DECODE
  elk_gjob_t                   in_job;
  // The word and configuration carry fields of other instructions as well.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       63:0] in_word;
  elk_cfg_snap_t               in_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  TOKEN_W:0] in_end;
  logic          [TOKEN_W-1:0] in_last;
  logic          [        3:0] in_head;
  logic          [        7:0] in_kv_off;
  logic          [ ADDR_W-1:0] in_groups_wide;
  logic          [ GIDX_W-1:0] in_total;

  assign in_word = gi_i.dec.word;
  assign in_cfg = gi_i.dec.cfg;
  assign in_head = in_word[30:27];
  assign in_kv_off = in_word[31] ? in_cfg.geom.v_off : in_cfg.geom.k_off;
  assign in_end = {1'b0, in_word[15:0]} + {9'd0, in_word[23:16]};
  assign in_last = in_end[TOKEN_W-1:0] - TOKEN_W'(1);
  assign in_total = GIDX_W'(gi_i.dec.dst.n) << 2;

  always_comb begin
    in_job = '0;
    in_job.ctx = gi_i.dec.ctx;
    in_job.rob = gi_i.rob;
    in_job.cls = in_cfg.qos_class;
    in_job.nregs = gi_i.dec.dst.n;
    in_job.pdst = gi_i.pdst;
    in_job.t0 = in_word[15:0];
    in_job.nt = in_word[23:16];
    in_job.v_sel = in_word[31];
    in_job.tok_wide = (in_cfg.fmt == KV_BF16);
    in_job.seq_id = in_cfg.seq.id;
    in_job.bt_base = in_cfg.seq.bt_base;
    in_job.last_block = BLOCK_W'((in_cfg.seq.len - TOKEN_W'(1)) >> 4);
    in_job.page_shift = in_cfg.geom.page_shift;
    in_job.trap = TRAP_NONE;
    in_job.info = '0;
    in_job.nblocks = BLK_W'((in_last >> 4) - (in_word[15:0] >> 4)) + BLK_W'(1);
    in_job.offset = (ADDR_W'(in_kv_off) << 12) + (ADDR_W'(in_head) << in_cfg.geom.head_shift);
    in_groups_wide    = (ADDR_W'(in_word[23:16]) << (in_job.tok_wide ? TOK_SHIFT_WIDE :
                                                     TOK_SHIFT_NARROW)) >> GB_SHIFT;
    in_job.data_groups = (in_groups_wide > ADDR_W'(in_total)) ? in_total : GIDX_W'(in_groups_wide);
    unique case (gi_i.dec.op)
      OP_SGATHER: begin
        in_job.op          = GJ_SGATHER;
        in_job.nregs       = 3'd1;
        in_job.data_groups = GIDX_W'(GROUPS_PER_REG);
      end
      OP_LOAD: begin
        in_job.op          = GJ_LOAD;
        in_job.offset      = {in_word[33:0], 6'd0};
        in_job.nblocks     = '0;
        in_job.data_groups = in_total;
      end
      default: in_job.op = GJ_GATHER;
    endcase
    if (in_job.op != GJ_LOAD && in_end > {1'b0, in_cfg.seq.len}) begin
      in_job.trap = TRAP_BOUNDS;
      in_job.info = ADDR_W'(in_word[15:0]);
    end
  end

  // PARKING BUFFER
  logic      [        PARK_SLOTS-1:0]                  park_valid_q;
  logic      [        PARK_SLOTS-1:0]                  park_ready_q;
  logic      [        PARK_SLOTS-1:0][     WALK_W-1:0] park_walk_q;
  elk_gjob_t [        PARK_SLOTS-1:0]                  park_job_q;
  logic      [        PARK_SLOTS-1:0][XL_GATHER_W-1:0] park_gnum_q;
  logic                                                park_pick_valid;
  logic      [$clog2(PARK_SLOTS)-1:0]                  park_pick;
  logic                                                park_free_valid;
  logic      [$clog2(PARK_SLOTS)-1:0]                  park_free;

  always_comb begin
    park_pick_valid = 1'b0;
    park_pick       = '0;
    park_free_valid = 1'b0;
    park_free       = '0;
    for (int i = PARK_SLOTS - 1; i >= 0; i--) begin
      if (park_valid_q[i] && park_ready_q[i]) begin
        park_pick_valid = 1'b1;
        park_pick       = i[$clog2(PARK_SLOTS)-1:0];
      end
      if (!park_valid_q[i]) begin
        park_free_valid = 1'b1;
        park_free       = i[$clog2(PARK_SLOTS)-1:0];
      end
    end
  end

  // Walks that finished in the last two cycles, for a miss that joined a walk about to end.
  logic [NUM_WALKS-1:0][1:0] done_hist_q;
  logic [NUM_WALKS-1:0]      done_now;

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      done_now[w] = walk_done_valid_i && (walk_done_i == WALK_W'(w));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_hist_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        done_hist_q[w] <= {done_hist_q[w][0], done_now[w]};
      end
    end
  end

  // TRANSLATION SLOTS
  // Gathers wait in a queue of slots, oldest at the head. The oldest slot that has not sent all
  // its lookups sends one a cycle, responses go to the oldest slot that still waits for one, and
  // the head leaves once all its responses are in. A gather of one block that hits thus takes a
  // slot for three cycles, and four slots let one gather a cycle through.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic         [ SLOTS-1:0]                  slot_valid_q;
  elk_gjob_t    [ SLOTS-1:0]                  job_q;
  elk_gblocks_t [ SLOTS-1:0]                  blocks_q;
  logic         [ SLOTS-1:0][      BLK_W-1:0] req_cnt_q;
  logic         [ SLOTS-1:0][      BLK_W-1:0] rsp_cnt_q;
  logic         [ SLOTS-1:0]                  sent_q;  // no more lookups to send
  logic         [ SLOTS-1:0]                  stop_q;
  logic         [ SLOTS-1:0]                  miss_q;
  logic         [ SLOTS-1:0]                  fault_q;
  logic         [ SLOTS-1:0][    BLOCK_W-1:0] fault_blk_q;
  logic         [ SLOTS-1:0][     WALK_W-1:0] walk_q;
  logic         [ SLOTS-1:0]                  walk_seen_q;
  logic         [ SLOTS-1:0]                  drop_q;
  logic         [ SLOTS-1:0][XL_GATHER_W-1:0] gnum_q;  // gather number
  logic         [SLOT_W-1:0]                  head_q;
  logic         [SLOT_W-1:0]                  tail_q;
  logic         [  SLOT_W:0]                  count_q;
  logic                                       req_hold_q;  // lookup offered and not yet taken

  // Slot order
  logic         [ SLOTS-1:0]                  needs_xl;
  logic         [ SLOTS-1:0]                  outstanding;
  logic                                       req_found;
  logic         [SLOT_W-1:0]                  req_slot;
  logic                                       rsp_found;
  logic         [SLOT_W-1:0]                  rsp_slot;

  always_comb begin
    req_found = 1'b0;
    req_slot  = '0;
    rsp_found = 1'b0;
    rsp_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      needs_xl[s]    = (job_q[s].op != GJ_LOAD) && (job_q[s].trap == TRAP_NONE);
      outstanding[s] = slot_valid_q[s] && (req_cnt_q[s] != rsp_cnt_q[s]);
    end
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = head_q + SLOT_W'(k);
      if (slot_valid_q[s] && !sent_q[s]) begin
        req_found = 1'b1;
        req_slot  = s;
      end
      if (outstanding[s]) begin
        rsp_found = 1'b1;
        rsp_slot  = s;
      end
    end
  end

  // LOOKUPS
  // A lookup once offered stays until taken, even if an earlier block missed meanwhile.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_gjob_t               req_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [BLOCK_W-1:0] req_first_blk;
  logic                    req_more;
  logic                    req_take;
  logic                    req_done;

  assign req_job = job_q[req_slot];
  assign req_first_blk = req_job.t0[TOKEN_W-1:4];
  assign req_more      = req_found && needs_xl[req_slot] && !drop_q[req_slot] && !stop_q[req_slot] &&
                         (req_cnt_q[req_slot] != req_job.nblocks);
  assign xl_req_valid_o = req_hold_q || req_more;
  assign xl_req_o = '{
          ctx: req_job.ctx,
          seq_id: req_job.seq_id,
          bt_base: req_job.bt_base,
          block: req_first_blk + BLOCK_W'(req_cnt_q[req_slot]),
          gather: gnum_q[req_slot],
          first: (req_cnt_q[req_slot] == '0)
      };
  assign xl_req_last_block_o = req_job.last_block;
  assign req_take = xl_req_valid_o && xl_req_ready_i;
  assign req_done = req_found && (req_take ? (req_cnt_q[req_slot] + BLK_W'(1) == req_job.nblocks) :
                                             !xl_req_valid_o);

  // RESPONSES
  // The translator answers in order, so a response belongs to the oldest slot still waiting.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_gjob_t               rsp_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    rsp_take;
  logic                    rsp_use;
  logic      [BLOCK_W-1:0] rsp_block;

  assign rsp_job   = job_q[rsp_slot];
  assign rsp_take  = xl_rsp_valid_i && rsp_found;
  assign rsp_use   = rsp_take && !stop_q[rsp_slot] && !drop_q[rsp_slot];
  assign rsp_block = rsp_job.t0[TOKEN_W-1:4] + BLOCK_W'(rsp_cnt_q[rsp_slot]);

  // HEAD
  elk_gjob_t head_job;
  logic      resolved;
  logic      flush_head;
  logic      to_bg;
  logic      to_park;
  logic      restart_ready;  // head found its walk finished, flush aside
  logic      restart;
  logic      release_now;

  assign head_job   = job_q[head_q];
  assign resolved   = slot_valid_q[head_q] && sent_q[head_q] && !outstanding[head_q];
  assign flush_head = flush_valid_i && (flush_ctx_i == head_job.ctx);

  always_comb begin
    job_o = head_job;
    if (fault_q[head_q]) begin
      job_o.trap = TRAP_BT_FAULT;
      job_o.info = ADDR_W'(fault_blk_q[head_q]);
    end
  end
  assign blocks_o = blocks_q[head_q];
  assign job_valid_o = resolved && !drop_q[head_q] && !miss_q[head_q] && !flush_head;
  assign to_bg = job_valid_o && job_ready_i;
  assign restart_ready = resolved && !drop_q[head_q] && miss_q[head_q] && walk_seen_q[head_q];
  assign restart = restart_ready && !flush_head;
  assign to_park       = resolved && !drop_q[head_q] && miss_q[head_q] && !walk_seen_q[head_q] &&
                         !flush_head && park_free_valid;
  assign release_now = to_bg || to_park || restart || (resolved && (drop_q[head_q] || flush_head));

  // GATHER NUMBERS
  // A gather takes a number at intake and keeps it through parking and retries, so the translator
  // can tell which gather a lookup belongs to. Numbers in use never exceed the slots and parking
  // slots together, so one is always free when intake has room.
  localparam int unsigned GNUMS = SLOTS + PARK_SLOTS;

  logic [XL_GATHERS-1:0] gnum_busy_q;
  logic [XL_GATHERS-1:0] gnum_free;
  logic [XL_GATHER_W-1:0] gnum_new;
  logic gnum_found;

  always_comb begin
    gnum_found = 1'b0;
    gnum_new   = '0;
    for (int g = GNUMS - 1; g >= 0; g--) begin
      if (!gnum_busy_q[g]) begin
        gnum_found = 1'b1;
        gnum_new   = XL_GATHER_W'(g);
      end
    end
  end

  always_comb begin
    gnum_free = '0;
    if (release_now && !restart && !to_park) begin
      gnum_free[gnum_q[head_q]] = 1'b1;
    end
    if (flush_valid_i) begin
      for (int i = 0; i < PARK_SLOTS; i++) begin
        if (park_valid_q[i] && (park_job_q[i].ctx == flush_ctx_i)) begin
          gnum_free[park_gnum_q[i]] = 1'b1;
        end
      end
    end
  end

  // INTAKE
  // A gather whose walk has finished goes back to the tail and looks up all its blocks again. The
  // intake ready leaves the flush out to meet timing.
  logic                        slot_room;
  logic                        load_restart;
  logic                        load_park;
  logic                        load_gi;
  logic                        load_valid;
  elk_gjob_t                   load_job;
  logic      [XL_GATHER_W-1:0] load_gnum;

  assign slot_room    = (count_q != (SLOT_W + 1)'(SLOTS)) && !restart_ready;
  assign load_restart = restart;
  assign load_park    = slot_room && park_pick_valid;
  assign gi_ready_o   = slot_room && !park_pick_valid;
  assign load_gi      = gi_valid_i && gi_ready_o && !(flush_valid_i && flush_ctx_i == gi_i.dec.ctx);

  always_comb begin
    load_valid = 1'b0;
    load_job   = in_job;
    load_gnum  = gnum_new;
    if (load_restart) begin
      load_job   = head_job;
      load_gnum  = gnum_q[head_q];
      load_valid = 1'b1;
    end else if (load_park) begin
      load_job   = park_job_q[park_pick];
      load_gnum  = park_gnum_q[park_pick];
      load_valid = !(flush_valid_i && flush_ctx_i == load_job.ctx);
    end else if (load_gi) begin
      load_valid = 1'b1;
    end
  end

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      job_q        <= '0;
      req_cnt_q    <= '0;
      rsp_cnt_q    <= '0;
      sent_q       <= '0;
      stop_q       <= '0;
      miss_q       <= '0;
      fault_q      <= '0;
      fault_blk_q  <= '0;
      walk_q       <= '0;
      walk_seen_q  <= '0;
      drop_q       <= '0;
      gnum_q       <= '0;
      gnum_busy_q  <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      req_hold_q   <= 1'b0;
    end else begin
      req_hold_q <= xl_req_valid_o && !xl_req_ready_i;
      if (req_take) begin
        req_cnt_q[req_slot] <= req_cnt_q[req_slot] + BLK_W'(1);
      end
      if (req_done) begin
        sent_q[req_slot] <= 1'b1;
      end

      if (rsp_take) begin
        rsp_cnt_q[rsp_slot] <= rsp_cnt_q[rsp_slot] + BLK_W'(1);
      end
      if (rsp_use) begin
        unique case (xl_rsp_i.status)
          XL_HIT: ;
          XL_MISS: begin
            stop_q[rsp_slot]      <= 1'b1;
            miss_q[rsp_slot]      <= 1'b1;
            walk_q[rsp_slot]      <= xl_rsp_i.walk;
            walk_seen_q[rsp_slot] <= done_now[xl_rsp_i.walk] || (|done_hist_q[xl_rsp_i.walk]);
          end
          default: begin
            stop_q[rsp_slot]      <= 1'b1;
            fault_q[rsp_slot]     <= 1'b1;
            fault_blk_q[rsp_slot] <= rsp_block;
          end
        endcase
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid_q[s] && miss_q[s] && done_now[walk_q[s]]) begin
          walk_seen_q[s] <= 1'b1;
        end
        if (slot_valid_q[s] && flush_valid_i && flush_ctx_i == job_q[s].ctx) begin
          drop_q[s] <= 1'b1;
        end
      end

      if (release_now) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + SLOT_W'(1);
      end

      if (load_valid) begin
        slot_valid_q[tail_q] <= 1'b1;
        job_q[tail_q]        <= load_job;
        req_cnt_q[tail_q]    <= '0;
        rsp_cnt_q[tail_q]    <= '0;
        sent_q[tail_q]       <= (load_job.op == GJ_LOAD) || (load_job.trap != TRAP_NONE);
        stop_q[tail_q]       <= 1'b0;
        miss_q[tail_q]       <= 1'b0;
        fault_q[tail_q]      <= 1'b0;
        walk_seen_q[tail_q]  <= 1'b0;
        drop_q[tail_q]       <= 1'b0;
        gnum_q[tail_q]       <= load_gnum;
        tail_q               <= tail_q + SLOT_W'(1);
      end

      gnum_busy_q <= (gnum_busy_q & ~gnum_free) | (load_gi ? XL_GATHERS'(1) << gnum_new : '0);

      count_q <= count_q + (SLOT_W + 1)'(load_valid) - (SLOT_W + 1)'(release_now);
    end
  end

  // Block bases and scales are data, so they are not reset.
  always_ff @(posedge clk_i) begin
    if (rsp_take && !stop_q[rsp_slot] && xl_rsp_i.status == XL_HIT) begin
      blocks_q[rsp_slot].base[rsp_cnt_q[rsp_slot]]  <= (ADDR_W'(xl_rsp_i.frame) <<
                                                        rsp_job.page_shift) + rsp_job.offset;
      blocks_q[rsp_slot].scale[rsp_cnt_q[rsp_slot]] <= rsp_job.v_sel ? xl_rsp_i.v_scale :
                                                                       xl_rsp_i.k_scale;
    end
  end

  // PARKING UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_ready_q <= '0;
      park_walk_q  <= '0;
      park_job_q   <= '0;
      park_gnum_q  <= '0;
    end else begin
      for (int i = 0; i < PARK_SLOTS; i++) begin
        if (park_valid_q[i] && done_now[park_walk_q[i]]) begin
          park_ready_q[i] <= 1'b1;
        end
      end
      if (load_park) begin
        park_valid_q[park_pick] <= 1'b0;
      end
      if (flush_valid_i) begin
        for (int i = 0; i < PARK_SLOTS; i++) begin
          if (park_job_q[i].ctx == flush_ctx_i) begin
            park_valid_q[i] <= 1'b0;
          end
        end
      end
      if (to_park) begin
        park_valid_q[park_free] <= 1'b1;
        park_ready_q[park_free] <= done_now[walk_q[head_q]];
        park_walk_q[park_free]  <= walk_q[head_q];
        park_job_q[park_free]   <= head_job;
        park_gnum_q[park_free]  <= gnum_q[head_q];
      end
    end
  end

  // DROPPED READS
  always_comb begin
    read_end_o = '0;
    if (resolved && (drop_q[head_q] || flush_head) && (head_job.op != GJ_SGATHER)) begin
      read_end_o[head_job.cls] = 3'd1;
    end
    for (int i = 0; i < PARK_SLOTS; i++) begin
      if (park_valid_q[i] && flush_valid_i && (park_job_q[i].ctx == flush_ctx_i) &&
          (park_job_q[i].op != GJ_SGATHER)) begin
        read_end_o[park_job_q[i].cls] = read_end_o[park_job_q[i].cls] + 3'd1;
      end
    end
  end

  // STATUS
  assign stall_o = (slot_valid_q[head_q] && miss_q[head_q] && !walk_seen_q[head_q]) ||
                   (|(park_valid_q & ~park_ready_q));
  assign idle_o = (count_q == '0) && (park_valid_q == '0);

  // ASSERTIONS
  `ELK_ASSERT_HS(XlReqHs, xl_req_valid_o, xl_req_ready_i, xl_req_o)
  `ELK_ASSERT(RspExpected, xl_rsp_valid_i |-> rsp_found)
  `ELK_ASSERT(SlotsCounted, count_q == (SLOT_W + 1)'($countones(slot_valid_q)))
  `ELK_ASSERT(HoldKeepsSlot, req_hold_q |-> req_found && !sent_q[req_slot])
  `ELK_ASSERT(ParkNotWhenFull, to_park |-> park_free_valid)
  `ELK_ASSERT(GatherNumberFree, load_gi |-> gnum_found)
  `ELK_ASSERT(GatherNumbersCounted, $countones(gnum_busy_q) == $countones(slot_valid_q)
              + $countones(park_valid_q))
  `ELK_ASSERT_INIT(GatherNumbersFit, GNUMS <= XL_GATHERS)
  `ELK_ASSERT_KNOWN(GiReadyKnown, gi_ready_o)
  `ELK_ASSERT_KNOWN(XlReqValidKnown, xl_req_valid_o)
  `ELK_COVER(CoverPark, to_park)
  `ELK_COVER(CoverRestart, restart)
  `ELK_COVER(CoverParkFull, resolved && miss_q[head_q] && !walk_seen_q[head_q] && !park_free_valid)
  `ELK_COVER(CoverSlotsFull, count_q == (SLOT_W + 1)'(SLOTS))
  `ELK_COVER(CoverTwoWaiting, rsp_found && rsp_slot != head_q)

endmodule
