// Block-aligned sum of one head's products, rounded once to FP32.
module elk_mac_reduce
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input  logic                                       clk_i,
    input  logic [NUM_LANES-1:0][LANE_ELEMS-1:0][31:0] rec_i,
    input  logic [NUM_LANES-1:0][       X_W-1:0]       xmax_i,
    input  logic [NUM_LANES-1:0]                       nz_i,
    input  logic [NUM_LANES-1:0]                       spec_i,
    output logic [         31:0]                       sum_o
);

  `include "elk_assert.svh"

  localparam int unsigned N0 = NUM_LANES * LANE_ELEMS;
  localparam int unsigned N1 = (N0 + 3) / 4;
  localparam int unsigned N2 = (N1 + 3) / 4;
  localparam int unsigned N3 = (N2 + 3) / 4;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned ALIGN_W = 30;  // aligned product, truncated

  // STAGE 1, LARGEST EXPONENT
  logic [ N0-1:0][31:0] rec_q;
  logic [X_W-1:0]       xbig_d;
  logic [X_W-1:0]       xbig_q;
  logic                 nz_q;
  logic                 spec_q;

  // Taken as a tree, because a chain over sixteen lanes takes more than the period.
  logic [2*NUM_LANES-1:1][X_W-1:0] xtree;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      xtree[NUM_LANES+l] = nz_i[l] ? xmax_i[l] : {1'b1, {(X_W - 1) {1'b0}}};
    end
    for (int i = NUM_LANES - 1; i >= 1; i--) begin
      xtree[i] = ($signed(xtree[2*i+1]) > $signed(xtree[2*i])) ? xtree[2*i+1] : xtree[2*i];
    end
    xbig_d = xtree[1];
  end

  always_ff @(posedge clk_i) begin
    rec_q  <= rec_i;
    xbig_q <= xbig_d;
    nz_q   <= |nz_i;
    spec_q <= |spec_i;
  end

  // STAGE 2, ALIGN AND TRUNCATE
  logic signed [ N0-1:0][31:0] term_q;
  logic        [X_W-1:0]       xbig2_q;
  logic                        nz2_q;
  logic                        spec2_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N0; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // special operands were gathered per lane
      qk_rec_t                   rec;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [      X_W:0] shift;
      logic        [ALIGN_W-1:0] mag;
      rec   = qk_rec_t'(rec_q[i][$bits(qk_rec_t)-1:0]);
      shift = $signed({xbig_q[X_W-1], xbig_q}) - $signed({rec.x[X_W-1], rec.x});
      mag   = (shift >= (X_W + 1)'(ALIGN_W)) ? '0 : ({rec.m, 14'd0} >> shift);
      if (!rec.nz) begin
        term_q[i] <= '0;
      end else begin
        term_q[i] <= rec.sign ? -$signed({2'b00, mag}) : $signed({2'b00, mag});
      end
    end
    xbig2_q <= xbig_q;
    nz2_q   <= nz_q;
    spec2_q <= spec_q;
  end

  // STAGES 3 TO 5, INTEGER ADDER TREE
  logic signed [N1-1:0][SUM_W-1:0] sum1_q;
  logic signed [N2-1:0][SUM_W-1:0] sum2_q;
  logic signed [N3-1:0][SUM_W-1:0] sum3_q;
  logic        [   2:0][  X_W-1:0] xbig_pipe_q;
  logic        [   2:0]            nz_pipe_q;
  logic        [   2:0]            spec_pipe_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N1; i++) begin
      logic signed [SUM_W-1:0] acc;
      acc = '0;
      for (int j = 0; j < 4; j++) begin
        if (i * 4 + j < N0) begin
          acc = acc + SUM_W'($signed(term_q[i*4+j]));
        end
      end
      sum1_q[i] <= acc;
    end
    for (int i = 0; i < N2; i++) begin
      logic signed [SUM_W-1:0] acc;
      acc = '0;
      for (int j = 0; j < 4; j++) begin
        if (i * 4 + j < N1) begin
          acc = acc + sum1_q[i*4+j];
        end
      end
      sum2_q[i] <= acc;
    end
    for (int i = 0; i < N3; i++) begin
      logic signed [SUM_W-1:0] acc;
      acc = '0;
      for (int j = 0; j < 4; j++) begin
        if (i * 4 + j < N2) begin
          acc = acc + sum2_q[i*4+j];
        end
      end
      sum3_q[i] <= acc;
    end
    xbig_pipe_q <= {xbig_pipe_q[1:0], xbig2_q};
    nz_pipe_q   <= {nz_pipe_q[1:0], nz2_q};
    spec_pipe_q <= {spec_pipe_q[1:0], spec2_q};
  end

  // STAGE 6, NORMALIZE
  logic        [SUM_W-1:0] norm_q;
  logic signed [     11:0] exp_q;
  logic                    sign_q;
  logic                    zero_q;
  logic                    nan_q;

  always_ff @(posedge clk_i) begin
    logic signed [SUM_W-1:0] total;
    logic        [SUM_W-1:0] mag;
    int unsigned             lead;
    total = sum3_q[0];
    mag   = total[SUM_W-1] ? SUM_W'(-total) : SUM_W'(total);
    lead  = 0;
    for (int i = 0; i < SUM_W; i++) begin
      if (mag[i]) begin
        lead = i;
      end
    end
    norm_q <= mag << (SUM_W - 1 - lead);
    exp_q  <= 12'(lead) + 12'($signed(xbig_pipe_q[2])) + 12'sd113;
    sign_q <= total[SUM_W-1];
    zero_q <= !nz_pipe_q[2] || total == '0;
    nan_q  <= spec_pipe_q[2];
  end

  // STAGE 7, ROUND
  always_ff @(posedge clk_i) begin
    if (nan_q) begin
      sum_o <= FP32_QNAN;
    end else if (zero_q) begin
      sum_o <= 32'd0;
    end else begin
      sum_o <= fp32_pack(sign_q, exp_q, norm_q[SUM_W-1-:24], norm_q[SUM_W-25], |norm_q[SUM_W-26:0]);
    end
  end

  `ELK_ASSERT_INIT(TreeDepth, N3 == 1)
  `ELK_ASSERT_INIT(LaneTree, (NUM_LANES & (NUM_LANES - 1)) == 0)

endmodule
