// One MAC lane: query and accumulator slices of every context, products and accumulate.
module elk_mac_lane
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic clk_i,  // gated lane-group clock
    input logic rst_ni,

    // STAGE DATA
    input logic [LANE_ELEMS-1:0][15:0] elem_i,
    input logic [LANE_ELEMS-1:0]       mask_i,

    // SIDEBAND
    /* verilator lint_off UNUSEDSIGNAL */  // a stage reads only its own fields of the slot
    input mac_slot_t                        mul_slot_i,
    input mac_slot_t                        align_slot_i,
    input mac_slot_t                        acc_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [QHEADS-1:0][    31:0] prob_i,
    input logic      [QHEADS-1:0][RK_W-1:0] rk_i,

    // PRODUCTS TO THE REDUCTION TREES
    output logic [QHEADS-1:0][LANE_ELEMS-1:0][31:0] prod_o,
    output logic [QHEADS-1:0][       X_W-1:0]       xmax_o,
    output logic [QHEADS-1:0]                       nz_o,
    output logic [QHEADS-1:0]                       spec_o,

    // READOUT
    output logic [LANE_ELEMS-1:0][31:0] rd_o
);

  `include "elk_assert.svh"

  localparam int unsigned DIM_W = $clog2(LANE_DIMS);

  // LANE STATE, DATA ONLY
  logic [NUM_CTX-1:0][QHEADS-1:0][LANE_DIMS-1:0][15:0] query_q;
  logic [NUM_CTX-1:0][QHEADS-1:0][LANE_DIMS-1:0][31:0] acc_q;

  // Lane slot of element k
  function automatic logic [DIM_W-1:0] dim_index(
      input elk_kv_fmt_e fmt, input logic [TGRP_W-1:0] grp, input int unsigned k);
    if (fmt == KV_BF16) begin
      return DIM_W'((32'(grp) << 1) + k);
    end
    return DIM_W'((32'(grp) << 2) + k);
  endfunction

  // STAGE MUL
  logic [LANE_ELEMS-1:0][15:0] elem_q;
  logic [LANE_ELEMS-1:0]       mask_q;

  always_ff @(posedge clk_i) begin
    elem_q <= elem_i;
    mask_q <= mask_i;
  end

  logic [QHEADS-1:0][LANE_ELEMS-1:0][31:0] prod_d;
  logic [QHEADS-1:0][       X_W-1:0]       xmax_d;
  logic [QHEADS-1:0]                       nz_d;
  logic [QHEADS-1:0]                       spec_d;
  logic                                    mul_live;

  assign mul_live = mul_slot_i.valid && mul_slot_i.live;

  always_comb begin
    for (int h = 0; h < QHEADS; h++) begin
      xmax_d[h] = {1'b1, {(X_W - 1) {1'b0}}};
      nz_d[h]   = 1'b0;
      spec_d[h] = 1'b0;
      for (int k = 0; k < LANE_ELEMS; k++) begin
        qk_rec_t rec;
        rec = qk_product(query_q[mul_slot_i.ctx][h][dim_index(mul_slot_i.fmt, mul_slot_i.grp, k)],
                         elem_q[k]);
        if (!mask_q[k]) begin
          rec = '0;
        end
        if (mul_slot_i.kind == SLOT_QK) begin
          prod_d[h][k] = 32'(rec);
        end else begin
          prod_d[h][k] = fp32_mul_bf16(prob_i[h], elem_q[k]);
        end
        if (rec.nz && (!nz_d[h] || $signed(rec.x) > $signed(xmax_d[h]))) begin
          xmax_d[h] = rec.x;
        end
        nz_d[h]   = nz_d[h] | rec.nz;
        spec_d[h] = spec_d[h] | rec.spec;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prod_o <= prod_d;
    xmax_o <= xmax_d;
    nz_o   <= nz_d;
    spec_o <= spec_d;
  end

  // Query load
  always_ff @(posedge clk_i) begin
    if (mul_live && mul_slot_i.kind == SLOT_QLOAD) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (mask_q[k]) begin
          query_q[mul_slot_i.ctx][mul_slot_i.head][dim_index(mul_slot_i.fmt, mul_slot_i.grp, k)] <=
              elem_q[k];
        end
      end
    end
  end

  // STAGE ALIGN
  logic      [LANE_ELEMS-1:0]                 mask_align_q;
  logic      [LANE_ELEMS-1:0]                 mask_acc_q;
  fadd_mid_t [    QHEADS-1:0][LANE_ELEMS-1:0] mid_q;

  always_ff @(posedge clk_i) begin
    mask_align_q <= mask_q;
    mask_acc_q   <= mask_align_q;
    for (int h = 0; h < QHEADS; h++) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        mid_q[h][k] <= fp32_add_align(
            acc_q[align_slot_i.ctx][h][dim_index(
                align_slot_i.fmt, align_slot_i.grp, k
            )],
            prod_o[h][k]
        );
      end
    end
  end

  // STAGE ACC
  logic acc_live;

  assign acc_live = acc_slot_i.valid && acc_slot_i.live;

  always_ff @(posedge clk_i) begin
    if (acc_live) begin
      unique case (acc_slot_i.kind)
        SLOT_PV: begin
          for (int h = 0; h < QHEADS; h++) begin
            for (int k = 0; k < LANE_ELEMS; k++) begin
              if (mask_acc_q[k]) begin
                acc_q[acc_slot_i.ctx][h][dim_index(acc_slot_i.fmt, acc_slot_i.grp, k)] <=
                    fp32_add_finish(mid_q[h][k]);
              end
            end
          end
        end
        SLOT_RESCALE: begin
          for (int h = 0; h < QHEADS; h++) begin
            for (int d = 0; d < LANE_DIMS; d++) begin
              acc_q[acc_slot_i.ctx][h][d] <= fp32_scale2(acc_q[acc_slot_i.ctx][h][d], rk_i[h]);
            end
          end
        end
        SLOT_CLEAR: begin
          acc_q[acc_slot_i.ctx] <= '0;
        end
        default: ;
      endcase
    end
  end

  // Readout words
  always_ff @(posedge clk_i) begin
    if (acc_slot_i.valid && acc_slot_i.kind == SLOT_ACCRD) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (k < 2 || acc_slot_i.fmt != KV_BF16) begin
          rd_o[k] <=
              acc_q[acc_slot_i.ctx][acc_slot_i.head][dim_index(acc_slot_i.fmt, acc_slot_i.grp, k)];
        end else begin
          rd_o[k] <= '0;
        end
      end
    end
  end

  // ASSERTIONS
  logic bf16_slot;

  assign bf16_slot = mul_live && mul_slot_i.fmt == KV_BF16 && mul_slot_i.kind != SLOT_QLOAD;

  `ELK_ASSERT(AccSlotKnown, acc_slot_i.valid |-> !$isunknown(acc_slot_i.kind))
  `ELK_ASSERT(BfMask, bf16_slot |-> mask_q[3:2] == 2'b00)

endmodule
