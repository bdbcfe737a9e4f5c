// Event counters readable over APB, 64 bits each.
module elk_perf_counters
  import elk_pkg::*;
  import elk_frontend_pkg::*;
#(
    parameter int unsigned MACS_W = 10
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          rbeat_i,
    input  logic [     CLASS_W-1:0]       rbeat_class_i,
    input  logic                          rbusy_i,
    input  logic [      MACS_W-1:0]       macs_i,
    input  logic [             2:0]       vrf_rd_i,
    input  logic                          walk_i,
    input  logic                          xl_stall_i,
    input  logic                          cmt_valid_i,
    input  logic [       CTX_W-1:0]       cmt_ctx_i,
    output logic [NUM_COUNTERS-1:0][63:0] count_o
);

  `include "elk_assert.svh"

  logic [NUM_COUNTERS-1:0][MACS_W-1:0] step;
  logic [NUM_COUNTERS-1:0][      63:0] count_q;

  // INCREMENTS
  always_comb begin
    step    = '0;
    step[0] = MACS_W'(1);
    step[1] = MACS_W'(rbeat_i);
    step[2] = MACS_W'(rbusy_i);
    step[3] = macs_i;
    step[4] = MACS_W'(vrf_rd_i);
    step[5] = MACS_W'(walk_i);
    step[6] = MACS_W'(xl_stall_i);
    for (int c = 0; c < NUM_CTX; c++) begin
      step[COMMITS_BASE+c] = MACS_W'(cmt_valid_i && (cmt_ctx_i == CTX_W'(c)));
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      step[CLASS_BASE+k] = MACS_W'(rbeat_i && (rbeat_class_i == CLASS_W'(k)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        count_q[i] <= clear_i ? 64'd0 : count_q[i] + 64'(step[i]);
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(a_events_known, {rbeat_i, rbusy_i, macs_i, vrf_rd_i, walk_i, xl_stall_i})
  `ELK_ASSERT(a_vrf_rd_range, vrf_rd_i <= 3'd5)
  `ELK_COVER(c_clear, clear_i)

endmodule
