// One MAC lane with its query slices and accumulator rows.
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
    input mac_slot_t                        data_slot_i,
    input mac_slot_t                        mul_slot_i,
    input mac_slot_t                        prod_slot_i,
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
  localparam int unsigned HALF_W = (ACC_ROWS > 1) ? $clog2(2 * ACC_ROWS) : 1;

  typedef logic [QHEADS-1:0][LANE_ELEMS-1:0][31:0] acc_row_t;

  // ROW MAPPING
  // Group g of a token takes row g in the 8-bit formats. A BF16 token has twice as many groups,
  // each of two elements, and group g takes positions 2 (g / ACC_ROWS) and up of row
  // g mod ACC_ROWS, so consecutive groups of a context never share a row.
  /* verilator lint_off UNUSEDSIGNAL */  // the BF16 half bit picks the position, not the row
  function automatic logic [ROW_W-1:0] row_of(input logic [TGRP_W-1:0] grp);
    return ROW_W'(grp);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [POS_W-1:0] pos_of(input elk_kv_fmt_e fmt, input logic [TGRP_W-1:0] grp,
                                              input int unsigned k);
    logic [HALF_W-1:0] g;
    g = HALF_W'(grp);
    if (fmt == KV_BF16) begin
      return POS_W'((32'(g >> ROW_W) << 1) + k);
    end
    return POS_W'(k);
  endfunction

  function automatic logic [DIM_W-1:0] dim_index(
      input elk_kv_fmt_e fmt, input logic [TGRP_W-1:0] grp, input int unsigned k);
    return DIM_W'({row_of(grp), pos_of(fmt, grp, k)});
  endfunction

  // LANE STATE, DATA ONLY
  // The two layouts meet different dimensions in a lane, so the query is kept in both, and every
  // query group is loaded once in each.
  logic     [   NUM_CTX-1:0][    QHEADS-1:0][LANE_DIMS-1:0][15:0] query_bf16_q;  // BF16 layout
  logic     [   NUM_CTX-1:0][    QHEADS-1:0][LANE_DIMS-1:0][15:0] query_byte_q;  // 8-bit layout
  acc_row_t [   NUM_CTX-1:0][  ACC_ROWS-1:0]                      acc_q;

  // STAGE DATA, QUERY ROW SELECT
  // The query operands of the next multiply are selected here and registered. A QK slot never
  // follows a query load of its own context in the next cycle, so no write is missed. BF16 masks
  // elements 2 and 3, which therefore come from the 8-bit layout alone.
  logic     [    QHEADS-1:0][LANE_ELEMS-1:0][         15:0]       query_op_q;
  logic     [LANE_ELEMS-1:0][          15:0]                      elem_q;
  logic     [LANE_ELEMS-1:0]                                      mask_q;
  logic     [LANE_ELEMS-1:0][          15:0]                      load_elem_q;
  logic     [LANE_ELEMS-1:0]                                      load_mask_q;

  // Query load data has its own register, so that the writes of both query images load neither
  // elem_q nor mask_q, which start the multiply path.
  always_ff @(posedge clk_i) begin
    if (data_slot_i.valid && data_slot_i.kind == SLOT_QLOAD) begin
      load_elem_q <= elem_i;
      load_mask_q <= mask_i;
    end
  end

  always_ff @(posedge clk_i) begin
    elem_q <= elem_i;
    mask_q <= mask_i;
    for (int h = 0; h < QHEADS; h++) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (k < 2 && data_slot_i.fmt == KV_BF16) begin
          query_op_q[h][k] <=
              query_bf16_q[data_slot_i.ctx][h][dim_index(KV_BF16, data_slot_i.grp, k)];
        end else begin
          query_op_q[h][k] <=
              query_byte_q[data_slot_i.ctx][h][dim_index(KV_FP8, data_slot_i.grp, k)];
        end
      end
    end
  end

  // STAGE MUL
  // QK records and PV significand products share one register.
  localparam int unsigned MUL_W = $bits(mul_raw_t);

  logic [QHEADS-1:0][LANE_ELEMS-1:0][MUL_W-1:0] mul_d;
  logic [QHEADS-1:0][LANE_ELEMS-1:0][MUL_W-1:0] mul_q;
  logic [QHEADS-1:0][       X_W-1:0]            xmax_d;
  logic [QHEADS-1:0]                            nz_d;
  logic [QHEADS-1:0]                            spec_d;
  logic                                         mul_live;

  assign mul_live = mul_slot_i.valid && mul_slot_i.live;

  always_comb begin
    for (int h = 0; h < QHEADS; h++) begin
      logic    [           1:0][X_W-1:0] pair;
      qk_rec_t [LANE_ELEMS-1:0]          rec;
      logic    [LANE_ELEMS-1:0][X_W-1:0] xval;
      nz_d[h]   = 1'b0;
      spec_d[h] = 1'b0;
      for (int k = 0; k < LANE_ELEMS; k++) begin
        rec[k] = qk_product(query_op_q[h][k], elem_q[k]);
        if (!mask_q[k]) begin
          rec[k] = '0;
        end
        if (mul_slot_i.kind == SLOT_QK) begin
          mul_d[h][k] = MUL_W'(rec[k]);
        end else begin
          mul_d[h][k] = fp32_mul_bf16_raw(prob_i[h], elem_q[k]);
        end
        xval[k]   = rec[k].nz ? rec[k].x : {1'b1, {(X_W - 1) {1'b0}}};
        nz_d[h]   = nz_d[h] | rec[k].nz;
        spec_d[h] = spec_d[h] | rec[k].spec;
      end

      // Largest exponent as a tree
      for (int i = 0; i < 2; i++) begin
        pair[i] = ($signed(xval[2*i+1]) > $signed(xval[2*i])) ? xval[2*i+1] : xval[2*i];
      end
      xmax_d[h] = ($signed(pair[1]) > $signed(pair[0])) ? pair[1] : pair[0];
    end
  end

  always_ff @(posedge clk_i) begin
    mul_q  <= mul_d;
    xmax_o <= xmax_d;
    nz_o   <= nz_d;
    spec_o <= spec_d;
  end

  for (genvar h = 0; h < QHEADS; h++) begin : g_prod_head
    for (genvar k = 0; k < LANE_ELEMS; k++) begin : g_prod_elem
      assign prod_o[h][k] = mul_q[h][k][31:0];
    end
  end

  // Query load, into the image of the slot's layout
  always_ff @(posedge clk_i) begin
    if (mul_live && mul_slot_i.kind == SLOT_QLOAD) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (k < 2 && load_mask_q[k] && mul_slot_i.fmt == KV_BF16) begin
          query_bf16_q[mul_slot_i.ctx][mul_slot_i.head][dim_index(KV_BF16, mul_slot_i.grp, k)] <=
              load_elem_q[k];
        end
        if (load_mask_q[k] && mul_slot_i.fmt != KV_BF16) begin
          query_byte_q[mul_slot_i.ctx][mul_slot_i.head][dim_index(KV_FP8, mul_slot_i.grp, k)] <=
              load_elem_q[k];
        end
      end
    end
  end

  // STAGE PROD
  // PV products are rounded and placed at their row positions. The accumulator row is read.
  acc_row_t                  addend_q;
  logic     [LANE_ELEMS-1:0] add_en_q;
  logic     [LANE_ELEMS-1:0] mask_prod_q;
  acc_row_t                  row_rd_q;

  always_ff @(posedge clk_i) begin
    mask_prod_q <= mask_q;
    for (int p = 0; p < LANE_ELEMS; p++) begin
      add_en_q[p] <= 1'b0;
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (32'(pos_of(prod_slot_i.fmt, prod_slot_i.grp, k)) == p && mask_prod_q[k]) begin
          add_en_q[p] <= 1'b1;
        end
      end
    end
    for (int h = 0; h < QHEADS; h++) begin
      for (int p = 0; p < LANE_ELEMS; p++) begin
        if (prod_slot_i.fmt == KV_BF16) begin
          addend_q[h][p] <= fp32_mul_round(mul_raw_t'(mul_q[h][p&1]));
        end else begin
          addend_q[h][p] <= fp32_mul_round(mul_raw_t'(mul_q[h][p]));
        end
      end
    end
    row_rd_q <= acc_q[prod_slot_i.ctx][row_of(prod_slot_i.grp)];
  end

  // STAGE ALIGN
  // The row written in the cycle of the read is taken from the write register, selected by a
  // compare made one stage earlier. Rescale, clear and the positions a PV leaves alone get their
  // value here and pass the accumulate stage as finished sums.
  acc_row_t                               result;
  acc_row_t                               result_q;
  logic                                   acc_write;
  logic      [QHEADS-1:0]                 fwd_align_q;  // one copy a head, to keep its fan-out low
  logic                                   fwd_acc_q;
  acc_row_t                               operand;
  acc_row_t                               operand_q;
  fadd_mid_t [QHEADS-1:0][LANE_ELEMS-1:0] mid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_align_q <= '0;
      fwd_acc_q   <= 1'b0;
    end else begin
      fwd_align_q <= {QHEADS{acc_write && acc_slot_i.ctx == prod_slot_i.ctx && row_of(
          acc_slot_i.grp
      ) == row_of(
          prod_slot_i.grp
      )}};
      fwd_acc_q <= acc_write && acc_slot_i.ctx == align_slot_i.ctx && row_of(
          acc_slot_i.grp
      ) == row_of(
          align_slot_i.grp
      );
    end
  end

  always_comb begin
    for (int h = 0; h < QHEADS; h++) begin
      operand[h] = fwd_align_q[h] ? result_q[h] : row_rd_q[h];
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand;
    for (int h = 0; h < QHEADS; h++) begin
      for (int p = 0; p < LANE_ELEMS; p++) begin
        fadd_mid_t m;
        logic [31:0] value;
        m = fp32_add_prepare(operand[h][p], addend_q[h][p]);
        if (!(align_slot_i.kind == SLOT_PV && add_en_q[p])) begin
          unique case (align_slot_i.kind)
            SLOT_RESCALE: value = fp32_scale2(operand[h][p], rk_i[h]);
            SLOT_CLEAR:   value = '0;
            default:      value = operand[h][p];
          endcase
          m = fp32_add_known(value);
        end
        mid_q[h][p] <= m;
      end
    end
  end

  // STAGE ACC
  // The row of the write is decoded a stage early, to keep the decode off the result path.
  logic                                 acc_live;
  logic     [NUM_CTX-1:0][ACC_ROWS-1:0] row_sel_q;
  acc_row_t                             row_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sel_q <= '0;
    end else begin
      row_sel_q <= '0;
      row_sel_q[align_slot_i.ctx][row_of(align_slot_i.grp)] <= 1'b1;
    end
  end

  assign acc_live  = acc_slot_i.valid && acc_slot_i.live;
  assign acc_write = acc_live && acc_slot_i.kind inside {SLOT_PV, SLOT_RESCALE, SLOT_CLEAR};

  always_comb begin
    for (int h = 0; h < QHEADS; h++) begin
      for (int p = 0; p < LANE_ELEMS; p++) begin
        result[h][p] = fp32_add_complete(mid_q[h][p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int r = 0; r < ACC_ROWS; r++) begin
        if (acc_write && row_sel_q[c][r]) begin
          acc_q[c][r] <= result;
        end
      end
    end
    if (acc_write) begin
      result_q <= result;
    end
  end

  // Readout also takes the row written one cycle earlier, which no PV or rescale needs.
  assign row_late = fwd_acc_q ? result_q : operand_q;

  // Readout words
  always_ff @(posedge clk_i) begin
    if (acc_slot_i.valid && acc_slot_i.kind == SLOT_ACCRD) begin
      for (int k = 0; k < LANE_ELEMS; k++) begin
        if (k < 2 || acc_slot_i.fmt != KV_BF16) begin
          rd_o[k] <= row_late[acc_slot_i.head][pos_of(acc_slot_i.fmt, acc_slot_i.grp, k)];
        end else begin
          rd_o[k] <= '0;
        end
      end
    end
  end

  // ASSERTIONS
  logic bf16_slot;
  logic align_write;

  assign bf16_slot = mul_live && mul_slot_i.fmt == KV_BF16 && mul_slot_i.kind != SLOT_QLOAD;
  assign align_write = align_slot_i.valid && align_slot_i.live &&
      align_slot_i.kind inside {SLOT_PV, SLOT_RESCALE};

  `ELK_ASSERT(AccSlotKnown, acc_slot_i.valid |-> !$isunknown(acc_slot_i.kind))
  `ELK_ASSERT(BfMask, bf16_slot |-> mask_q[3:2] == 2'b00)
  `ELK_ASSERT(AccRow, acc_write |-> row_sel_q[acc_slot_i.ctx][row_of(acc_slot_i.grp)])
  `ELK_ASSERT(RowDistance,
              align_write && acc_write |-> !(acc_slot_i.ctx == align_slot_i.ctx && row_of(
              acc_slot_i.grp) == row_of(align_slot_i.grp)))
  `ELK_ASSERT_INIT(RowFill, ACC_ROWS * LANE_ELEMS == LANE_DIMS)

endmodule
