// Vector ALU result queue.
module elk_valu_out
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input valu_ctl_t beat_i,  // only the write and completion fields are read here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LANES-1:0][31:0] result_i,
    output logic [OCNT_W-1:0] count_o,

    input logic                            flush_valid_i,
    input logic [  CTX_W-1:0]              flush_ctx_i,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,

    output logic         wr_valid_o,
    output elk_vrf_ewr_t wr_o,
    input  logic         wr_ready_i,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o
);

  `include "elk_assert.svh"

  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);

  // Result queue entry, beside the register-file write
  typedef struct packed {
    logic                                  last;
    logic                                  dead;
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    logic [EPOCH_W-1:0]                    epoch;
    logic [GIDX_W-1:0]                     zero_from;
    logic [GIDX_W-1:0]                     zero_to;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
  } valu_out_tag_t;

  // RESULT ASSEMBLY
  // Every context keeps its own held half, because beats of other contexts can come between
  // the two halves of a BF16 group.
  logic [  LANES-1:0][     31:0]       masked;
  logic [  LANES-1:0][     15:0]       half;
  logic [NUM_CTX-1:0][LANES-1:0][15:0] held_q;
  logic [GROUP_W-1:0]                  group_data;
  logic                                live;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked[lane] = beat_i.mask[lane] ? result_i[lane] : 32'd0;
      half[lane]   = beat_i.to_bf16 ? fp32_to_bf16(masked[lane]) : masked[lane][15:0];
    end
    if (beat_i.pack_hi) begin
      group_data = {half, held_q[beat_i.ctx]};
    end else if (beat_i.pack_lo) begin
      group_data = {(GROUP_W / 2)'(0), half};
    end else begin
      group_data = masked;
    end
  end

  assign live = beat_i.valid && !beat_i.dead && !(flush_valid_i && flush_ctx_i == beat_i.ctx);

  always_ff @(posedge clk_i) begin
    if (live && beat_i.pack_lo) begin
      held_q[beat_i.ctx] <= half;
    end
  end

  // QUEUE
  elk_vrf_wr_t   [OUT_DEPTH-1:0] wr_q;
  valu_out_tag_t [OUT_DEPTH-1:0] tag_q;
  logic          [    PTR_W-1:0] rd_ptr_q;
  logic          [    PTR_W-1:0] wr_ptr_q;
  logic          [   OCNT_W-1:0] count_q;
  logic                          push;
  logic                          pop;
  valu_out_tag_t                 head_tag;
  logic                          head_drop;
  logic                          head_done;
  logic                          zeros_q;  // the head writes its zero groups
  logic          [   GIDX_W-1:0] zero_q;
  logic                          accept;

  // HEAD SELECT
  // OUT_DEPTH is not a power of two. Each spare pointer code reads an entry (code_entry), so
  // the head select is defined for every code and needs no range guard. The pointers wrap at
  // OUT_DEPTH and never hold a spare code.
  localparam int unsigned PTR_CODES = 1 << PTR_W;

  valu_out_tag_t [PTR_CODES-1:0] tag_code;
  elk_vrf_wr_t   [PTR_CODES-1:0] wr_code;

  for (genvar code = 0; code < PTR_CODES; code++) begin : g_head
    localparam int unsigned ENTRY = code_entry(code, OUT_DEPTH);

    assign tag_code[code] = tag_q[ENTRY];
    assign wr_code[code]  = wr_q[ENTRY];
  end

  assign push = live && beat_i.push;
  assign head_tag = tag_code[rd_ptr_q];
  // A write offered in the flush cycle of its context stays offered, and the register file
  // drops it, so that the offer is held as the channel requires.
  assign head_drop = count_q != '0 && (head_tag.dead || head_tag.epoch != epoch_i[head_tag.ctx]);
  assign accept = wr_valid_o && wr_ready_i;
  assign head_done = zeros_q ? zero_q + GIDX_W'(1) == head_tag.zero_to
      : !head_tag.last || head_tag.zero_from == head_tag.zero_to;
  assign pop = head_drop || (accept && head_done);

  always_ff @(posedge clk_i) begin
    if (push) begin
      wr_q[wr_ptr_q] <= '{preg: beat_i.preg, group: beat_i.group, data: group_data};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      zeros_q  <= 1'b0;
      zero_q   <= '0;
    end else begin
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        if (flush_valid_i && tag_q[slot].ctx == flush_ctx_i) begin
          tag_q[slot].dead <= 1'b1;
        end
      end
      if (push) begin
        tag_q[wr_ptr_q] <= '{
            last: beat_i.last,
            dead: 1'b0,
            ctx: beat_i.ctx,
            rob: beat_i.rob,
            epoch: beat_i.epoch,
            zero_from: beat_i.zero_from,
            zero_to: beat_i.zero_to,
            pdst: beat_i.pdst
        };
        wr_ptr_q <= (wr_ptr_q == PTR_W'(OUT_DEPTH - 1)) ? '0 : wr_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(OUT_DEPTH - 1)) ? '0 : rd_ptr_q + PTR_W'(1);
        zeros_q  <= 1'b0;
      end else if (accept && !zeros_q) begin
        zeros_q <= 1'b1;
        zero_q  <= head_tag.zero_from;
      end else if (accept) begin
        zero_q <= zero_q + GIDX_W'(1);
      end
      count_q <= count_q + OCNT_W'(push) - OCNT_W'(pop);
    end
  end

  assign count_o    = count_q;
  assign wr_valid_o = count_q != '0 && !head_drop;

  always_comb begin
    wr_o.ctx   = head_tag.ctx;
    wr_o.epoch = head_tag.epoch;
    wr_o.wr    = wr_code[rd_ptr_q];
    if (zeros_q) begin
      wr_o.wr = '{preg: head_tag.pdst[2'(zero_q>>2)], group: zero_q[GRP_W-1:0], data: '0};
    end
  end

  // COMPLETION
  logic                   cpl_valid_q;
  elk_cpl_t               cpl_q;
  logic     [EPOCH_W-1:0] cpl_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q       <= '0;
      cpl_epoch_q <= '0;
    end else begin
      cpl_valid_q <= accept && head_done && head_tag.last;
      if (accept && head_done && head_tag.last) begin
        cpl_q       <= '{ctx: head_tag.ctx, rob: head_tag.rob, trap: TRAP_NONE, info: '0};
        cpl_epoch_q <= head_tag.epoch;
      end
    end
  end

  // A completion whose context was flushed since its last write is dropped here.
  assign cpl_valid_o = cpl_valid_q && cpl_epoch_q == epoch_i[cpl_q.ctx]
      && !(flush_valid_i && flush_ctx_i == cpl_q.ctx);
  assign cpl_o = cpl_q;

  // ASSERTIONS
  `ELK_ASSERT(a_no_overflow, !(push && count_q == OCNT_W'(OUT_DEPTH)))
  `ELK_ASSERT(a_rd_ptr_range, 32'(rd_ptr_q) < OUT_DEPTH)
  `ELK_ASSERT(a_wr_ptr_range, 32'(wr_ptr_q) < OUT_DEPTH)
  // A refused write of a flushed context is dropped in the cycle after the flush. The register
  // file takes a stale write in the flush cycle and keeps nothing of a refused one.
  `ELK_ASSERT_HS_DROP(a_wr_handshake, wr_valid_o, wr_ready_i, wr_o,
                      $past(flush_valid_i && flush_ctx_i == wr_o.ctx))
  `ELK_ASSERT(a_pack_hi_after_lo, live && beat_i.pack_hi |-> !beat_i.pack_lo)
  `ELK_ASSERT(a_zero_range, push && beat_i.last |-> beat_i.zero_from <= beat_i.zero_to)
  `ELK_ASSERT_KNOWN(a_wr_valid_known, wr_valid_o)
  `ELK_ASSERT_KNOWN(a_cpl_valid_known, cpl_valid_o)
  `ELK_COVER(c_out_full, count_q == OCNT_W'(OUT_DEPTH))
  `ELK_COVER(c_dead_drop, head_drop)
  `ELK_COVER(c_zero_groups, accept && zeros_q)

endmodule
