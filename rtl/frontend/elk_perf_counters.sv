// 64-bit event counters readable over APB.
module elk_perf_counters
  import elk_pkg::*;
  import elk_frontend_pkg::*;
#(
    parameter int unsigned MACS_W = 10
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic                                rbeat_i,
    input  logic [           CLASS_W-1:0]       rbeat_class_i,
    input  logic                                rbusy_i,
    input  logic [            MACS_W-1:0]       macs_i,
    input  logic [                   2:0]       vrf_rd_i,
    input  logic                                walk_i,
    input  logic                                xl_stall_i,
    input  logic [               TAG_W:0]       tags_used_i,
    input  logic                                cmt_valid_i,
    input  logic [             CTX_W-1:0]       cmt_ctx_i,
    input  logic                                mac_busy_i,
    input  logic                                alu_busy_i,
    input  logic                                mac_wait_i,
    input  logic                                alu_wait_i,
    input  logic                                stall_rob_i,
    input  logic                                stall_preg_i,
    input  logic                                stall_iq_i,
    input  logic                                kv_conflict_i,
    input  logic [            QSAT_W-1:0]       qsat_i,
    input  logic                                copies_i,
    output logic [COUNTER_SLOTS-1:0][63:0]       count_o
);

  `include "elk_assert.svh"

  localparam int unsigned STEP_W = (MACS_W > TAG_W + 1) ? MACS_W : TAG_W + 1;

  // EVENTS
  // Slots without a counter stay zero and are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNTER_SLOTS-1:0][STEP_W-1:0] step;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    step                  = '0;
    step[CNT_CYCLES]      = STEP_W'(1);
    step[CNT_RBEATS]      = STEP_W'(rbeat_i);
    step[CNT_RBUSY]       = STEP_W'(rbusy_i);
    step[CNT_MACS]        = STEP_W'(macs_i);
    step[CNT_VRF_RD]      = STEP_W'(vrf_rd_i);
    step[CNT_WALKS]       = STEP_W'(walk_i);
    step[CNT_XL_STALL]    = STEP_W'(xl_stall_i);
    step[CNT_TAGS_USED]   = STEP_W'(tags_used_i);
    step[CNT_MAC_BUSY]    = STEP_W'(mac_busy_i);
    step[CNT_ALU_BUSY]    = STEP_W'(alu_busy_i);
    step[CNT_MAC_WAIT]    = STEP_W'(mac_wait_i);
    step[CNT_ALU_WAIT]    = STEP_W'(alu_wait_i);
    step[CNT_STALL_ROB]   = STEP_W'(stall_rob_i);
    step[CNT_STALL_PREG]  = STEP_W'(stall_preg_i);
    step[CNT_STALL_IQ]    = STEP_W'(stall_iq_i);
    step[CNT_KV_CONFLICT] = STEP_W'(kv_conflict_i);
    step[CNT_QSAT]        = STEP_W'(qsat_i);
    step[CNT_COPIES]      = STEP_W'(copies_i);
    for (int c = 0; c < NUM_CTX; c++) begin
      step[CNT_COMMITS+c] = STEP_W'(cmt_valid_i && (cmt_ctx_i == CTX_W'(c)));
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      step[CNT_CLASS+k] = STEP_W'(rbeat_i && (rbeat_class_i == CLASS_W'(k)));
    end
  end

  // COUNTERS
  // Every event is registered before it reaches an adder, so no input port feeds a carry chain
  // in the same cycle. A clear also drops the events in flight. Only the low segment adds the
  // step. Each higher segment is incremented beside it and taken when the carry reaches it,
  // which keeps the path to one 16-bit add.
  localparam int unsigned SEG_W = 16;
  localparam int unsigned NUM_SEGS = 64 / SEG_W;

  for (genvar slot = 0; slot < COUNTER_SLOTS; slot++) begin : g_slot
    if (counter_mapped(slot)) begin : g_counter
      logic [STEP_W-1:0] step_q;
      logic [      63:0] count_q;
      logic [      63:0] count_d;
      logic [   SEG_W:0] low_sum;

      assign low_sum = {1'b0, count_q[SEG_W-1:0]} + (SEG_W + 1)'(step_q);

      always_comb begin
        logic carry;
        count_d[SEG_W-1:0] = low_sum[SEG_W-1:0];
        carry = low_sum[SEG_W];
        for (int seg = 1; seg < NUM_SEGS; seg++) begin
          count_d[seg*SEG_W+:SEG_W] = carry ? count_q[seg*SEG_W+:SEG_W] + SEG_W'(1) :
                                              count_q[seg*SEG_W+:SEG_W];
          carry = carry && (&count_q[seg*SEG_W+:SEG_W]);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          step_q  <= '0;
          count_q <= '0;
        end else begin
          step_q  <= clear_i ? '0 : step[slot];
          count_q <= clear_i ? 64'd0 : count_d;
        end
      end

      assign count_o[slot] = count_q;
    end else begin : g_none
      assign count_o[slot] = '0;
    end
  end

  // ASSERTIONS
  `ELK_ASSERT_INIT(a_step_fits, STEP_W < SEG_W)
  `ELK_ASSERT_INIT(a_qsat_fits, QSAT_W <= STEP_W)
  `ELK_ASSERT_KNOWN(a_events_known, {rbeat_i, rbusy_i, macs_i, vrf_rd_i, walk_i, xl_stall_i,
                                     tags_used_i, mac_busy_i, alu_busy_i, mac_wait_i, alu_wait_i,
                                     stall_rob_i, stall_preg_i, stall_iq_i, kv_conflict_i,
                                     qsat_i, copies_i})
  `ELK_ASSERT(a_vrf_rd_range, vrf_rd_i <= 3'd5)
  `ELK_ASSERT(a_tags_range, 32'(tags_used_i) <= NUM_TAGS)
  `ELK_COVER(c_clear, clear_i)
  `ELK_COVER(c_stall_iq, stall_iq_i)

endmodule
