// Decoder and legality checks for the head word of a command queue.
module elk_decoder
  import elk_pkg::*;
  import elk_frontend_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,   // assertions only
    input  logic          [63:0] word_i,
    input  elk_ctx_cfg_t         cfg_i,
    output elk_op_e              op_o,
    output elk_queue_e           queue_o,
    output logic                 is_mac_o,
    output elk_trap_e            trap_o,
    output elk_areg_grp_t        src_a_o,
    output elk_areg_grp_t        src_b_o,
    output elk_areg_grp_t        src_c_o,
    output elk_areg_grp_t        dst_o,
    output elk_cfg_snap_t        snap_o
);

  `include "elk_assert.svh"

  localparam int unsigned GROUP_BYTES_W = $clog2(MAX_GROUP_REGS * REG_BYTES) + 1;
  localparam int unsigned TOKENS_W = 4;  // at most 8 tokens in a group
  localparam int unsigned GROUP_OFF_W = $clog2(GROUP_BYTES);

  // FIELDS
  elk_op_e                op;
  logic      [AREG_W-1:0] vd;
  logic      [AREG_W-1:0] vs1;
  logic      [AREG_W-1:0] vs2;
  logic      [AREG_W-1:0] vs3;
  logic      [       2:0] nreg;
  logic      [       7:0] nt;
  logic      [       6:0] scale_off;
  logic      [       3:0] prob_off;
  logic                   mask_on;
  logic      [       7:0] mask_off;
  logic      [       1:0] es;
  logic      [RING_W-1:0] ring_sel;
  elk_ring_t              ring;

  assign op        = word_op(word_i);
  assign vd        = word_vd(word_i);
  assign vs1       = word_vs1(word_i);
  assign vs2       = word_vs2(word_i);
  assign vs3       = word_vs3(word_i);
  assign nreg      = word_nreg(word_i);
  assign nt        = word_i[23:16];
  assign scale_off = word_i[6:0];
  assign prob_off  = word_i[11:8];
  assign mask_on   = word_i[16];
  assign mask_off  = word_i[15:8];
  assign es        = word_i[33:32];
  assign ring_sel  = word_i[35:34];
  assign ring      = cfg_i.rings[ring_sel];

  // TOKEN CAPACITY
  logic [GROUP_BYTES_W-1:0] group_bytes;
  logic                     is_bf16;
  logic                     tokens_whole;
  logic [     TOKENS_W-1:0] tokens;

  assign group_bytes  = GROUP_BYTES_W'(nreg) * GROUP_BYTES_W'(REG_BYTES);
  assign is_bf16      = (cfg_i.fmt == KV_BF16);
  assign tokens_whole = is_bf16 ? (group_bytes[7:0] == '0) : (group_bytes[6:0] == '0);
  assign tokens       = is_bf16 ? TOKENS_W'(group_bytes >> 8) : TOKENS_W'(group_bytes >> 7);

  // OPERAND LIMITS
  logic                       nt_bad;
  logic                       snt_bad;
  logic                       alu_vl_bad;
  logic                       bf16_vl_bad;
  logic                       head_off_bad;
  logic                       query_slice_bad;
  logic                       acc_slice_bad;
  logic                       scale_off_bad;
  logic                       prob_off_bad;
  logic                       mask_bad;
  logic [SCATTER_BYTES_W-1:0] scatter_bytes;
  logic                       scatter_bad;
  logic                       qscatter_bad;
  logic [                1:0] ring_es;
  logic                       ring_bad;

  assign nt_bad = !tokens_whole || (nt == '0) || (nt > 8'(tokens));
  assign snt_bad = (nt == '0) || (9'(nt) > 9'(REG_BYTES / 2));
  assign alu_vl_bad = (cfg_i.vl == '0) || (cfg_i.vl > VL_W'(group_bytes >> 2));
  assign bf16_vl_bad = (cfg_i.vl == '0) || (cfg_i.vl > VL_W'(group_bytes >> 1));

  // Only the bits below the element-group size matter, and the head number is 4 bits wide.
  logic [GROUP_OFF_W-1:0] head_off;

  assign head_off     = GROUP_OFF_W'((GROUP_OFF_W + 4)'(word_i[30:27]) << cfg_i.geom.head_shift);
  assign head_off_bad = head_off != '0;
  assign query_slice_bad = (7'(word_i[4:0]) + 7'(nreg)) > 7'(QUERY_BYTES / REG_BYTES);
  assign acc_slice_bad = (8'(word_i[5:0]) + 8'(nreg)) > 8'(ACC_BYTES / REG_BYTES);
  assign scale_off_bad   = (cfg_i.fmt == KV_INT8)
                        && ((9'(scale_off) + 9'(tokens)) > 9'(REG_BYTES / 2));
  assign prob_off_bad = (6'(prob_off) + 6'(tokens)) > 6'(REG_BYTES / 16);
  assign mask_bad = mask_on && ((9'(mask_off) + 9'(tokens)) > 9'(REG_BYTES));

  // A QSCATTER writes one byte for each element, so its ring is checked as with es = 0.
  assign ring_es = (op == OP_QSCATTER) ? 2'd0 : es;
  assign scatter_bytes = SCATTER_BYTES_W'(cfg_i.vl) << ring_es;
  assign scatter_bad     = (es == 2'd3) || (cfg_i.vl == '0)
                        || (scatter_bytes > SCATTER_BYTES_W'(REG_BYTES));
  assign qscatter_bad    = (es == 2'd0) || (es == 2'd3) || (cfg_i.vl == '0)
                        || (cfg_i.vl > VL_W'(REG_BYTES / 2));
  assign ring_bad        = (ring.base[5:0] != '0) || (ring.size[5:0] != '0) || (ring.size == '0)
                        || (ring.size < RING_SIZE_W'(scatter_bytes)) || (ring.wptr >= ring.size)
                        || ((ring.wptr[1:0] & ~(2'b11 << ring_es)) != '0);

  // OPERAND FIELDS BY OPCODE
  logic known;
  logic limit_bad;
  logic vd_grp, vd_one, vd_half, vs1_grp, vs1_one, vs2_grp, vs2_one, vs3_one;
  logic mac;
  logic ring_check;

  always_comb begin
    known      = 1'b1;
    limit_bad  = 1'b0;
    vd_grp     = 1'b0;
    vd_one     = 1'b0;
    vd_half    = 1'b0;
    vs1_grp    = 1'b0;
    vs1_one    = 1'b0;
    vs2_grp    = 1'b0;
    vs2_one    = 1'b0;
    vs3_one    = 1'b0;
    mac        = 1'b0;
    ring_check = 1'b0;
    case (op)
      OP_CFG_VL: limit_bad = (word_i[17:16] == 2'd3);
      OP_CFG_SEQ, OP_CFG_RBASE, OP_CFG_RSIZE, OP_CFG_QOS, OP_FENCE, OP_CLAIM: ;
      OP_ACCCLR: mac = 1'b1;
      OP_CFG_GEOM: limit_bad = (word_i[4:0] < 5'd12) || (word_i[4:0] > 5'd24);
      OP_GATHER: begin
        vd_grp    = 1'b1;
        limit_bad = nt_bad || head_off_bad;
      end
      OP_SGATHER: begin
        vd_one    = 1'b1;
        limit_bad = snt_bad;
      end
      OP_LOAD: vd_grp = 1'b1;
      OP_SCATTER: begin
        vs1_one    = 1'b1;
        limit_bad  = scatter_bad;
        ring_check = 1'b1;
      end
      OP_QSCATTER: begin
        vs1_one    = 1'b1;
        limit_bad  = qscatter_bad;
        ring_check = 1'b1;
      end
      OP_QLOAD: begin
        vs1_grp   = 1'b1;
        mac       = 1'b1;
        limit_bad = query_slice_bad;
      end
      OP_QK: begin
        vd_one    = 1'b1;
        vs1_grp   = 1'b1;
        vs2_one   = mask_on;
        vs3_one   = (cfg_i.fmt == KV_INT8);
        mac       = 1'b1;
        limit_bad = !tokens_whole || (cfg_i.fmt != cfg_i.query_fmt) || scale_off_bad || mask_bad;
      end
      OP_PV: begin
        vs1_grp   = 1'b1;
        vs2_one   = 1'b1;
        vs3_one   = (cfg_i.fmt == KV_INT8);
        mac       = 1'b1;
        limit_bad = !tokens_whole || (cfg_i.fmt != cfg_i.acc_fmt) || scale_off_bad || prob_off_bad;
      end
      OP_RESCALE: begin
        vs2_one = 1'b1;
        mac     = 1'b1;
      end
      OP_ACCRD: begin
        vd_grp    = 1'b1;
        mac       = 1'b1;
        limit_bad = acc_slice_bad;
      end
      OP_VADD, OP_VMUL, OP_VMAX: begin
        vd_grp    = 1'b1;
        vs1_grp   = 1'b1;
        vs2_grp   = 1'b1;
        limit_bad = alu_vl_bad;
      end
      OP_VADDR, OP_VMULR, OP_VMAXR, OP_EXP2: begin
        vd_grp    = 1'b1;
        vs1_grp   = 1'b1;
        vs2_one   = 1'b1;
        limit_bad = alu_vl_bad;
      end
      OP_EXP2B: begin
        vd_half   = 1'b1;
        vs1_grp   = 1'b1;
        vs2_one   = 1'b1;
        limit_bad = alu_vl_bad;
      end
      OP_VADDI, OP_VMULI, OP_VMAXI, OP_RECIP, OP_CEIL, OP_VMOV, OP_CVTFB, OP_CVTBF: begin
        vd_grp    = 1'b1;
        vs1_grp   = 1'b1;
        limit_bad = alu_vl_bad;
      end
      OP_RMAX, OP_RSUM: begin
        vd_one    = 1'b1;
        vs1_grp   = 1'b1;
        limit_bad = alu_vl_bad;
      end
      OP_RSUMB: begin
        vd_one    = 1'b1;
        vs1_grp   = 1'b1;
        limit_bad = bf16_vl_bad;
      end
      default: known = 1'b0;
    endcase
  end

  // REGISTER GROUPS
  logic group_bad;

  function automatic logic past_v31(input logic [AREG_W-1:0] base, input logic [2:0] n);
    return (6'(base) + 6'(n)) > 6'(NUM_AREGS);
  endfunction

  logic       vd_past;
  logic       vs1_past;
  logic       vs2_past;
  logic [2:0] half_n;  // BF16 result of an FP32 source group

  assign half_n    = (nreg + 3'd1) >> 1;
  assign vd_past   = (vd_grp && past_v31(vd, nreg)) || (vd_half && past_v31(vd, half_n));
  assign vs1_past  = vs1_grp && past_v31(vs1, nreg);
  assign vs2_past  = vs2_grp && past_v31(vs2, nreg);
  assign group_bad = vd_past || vs1_past || vs2_past;

  // RESULT
  logic illegal;

  assign illegal  = !known || limit_bad || group_bad;
  assign op_o     = op;
  assign trap_o   = illegal ? TRAP_ILLEGAL : (ring_check && ring_bad) ? TRAP_RING : TRAP_NONE;
  assign queue_o  = (trap_o != TRAP_NONE) ? Q_NONE : op_queue(op);
  assign is_mac_o = mac && (trap_o == TRAP_NONE);

  always_comb begin
    src_a_o = '0;
    src_b_o = '0;
    src_c_o = '0;
    dst_o   = '0;
    if (trap_o == TRAP_NONE) begin
      if (vs1_grp || vs1_one) src_a_o = '{valid: 1'b1, base: vs1, n: vs1_grp ? nreg : 3'd1};
      if (vs2_grp || vs2_one) src_b_o = '{valid: 1'b1, base: vs2, n: vs2_grp ? nreg : 3'd1};
      if (vs3_one) src_c_o = '{valid: 1'b1, base: vs3, n: 3'd1};
      if (vd_grp) dst_o = '{valid: 1'b1, base: vd, n: nreg};
      if (vd_one) dst_o = '{valid: 1'b1, base: vd, n: 3'd1};
      if (vd_half) dst_o = '{valid: 1'b1, base: vd, n: half_n};
    end
  end

  assign snap_o = '{
          vl: cfg_i.vl,
          fmt: cfg_i.fmt,
          seq: cfg_i.seq,
          geom: cfg_i.geom,
          qos_class: cfg_i.qos_class,
          ring: ring
      };

  // ASSERTIONS
  `ELK_ASSERT(a_word_known, valid_i |-> !$isunknown(word_i))
  `ELK_ASSERT(a_queue_matches, valid_i && trap_o == TRAP_NONE |-> queue_o == op_queue(op))
  `ELK_ASSERT(a_dst_in_range, valid_i && dst_o.valid |-> 6'(dst_o.base) + 6'(dst_o.n) <= 6'd32)
  `ELK_ASSERT(a_mac_arith, valid_i && is_mac_o |-> queue_o == Q_ARITH)
  `ELK_ASSERT(a_qk_mask_src,
              valid_i && op == OP_QK && trap_o == TRAP_NONE |-> src_b_o.valid == mask_on)
  `ELK_COVER(c_illegal, valid_i && trap_o == TRAP_ILLEGAL)
  `ELK_COVER(c_head_off_bad, valid_i && op == OP_GATHER && head_off_bad)
  `ELK_COVER(c_mask_bad, valid_i && op == OP_QK && mask_bad)
  `ELK_COVER(c_ring, valid_i && trap_o == TRAP_RING)

endmodule
