// Ring address generation for committed store data.
module elk_scatter_merge
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                           mq_valid_i,
    // The merge needs the ring and entries of a store, not its reorder-buffer entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_store_t                     mq_store_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [        GEN_W-1:0] mq_gen_i,
    input  logic                           mq_strict_i,
    output logic                           mq_pop_o,
    output logic                           m_re_o,
    output logic       [STORE_ENTRY_W-1:0] m_raddr_o,
    input  logic       [      GROUP_W-1:0] m_rdata_i,
    output logic                           merged_o,

    output logic       piece_valid_o,
    output elk_piece_t piece_o,
    input  logic       piece_ready_i,

    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned WIDE_BYTES = 2 * LINE_BYTES;

  // CURRENT STORE
  logic                         cur_valid_q;
  // The write pointer is taken at the start, and the entry mask is freed by the store buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_store_t                   cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      GEN_W-1:0] cur_gen_q;
  logic                         cur_strict_q;
  logic       [            2:0] rd_grp_q;
  logic       [RING_SIZE_W-1:0] rd_off_q;
  logic                         rd_more;
  logic       [  RING_SIZE_W:0] off_step;
  logic       [RING_SIZE_W-1:0] off_next;

  assign rd_more = cur_valid_q && (rd_grp_q != cur_q.groups);
  assign off_step = {1'b0, rd_off_q} + (RING_SIZE_W + 1)'(GROUP_BYTES);
  assign off_next = (off_step >= {1'b0, cur_q.size}) ?
                    RING_SIZE_W'(off_step - {1'b0, cur_q.size}) : RING_SIZE_W'(off_step);

  // READ AND DATA STAGES
  // Read data is captured one cycle after the read and cut into one or two pieces.
  logic                   r_valid_q;
  logic [RING_SIZE_W-1:0] r_off_q;
  logic [    BYTES_W-1:0] r_len_q;
  logic                   r_last_q;
  logic                   d_valid_q;
  logic [    GROUP_W-1:0] d_data_q;
  logic [            5:0] d_off_q;  // byte in the line
  logic [    BYTES_W-1:0] d_len_q;
  logic                   d_last_q;
  logic                   d_second_q;  // the part past the first line is next
  logic [     ADDR_W-1:0] d_addr_a_q;  // line of the first piece
  logic [     ADDR_W-1:0] d_addr_b_q;  // line after it, wrapped in the ring
  logic                   d_two;
  logic                   d_finish;
  logic                   rd_issue;
  logic [    BYTES_W-1:0] rd_len;
  logic [    BYTES_W-1:0] rd_left;

  assign rd_left = cur_q.bytes - (BYTES_W'(rd_grp_q) << GB_SHIFT);
  assign rd_len  = (rd_left > BYTES_W'(GROUP_BYTES)) ? BYTES_W'(GROUP_BYTES) : rd_left;

  assign d_two    = ({1'b0, d_off_q} + 7'(d_len_q)) > 7'(LINE_BYTES);

  // The line addresses of the pieces are formed a stage early, so that the pieces leave with
  // their addresses in registers. Ring base and size are multiples of 64, so the ring end falls
  // on a line boundary.
  logic [RING_SIZE_W-1:0] r_line_a;
  logic [RING_SIZE_W-1:0] r_line_b;
  logic [  RING_SIZE_W:0] r_line_b_raw;

  always_comb begin
    r_line_a     = {r_off_q[RING_SIZE_W-1:6], 6'd0};
    r_line_b_raw = {1'b0, r_line_a} + (RING_SIZE_W + 1)'(LINE_BYTES);
    r_line_b     = (r_line_b_raw == {1'b0, cur_q.size}) ? '0 : RING_SIZE_W'(r_line_b_raw);
  end
  assign d_finish = d_valid_q && piece_ready_i && (d_second_q || !d_two);
  assign rd_issue = rd_more && !r_valid_q && (!d_valid_q || d_finish);

  assign m_re_o    = rd_issue;
  assign m_raddr_o = cur_q.entry[rd_grp_q[1:0]];
  assign mq_pop_o  = mq_valid_i && !cur_valid_q;
  assign merged_o  = d_finish && d_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_q        <= '0;
      cur_gen_q    <= '0;
      cur_strict_q <= 1'b0;
      rd_grp_q     <= '0;
      rd_off_q     <= '0;
      r_valid_q    <= 1'b0;
      r_off_q      <= '0;
      r_len_q      <= '0;
      r_last_q     <= 1'b0;
      d_valid_q    <= 1'b0;
      d_off_q      <= '0;
      d_len_q      <= '0;
      d_last_q     <= 1'b0;
      d_second_q   <= 1'b0;
      d_addr_a_q   <= '0;
      d_addr_b_q   <= '0;
    end else begin
      if (mq_pop_o) begin
        cur_valid_q  <= 1'b1;
        cur_q        <= mq_store_i;
        cur_gen_q    <= mq_gen_i;
        cur_strict_q <= mq_strict_i;
        rd_grp_q     <= '0;
        rd_off_q     <= mq_store_i.wptr;
      end
      if (merged_o) begin
        cur_valid_q <= 1'b0;
      end

      r_valid_q <= rd_issue;
      if (rd_issue) begin
        r_off_q  <= rd_off_q;
        r_len_q  <= rd_len;
        r_last_q <= (rd_grp_q + 3'd1) == cur_q.groups;
        rd_grp_q <= rd_grp_q + 3'd1;
        rd_off_q <= off_next;
      end

      if (d_finish) begin
        d_valid_q <= 1'b0;
      end else if (d_valid_q && piece_ready_i) begin
        d_second_q <= 1'b1;
      end
      if (r_valid_q) begin
        d_valid_q  <= 1'b1;
        d_off_q    <= r_off_q[5:0];
        d_len_q    <= r_len_q;
        d_last_q   <= r_last_q;
        d_second_q <= 1'b0;
        d_addr_a_q <= cur_q.base + ADDR_W'(r_line_a);
        d_addr_b_q <= cur_q.base + ADDR_W'(r_line_b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      d_data_q <= m_rdata_i;
    end
  end

  // PIECES
  logic [8*WIDE_BYTES-1:0] wide_data;
  logic [WIDE_BYTES-1:0]   wide_mask;

  always_comb begin
    wide_data = (8 * WIDE_BYTES)'(d_data_q) << {d_off_q, 3'b000};
    wide_mask = ((WIDE_BYTES)'(1) << d_len_q) - WIDE_BYTES'(1);
    wide_mask = wide_mask << d_off_q;
  end

  assign piece_valid_o = d_valid_q;
  always_comb begin
    piece_o        = '0;
    piece_o.ctx    = cur_q.ctx;
    piece_o.ring   = cur_q.ring;
    piece_o.cls    = cur_q.cls;
    piece_o.gen    = cur_gen_q;
    piece_o.strict = cur_strict_q;
    if (d_second_q) begin
      piece_o.addr = d_addr_b_q;
      piece_o.mask = wide_mask[WIDE_BYTES-1:LINE_BYTES];
      piece_o.data = wide_data[8*WIDE_BYTES-1:8*LINE_BYTES];
    end else begin
      piece_o.addr = d_addr_a_q;
      piece_o.mask = wide_mask[LINE_BYTES-1:0];
      piece_o.data = wide_data[8*LINE_BYTES-1:0];
    end
  end

  assign idle_o = !cur_valid_q;

  // ASSERTIONS
  `ELK_ASSERT(PieceHasBytes, piece_valid_o |-> piece_o.mask != '0)
  `ELK_ASSERT(PieceLineAligned, piece_valid_o |-> piece_o.addr[5:0] == 6'd0)
  `ELK_ASSERT(OffsetInRing, cur_valid_q |-> rd_off_q < cur_q.size)
  `ELK_ASSERT_HS(PieceHs, piece_valid_o, piece_ready_i, piece_o)
  `ELK_COVER(CoverRingWrap, piece_valid_o && d_second_q && d_addr_b_q == cur_q.base)
  `ELK_COVER(CoverTwoPieces, d_finish && d_second_q)

endmodule
