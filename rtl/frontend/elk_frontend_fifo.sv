// Flop FIFO with a synchronous clear.
module elk_frontend_fifo #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "elk_assert.svh"

  logic [WIDTH-1:0]   mem_q   [DEPTH];
  logic [WIDTH-1:0]   head_q;
  logic [WIDTH-1:0]   head_d;
  logic [PTR_W-1:0]   wr_ptr_q;
  logic [PTR_W-1:0]   rd_ptr_q;
  logic [PTR_W-1:0]   rd_next;
  logic [COUNT_W-1:0] count_q;

  assign rd_next = (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_next;
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i && !clear_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  // HEAD REGISTER
  // The entry at the read pointer is copied into a register of its own, so that readers of the
  // head see no read multiplexer. A push into the slot that becomes the head bypasses storage.
  always_comb begin
    if (clear_i) begin
      head_d = head_q;
    end else if (pop_i) begin
      head_d = (push_i && (wr_ptr_q == rd_next)) ? data_i : mem_q[rd_next];
    end else begin
      head_d = (push_i && (wr_ptr_q == rd_ptr_q)) ? data_i : head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  assign data_o  = head_q;
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  // ASSERTIONS
  `ELK_ASSERT(a_no_overflow, push_i && !clear_i |-> !full_o || pop_i)
  `ELK_ASSERT(a_no_underflow, pop_i && !clear_i |-> !empty_o)
  `ELK_ASSERT(a_head_copy, !empty_o |-> data_o == mem_q[rd_ptr_q])
  `ELK_ASSERT(a_count_range, count_q <= COUNT_W'(DEPTH))
  `ELK_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i, clear_i})
  `ELK_COVER(c_full, full_o)

endmodule
