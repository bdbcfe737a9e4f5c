// Vector ALU result queue: BF16 packing, register-file writes and completions.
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
    output logic [$clog2(OUT_DEPTH+1)-1:0] count_o,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic        wr_valid_o,
    output elk_vrf_wr_t wr_o,
    input  logic        wr_ready_i,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o
);

  `include "elk_assert.svh"

  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);

  // RESULT ASSEMBLY
  logic [  LANES-1:0][31:0] masked;
  logic [  LANES-1:0][15:0] half;
  logic [  LANES-1:0][15:0] held_q;
  logic [GROUP_W-1:0]       group_data;
  logic                     live;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked[lane] = beat_i.mask[lane] ? result_i[lane] : 32'd0;
      half[lane]   = masked[lane][15:0];
    end
  end

  assign live       = beat_i.valid && !beat_i.dead && !(flush_valid_i && flush_ctx_i == beat_i.ctx);
  assign group_data = beat_i.pack_hi ? {half, held_q} : masked;

  always_ff @(posedge clk_i) begin
    if (beat_i.valid && beat_i.pack_lo) begin
      held_q <= half;
    end
  end

  // QUEUE
  elk_vrf_wr_t   [OUT_DEPTH-1:0] wr_q;
  valu_out_tag_t [OUT_DEPTH-1:0] tag_q;
  logic          [    PTR_W-1:0] rd_ptr_q;
  logic          [    PTR_W-1:0] wr_ptr_q;
  logic          [    CNT_W-1:0] count_q;
  logic                          push;
  logic                          pop;
  valu_out_tag_t                 head_tag;

  assign push     = live && beat_i.push;
  assign head_tag = tag_q[rd_ptr_q];
  assign pop      = count_q != '0 && (head_tag.dead || wr_ready_i);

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
    end else begin
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        if (flush_valid_i && tag_q[slot].ctx == flush_ctx_i) begin
          tag_q[slot].dead <= 1'b1;
        end
      end
      if (push) begin
        tag_q[wr_ptr_q] <= '{last: beat_i.last, dead: 1'b0, ctx: beat_i.ctx, rob: beat_i.rob};
        wr_ptr_q        <= (wr_ptr_q == PTR_W'(OUT_DEPTH - 1)) ? '0 : wr_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(OUT_DEPTH - 1)) ? '0 : rd_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  assign count_o    = count_q;
  assign wr_valid_o = count_q != '0 && !head_tag.dead;
  assign wr_o       = wr_q[rd_ptr_q];

  // COMPLETION
  logic     cpl_valid_q;
  elk_cpl_t cpl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q       <= '0;
    end else begin
      cpl_valid_q <= wr_valid_o && wr_ready_i && head_tag.last
          && !(flush_valid_i && flush_ctx_i == head_tag.ctx);
      if (wr_valid_o && head_tag.last) begin
        cpl_q <= '{ctx: head_tag.ctx, rob: head_tag.rob, trap: TRAP_NONE, info: '0};
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q && !(flush_valid_i && flush_ctx_i == cpl_q.ctx);
  assign cpl_o       = cpl_q;

  // ASSERTIONS
  `ELK_ASSERT(a_no_overflow, !(push && count_q == CNT_W'(OUT_DEPTH)))
  `ELK_ASSERT(a_wr_handshake, wr_valid_o && !wr_ready_i && !flush_valid_i |=> wr_valid_o && $stable
                              (wr_o))
  `ELK_ASSERT_KNOWN(a_wr_valid_known, wr_valid_o)
  `ELK_ASSERT_KNOWN(a_cpl_valid_known, cpl_valid_o)
  `ELK_COVER(c_out_full, count_q == CNT_W'(OUT_DEPTH))
  `ELK_COVER(c_dead_drop, count_q != '0 && head_tag.dead)

endmodule
