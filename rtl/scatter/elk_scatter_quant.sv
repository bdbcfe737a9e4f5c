// BF16 to INT8 or FP8 E4M3 converter of QSCATTER source groups.
module elk_scatter_quant
  import elk_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         in_valid_i,
    input logic           [GROUP_W-1:0] in_data_i,
    input elk_kv_fmt_e                  in_fmt_i,
    input logic           [       15:0] in_qmul_i,
    input elk_quant_tag_t               in_tag_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic                          out_valid_o,
    output logic           [8*QELEMS-1:0] out_data_o,
    output logic           [  QELEMS-1:0] out_sat_o,    // saturated elements below vl
    output elk_quant_tag_t                out_tag_o,
    output logic                          busy_o
);

  `include "elk_assert.svh"

  localparam int unsigned EXP_W = 10;  // signed exponent of the exact product, as the 10-bit literals
  localparam int unsigned SHIFT_W = 5;

  // INPUT STAGE
  logic                         in_valid_q;
  logic           [GROUP_W-1:0] in_data_q;
  elk_kv_fmt_e                  in_fmt_q;
  logic           [       15:0] in_qmul_q;
  elk_quant_tag_t               in_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i && !(flush_valid_i && flush_ctx_i == in_tag_i.ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_data_q <= in_data_i;
      in_fmt_q  <= in_fmt_i;
      in_qmul_q <= in_qmul_i;
      in_tag_q  <= in_tag_i;
    end
  end

  // MULTIPLIER DECODE
  logic       mul_zero;
  logic       mul_inf;
  logic       mul_nan;
  logic [7:0] mul_sig;

  assign mul_zero = (in_qmul_q[14:7] == 8'd0);
  assign mul_inf  = (in_qmul_q[14:7] == 8'hff) && (in_qmul_q[6:0] == 7'd0);
  assign mul_nan  = (in_qmul_q[14:7] == 8'hff) && (in_qmul_q[6:0] != 7'd0);
  assign mul_sig  = {1'b1, in_qmul_q[6:0]};

  // PRODUCT STAGE
  logic           [QELEMS-1:0]       prod_sign;
  logic           [QELEMS-1:0]       prod_nan;
  logic           [QELEMS-1:0]       prod_inf;
  logic           [QELEMS-1:0]       prod_zero;
  logic           [QELEMS-1:0][15:0] prod_sig;
  logic           [QELEMS-1:0]       prod_live;  // below vl

  logic                              prod_valid_q;
  logic           [QELEMS-1:0]       prod_sign_q;
  logic           [QELEMS-1:0]       prod_nan_q;
  logic           [QELEMS-1:0]       prod_inf_q;
  logic           [QELEMS-1:0]       prod_zero_q;
  logic           [QELEMS-1:0][15:0] prod_sig_q;
  logic           [QELEMS-1:0]       prod_live_q;
  elk_kv_fmt_e                       prod_fmt_q;
  elk_quant_tag_t                    prod_tag_q;

  always_comb begin
    for (int i = 0; i < QELEMS; i++) begin
      logic [15:0] x;
      logic        x_zero;
      logic        x_max;
      x = in_data_q[16*i+:16];
      x_zero = (x[14:7] == 8'd0);
      x_max = (x[14:7] == 8'hff);

      prod_sign[i] = x[15] ^ in_qmul_q[15];
      prod_nan[i]  = (x_max && x[6:0] != 7'd0) || mul_nan || (x_max && mul_zero) ||
                     (x_zero && mul_inf);
      prod_inf[i] = !prod_nan[i] && (x_max || mul_inf);
      prod_zero[i] = !prod_nan[i] && !prod_inf[i] && (x_zero || mul_zero);
      prod_sig[i] = {1'b1, x[6:0]} * mul_sig;
      prod_live[i] = QELEM_W'(i) < in_tag_q.elems;
    end
  end

  // ALIGNMENT
  // The shift, overflow and E4M3 exponent field are formed from the exponents beside the
  // multiplier, once for a product with its top bit set (high) and once without (low), so the
  // rounding stage only selects by that bit. The product is never normalized, because the
  // shift absorbs the one-bit difference.
  logic [QELEMS-1:0][SHIFT_W-1:0] shift_high;
  logic [QELEMS-1:0][SHIFT_W-1:0] shift_low;
  logic [QELEMS-1:0]              big_high;
  logic [QELEMS-1:0]              big_low;
  logic [QELEMS-1:0][        3:0] field_high;
  logic [QELEMS-1:0][        3:0] field_low;

  logic [QELEMS-1:0][SHIFT_W-1:0] shift_high_q;
  logic [QELEMS-1:0][SHIFT_W-1:0] shift_low_q;
  logic [QELEMS-1:0]              big_high_q;
  logic [QELEMS-1:0]              big_low_q;
  logic [QELEMS-1:0][        3:0] field_high_q;
  logic [QELEMS-1:0][        3:0] field_low_q;

  function automatic logic [SHIFT_W-1:0] clamp_shift(input logic signed [EXP_W-1:0] amount);
    if (amount < 10'sd0) return '0;
    if (amount > 10'sd31) return 5'd31;
    return amount[SHIFT_W-1:0];
  endfunction

  // The product is P * 2^(e - 14) with P of 16 bits. INT8 puts weight 1 at bit 8 of the shifted
  // product, E4M3 its leading one at bit 11 (normal) or weight 2^-9 there (subnormal).
  always_comb begin
    for (int i = 0; i < QELEMS; i++) begin
      logic signed [EXP_W-1:0] e;
      logic        [      7:0] x_exp;
      x_exp = in_data_q[16*i+7+:8];
      e = $signed(EXP_W'(x_exp) + EXP_W'(in_qmul_q[14:7]) - EXP_W'(254));

      if (in_fmt_q == KV_INT8) begin
        shift_high[i] = clamp_shift(10'sd6 - e);
        shift_low[i]  = shift_high[i];
        big_high[i]   = (e >= 10'sd7);
        big_low[i]    = big_high[i];
        field_high[i] = '0;
        field_low[i]  = '0;
      end else begin
        shift_high[i] = (e >= -10'sd7) ? 5'd4 : clamp_shift(-10'sd3 - e);
        shift_low[i]  = (e >= -10'sd6) ? 5'd3 : clamp_shift(-10'sd3 - e);
        big_high[i]   = (e >= 10'sd8);
        big_low[i]    = (e >= 10'sd9);
        field_high[i] = (e >= -10'sd7) ? 4'(e + 10'sd8) : 4'd0;
        field_low[i]  = (e >= -10'sd6) ? 4'(e + 10'sd7) : 4'd0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_q && !(flush_valid_i && flush_ctx_i == in_tag_q.ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      prod_sign_q <= prod_sign;
      prod_nan_q  <= prod_nan;
      prod_inf_q  <= prod_inf;
      prod_zero_q <= prod_zero;
      prod_sig_q  <= prod_sig;
      prod_live_q <= prod_live;
      shift_high_q <= shift_high;
      shift_low_q  <= shift_low;
      big_high_q   <= big_high;
      big_low_q    <= big_low;
      field_high_q <= field_high;
      field_low_q  <= field_low;
      prod_fmt_q  <= in_fmt_q;
      prod_tag_q  <= in_tag_q;
    end
  end

  // ROUNDING STAGE
  // Both formats round the same way. The kept bits land in bits 31:24 of the shifted product,
  // an integer for INT8 and {0000, hidden bit, 3 fraction bits} for E4M3, with bit 23 as the
  // guard bit.
  logic [QELEMS-1:0][7:0] result;
  logic [QELEMS-1:0]      sat;

  always_comb begin
    for (int i = 0; i < QELEMS; i++) begin
      logic               high;
      logic [SHIFT_W-1:0] amount;
      logic               too_big;
      logic [        3:0] field;
      logic [       31:0] shifted;
      logic [        7:0] kept;
      logic               round_up;
      logic [        8:0] int_mag;
      logic [        6:0] int_lim;
      logic [        7:0] code;

      // select by the top bit
      high     = prod_sig_q[i][15];
      amount   = high ? shift_high_q[i] : shift_low_q[i];
      too_big  = high ? big_high_q[i] : big_low_q[i];
      field    = high ? field_high_q[i] : field_low_q[i];

      // align and round
      shifted  = {prod_sig_q[i], 16'd0} >> amount;
      kept     = shifted[31:24];
      round_up = shifted[23] && ((|shifted[22:0]) || shifted[24]);

      // INT8
      int_mag  = {1'b0, kept} + 9'(round_up);
      int_lim  = (too_big || int_mag > 9'd127) ? 7'd127 : int_mag[6:0];

      // E4M3
      code     = {field, kept[2:0]} + 8'(round_up);

      // specials and saturation
      if (prod_fmt_q == KV_INT8) begin
        sat[i] = prod_nan_q[i] || prod_inf_q[i] ||
                 (!prod_zero_q[i] && (too_big || int_mag > 9'd127));
        if (prod_nan_q[i] || prod_zero_q[i]) begin
          result[i] = 8'h00;
        end else if (prod_inf_q[i]) begin
          result[i] = prod_sign_q[i] ? 8'h81 : 8'h7f;
        end else begin
          result[i] = prod_sign_q[i] ? 8'(-{1'b0, int_lim}) : {1'b0, int_lim};
        end
      end else begin
        sat[i] = prod_nan_q[i] || prod_inf_q[i] || (!prod_zero_q[i] && (too_big || code > 8'h7e));
        if (prod_nan_q[i]) begin
          result[i] = 8'h7f;
        end else if (prod_zero_q[i]) begin
          result[i] = {prod_sign_q[i], 7'd0};
        end else if (sat[i]) begin
          result[i] = {prod_sign_q[i], 7'h7e};
        end else begin
          result[i] = {prod_sign_q[i], code[6:0]};
        end
      end
    end
  end

  // OUTPUT STAGE
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= prod_valid_q && !(flush_valid_i && flush_ctx_i == prod_tag_q.ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      out_data_o <= result;
      out_sat_o  <= sat & prod_live_q;
      out_tag_o  <= prod_tag_q;
    end
  end

  // A flush in this cycle also removes the output, so the packer never pairs a group of a
  // flushed store.
  assign out_valid_o = out_valid_q && !(flush_valid_i && flush_ctx_i == out_tag_o.ctx);
  assign busy_o      = in_valid_q || prod_valid_q || out_valid_q;

  // ASSERTIONS
  `ELK_ASSERT(FormatKnown, in_valid_i |-> in_fmt_i inside {KV_FP8, KV_INT8})
  `ELK_ASSERT(ElementsInRange, in_valid_i |-> in_tag_i.elems != '0 && 32'(in_tag_i.elems) <= QELEMS)
  `ELK_ASSERT(
      FixedLatency,
      in_valid_i && !(flush_valid_i && flush_ctx_i == in_tag_i.ctx) ##1
                            !(flush_valid_i && flush_ctx_i == in_tag_q.ctx) ##1
                            !(flush_valid_i && flush_ctx_i == prod_tag_q.ctx) ##1
                            !(flush_valid_i && flush_ctx_i == out_tag_o.ctx) |-> out_valid_o)
  `ELK_ASSERT(NoOutputWithoutInput, out_valid_o |-> $past(in_valid_i, 3))
  `ELK_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  // Bytes past vl may come from elements that were never written, so only the rest is checked.
  `ELK_ASSERT(OutKnown, out_valid_o |-> !$isunknown({out_sat_o, out_tag_o}))
  `ELK_COVER(CoverSaturate, out_valid_o && out_sat_o != '0)
  `ELK_COVER(CoverFlushInside, busy_o && flush_valid_i)

endmodule
