// Vector ALU for FP32 element operations, reductions and conversions.
module elk_valu
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   ai_valid_i,
    input  elk_uop_t               ai_i,
    output logic     [NUM_CTX-1:0] ai_credit_o,

    input logic          kv_valid_i,
    input elk_vrf_addr_t kv_addr_i,

    output logic                        a_valid_o,
    output elk_vrf_addr_t               a_addr_o,
    input  logic                        a_gnt_i,
    input  logic                        a_rvalid_i,
    input  logic          [GROUP_W-1:0] a_rdata_i,
    output logic                        b_valid_o,
    output elk_vrf_addr_t               b_addr_o,
    input  logic                        b_gnt_i,
    input  logic                        b_rvalid_i,
    input  logic          [GROUP_W-1:0] b_rdata_i,

    input logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_i,
    input logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid_i,
    input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done_i,

    output logic         wr_valid_o,
    output elk_vrf_ewr_t wr_o,
    input  logic         wr_ready_i,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    input logic                            flush_valid_i,
    input logic [  CTX_W-1:0]              flush_ctx_i,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,

    output logic cnt_busy_o,
    output logic cnt_wait_o
);

  `include "elk_assert.svh"

  // STREAM SLOTS
  logic         [NUM_CTX-1:0]             head_valid;
  valu_instr_t  [NUM_CTX-1:0]             head;
  valu_prog_t   [NUM_CTX-1:0]             prog;
  logic         [NUM_CTX-1:0][SLOT_W-1:0] head_ptr;
  valu_follow_t [NUM_CTX-1:0]             follow;
  logic         [NUM_CTX-1:0][SLOT_W-2:0] alloc_index;
  logic         [NUM_CTX-1:0]             ready;
  valu_reads_t  [NUM_CTX-1:0]             reads;
  logic         [NUM_CTX-1:0]             waits;
  logic         [NUM_CTX-1:0]             pick;
  logic         [NUM_CTX-1:0]             rewind;
  logic         [ SLOT_W-1:0]             rewind_head;
  valu_prog_t                             rewind_prog;
  logic         [NUM_CTX-1:0]             release_slot;
  logic         [NUM_CTX-1:0]             flush;
  logic                                   arrive;

  // An instruction of a context that is flushed in the same cycle is ignored.
  assign arrive = ai_valid_i && !(flush_valid_i && flush_ctx_i == ai_i.dec.ctx);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_slot
    assign flush[ctx] = flush_valid_i && 32'(flush_ctx_i) == ctx;

    elk_valu_slot u_slot (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (arrive && 32'(ai_i.dec.ctx) == ctx),
        .in_i           (ai_i),
        .epoch_i        (epoch_i[ctx]),
        .flush_i        (flush[ctx]),
        .written_i      (written_i),
        .wr_done_valid_i(wr_done_valid_i),
        .wr_done_i      (wr_done_i),
        .pick_i         (pick[ctx]),
        .rewind_i       (rewind[ctx]),
        .rewind_head_i  (rewind_head),
        .rewind_prog_i  (rewind_prog),
        .release_i      (release_slot[ctx]),
        .head_valid_o   (head_valid[ctx]),
        .head_o         (head[ctx]),
        .prog_o         (prog[ctx]),
        .head_ptr_o     (head_ptr[ctx]),
        .follow_o       (follow[ctx]),
        .alloc_index_o  (alloc_index[ctx]),
        .ready_o        (ready[ctx]),
        .reads_o        (reads[ctx]),
        .wait_o         (waits[ctx])
    );
  end

  // Credits go back a cycle after the entry is freed, never in a flush cycle of the context.
  logic [NUM_CTX-1:0] credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= release_slot;
    end
  end

  assign ai_credit_o = credit_q & ~flush;

  // PICK
  logic                     retire_push;
  logic        [OCNT_W-1:0] out_count;
  logic                     rd_valid;
  logic                     rd_dead;
  valu_instr_t              rd_instr;
  valu_prog_t               rd_prog;
  logic                     rd_swap;
  logic                     rd_twice;
  logic                     rd_slow;
  logic                     rd_b_late;

  elk_valu_pick u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arrive_ctx_i (ai_i.dec.ctx),
      .arrive_i     (arrive),
      .head_valid_i (head_valid),
      .head_i       (head),
      .prog_i       (prog),
      .head_ptr_i   (head_ptr),
      .follow_i     (follow),
      .alloc_index_i(alloc_index),
      .ready_i      (ready),
      .reads_i      (reads),
      .pick_o       (pick),
      .rewind_o     (rewind),
      .rewind_head_o(rewind_head),
      .rewind_prog_o(rewind_prog),
      .release_o    (release_slot),
      .kv_valid_i   (kv_valid_i),
      .kv_addr_i    (kv_addr_i),
      .a_valid_o    (a_valid_o),
      .a_addr_o     (a_addr_o),
      .a_gnt_i      (a_gnt_i),
      .a_rvalid_i   (a_rvalid_i),
      .b_valid_o    (b_valid_o),
      .b_addr_o     (b_addr_o),
      .b_gnt_i      (b_gnt_i),
      .b_rvalid_i   (b_rvalid_i),
      .retire_push_i(retire_push),
      .out_count_i  (out_count),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .rd_valid_o   (rd_valid),
      .rd_dead_o    (rd_dead),
      .rd_instr_o   (rd_instr),
      .rd_prog_o    (rd_prog),
      .rd_swap_o    (rd_swap),
      .rd_twice_o   (rd_twice),
      .rd_slow_o    (rd_slow),
      .rd_b_late_o  (rd_b_late)
  );

  // BEAT ASSEMBLY
  valu_ctl_t              s0_ctl;
  valu_opnd_t [LANES-1:0] s0_opnd;

  elk_valu_beat u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_valid),
      .rd_dead_i  (rd_dead),
      .rd_instr_i (rd_instr),
      .rd_prog_i  (rd_prog),
      .rd_swap_i  (rd_swap),
      .rd_twice_i (rd_twice),
      .rd_slow_i  (rd_slow),
      .rd_b_late_i(rd_b_late),
      .a_rvalid_i (a_rvalid_i),
      .a_rdata_i  (a_rdata_i),
      .b_rvalid_i (b_rvalid_i),
      .b_rdata_i  (b_rdata_i),
      .s0_ctl_o   (s0_ctl),
      .s0_opnd_o  (s0_opnd)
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
  logic      s0_to_m;
  logic      s0_to_a;
  logic      s0_to_x;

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
      .ctx_i     (s0_ctl.ctx),
      .opnd_i    (s0_opnd),
      .init_max_i(s0_ctl.afn == AFN_MAX),
      .x_o       (s0_x),
      .y_o       (s0_y),
      .wb_ctx_i  (a2_q.ctx),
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
      .epoch_i      (epoch_i),
      .wr_valid_o   (wr_valid_o),
      .wr_o         (wr_o),
      .wr_ready_i   (wr_ready_i),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_o        (cpl_o)
  );

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_busy_o <= 1'b0;
      cnt_wait_o <= 1'b0;
    end else begin
      cnt_busy_o <= s0_ctl.valid;
      cnt_wait_o <= |(waits & head_valid);
    end
  end

  // ASSERTIONS
  // The order rule of the pick keeps two beats from meeting at one stage.
  `ELK_ASSERT(a_no_adder_collision, !(s0_to_a && m3_q.valid))
  `ELK_ASSERT(a_no_func_collision, !(s0_to_x && a3_q.valid))
  `ELK_ASSERT(a_no_arrival_in_flush, ai_valid_i && flush_valid_i |-> ai_i.dec.ctx != flush_ctx_i)
  `ELK_ASSERT_KNOWN(a_flush_known, flush_valid_i)
  `ELK_ASSERT_KNOWN(a_ai_valid_known, ai_valid_i)
  `ELK_COVER(c_back_to_back, s0_ctl.valid && $past(s0_ctl.valid) && s0_ctl.ctx != $past(s0_ctl.ctx))

endmodule
