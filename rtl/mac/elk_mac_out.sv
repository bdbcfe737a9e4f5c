// Accumulator readout and register-file writes of the MAC array.
module elk_mac_out
  import elk_pkg::*;
  import elk_mac_pkg::*;
#(
    parameter int unsigned RD_DEPTH = 8,
    parameter int unsigned LC_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // READOUT WORDS
    input logic      [NUM_LANES-1:0][LANE_ELEMS-1:0][31:0] rd_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input mac_slot_t                                       rd_slot_i,
    input mac_slot_t                                       lc_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // SCORE WRITES
    input  logic                     score_valid_i,
    input  elk_vrf_ewr_t             score_i,
    input  logic         [ROB_W-1:0] score_rob_i,
    input  logic                     score_last_i,
    output logic                     score_ready_o,

    // REGISTER-FILE WRITE PORT
    output logic         wr_valid_o,
    output elk_vrf_ewr_t wr_o,
    input  logic         wr_ready_i,

    // COMPLETION
    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    // CREDITS
    output logic rd_ret_o,
    output logic lc_ret_o,

    input  logic                            flush_valid_i,
    input  logic [  CTX_W-1:0]              flush_ctx_i,
    input  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,
    output logic                            busy_o
);

  `include "elk_assert.svh"

  localparam int unsigned RD_PTR_W = $clog2(RD_DEPTH);
  localparam int unsigned LC_PTR_W = $clog2(LC_DEPTH);
  localparam int unsigned GROUP_SCORES = GROUP_BYTES / 4;

  typedef struct packed {
    logic             live;
    logic [ROB_W-1:0] rob;
    logic             last;
    elk_vrf_ewr_t     wr;
  } rd_entry_t;

  typedef struct packed {
    logic               live;
    logic [CTX_W-1:0]   ctx;
    logic [EPOCH_W-1:0] epoch;
    logic [ROB_W-1:0]   rob;
  } lc_entry_t;

  function automatic logic fresh(input logic [CTX_W-1:0] ctx, input logic [EPOCH_W-1:0] epoch,
                                 input logic [NUM_CTX-1:0][EPOCH_W-1:0] current, input logic flush,
                                 input logic [CTX_W-1:0] flush_ctx);
    return epoch == current[ctx] && !(flush && flush_ctx == ctx);
  endfunction

  // READOUT CROSSBAR
  // Output element p is dimension off + p of the lane layout, held by lane (off + p) / W.
  logic [GROUP_W-1:0] xbar;

  always_comb begin
    xbar = '0;
    for (int p = 0; p < GROUP_SCORES; p++) begin
      int pos;
      pos = int'(rd_slot_i.off) + p;
      if (rd_slot_i.fmt == KV_BF16) begin
        xbar[p*32+:32] = rd_i[(pos>>1)&(NUM_LANES-1)][p&1];
      end else begin
        xbar[p*32+:32] = rd_i[(pos>>2)&(NUM_LANES-1)][p&3];
      end
    end
  end

  // READOUT QUEUE
  rd_entry_t [RD_DEPTH-1:0] rd_fifo_q;
  logic      [RD_PTR_W-1:0] rd_rp_q;
  logic      [RD_PTR_W-1:0] rd_wp_q;
  logic      [  RD_PTR_W:0] rd_cnt_q;
  logic                     rd_push;
  logic                     push_live;
  logic                     rd_pop;
  rd_entry_t                rd_head;
  logic                     rd_head_ok;

  assign rd_push = rd_slot_i.valid && rd_slot_i.kind == SLOT_ACCRD;
  assign push_live = rd_slot_i.live && !(flush_valid_i && flush_ctx_i == rd_slot_i.ctx);
  assign rd_head = rd_fifo_q[rd_rp_q];
  assign rd_head_ok = rd_cnt_q != '0 && rd_head.live;

  // LANE-STATE COMPLETIONS
  lc_entry_t [LC_DEPTH-1:0] lc_fifo_q;
  logic      [LC_PTR_W-1:0] lc_rp_q;
  logic      [LC_PTR_W-1:0] lc_wp_q;
  logic      [  LC_PTR_W:0] lc_cnt_q;
  logic                     lc_push;
  logic                     lc_pop;
  lc_entry_t                lc_head;
  logic                     lc_live;

  // A lane-state instruction is queued for completion one cycle before its last row write, so
  // the completion leaves the array the cycle after that write.
  assign lc_push = lc_slot_i.valid && lc_slot_i.last && lc_slot_i.kind inside {SLOT_QLOAD,
      SLOT_PV, SLOT_RESCALE, SLOT_CLEAR};
  assign lc_live = lc_slot_i.live && !(flush_valid_i && flush_ctx_i == lc_slot_i.ctx);
  assign lc_head = lc_fifo_q[lc_rp_q];

  // WRITE REGISTER
  // The port is driven from a register that reloads when it is empty or accepted. Its source
  // select uses only local registered state, so a flush never reaches the write data path.
  logic                     out_valid_q;
  elk_vrf_ewr_t             out_q;
  logic         [ROB_W-1:0] out_rob_q;
  logic                     out_last_q;
  logic                     prio_score_q;
  logic                     load;
  logic                     sel_score;
  logic                     accept;
  logic                     write_cpl;

  assign load = !out_valid_q || wr_ready_i;
  assign sel_score = (score_valid_i && rd_head_ok) ? prio_score_q : score_valid_i;
  assign score_ready_o = load && sel_score;
  assign rd_pop = rd_cnt_q != '0 && (!rd_head.live || (load && !sel_score));
  assign accept = out_valid_q && wr_ready_i;
  assign write_cpl = accept && out_last_q && fresh(
      out_q.ctx, out_q.epoch, epoch_i, flush_valid_i, flush_ctx_i
  );
  assign lc_pop = lc_cnt_q != '0 && (!lc_head.live || !write_cpl);
  assign rd_ret_o = rd_pop;
  assign lc_ret_o = lc_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      out_rob_q    <= '0;
      out_last_q   <= 1'b0;
      prio_score_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= score_valid_i || rd_head_ok;
      out_q       <= sel_score ? score_i : rd_head.wr;
      out_rob_q   <= sel_score ? score_rob_i : rd_head.rob;
      out_last_q  <= sel_score ? score_last_i : rd_head.last;
      if (score_valid_i || rd_head_ok) begin
        prio_score_q <= !sel_score;
      end
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_o = out_q;

  // COMPLETION
  // A write completion takes the port first. Completions of a stale epoch are dropped here.
  logic             cpl_valid_q;
  logic [CTX_W-1:0] cpl_ctx_q;
  logic [ROB_W-1:0] cpl_rob_q;
  logic             lc_fresh;

  assign lc_fresh = lc_head.live && fresh(
      lc_head.ctx, lc_head.epoch, epoch_i, flush_valid_i, flush_ctx_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_ctx_q   <= '0;
      cpl_rob_q   <= '0;
    end else begin
      cpl_valid_q <= write_cpl || (lc_pop && lc_fresh);
      if (write_cpl) begin
        cpl_ctx_q <= out_q.ctx;
        cpl_rob_q <= out_rob_q;
      end else begin
        cpl_ctx_q <= lc_head.ctx;
        cpl_rob_q <= lc_head.rob;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  always_comb begin
    cpl_o = '0;
    cpl_o.ctx = cpl_ctx_q;
    cpl_o.rob = cpl_rob_q;
    cpl_o.trap = TRAP_NONE;
  end

  // QUEUE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fifo_q <= '0;
      rd_rp_q   <= '0;
      rd_wp_q   <= '0;
      rd_cnt_q  <= '0;
      lc_fifo_q <= '0;
      lc_rp_q   <= '0;
      lc_wp_q   <= '0;
      lc_cnt_q  <= '0;
    end else begin
      if (flush_valid_i) begin
        for (int i = 0; i < RD_DEPTH; i++) begin
          if (rd_fifo_q[i].wr.ctx == flush_ctx_i) begin
            rd_fifo_q[i].live <= 1'b0;
          end
        end
        for (int i = 0; i < LC_DEPTH; i++) begin
          if (lc_fifo_q[i].ctx == flush_ctx_i) begin
            lc_fifo_q[i].live <= 1'b0;
          end
        end
      end

      if (rd_push) begin
        rd_fifo_q[rd_wp_q].live <= push_live;
        rd_fifo_q[rd_wp_q].rob <= rd_slot_i.rob;
        rd_fifo_q[rd_wp_q].last <= rd_slot_i.last;
        rd_fifo_q[rd_wp_q].wr <= '{
            ctx: rd_slot_i.ctx,
            epoch: rd_slot_i.epoch,
            wr: '{preg: rd_slot_i.preg, group: rd_slot_i.dgroup, data: xbar}
        };
        rd_wp_q <= rd_wp_q + RD_PTR_W'(1);
      end
      if (rd_pop) begin
        rd_rp_q <= rd_rp_q + RD_PTR_W'(1);
      end
      rd_cnt_q <= rd_cnt_q + (RD_PTR_W + 1)'(rd_push) - (RD_PTR_W + 1)'(rd_pop);

      if (lc_push) begin
        lc_fifo_q[lc_wp_q] <= '{
            live: lc_live,
            ctx: lc_slot_i.ctx,
            epoch: lc_slot_i.epoch,
            rob: lc_slot_i.rob
        };
        lc_wp_q <= lc_wp_q + LC_PTR_W'(1);
      end
      if (lc_pop) begin
        lc_rp_q <= lc_rp_q + LC_PTR_W'(1);
      end
      lc_cnt_q <= lc_cnt_q + (LC_PTR_W + 1)'(lc_push) - (LC_PTR_W + 1)'(lc_pop);
    end
  end

  assign busy_o = rd_cnt_q != '0 || lc_cnt_q != '0 || cpl_valid_q || out_valid_q;

  // ASSERTIONS
  `ELK_ASSERT(RdNoOverflow, rd_push |-> rd_cnt_q < (RD_PTR_W + 1)'(RD_DEPTH) || rd_pop)
  `ELK_ASSERT(LcNoOverflow, lc_push |-> lc_cnt_q < (LC_PTR_W + 1)'(LC_DEPTH) || lc_pop)
  `ELK_ASSERT_HS(WriteHold, wr_valid_o, wr_ready_i, wr_o)
  `ELK_ASSERT_KNOWN(WrValidKnown, wr_valid_o)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_COVER(CoverWriteClash, score_valid_i && rd_head_ok)
  `ELK_COVER(CoverStaleWrite, accept && !fresh(out_q.ctx, out_q.epoch, epoch_i, flush_valid_i,
                                               flush_ctx_i))

endmodule
