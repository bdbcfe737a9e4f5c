`include "elk_assert.svh"

// REGISTER FILE WRITE PORTS
module elk_tb_vrf_tap
  import elk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        gw_valid_i,
    input elk_vrf_wr_t gw_i,
    input elk_vrf_ewr_t mw_i,
    input elk_vrf_ewr_t aw_i,
    input logic [NUM_VRF_WRITERS-1:0] wr_done_valid_o
);
  import elk_tb_pkg::elk_reg_monitor;
  import elk_tb_pkg::elk_row_monitor;

  always @(posedge clk_i) begin
    if (elk_row_monitor::current != null && rst_ni && wr_done_valid_o[1])
      elk_row_monitor::current.tap_mac_write(mw_i.ctx, mw_i.wr.preg);
    if (elk_reg_monitor::current != null) begin
      if (!rst_ni) begin
        elk_reg_monitor::current.tap_reset();
      end else begin
        if (gw_valid_i) elk_reg_monitor::current.tap_write(0, 0, gw_i.preg, gw_i.group, gw_i.data);
        // A MAC or ALU write of a stale epoch is taken and dropped, so only the writes the
        // register file reports as done reach the shadow.
        if (wr_done_valid_o[1])
          elk_reg_monitor::current.tap_write(1, mw_i.ctx, mw_i.wr.preg, mw_i.wr.group, mw_i.wr.data);
        if (wr_done_valid_o[2])
          elk_reg_monitor::current.tap_write(2, aw_i.ctx, aw_i.wr.preg, aw_i.wr.group, aw_i.wr.data);
      end
    end
  end
endmodule

// REORDER BUFFER ENTRY, MAP COMMIT, COMMIT, FLUSH AND TRAP
module elk_tb_commit_tap
  import elk_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      dsp_valid_o,
    input elk_dsp_t                  dsp_o,
    input logic                      dsp_ready_i,
    input logic                      cmt_valid_o,
    input elk_cmt_t                  cmt_o,
    input logic                      map_valid_o,
    input elk_cmt_t                  map_o,
    input logic                      flush_valid_o,
    input logic          [CTX_W-1:0] flush_ctx_o,
    input logic                      trap_valid_o,
    input logic          [CTX_W-1:0] trap_ctx_o,
    input elk_trap_rec_t             trap_rec_o,
    input logic                      ren_valid_i,
    input elk_ren_t                  ren_i,
    input logic                      ren_ready_o
);
  import elk_tb_pkg::elk_reg_monitor;
  import elk_tb_pkg::elk_row_monitor;

  // The dispatch register leaves out the destination number and the previous mappings, which
  // the register monitor checks, so they are taken from the renamed word of the same context
  // and number. Only ports are read, so that the tap also serves a netlist.
  elk_ren_t renamed[logic [CTX_W+INUM_W-1:0]];
  elk_uop_t dsp_uop;

  always @(posedge clk_i) begin
    if (ren_valid_i && ren_ready_o) renamed[{ren_i.ctx, ren_i.inum}] = ren_i;
  end

  always @(negedge clk_i) begin
    dsp_uop = dsp_unpack(dsp_o);
    if (dsp_valid_o && rst_ni) begin
      if (renamed.exists({dsp_o.ctx, dsp_o.inum})) begin
        dsp_uop.dec.dst = renamed[{dsp_o.ctx, dsp_o.inum}].dst;
        dsp_uop.pold = renamed[{dsp_o.ctx, dsp_o.inum}].pold;
      end else begin
        $error("commit tap: dispatch of context %0d number %0d, which rename never sent",
               dsp_o.ctx, dsp_o.inum);
      end
    end
  end

  always @(posedge clk_i) begin
    if (elk_row_monitor::current != null && rst_ni) begin
      if (dsp_valid_o && dsp_ready_i) elk_row_monitor::current.tap_dispatch(dsp_uop);
      if (flush_valid_o) elk_row_monitor::current.tap_flush(flush_ctx_o);
    end
    if (elk_reg_monitor::current != null && rst_ni) begin
      if (dsp_valid_o && dsp_ready_i) elk_reg_monitor::current.tap_entry(dsp_uop);
      if (map_valid_o) elk_reg_monitor::current.tap_map(map_o);
      if (cmt_valid_o) elk_reg_monitor::current.tap_commit(cmt_o);
      if (flush_valid_o) elk_reg_monitor::current.tap_flush(flush_ctx_o);
      if (trap_valid_o) elk_reg_monitor::current.tap_trap(trap_ctx_o, trap_rec_o);
    end
  end

  // CORNER CASES AT COMMIT
  // A scatter whose bytes run past the ring end, a QSCATTER that wraps inside an output group,
  // and a gather of the last token of a sequence that leaves one token on its last page.
  logic [NUM_CTX-1:0][NUM_ROB-1:0] wraps_q;
  logic [NUM_CTX-1:0][NUM_ROB-1:0] tail_q;
  logic [NUM_CTX-1:0][NUM_ROB-1:0] qwraps_q;
  logic [RING_SIZE_W+VL_W+2:0] scatter_end;
  logic [TOKEN_W:0] gather_end;
  logic [RING_SIZE_W+VL_W+2:0] qscatter_end;

  assign scatter_end = (RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.ring.wptr) +
      ((RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.vl) << dsp_o.word[33:32]);
  assign qscatter_end = (RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.ring.wptr) +
      (RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.vl);
  assign gather_end = (TOKEN_W + 1)'(dsp_o.word[15:0]) + (TOKEN_W + 1)'(dsp_o.word[23:16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wraps_q  <= '0;
      tail_q   <= '0;
      qwraps_q <= '0;
    end else if (dsp_valid_o && dsp_ready_i) begin
      wraps_q[dsp_o.ctx][dsp_o.rob] <= dsp_o.op == OP_SCATTER &&
          scatter_end > (RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.ring.size);
      qwraps_q[dsp_o.ctx][dsp_o.rob] <= dsp_o.op == OP_QSCATTER &&
          qscatter_end > (RING_SIZE_W + VL_W + 3)'(dsp_o.cfg.ring.size) &&
          dsp_o.cfg.ring.wptr[$clog2(GROUP_BYTES)-1:0] != '0;
      tail_q[dsp_o.ctx][dsp_o.rob] <= dsp_o.op == OP_GATHER &&
          dsp_o.cfg.seq.len[3:0] == 4'd1 && gather_end == (TOKEN_W + 1)'(dsp_o.cfg.seq.len);
    end
  end

  `ELK_COVER(cover_ring_wrap_in_burst,
             cmt_valid_o && cmt_o.op == OP_SCATTER && wraps_q[cmt_o.ctx][cmt_o.rob])
  `ELK_COVER(cover_qscatter_wrap_in_group,
             cmt_valid_o && cmt_o.op == OP_QSCATTER && qwraps_q[cmt_o.ctx][cmt_o.rob])
  `ELK_COVER(cover_tail_page_one_token,
             cmt_valid_o && cmt_o.op == OP_GATHER && tail_q[cmt_o.ctx][cmt_o.rob])
