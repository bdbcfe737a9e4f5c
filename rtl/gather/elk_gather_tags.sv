// Read tags, the read reorder buffer and its drain into the register file.
module elk_gather_tags
  import elk_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                     grant_valid_i,
    input  elk_grant_t               grant_i,
    output logic                     tag_avail_o,
    output logic       [  TAG_W-1:0] tag_free_id_o,
    output logic                     slot_ret_valid_o,
    output logic       [CLASS_W-1:0] slot_ret_class_o,
    output logic                     beat_ret_valid_o,
    output logic       [CLASS_W-1:0] beat_ret_class_o,

    input  logic                rvalid_i,
    input  logic [AXI_ID_W-1:0] rid_i,
    input  logic [ GROUP_W-1:0] rdata_i,
    // Bit 0 tells OKAY from EXOKAY and DECERR from SLVERR, which are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] rresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                rlast_i,
    output logic                rready_o,

    input  logic                    dw_valid_i,
    input  logic        [CTX_W-1:0] dw_ctx_i,
    input  elk_vrf_wr_t             dw_i,
    output logic                    dw_ready_o,

    output logic        vrf_wr_valid_o,
    output elk_vrf_wr_t vrf_wr_o,

    output logic              free_valid_o,
    output logic [PREG_W-1:0] free_preg_o,

    output logic              rd_err_valid_o,
    output logic [ CTX_W-1:0] rd_err_ctx_o,
    output logic [ADDR_W-1:0] rd_err_info_o,

    input logic             cmt_valid_i,
    input logic [CTX_W-1:0] cmt_ctx_i,
    input logic [ROB_W-1:0] cmt_rob_i,
    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic [TAG_W:0] cnt_tags_used_o,
    output logic           idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned ROW_W = $clog2(RROB_BEATS);
  localparam int unsigned BC_W = BEAT_W + 1;  // beat counts, 0 to 4

  // TAG TABLE
  logic [NUM_TAGS-1:0]              busy_q;
  logic [NUM_TAGS-1:0]              committed_q;
  logic [NUM_TAGS-1:0]              discard_q;
  logic [NUM_TAGS-1:0][  CTX_W-1:0] ctx_q;
  logic [NUM_TAGS-1:0][  ROB_W-1:0] rob_q;
  logic [NUM_TAGS-1:0][CLASS_W-1:0] cls_q;
  logic [NUM_TAGS-1:0][ PREG_W-1:0] preg_q;
  logic [NUM_TAGS-1:0][  GRP_W-1:0] group_q;
  logic [NUM_TAGS-1:0][   BC_W-1:0] beats_q;
  logic [NUM_TAGS-1:0][   BC_W-1:0] rcv_q;
  logic [NUM_TAGS-1:0][   BC_W-1:0] iss_q;
  logic [NUM_TAGS-1:0][   BC_W-1:0] out_q;
  logic [NUM_TAGS-1:0][ ADDR_W-1:0] addr_q;

  // Commit and flush seen this cycle. A commit wins over a flush of the same cycle.
  logic [NUM_TAGS-1:0]              cmt_hit;
  logic [NUM_TAGS-1:0]              committed_now;
  logic [NUM_TAGS-1:0]              discard_now;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmt_hit[t] = cmt_valid_i && (ctx_q[t] == cmt_ctx_i) && (rob_q[t] == cmt_rob_i);
      committed_now[t] = committed_q[t] || cmt_hit[t];
      discard_now[t]   = discard_q[t] ||
                         (flush_valid_i && (ctx_q[t] == flush_ctx_i) && !committed_now[t]);
    end
  end

  // FREE TAG OFFER
  logic             tag_found;
  logic [TAG_W-1:0] tag_first;

  always_comb begin
    tag_found = 1'b0;
    tag_first = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (!busy_q[t]) begin
        tag_found = 1'b1;
        tag_first = TAG_W'(t);
      end
    end
  end

  assign tag_avail_o   = tag_found && rready_o;
  assign tag_free_id_o = tag_first;

  logic grant_committed;
  logic grant_discard;

  assign grant_committed = grant_i.burst.committed ||
                           (cmt_valid_i && cmt_ctx_i == grant_i.burst.ctx &&
                            cmt_rob_i == grant_i.burst.rob);
  assign grant_discard = flush_valid_i && (flush_ctx_i == grant_i.burst.ctx) && !grant_committed;

  // R BEATS
  // A beat is registered here and looked up in the tag table one cycle later, because the ID
  // arrives late and a lookup of 64 tags does not fit behind it. Whether an error is reported is
  // still decided in the cycle of the beat, from the discard mark of that cycle.
  logic               rready_q;
  logic               beat_q;
  logic [  TAG_W-1:0] rtag;
  logic               rlast_q;
  logic               rerr_q;
  logic [GROUP_W-1:0] rdata_q;
  logic               beat_in;
  logic               beat_last;
  logic               beat_err;
  logic [ BEAT_W-1:0] beat_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= 1'b0;
      rtag    <= '0;
      rlast_q <= 1'b0;
      rerr_q  <= 1'b0;
    end else begin
      beat_q <= rvalid_i && rready_q;
      if (rvalid_i && rready_q) begin
        rtag    <= TAG_W'(rid_i);
        rlast_q <= rlast_i;
        rerr_q  <= rresp_i[1] && !discard_now[TAG_W'(rid_i)];
      end
    end
  end

  // Beat data, read only with beat_q
  always_ff @(posedge clk_i) begin
    if (rvalid_i && rready_q) begin
      rdata_q <= rdata_i;
    end
  end

  assign rready_o  = rready_q;
  assign beat_in   = beat_q;
  assign beat_idx  = BEAT_W'(rcv_q[rtag]);
  assign beat_last = (rcv_q[rtag] + BC_W'(1)) == beats_q[rtag];
  assign beat_err  = rerr_q;

  // DRAIN SELECTION
  // Round robin over tags with a beat in the buffer that is not yet drained.
  logic [NUM_TAGS-1:0] drain_req;
  logic [   TAG_W-1:0] rr_q;
  logic                drain_found;
  logic [   TAG_W-1:0] drain_tag;

  always_comb begin
    logic             found_hi;
    logic [TAG_W-1:0] pick_hi;
    logic             found_lo;
    logic [TAG_W-1:0] pick_lo;
    found_hi = 1'b0;
    pick_hi  = '0;
    found_lo = 1'b0;
    pick_lo  = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      drain_req[t] = busy_q[t] && !discard_q[t] && (iss_q[t] != rcv_q[t]);
      if (drain_req[t]) begin
        found_lo = 1'b1;
        pick_lo  = TAG_W'(t);
        if (TAG_W'(t) >= rr_q) begin
          found_hi = 1'b1;
          pick_hi  = TAG_W'(t);
        end
      end
    end
    drain_found = found_lo;
    drain_tag   = found_hi ? pick_hi : pick_lo;
  end

  // WRITE PORT ARBITRATION
  // Drain and zero or scale writes alternate when both wait, so neither starves. The ready of
  // the zero and scale writes does not look at their valid, which carries the flush.
  logic dw_first_q;
  logic take_drain;
  logic take_dw;
  logic dw_squash;

  assign dw_squash  = flush_valid_i && (flush_ctx_i == dw_ctx_i);
  assign dw_ready_o = !drain_found || dw_first_q;
  assign take_dw    = dw_valid_i && dw_ready_o;
  assign take_drain = drain_found && !take_dw;

  // DRAIN PIPELINE
  // Stage A reads the buffer, stage B takes its data, stage C holds the register-file write.
  // A drain entry always passes through B, where it is counted out even if it was killed.
  logic                      sa_valid_q;
  logic                      sa_drain_q;
  logic        [  TAG_W-1:0] sa_tag_q;
  logic        [  ROW_W-1:0] sa_row_q;
  logic        [  CTX_W-1:0] sa_ctx_q;
  elk_vrf_wr_t               sa_wr_q;
  logic                      sb_valid_q;
  logic                      sb_kill_q;
  logic                      sb_drain_q;
  logic        [  TAG_W-1:0] sb_tag_q;
  logic        [  CTX_W-1:0] sb_ctx_q;
  elk_vrf_wr_t               sb_wr_q;
  logic                      sc_valid_q;
  logic                      sc_drain_q;
  logic                      sc_committed_q;
  logic        [  CTX_W-1:0] sc_ctx_q;
  logic        [  ROB_W-1:0] sc_rob_q;
  elk_vrf_wr_t               sc_wr_q;
  logic        [GROUP_W-1:0] rrob_rdata;
  logic                      sa_keep;
  logic                      sb_keep;

  assign sa_keep = sa_drain_q ? !discard_now[sa_tag_q] : !(flush_valid_i && flush_ctx_i == sa_ctx_q);
  assign sb_keep = !sb_kill_q && (sb_drain_q ? !discard_now[sb_tag_q] :
                                  !(flush_valid_i && flush_ctx_i == sb_ctx_q));

  elk_ram_1r1w #(
      .DEPTH(RROB_BEATS),
      .WIDTH(GROUP_W)
  ) u_rrob (
      .clk_i  (clk_i),
      .re_i   (sa_valid_q && sa_drain_q),
      .raddr_i(sa_row_q),
      .rdata_o(rrob_rdata),
      .we_i   (beat_in && !discard_now[rtag]),
      .waddr_i(ROW_W'({rtag, beat_idx})),
      .wdata_i(rdata_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_valid_q     <= 1'b0;
      sa_drain_q     <= 1'b0;
      sa_tag_q       <= '0;
      sa_row_q       <= '0;
      sa_ctx_q       <= '0;
      sa_wr_q        <= '0;
      sb_valid_q     <= 1'b0;
      sb_kill_q      <= 1'b0;
      sb_drain_q     <= 1'b0;
      sb_tag_q       <= '0;
      sb_ctx_q       <= '0;
      sb_wr_q        <= '0;
      sc_valid_q     <= 1'b0;
      sc_drain_q     <= 1'b0;
      sc_committed_q <= 1'b0;
      sc_ctx_q       <= '0;
      sc_rob_q       <= '0;
      dw_first_q     <= 1'b0;
      rr_q           <= '0;
    end else begin
      // pick
      sa_valid_q <= take_drain || (take_dw && !dw_squash);
      sa_drain_q <= take_drain;
      if (take_drain) begin
        sa_tag_q      <= drain_tag;
        sa_row_q      <= ROW_W'({drain_tag, BEAT_W'(iss_q[drain_tag])});
        sa_ctx_q      <= ctx_q[drain_tag];
        sa_wr_q.preg  <= preg_q[drain_tag];
        sa_wr_q.group <= group_q[drain_tag] + GRP_W'(iss_q[drain_tag]);
        rr_q          <= drain_tag + TAG_W'(1);
      end else if (take_dw) begin
        sa_ctx_q <= dw_ctx_i;
        sa_wr_q  <= dw_i;
      end
      if (drain_found && dw_valid_i) begin
        dw_first_q <= !dw_first_q;
      end

      // read
      sb_valid_q <= sa_valid_q && (sa_drain_q || sa_keep);
      sb_kill_q  <= !sa_keep;
      if (sa_valid_q) begin
        sb_drain_q <= sa_drain_q;
        sb_tag_q   <= sa_tag_q;
        sb_ctx_q   <= sa_ctx_q;
        sb_wr_q    <= sa_wr_q;
      end

      // write
      sc_valid_q <= sb_valid_q && sb_keep;
      if (sb_valid_q) begin
        sc_drain_q     <= sb_drain_q;
        sc_committed_q <= sb_drain_q && committed_now[sb_tag_q];
        sc_ctx_q       <= sb_ctx_q;
        sc_rob_q       <= rob_q[sb_tag_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_valid_q) begin
      sc_wr_q.preg  <= sb_wr_q.preg;
      sc_wr_q.group <= sb_wr_q.group;
      sc_wr_q.data  <= sb_drain_q ? rrob_rdata : sb_wr_q.data;
    end
  end

  // A flush in the cycle of the write still stops it, so a squashed gather never writes. A
  // commit of the same cycle wins, as everywhere in the unit.
  logic sc_cmt_now;

  assign sc_cmt_now     = sc_drain_q && cmt_valid_i && (cmt_ctx_i == sc_ctx_q) &&
                          (cmt_rob_i == sc_rob_q);
  assign vrf_wr_valid_o = sc_valid_q && !(flush_valid_i && flush_ctx_i == sc_ctx_q &&
                                          !sc_committed_q && !sc_cmt_now);
  assign vrf_wr_o = sc_wr_q;

  // TAG RELEASE
  logic [NUM_TAGS-1:0] release_req;
  logic                rel_found;
  logic [   TAG_W-1:0] rel_tag;

  always_comb begin
    rel_found = 1'b0;
    rel_tag   = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      release_req[t] = busy_q[t] && (rcv_q[t] == beats_q[t]) && (out_q[t] == iss_q[t]) &&
                       (discard_q[t] || (iss_q[t] == beats_q[t]));
      if (release_req[t]) begin
        rel_found = 1'b1;
        rel_tag   = TAG_W'(t);
      end
    end
  end

  assign slot_ret_valid_o = rel_found;
  assign slot_ret_class_o = cls_q[rel_tag];
  assign free_valid_o     = rel_found;
  assign free_preg_o      = preg_q[rel_tag];

  // TAG TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q    <= 1'b0;
      busy_q      <= '0;
      committed_q <= '0;
      discard_q   <= '0;
      ctx_q       <= '0;
      rob_q       <= '0;
      cls_q       <= '0;
      preg_q      <= '0;
      group_q     <= '0;
      beats_q     <= '0;
      rcv_q       <= '0;
      iss_q       <= '0;
      out_q       <= '0;
      addr_q      <= '0;
    end else begin
      rready_q    <= 1'b1;
      committed_q <= committed_now;
      discard_q   <= discard_now;
      if (beat_in) begin
        rcv_q[rtag] <= rcv_q[rtag] + BC_W'(1);
      end
      if (take_drain) begin
        iss_q[drain_tag] <= iss_q[drain_tag] + BC_W'(1);
      end
      if (sb_valid_q && sb_drain_q) begin
        out_q[sb_tag_q] <= out_q[sb_tag_q] + BC_W'(1);
      end
      if (rel_found) begin
        busy_q[rel_tag] <= 1'b0;
      end
      if (grant_valid_i) begin
        busy_q[grant_i.tag]      <= 1'b1;
        committed_q[grant_i.tag] <= grant_committed;
        discard_q[grant_i.tag]   <= grant_discard;
        ctx_q[grant_i.tag]       <= grant_i.burst.ctx;
        rob_q[grant_i.tag]       <= grant_i.burst.rob;
        cls_q[grant_i.tag]       <= grant_i.burst.cls;
        preg_q[grant_i.tag]      <= grant_i.burst.preg;
        group_q[grant_i.tag]     <= grant_i.burst.group;
        beats_q[grant_i.tag]     <= BC_W'(grant_i.burst.beats_m1) + BC_W'(1);
        rcv_q[grant_i.tag]       <= '0;
        iss_q[grant_i.tag]       <= '0;
        out_q[grant_i.tag]       <= '0;
        addr_q[grant_i.tag]      <= grant_i.burst.addr;
      end
    end
  end

  // EVENTS AND CREDITS
  // The fabric credit of a beat goes back a cycle after the beat, to keep the tag lookup of the
  // R beat away from the scheduler's credit adders.
  logic               beat_ret_q;
  logic [CLASS_W-1:0] beat_ret_class_q;
  logic               err_q;
  logic [  CTX_W-1:0] err_ctx_q;
  logic [ ADDR_W-1:0] err_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_ret_q       <= 1'b0;
      beat_ret_class_q <= '0;
      err_q            <= 1'b0;
      err_ctx_q        <= '0;
      err_info_q       <= '0;
    end else begin
      beat_ret_q       <= beat_in;
      beat_ret_class_q <= cls_q[rtag];
      err_q            <= beat_in && beat_err;
      err_ctx_q        <= ctx_q[rtag];
      err_info_q       <= addr_q[rtag];
    end
  end

  assign rd_err_valid_o   = err_q;
  assign rd_err_ctx_o     = err_ctx_q;
  assign rd_err_info_o    = err_info_q;
  assign beat_ret_valid_o = beat_ret_q;
  assign beat_ret_class_o = beat_ret_class_q;

  assign idle_o           = (busy_q == '0) && !sa_valid_q && !sb_valid_q && !sc_valid_q;

  // TAGS IN USE
  logic [TAG_W:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= (TAG_W + 1)'($countones(busy_q));
    end
  end

  assign cnt_tags_used_o = used_q;

  // ASSERTIONS
  `ELK_ASSERT(GrantFreeTag, grant_valid_i |-> tag_avail_o && !busy_q[grant_i.tag])
  `ELK_ASSERT(GrantOfferedTag, grant_valid_i |-> grant_i.tag == tag_free_id_o)
  `ELK_ASSERT(BeatOwnTag,
              rvalid_i && rready_o |-> rid_i < AXI_ID_W'(NUM_TAGS) && busy_q[TAG_W'(rid_i)])
  `ELK_ASSERT(BeatBusyTag, beat_in |-> busy_q[rtag])
  `ELK_ASSERT(BeatExpected, beat_in |-> rcv_q[rtag] < beats_q[rtag])
  `ELK_ASSERT(LastMatches, beat_in |-> rlast_q == beat_last)
  `ELK_ASSERT(NoGrantOnRelease, grant_valid_i && rel_found |-> grant_i.tag != rel_tag)
  `ELK_ASSERT(DrainInOrder, take_drain |-> iss_q[drain_tag] < rcv_q[drain_tag])
  `ELK_ASSERT(ReadyOutOfReset, rready_o |=> rready_o)
  `ELK_ASSERT_KNOWN(VrfWrValidKnown, vrf_wr_valid_o)
  `ELK_ASSERT_KNOWN(TagAvailKnown, tag_avail_o)
  `ELK_COVER(CoverDiscardBeat, beat_in && discard_q[rtag])
  `ELK_COVER(CoverAllTagsBusy, busy_q == '1)
  `ELK_COVER(CoverDwAndDrain, drain_found && dw_valid_i)
  `ELK_COVER(CoverReadError, beat_in && beat_err)

endmodule
