// Vector ALU: FP32 element operations, row reductions and conversions on element groups.
module elk_valu
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     ai_valid_i,
    input  elk_uop_t ai_i,
    output logic     ai_ready_o,

    output logic                        a_valid_o,
    output elk_vrf_addr_t               a_addr_o,
    input  logic                        a_ready_i,
    input  logic                        a_rvalid_i,
    input  logic          [GROUP_W-1:0] a_rdata_i,
    output logic                        b_valid_o,
    output elk_vrf_addr_t               b_addr_o,
    input  logic                        b_ready_i,
    input  logic                        b_rvalid_i,
    input  logic          [GROUP_W-1:0] b_rdata_i,

    output logic        wr_valid_o,
    output elk_vrf_wr_t wr_o,
    input  logic        wr_ready_i,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i
);

  `include "elk_assert.svh"

  // FETCH
  logic                      head_valid;
  valu_instr_t               head;
  logic                      head_killed;
  logic                      head_passed;
  logic                      head_free;
  logic                      opa_valid;
  logic        [GROUP_W-1:0] opa_data;
  logic                      opa_pop;
  logic                      opb_valid;
  logic        [GROUP_W-1:0] opb_data;
  logic                      opb_pop;

  elk_valu_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ai_valid_i   (ai_valid_i),
      .ai_i         (ai_i),
      .ai_ready_o   (ai_ready_o),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .a_valid_o    (a_valid_o),
      .a_addr_o     (a_addr_o),
      .a_ready_i    (a_ready_i),
      .a_rvalid_i   (a_rvalid_i),
      .a_rdata_i    (a_rdata_i),
      .b_valid_o    (b_valid_o),
      .b_addr_o     (b_addr_o),
      .b_ready_i    (b_ready_i),
      .b_rvalid_i   (b_rvalid_i),
      .b_rdata_i    (b_rdata_i),
      .head_valid_o (head_valid),
      .head_o       (head),
      .head_killed_o(head_killed),
      .head_passed_o(head_passed),
      .head_free_i  (head_free),
      .opa_valid_o  (opa_valid),
      .opa_data_o   (opa_data),
      .opa_pop_i    (opa_pop),
      .opb_valid_o  (opb_valid),
      .opb_data_o   (opb_data),
      .opb_pop_i    (opb_pop)
  );

  // SEQUENCER
  valu_ctl_t                            s0_ctl;
  valu_opnd_t [              LANES-1:0] s0_opnd;
  logic       [         NUM_CHAINS-1:0] busy;
  logic                                 retire_push;
  logic       [$clog2(OUT_DEPTH+1)-1:0] out_count;

  elk_valu_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_i       (head),
      .head_killed_i(head_killed),
      .head_passed_i(head_passed),
      .head_free_o  (head_free),
      .opa_valid_i  (opa_valid),
      .opa_data_i   (opa_data),
      .opa_pop_o    (opa_pop),
      .opb_valid_i  (opb_valid),
      .opb_data_i   (opb_data),
      .opb_pop_o    (opb_pop),
      .busy_i       (busy),
      .retire_push_i(retire_push),
      .out_count_i  (out_count),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .s0_ctl_o     (s0_ctl),
      .s0_opnd_o    (s0_opnd)
  );

  // BEAT CONTROL PIPELINE
  valu_ctl_t m1_q;
  valu_ctl_t m2_q;
  valu_ctl_t m3_q;
  valu_ctl_t a1_q;
  valu_ctl_t a2_q;
  valu_ctl_t a3_q;
  valu_ctl_t x1_q;
  valu_ctl_t x2_q;
  valu_ctl_t x3_q;
  valu_ctl_t x4_q;
  valu_ctl_t x5_q;
  logic s0_to_m;
  logic s0_to_a;
  logic s0_to_x;

  function automatic valu_ctl_t kill(input valu_ctl_t beat, input logic flush_valid,
                                     input logic [CTX_W-1:0] flush_ctx);
    valu_ctl_t result;
    result = beat;
    if (flush_valid && beat.ctx == flush_ctx) begin
      result.dead = 1'b1;
    end
    return result;
  endfunction

  assign s0_to_m = s0_ctl.valid && s0_ctl.entry == ENTRY_M;
  assign s0_to_a = s0_ctl.valid && s0_ctl.entry == ENTRY_A;
  assign s0_to_x = s0_ctl.valid && s0_ctl.entry == ENTRY_X;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q <= '0;
      m2_q <= '0;
      m3_q <= '0;
      a1_q <= '0;
      a2_q <= '0;
      a3_q <= '0;
      x1_q <= '0;
      x2_q <= '0;
      x3_q <= '0;
      x4_q <= '0;
      x5_q <= '0;
    end else begin
      m1_q <= s0_to_m ? kill(s0_ctl, flush_valid_i, flush_ctx_i) : '0;
      m2_q <= kill(m1_q, flush_valid_i, flush_ctx_i);
      m3_q <= kill(m2_q, flush_valid_i, flush_ctx_i);
      a1_q <= kill(s0_to_a ? s0_ctl : m3_q, flush_valid_i, flush_ctx_i);
      a2_q <= kill(a1_q, flush_valid_i, flush_ctx_i);
      a3_q <= kill(a2_q, flush_valid_i, flush_ctx_i);
      x1_q <= kill(s0_to_x ? s0_ctl : a3_q, flush_valid_i, flush_ctx_i);
      x2_q <= kill(x1_q, flush_valid_i, flush_ctx_i);
      x3_q <= kill(x2_q, flush_valid_i, flush_ctx_i);
      x4_q <= kill(x3_q, flush_valid_i, flush_ctx_i);
      x5_q <= kill(x4_q, flush_valid_i, flush_ctx_i);
    end
  end

  assign retire_push = x5_q.valid && x5_q.push;

  // Partial sums written by beats in the issue stage or the first adder stage are not yet
  // readable by a beat issued now.
  always_comb begin
    busy = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (s0_ctl.valid && s0_ctl.wb[lane]) begin
        busy[s0_ctl.wb_chain[lane]] = 1'b1;
      end
      if (a1_q.valid && a1_q.wb[lane]) begin
        busy[a1_q.wb_chain[lane]] = 1'b1;
      end
    end
  end

  // LANES
  logic      [LANES-1:0][31:0] s0_x;
  logic      [LANES-1:0][31:0] s0_y;
  logic      [LANES-1:0][31:0] a_result;
  logic      [LANES-1:0][31:0] result;
  logic      [LANES-1:0]       acc_wb;
  valu_afn_e                   a_fn_in;
  valu_xfn_e                   x_fn_in;

  assign a_fn_in = s0_to_a ? s0_ctl.afn : m3_q.afn;
  assign x_fn_in = s0_to_x ? s0_ctl.xfn : a3_q.xfn;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    elk_valu_lane u_lane (
        .clk_i      (clk_i),
        .s0_raw_x_i (s0_opnd[lane].x),
        .s0_raw_y_i (s0_opnd[lane].y),
        .s0_x_i     (s0_x[lane]),
        .s0_y_i     (s0_y[lane]),
        .s0_z_i     (s0_opnd[lane].z),
        .a_take_s0_i(s0_to_a),
        .a_fn_in_i  (a_fn_in),
        .a_fn_out_i (a2_q.afn),
        .x_take_s0_i(s0_to_x),
        .x_fn_in_i  (x_fn_in),
        .x_fn_out_i (x4_q.xfn),
        .a_result_o (a_result[lane]),
        .result_o   (result[lane])
    );

    assign acc_wb[lane] = a2_q.valid && !a2_q.dead && a2_q.wb[lane];
  end

  // ROW REDUCTION STATE
  elk_valu_reduce u_reduce (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .opnd_i    (s0_opnd),
      .init_max_i(s0_ctl.afn == AFN_MAX),
      .x_o       (s0_x),
      .y_o       (s0_y),
      .wb_i      (acc_wb),
      .wb_chain_i(a2_q.wb_chain),
      .wb_value_i(a_result)
  );

  // RESULTS
  elk_valu_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (x5_q),
      .result_i     (result),
      .count_o      (out_count),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .wr_valid_o   (wr_valid_o),
      .wr_o         (wr_o),
      .wr_ready_i   (wr_ready_i),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_o        (cpl_o)
  );

  // ASSERTIONS
  // The issue order rule keeps two beats from meeting at one stage.
  `ELK_ASSERT(a_no_adder_collision, !(s0_to_a && m3_q.valid))
  `ELK_ASSERT(a_no_func_collision, !(s0_to_x && a3_q.valid))
  `ELK_ASSERT_KNOWN(a_flush_known, flush_valid_i)
  `ELK_COVER(c_back_to_back, s0_ctl.valid && $past(s0_ctl.valid) && s0_ctl.rob != $past(s0_ctl.rob))

endmodule
