// AXI write channels of the scatter unit, one line per burst.
module elk_scatter_axi
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    line_valid_i,
    input  logic [      LINE_W-1:0] line_i,
    input  logic [      ADDR_W-1:0] line_addr_i,
    input  logic [     CLASS_W-1:0] line_cls_i,
    output logic                    line_take_o,
    output logic [      LINE_W-1:0] w_line_o,
    input  logic [8*LINE_BYTES-1:0] w_data_i,
    input  logic [  LINE_BYTES-1:0] w_mask_i,
    output logic                    b_valid_o,
    output logic [      LINE_W-1:0] b_line_o,
    input  logic [       CTX_W-1:0] b_ctx_i,
    input  logic [      ADDR_W-1:0] b_addr_i,

    input  logic                    cw_valid_i,
    input  logic [      ADDR_W-1:0] cw_addr_i,
    input  logic [CLAIM_SLOT_W-1:0] cw_slot_i,
    output logic                    cw_take_o,
    output logic [CLAIM_SLOT_W-1:0] cw_data_slot_o,
    input  logic [8*LINE_BYTES-1:0] cw_data_i,
    input  logic [  LINE_BYTES-1:0] cw_mask_i,
    output logic                    cw_done_o,
    output logic [CLAIM_SLOT_W-1:0] cw_done_slot_o,
    output logic                    cw_b_valid_o,
    output logic                    cw_b_err_o,
    input  logic                    cw_err_valid_i,
    input  logic [       CTX_W-1:0] cw_err_ctx_i,
    input  logic [      ADDR_W-1:0] cw_err_info_i,
    output logic                    cw_err_ready_o,

    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [  AXI_ID_W-1:0] awid_o,
    output logic [    ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output logic [           2:0] awsize_o,
    output logic [           1:0] awburst_o,
    output logic                  awlock_o,
    output logic [           3:0] awcache_o,
    output logic [           2:0] awprot_o,
    output logic [           3:0] awqos_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    input  logic [  AXI_ID_W-1:0] bid_i,
    // Bit 0 tells DECERR from SLVERR, which are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           1:0] bresp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              wr_err_valid_o,
    output logic [ CTX_W-1:0] wr_err_ctx_o,
    output logic [ADDR_W-1:0] wr_err_info_o,

    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned WQ_DEPTH = 2 * NUM_LINES;  // lines and claim slots
  localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam int unsigned WQ_W = WQ_PTR_W + 1;
  localparam int unsigned BEAT_CNT_W = (LINE_BEATS > 1) ? $clog2(LINE_BEATS) : 1;
  localparam logic [AXI_ID_W-1:0] CLAIM_AWID = AXI_ID_W'(NUM_LINES);
  localparam logic [3:0] CLAIM_QOS = 4'd15;

  // Line index, or copy slot of a claim write
  typedef struct packed {
    logic              claim;
    logic [LINE_W-1:0] idx;
  } wq_entry_t;

  // AW
  // Claim writes and combining lines take turns when both wait.
  logic                         aw_q;
  wq_entry_t                    aw_entry_q;
  logic      [      ADDR_W-1:0] aw_addr_q;
  logic      [     CLASS_W-1:0] aw_cls_q;
  logic                         aw_free;
  logic                         aw_load;
  logic                         aw_fire;
  logic                         pick_claim;
  logic                         last_claim_q;

  // W queue of lines whose AW was sent, so data follows in AW order.
  wq_entry_t [    WQ_DEPTH-1:0] wq_q;
  logic      [    WQ_PTR_W-1:0] wq_head_q;
  logic      [    WQ_PTR_W-1:0] wq_tail_q;
  logic      [        WQ_W-1:0] wq_count_q;
  wq_entry_t                    wq_head;
  logic      [  BEAT_CNT_W-1:0] beat_q;
  logic                         w_last_beat;
  logic                         w_load;
  logic      [        LINE_W:0] outstanding_q;
  logic      [8*LINE_BYTES-1:0] src_data;
  logic      [  LINE_BYTES-1:0] src_mask;

  // W output register
  logic                         w_valid_q;
  logic      [  AXI_DATA_W-1:0] w_data_q;
  logic      [  AXI_STRB_W-1:0] w_strb_q;
  logic                         w_last_q;
  logic      [  AXI_DATA_W-1:0] beat_data;
  logic      [  AXI_STRB_W-1:0] beat_strb;

  assign aw_fire        = aw_q && awready_i;
  assign aw_free        = !aw_q || aw_fire;
  assign pick_claim     = cw_valid_i && (!line_valid_i || !last_claim_q);
  assign aw_load        = aw_free && (line_valid_i || cw_valid_i);
  assign line_take_o    = aw_free && line_valid_i && !pick_claim;
  assign cw_take_o      = aw_free && pick_claim;

  assign awvalid_o      = aw_q;
  assign awid_o         = aw_entry_q.claim ? CLAIM_AWID : AXI_ID_W'(aw_entry_q.idx);
  assign awaddr_o       = aw_addr_q;
  assign awlen_o        = 8'(LINE_BEATS - 1);
  assign awsize_o       = 3'(GB_SHIFT);
  assign awburst_o      = 2'b01;
  assign awlock_o       = 1'b0;
  assign awcache_o      = 4'b0011;
  assign awprot_o       = 3'b000;
  assign awqos_o        = aw_entry_q.claim ? CLAIM_QOS : 4'(aw_cls_q);

  // W
  // Beats leave through a register. A line's bytes stay in place until its B response, which
  // comes only after the register has sent its last beat.
  // A claim line's bytes stay in the engine's slot until its last beat is in the register.
  assign wq_head        = wq_q[wq_head_q];
  assign w_line_o       = wq_head.idx;
  assign cw_data_slot_o = wq_head.idx[CLAIM_SLOT_W-1:0];
  assign w_last_beat    = (beat_q == BEAT_CNT_W'(LINE_BEATS - 1));
  assign w_load         = (wq_count_q != '0) && (!w_valid_q || wready_i);
  assign cw_done_o      = w_load && w_last_beat && wq_head.claim;
  assign cw_done_slot_o = wq_head.idx[CLAIM_SLOT_W-1:0];
  assign src_data       = wq_head.claim ? cw_data_i : w_data_i;
  assign src_mask       = wq_head.claim ? cw_mask_i : w_mask_i;

  always_comb begin
    beat_data = src_data[0+:AXI_DATA_W];
    beat_strb = src_mask[0+:AXI_STRB_W];
    for (int b = 0; b < LINE_BEATS; b++) begin
      if (beat_q == BEAT_CNT_W'(b)) begin
        beat_data = src_data[b*AXI_DATA_W+:AXI_DATA_W];
        beat_strb = src_mask[b*AXI_STRB_W+:AXI_STRB_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_last_q  <= w_last_beat;
    end else if (wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= beat_data;
      w_strb_q <= beat_strb;
    end
  end

  assign wvalid_o = w_valid_q;
  assign wdata_o  = w_data_q;
  assign wstrb_o  = w_strb_q;
  assign wlast_o  = w_last_q;

  // B
  logic bready_q;
  logic b_claim;

  assign bready_o     = bready_q;
  assign b_claim      = (bid_i == CLAIM_AWID);
  assign b_valid_o    = bvalid_i && bready_q && !b_claim;
  assign b_line_o     = LINE_W'(bid_i);
  assign cw_b_valid_o = bvalid_i && bready_q && b_claim;
  assign cw_b_err_o   = bresp_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q          <= 1'b0;
      aw_entry_q    <= '0;
      aw_addr_q     <= '0;
      aw_cls_q      <= '0;
      last_claim_q  <= 1'b0;
      wq_q          <= '0;
      wq_head_q     <= '0;
      wq_tail_q     <= '0;
      wq_count_q    <= '0;
      beat_q        <= '0;
      bready_q      <= 1'b0;
      outstanding_q <= '0;
    end else begin
      bready_q <= 1'b1;
      if (aw_load) begin
        aw_q         <= 1'b1;
        last_claim_q <= pick_claim;
        if (pick_claim) begin
          aw_entry_q <= '{claim: 1'b1, idx: LINE_W'(cw_slot_i)};
          aw_addr_q  <= cw_addr_i;
        end else begin
          aw_entry_q <= '{claim: 1'b0, idx: line_i};
          aw_addr_q  <= line_addr_i;
          aw_cls_q   <= line_cls_i;
        end
      end else if (aw_fire) begin
        aw_q <= 1'b0;
      end
      if (aw_fire) begin
        wq_q[wq_tail_q] <= aw_entry_q;
        wq_tail_q       <= wq_tail_q + WQ_PTR_W'(1);
      end
      if (w_load) begin
        if (w_last_beat) begin
          beat_q    <= '0;
          wq_head_q <= wq_head_q + WQ_PTR_W'(1);
        end else begin
          beat_q <= beat_q + BEAT_CNT_W'(1);
        end
      end
      wq_count_q    <= wq_count_q + WQ_W'(aw_fire) - WQ_W'(w_load && w_last_beat);
      outstanding_q <= outstanding_q + (LINE_W + 1)'(line_take_o) - (LINE_W + 1)'(b_valid_o);
    end
  end

  // ERRORS
  // The engine's errors come from its own register and wait there while a line reports one.
  logic line_err;

  assign line_err       = b_valid_o && bresp_i[1];
  assign cw_err_ready_o = !line_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_err_valid_o <= 1'b0;
      wr_err_ctx_o   <= '0;
      wr_err_info_o  <= '0;
    end else begin
      wr_err_valid_o <= line_err || cw_err_valid_i;
      wr_err_ctx_o   <= line_err ? b_ctx_i : cw_err_ctx_i;
      wr_err_info_o  <= line_err ? b_addr_i : cw_err_info_i;
    end
  end

  assign idle_o = (outstanding_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WQ_W:0] aw_ahead_q;  // AW handshakes less last W beats taken
  logic          w_last_taken;

  assign w_last_taken = wvalid_o && wready_i && wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_q + (WQ_W + 1)'(aw_fire) - (WQ_W + 1)'(w_last_taken);
    end
  end

  `ELK_ASSERT(WAfterAw, wvalid_o |-> aw_ahead_q != '0)
`endif
  `ELK_ASSERT_HS(AwHs, awvalid_o, awready_i, {awid_o, awaddr_o, awqos_o})
  `ELK_ASSERT_HS(WHs, wvalid_o, wready_i, {wdata_o, wstrb_o, wlast_o})
  `ELK_ASSERT(BExpected, b_valid_o |-> outstanding_q != '0)
  `ELK_ASSERT(WQueueNoOverflow, aw_fire |-> wq_count_q != WQ_W'(WQ_DEPTH))
  `ELK_ASSERT(BIdInRange, bvalid_i && bready_o |-> bid_i <= CLAIM_AWID)
  `ELK_ASSERT(ClaimAwQos, awvalid_o && awid_o == CLAIM_AWID |-> awqos_o == CLAIM_QOS)
  `ELK_ASSERT(OneAwSource, !(line_take_o && cw_take_o))
  `ELK_ASSERT_KNOWN(AwValidKnown, awvalid_o)
  `ELK_ASSERT_KNOWN(WValidKnown, wvalid_o)
  `ELK_COVER(CoverWriteError, b_valid_o && bresp_i[1])
  `ELK_COVER(CoverClaimBesideLine, cw_valid_i && line_valid_i && aw_free)
  `ELK_COVER(CoverClaimErrWaits, cw_err_valid_i && line_err)

endmodule
