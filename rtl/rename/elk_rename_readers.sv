// Reader count of one physical register.
module elk_rename_readers
  import elk_pkg::*;
#(
    parameter  int unsigned MATCHES   = 4 * MAX_SRCS,
    parameter  int unsigned READERS_W = 8,
    localparam int unsigned DOWN_W    = $clog2(MATCHES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // SOURCES OF THIS REGISTER: NEW READERS AND FINISHED READERS
    input logic [MAX_SRCS-1:0] new_match_i,
    input logic [ MATCHES-1:0] done_match_i,

    // FLUSH OF THE OWNER
    input logic flush_i,

    output logic [READERS_W-1:0] readers_o
);

  `include "elk_assert.svh"

  logic [READERS_W-1:0] readers_q;
  logic [   DOWN_W-1:0] down_q;  // finished readers of last cycle, not yet taken off
  logic [READERS_W-1:0] up;
  logic [   DOWN_W-1:0] down;

  // MATCH COUNTS
  // The matches are summed in pairs, level by level, because a chain of increments across the
  // 36 finished sources was the latest path of the whole block.
  function automatic logic [DOWN_W-1:0] count_matches(input logic [MATCHES-1:0] match);
    logic [MATCHES-1:0][DOWN_W-1:0] sum;
    for (int i = 0; i < MATCHES; i++) begin
      sum[i] = DOWN_W'(match[i]);
    end
    for (int span = 1; span < MATCHES; span *= 2) begin
      for (int i = 0; i + span < MATCHES; i += 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  assign up   = READERS_W'(count_matches(MATCHES'(new_match_i)));
  assign down = count_matches(done_match_i);

  // COUNT
  // Finished readers come off a cycle late, which keeps the port compares out of the count
  // adder. The count is then never below the true number of readers, so a release can only be
  // later. A flush drops the decrement in flight with the count it belonged to.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readers_q <= '0;
      down_q    <= '0;
    end else if (flush_i) begin
      readers_q <= up;
      down_q    <= '0;
    end else begin
      readers_q <= readers_q + up - READERS_W'(down_q);
      down_q    <= down;
    end
  end

  assign readers_o = readers_q;

  // ASSERTIONS
  // The checks see the count as it was before the late decrement, so a fault is caught in the
  // cycle of its read_done.
`ifndef SYNTHESIS
  localparam int unsigned CHECK_W = READERS_W + 2;

  logic [CHECK_W-1:0] offered;
  logic [CHECK_W-1:0] taken;

  assign offered = CHECK_W'(readers_q) + CHECK_W'(up);
  assign taken   = CHECK_W'(down_q) + CHECK_W'(down);

  `ELK_ASSERT(a_readers_under, flush_i || (offered >= taken))
  `ELK_ASSERT(a_readers_over, offered <= CHECK_W'({READERS_W{1'b1}}) + CHECK_W'(down_q))
  `ELK_ASSERT(a_down_covered, READERS_W'(down_q) <= readers_q)
  `ELK_COVER(c_down_flushed, flush_i && (down_q != '0))
  `ELK_COVER(c_down_up, (down_q != '0) && (up != '0))
`endif

endmodule