endmodule

// REGISTERS COMING FREE
module elk_tb_free_tap
  import elk_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_PREGS-1:0] free_o
);
  import elk_tb_pkg::elk_free_count;

  logic [NUM_PREGS-1:0] free_q;

  always @(posedge clk_i) begin
    if (rst_ni) elk_free_count::freed += $countones(free_o & ~free_q);
    free_q <= free_o;
  end
endmodule

// GATHER UNIT CORNER CASES
module elk_tb_gather_tap
  import elk_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      gi_valid_i,
    input elk_uop_t                  gi_i,
    input logic                      gi_ready_o,
    input logic                      bq_valid_o,
    input elk_burst_t                bq_o,
    input logic                      bq_ready_i,
    input logic                      grant_valid_i,
    input elk_grant_t                grant_i,
    input logic                      cpl_valid_o,
    input elk_cpl_t                  cpl_o,
    input logic                      rvalid_i,
    input logic       [AXI_ID_W-1:0] rid_i,
    input logic                      rlast_i,
    input logic                      rready_o,
    input logic                      cmt_valid_i,
    input elk_cmt_t                  cmt_i,
    input logic                      flush_valid_i,
    input logic       [   CTX_W-1:0] flush_ctx_i
);
  localparam int unsigned LATE_CYCLES = 2000;

  // First blocks, tags in flight, and class waits
  logic [NUM_CTX-1:0][NUM_ROB-1:0][BLOCK_W-1:0] first_block_q;
  logic [NUM_TAGS-1:0] tag_busy_q;
  logic [NUM_TAGS-1:0] tag_committed_q;
  logic [NUM_TAGS-1:0][CTX_W-1:0] tag_ctx_q;
  logic [NUM_TAGS-1:0][ROB_W-1:0] tag_rob_q;
  int unsigned class_queued_q[NUM_CLASSES];
  int unsigned class_wait_q[NUM_CLASSES];

  import elk_tb_pkg::elk_reg_monitor;

  always @(posedge clk_i) begin
    if (elk_reg_monitor::current != null && rst_ni && grant_valid_i)
      elk_reg_monitor::current.tap_grant(grant_i.burst);
  end

  wire bq_fire = bq_valid_o && bq_ready_i;
  wire r_last = rvalid_i && rready_o && rlast_i && 32'(rid_i) < NUM_TAGS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_block_q <= '0;
      tag_busy_q <= '0;
      tag_committed_q <= '0;
      tag_ctx_q <= '0;
      tag_rob_q <= '0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        class_queued_q[k] <= 0;
        class_wait_q[k] <= 0;
      end
    end else begin
      if (gi_valid_i && gi_ready_o)
        first_block_q[gi_i.dec.ctx][gi_i.rob] <= BLOCK_W'(gi_i.dec.word[15:0] >> 4);

      for (int t = 0; t < NUM_TAGS; t++) begin
        if (cmt_valid_i && tag_busy_q[t] && tag_ctx_q[t] == cmt_i.ctx && tag_rob_q[t] == cmt_i.rob)
          tag_committed_q[t] <= 1'b1;
      end
      if (r_last) tag_busy_q[TAG_W'(rid_i)] <= 1'b0;
      if (grant_valid_i) begin
        tag_busy_q[grant_i.tag] <= 1'b1;
        tag_committed_q[grant_i.tag] <= grant_i.burst.committed;
        tag_ctx_q[grant_i.tag] <= grant_i.burst.ctx;
        tag_rob_q[grant_i.tag] <= grant_i.burst.rob;
      end

      // A flush removes queued bursts unseen, so the counts start again after one.
      for (int k = 0; k < NUM_CLASSES; k++) begin
        automatic bit in = bq_fire && 32'(bq_o.cls) == k;
        automatic bit out = grant_valid_i && 32'(grant_i.burst.cls) == k;
        if (flush_valid_i) class_queued_q[k] <= 0;
        else if (class_queued_q[k] + in >= out) class_queued_q[k] <= class_queued_q[k] + in - out;
        if (out || class_queued_q[k] == 0 || flush_valid_i) class_wait_q[k] <= 0;
        else class_wait_q[k] <= class_wait_q[k] + 1;
      end
    end
  end

  logic committed_of_flushed;
  always_comb begin
    committed_of_flushed = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++)
    if (tag_busy_q[t] && tag_committed_q[t] && tag_ctx_q[t] == flush_ctx_i)
      committed_of_flushed = 1'b1;
  end

  `ELK_COVER(cover_bt_fault_after_hit,
             cpl_valid_o && cpl_o.trap == TRAP_BT_FAULT &&
             BLOCK_W'(cpl_o.info) > first_block_q[cpl_o.ctx][cpl_o.rob])
  `ELK_COVER(cover_flush_every_tag, flush_valid_i && &tag_busy_q && committed_of_flushed)
  `ELK_COVER(cover_credits_return_late,
             grant_valid_i && class_wait_q[grant_i.burst.cls] >= LATE_CYCLES)
endmodule

// MAC ARRAY STEPS
// The busy event is high in the cycle after any step entered the array's pipeline.
module elk_tb_mac_tap (
    input logic cnt_busy_o
);
  import elk_tb_pkg::elk_row_monitor;

  always @(cnt_busy_o) elk_row_monitor::busy = cnt_busy_o;
endmodule
