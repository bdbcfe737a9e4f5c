// Register rename over a shared free list.
module elk_rename
  import elk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // DECODED INSTRUCTIONS
    input  logic     dec_valid_i,
    input  elk_dec_t dec_i,
    output logic     dec_ready_o,

    // RENAMED INSTRUCTIONS
    output logic     ren_valid_o,
    output elk_ren_t ren_o,
    input  logic     ren_ready_i,

    // COMMIT, MAP COMMIT AND FLUSH
    input logic                     cmt_valid_i,
    input elk_cmt_t                 cmt_i,
    input logic                     map_valid_i,
    input elk_cmt_t                 map_i,
    input logic                     flush_valid_i,
    input logic     [    CTX_W-1:0] flush_ctx_i,
    input logic     [NUM_PREGS-1:0] preg_pending_i,

    // READERS AND WRITTEN BITS
    input  logic      [          3:0] read_done_valid_i,
    input  elk_srcs_t [          3:0] read_done_i,
    output logic      [NUM_PREGS-1:0] vrf_set_o,  // written bits of discarded results

    // CAPS AND ROOM
    input  logic [NUM_CTX-1:0][7:0] cap_preg_i,
    input  logic [NUM_CTX-1:0]      head_valid_i,  // next word has room in every other pool
    input  logic [NUM_CTX-1:0][2:0] head_regs_i,
    input  logic [NUM_CTX-1:0]      head_take_i,
    output logic [NUM_CTX-1:0]      preg_room_o
);

  `include "elk_assert.svh"

  localparam int unsigned SLOTS = MAX_GROUP_REGS;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned HELD_W = PREG_W + 1;
  localparam int unsigned FIT_SIZES = 2 * SLOTS;  // a head word behind one of its own context
  localparam int unsigned FIT_W = $clog2(FIT_SIZES + 1);
  localparam int unsigned FIT_INDEX_W = $clog2(FIT_SIZES);
  localparam int unsigned OTHERS_BOUND = SLOTS * NUM_CTX;
  localparam int unsigned READERS_W = 8;
  localparam int unsigned READ_PORTS = 4;

  typedef logic [NUM_AREGS-1:0][PREG_W-1:0] map_t;

  // Of the commit event only the destinations are needed here.
  logic unused_cmt;
  assign unused_cmt = ^{cmt_i.rob, cmt_i.inum, cmt_i.op, cmt_i.dst.base, cmt_i.pold,
                        map_i.rob, map_i.inum, map_i.op};

  // MAPS
  map_t [     NUM_CTX-1:0]             spec_map_q;
  map_t [     NUM_CTX-1:0]             spec_map_d;
  map_t [     NUM_CTX-1:0]             cmt_map_q;
  map_t [     NUM_CTX-1:0]             cmt_map_d;

  // FREE LIST
  logic [SLOT_COUNT_W-1:0]             alloc_count;
  logic [       SLOTS-1:0][PREG_W-1:0] cand;
  logic [SLOT_COUNT_W-1:0]             cand_count;
  logic [SLOT_COUNT_W-1:0]             cmt_count;
  logic [SLOT_COUNT_W-1:0]             map_count;
  logic [   NUM_PREGS-1:0]             hold;
  logic [   NUM_PREGS-1:0]             alloc_regs;
  logic [   NUM_PREGS-1:0]             free;
  logic [   NUM_PREGS-1:0]             spec;
  logic [   NUM_PREGS-1:0]             deferred;
  logic [   NUM_PREGS-1:0][ CTX_W-1:0] owner;
  logic                                plenty;
  logic                                accept;

  assign cmt_count = cmt_i.dst.valid ? SLOT_COUNT_W'(cmt_i.dst.n) : '0;
  assign map_count = map_i.dst.valid ? SLOT_COUNT_W'(map_i.dst.n) : '0;

  elk_preg_free_list u_free_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_count_i (alloc_count),
      .alloc_ctx_i   (dec_i.ctx),
      .cand_o        (cand),
      .cand_count_o  (cand_count),
      .alloc_mask_o  (alloc_regs),
      .map_valid_i   (map_valid_i),
      .map_ctx_i     (map_i.ctx),
      .map_count_i   (map_count),
      .map_pdst_i    (map_i.pdst),
      .map_pold_i    (map_i.pold),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .hold_i        (hold),
      .free_o        (free),
      .spec_o        (spec),
      .deferred_o    (deferred),
      .owner_o       (owner),
      .plenty_o      (plenty)
  );

  // PER-CONTEXT CAP
  // Whether groups of 1 to 8 registers fit under the cap is registered, so the ready path and
  // the decode pick do not wait for an add and a compare.
  logic [     NUM_CTX-1:0][   HELD_W-1:0] held_q;  // registers renamed and not yet committed
  logic [     NUM_CTX-1:0][FIT_SIZES-1:0] fits_q;
  logic [SLOT_COUNT_W-1:0]                need;
  logic                                   cap_ok;

  assign need   = dec_i.dst.valid ? SLOT_COUNT_W'(dec_i.dst.n) : '0;
  assign cap_ok = (need == '0) || fits_q[dec_i.ctx][FIT_INDEX_W'(need-1'b1)];

  // ROOM FOR THE HEAD WORDS
  // The word in the decode register is taken in any cycle in which decode picks another, so
  // its registers are counted as gone. Candidates refill by the next cycle from a free list of
  // eight or more, which leaves four.
  logic [SLOT_COUNT_W-1:0]              pending_regs;
  logic [     NUM_CTX-1:0]              cap_room;
  logic [     NUM_CTX-1:0]              free_room;
  logic [     NUM_CTX-1:0]              permitted;
  logic [     NUM_CTX-1:0]              want;
  logic [     NUM_CTX-1:0]              line_q;
  logic [     NUM_CTX-1:0]              line_d;
  logic [     NUM_CTX-1:0][NUM_CTX-1:0] older_q;  // [i][j]: i joined the line before j
  logic [     NUM_CTX-1:0]              claim;

  assign pending_regs = dec_valid_i ? need : '0;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_room
    logic [SLOT_COUNT_W-1:0] regs;
    logic [       FIT_W-1:0] own_regs;
    logic [       FIT_W-1:0] size;

    assign regs = SLOT_COUNT_W'(head_regs_i[c]);
    assign own_regs = (dec_i.ctx == CTX_W'(c)) ? FIT_W'(pending_regs) : '0;
    assign size = own_regs + FIT_W'(regs);
    assign cap_room[c] = (size != '0) && fits_q[c][FIT_INDEX_W'(size-1'b1)];
    assign free_room[c] = plenty || (FIT_W'(cand_count) >= FIT_W'(pending_regs) + FIT_W'(regs));
    assign permitted[c] = !(|line_q) || claim[c];
    assign preg_room_o[c] = (regs == '0) || (cap_room[c] && free_room[c] && permitted[c]);

    assign want[c] = head_valid_i[c] && (regs != '0) && cap_room[c]
                  && !(flush_valid_i && (flush_ctx_i == CTX_W'(c)));
    assign line_d[c] = want[c] && !head_take_i[c] && (line_q[c] || !preg_room_o[c]);
  end

  // LINE AND CLAIM
  // The head of the line holds the claim. Contexts that join together are ordered by number.
  logic [NUM_CTX-1:0]              join_line;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] older_d;

  assign join_line = line_d & ~line_q;

  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      claim[i] = line_q[i];
      for (int j = 0; j < NUM_CTX; j++) begin
        if (j != i && line_q[j] && older_q[j][i]) begin
          claim[i] = 1'b0;
        end
        if (j == i) begin
          older_d[i][j] = 1'b0;
        end else if (join_line[i]) begin
          older_d[i][j] = join_line[j] && (i < j);
        end else if (join_line[j]) begin
          older_d[i][j] = 1'b1;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      older_q <= '0;
    end else begin
      line_q  <= line_d;
      older_q <= older_d;
    end
  end

  // STAGE
  logic     stage_valid_q;
  elk_ren_t stage_q;
  logic     stage_kill;
  logic     stage_free;
  logic     dec_flushed;

  assign stage_kill  = stage_valid_q && flush_valid_i && (stage_q.ctx == flush_ctx_i);
  assign stage_free  = !stage_valid_q || ren_ready_i || stage_kill;
  assign dec_flushed = flush_valid_i && (dec_i.ctx == flush_ctx_i);
  assign dec_ready_o = stage_free && cap_ok && (need <= cand_count);
  assign accept      = dec_valid_i && dec_ready_o && !dec_flushed;
  assign alloc_count = accept ? need : '0;

  // MAP LOOKUP
  elk_uop_t uop;
  map_t     ctx_map;

  assign ctx_map = spec_map_q[dec_i.ctx];

  always_comb begin
    uop        = '0;
    uop.dec    = dec_i;
    uop.psrc_c = ctx_map[dec_i.src_c.base];
    for (int i = 0; i < SLOTS; i++) begin
      uop.psrc_a[i] = ctx_map[dec_i.src_a.base+AREG_W'(i)];
      uop.psrc_b[i] = ctx_map[dec_i.src_b.base+AREG_W'(i)];
      if (SLOT_COUNT_W'(i) < need) begin
        uop.pdst[i] = cand[i];
        uop.pold[i] = ctx_map[dec_i.dst.base+AREG_W'(i)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (accept) begin
      stage_valid_q <= 1'b1;
    end else if (stage_free) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_q <= ren_pack(uop);
    end
  end

  assign ren_valid_o = stage_valid_q && !stage_kill;
  assign ren_o       = stage_q;

  // MAP UPDATE
  // Sources read the map before this instruction's own destinations are written, so an
  // operand that is also a destination sees its previous mapping.
  always_comb begin
    cmt_map_d  = cmt_map_q;
    spec_map_d = spec_map_q;
    if (map_valid_i) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (SLOT_COUNT_W'(i) < map_count) begin
          cmt_map_d[map_i.ctx][map_i.dst.base+AREG_W'(i)] = map_i.pdst[i];
        end
      end
    end
    if (accept) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (SLOT_COUNT_W'(i) < need) begin
          spec_map_d[dec_i.ctx][dec_i.dst.base+AREG_W'(i)] = cand[i];
        end
      end
    end
    if (flush_valid_i) begin
      spec_map_d[flush_ctx_i] = cmt_map_d[flush_ctx_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int r = 0; r < NUM_AREGS; r++) begin
          spec_map_q[c][r] <= PREG_W'(NUM_AREGS * c + r);
          cmt_map_q[c][r]  <= PREG_W'(NUM_AREGS * c + r);
        end
      end
    end else begin
      spec_map_q <= spec_map_d;
      cmt_map_q  <= cmt_map_d;
    end
  end

  // HELD COUNTS
  // A context that holds no register may always rename one group, so a cap written below the
  // clamp of the register block cannot stop it for good.
  function automatic logic [FIT_SIZES-1:0] fits(input logic [HELD_W-1:0] held,
                                                input logic [7:0] cap);
    logic [FIT_SIZES-1:0] result;
    for (int k = 1; k <= FIT_SIZES; k++) begin
      result[k-1] = ((held == '0) && (k <= SLOTS)) || ((9'(held) + 9'(k)) <= 9'(cap));
    end
    return result;
  endfunction

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_held
    logic [HELD_W-1:0] held_base;  // after this cycle's commit
    logic [HELD_W-1:0] held_taken;  // and after this cycle's instruction
    logic              taken;

    assign held_base  = held_q[c] - ((cmt_valid_i && (cmt_i.ctx == CTX_W'(c))) ?
                                     HELD_W'(cmt_count) : '0);
    assign held_taken = held_base + HELD_W'(need);
    assign taken = accept && (dec_i.ctx == CTX_W'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[c] <= '0;
        fits_q[c] <= '1;
      end else if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
        held_q[c] <= '0;
        fits_q[c] <= fits('0, cap_preg_i[c]);
      end else if (taken) begin
        held_q[c] <= held_taken;
        fits_q[c] <= fits(held_taken, cap_preg_i[c]);
      end else begin
        held_q[c] <= held_base;
        fits_q[c] <= fits(held_base, cap_preg_i[c]);
      end
    end
  end

  // READER COUNTS AND UNCOMMITTED PRODUCERS
  // A register is held off the free list while instructions that read it have not completed,
  // while the instruction that took it has not committed, and while bursts target it. A flush
  // clears both for the registers of its context, because every unfinished reader and producer
  // of them belongs to that context and is discarded.
  logic      [ NUM_PREGS-1:0][READERS_W-1:0] readers_q;
  logic      [ NUM_PREGS-1:0]                reading;
  logic      [ NUM_PREGS-1:0]                uncommitted_q;
  logic      [ NUM_PREGS-1:0]                uncommitted_d;
  logic      [ NUM_PREGS-1:0]                flushed_regs;
  logic      [ NUM_PREGS-1:0]                vrf_set_q;
  logic                                      stage_new_q;  // taken into the stage last cycle
  logic                                      count_new;
  elk_srcs_t                                 new_srcs;
  logic      [ NUM_PREGS-1:0]                cmt_regs;

  // Sources are counted from the rename register in the cycle after acceptance, which keeps
  // the map lookup out of the counts. A source cannot be released before then, because its
  // overwriter is this instruction or a younger one and has not reached commit yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_new_q <= 1'b0;
    end else begin
      stage_new_q <= accept;
    end
  end

  assign count_new = stage_new_q && !stage_kill;
  assign new_srcs  = ren_srcs(stage_q);

  always_comb begin
    cmt_regs = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (cmt_valid_i && (SLOT_COUNT_W'(i) < cmt_count)) begin
        cmt_regs[cmt_i.pdst[i]] = 1'b1;
      end
    end
  end

  // Each source is compared with every register here, and each count takes its column of
  // matches. The count modules are then all alike and carry no register number, so that
  // synthesis for the layout can keep them as one module and the equivalence check can take
  // them one at a time.
  localparam int unsigned MATCHES = READ_PORTS * MAX_SRCS;

  logic [NUM_PREGS-1:0][MAX_SRCS-1:0] new_match;
  logic [NUM_PREGS-1:0][ MATCHES-1:0] done_match;

  always_comb begin
    for (int p = 0; p < NUM_PREGS; p++) begin
      for (int k = 0; k < MAX_SRCS; k++) begin
        new_match[p][k] = count_new && new_srcs.valid[k] && (new_srcs.preg[k] == PREG_W'(p));
        for (int r = 0; r < READ_PORTS; r++) begin
          done_match[p][r*MAX_SRCS+k] = read_done_valid_i[r] && read_done_i[r].valid[k]
                                        && (read_done_i[r].preg[k] == PREG_W'(p));
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PREGS; p++) begin : g_readers
    assign flushed_regs[p] = flush_valid_i && (owner[p] == flush_ctx_i);
    assign reading[p] = (readers_q[p] != '0);

    elk_rename_readers #(
        .MATCHES  (MATCHES),
        .READERS_W(READERS_W)
    ) u_readers (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .new_match_i (new_match[p]),
        .done_match_i(done_match[p]),
        .flush_i     (flushed_regs[p]),
        .readers_o   (readers_q[p])
    );
  end

  assign uncommitted_d = (uncommitted_q & ~cmt_regs & ~flushed_regs) | alloc_regs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncommitted_q <= '0;
      vrf_set_q     <= '0;
    end else begin
      uncommitted_q <= uncommitted_d;
      vrf_set_q     <= uncommitted_q & flushed_regs;
    end
  end

  assign hold      = preg_pending_i | reading | uncommitted_q;
  assign vrf_set_o = vrf_set_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  // Checks are computed as signals so that the assertions sample them like any other net.
  logic                           reset_map_ok;
  logic                           mapped_and_free;
  logic                           pold_matches;
  logic [NUM_CTX-1:0][HELD_W-1:0] owned;

  always_comb begin
    reset_map_ok    = 1'b1;
    mapped_and_free = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int r = 0; r < NUM_AREGS; r++) begin
        reset_map_ok = reset_map_ok && (spec_map_q[c][r] == PREG_W'(NUM_AREGS * c + r))
                    && (cmt_map_q[c][r] == PREG_W'(NUM_AREGS * c + r));
        mapped_and_free = mapped_and_free || free[spec_map_q[c][r]] || deferred[spec_map_q[c][r]]
                       || free[cmt_map_q[c][r]] || deferred[cmt_map_q[c][r]]
                       || spec[cmt_map_q[c][r]];
      end
    end
  end

  always_comb begin
    pold_matches = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      if (SLOT_COUNT_W'(i) < map_count) begin
        pold_matches = pold_matches
                    && (map_i.pold[i] == cmt_map_q[map_i.ctx][map_i.dst.base+AREG_W'(i)]);
      end
    end
  end

  always_comb begin
    owned = '0;
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (uncommitted_q[p]) begin
        owned[owner[p]] = owned[owner[p]] + 1'b1;
      end
    end
  end

  function automatic logic past_v31(input logic [AREG_W-1:0] base, input logic [2:0] n);
    return (6'(base) + 6'(n)) > 6'(NUM_AREGS);
  endfunction

  `ELK_ASSERT(a_reset_map, first_q |-> reset_map_ok)
  `ELK_ASSERT(a_mapped_not_free, !mapped_and_free)
  `ELK_ASSERT(a_pold_committed, map_valid_i |-> pold_matches)
  `ELK_ASSERT(a_map_dst_range, map_valid_i && map_i.dst.valid |-> !past_v31(map_i.dst.base,
                                                                            map_i.dst.n))
  `ELK_ASSERT(a_dec_dst_range, dec_valid_i && dec_i.dst.valid |-> !past_v31(dec_i.dst.base,
                                                                            dec_i.dst.n))
  `ELK_ASSERT(a_ren_hold, ren_valid_o && !ren_ready_i |=> $stable(ren_o)
                          && (ren_valid_o || stage_kill))
  `ELK_ASSERT(a_dec_known, dec_valid_i |-> !$isunknown(dec_i))
  `ELK_ASSERT_KNOWN(a_ctrl_known, {dec_valid_i, ren_ready_i, cmt_valid_i, flush_valid_i})
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    `ELK_ASSERT(a_held_count, held_q[c] == owned[c])
  end
  `ELK_ASSERT(a_taken_room, dec_valid_i |-> need <= cand_count)
  `ELK_ASSERT(a_one_claim, $onehot0(claim) && ((line_q != '0) == (claim != '0)))
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_claim_check
    logic [7:0] others_taken_q;  // registers taken by other contexts while this one is in line

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_taken_q <= '0;
      end else if (!line_q[c]) begin
        others_taken_q <= '0;
      end else if (accept && (dec_i.ctx != CTX_W'(c))) begin
        others_taken_q <= others_taken_q + 8'(need);
      end
    end

    `ELK_ASSERT(a_take_room, head_take_i[c] |-> preg_room_o[c])
    `ELK_ASSERT(a_claim_bound, others_taken_q <= 8'(OTHERS_BOUND))
    `ELK_COVER(c_claim_waits_other, claim[c] && (want & ~claim) != '0)
    `ELK_COVER(c_claim_lapse_flush, claim[c] && flush_valid_i && (flush_ctx_i == CTX_W'(c)))
    `ELK_COVER(c_claim_passes, claim[c] && !line_d[c] && ((line_q & ~claim) != '0))
  end
  `ELK_ASSERT(a_alloc_unheld, (alloc_regs & (reading | uncommitted_q | preg_pending_i)) == '0)
  `ELK_ASSERT(a_cmt_uncommitted, (cmt_regs & ~uncommitted_q) == '0)
  `ELK_COVER(c_cap_stall, dec_valid_i && !cap_ok)
  `ELK_COVER(c_release_waits_readers, |(deferred & reading & ~preg_pending_i & ~uncommitted_q))
  `ELK_COVER(c_release_waits_producer, |(deferred & uncommitted_q & ~preg_pending_i))
  `ELK_COVER(c_flush_stage, stage_kill)
`endif

endmodule
