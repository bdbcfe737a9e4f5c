// Front-end types: per-context configuration state and its update rules.
package elk_frontend_pkg;

  import elk_pkg::*;

  localparam int unsigned RING_W = 2;
  localparam int unsigned EFFECT_DEPTH = 8;  // pending configuration effects per context
  localparam int unsigned EFFECT_W = 58;  // word bits 57:0
  localparam int unsigned SCATTER_BYTES_W = 18;  // vl << es before the legality check
  localparam int unsigned QUERY_BYTES = 2 * HEAD_DIM * QHEADS;
  localparam int unsigned ACC_BYTES = 4 * HEAD_DIM * QHEADS;

  // Counter slots, 8 bytes each from APB_CNT_CYCLES. Slots of contexts that the build does not
  // have, and the last two, hold no counter.
  localparam int unsigned COUNTER_SLOTS = 32;
  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_RBEATS = 1;
  localparam int unsigned CNT_RBUSY = 2;
  localparam int unsigned CNT_MACS = 3;
  localparam int unsigned CNT_VRF_RD = 4;
  localparam int unsigned CNT_WALKS = 5;
  localparam int unsigned CNT_XL_STALL = 6;
  localparam int unsigned CNT_TAGS_USED = 7;
  localparam int unsigned CNT_COMMITS = 8;  // + context
  localparam int unsigned CNT_MAC_BUSY = 12;
  localparam int unsigned CNT_ALU_BUSY = 13;
  localparam int unsigned CNT_MAC_WAIT = 14;
  localparam int unsigned CNT_ALU_WAIT = 15;
  localparam int unsigned CNT_CLASS = 16;  // + class
  localparam int unsigned CNT_STALL_ROB = 24;
  localparam int unsigned CNT_STALL_PREG = 25;
  localparam int unsigned CNT_STALL_IQ = 26;
  localparam int unsigned CNT_KV_CONFLICT = 27;
  localparam int unsigned CNT_QSAT = 28;
  localparam int unsigned CNT_COPIES = 29;

  function automatic logic counter_mapped(input int unsigned slot);
    if (slot >= CNT_COMMITS && slot < CNT_COMMITS + 4) return slot < CNT_COMMITS + NUM_CTX;
    return slot <= CNT_COPIES;
  endfunction

  // Speculative or committed configuration of one context.
  typedef struct packed {
    logic [VL_W-1:0]           vl;
    elk_kv_fmt_e               fmt;
    elk_seq_cfg_t              seq;
    elk_geom_t                 geom;
    logic [CLASS_W-1:0]        qos_class;
    elk_ring_t [NUM_RINGS-1:0] rings;
    elk_kv_fmt_e               query_fmt;
    elk_kv_fmt_e               acc_fmt;
  } elk_ctx_cfg_t;

  typedef enum logic [1:0] {
    APB_IDLE  = 2'd0,
    APB_DONE  = 2'd1,  // local register, PREADY this cycle
    APB_QREQ  = 2'd2,  // scheduler request on the register bus
    APB_QDATA = 2'd3   // scheduler read data, PREADY this cycle
  } elk_apb_state_e;

  // Opcodes that leave an entry in the pending-effect queue until commit.
  function automatic logic op_has_effect(input elk_op_e op);
    case (op)
      OP_CFG_VL, OP_CFG_SEQ, OP_CFG_GEOM, OP_CFG_RBASE, OP_CFG_RSIZE, OP_CFG_QOS, OP_SCATTER:
      return 1'b1;
      OP_QSCATTER: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Queue an opcode goes to when it decodes without a trap.
  function automatic elk_queue_e op_queue(input elk_op_e op);
    case (op)
      OP_GATHER, OP_SGATHER, OP_LOAD: return Q_LOAD;
      OP_SCATTER, OP_QSCATTER, OP_FENCE, OP_CLAIM: return Q_STORE;
      OP_QLOAD, OP_QK, OP_PV, OP_RESCALE, OP_ACCRD, OP_ACCCLR: return Q_ARITH;
      OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR, OP_VADDI, OP_VMULI, OP_VMAXI:
      return Q_ARITH;
      OP_EXP2, OP_RECIP, OP_CEIL, OP_VMOV, OP_RMAX, OP_RSUM, OP_CVTFB, OP_CVTBF, OP_EXP2B, OP_RSUMB:
      return Q_ARITH;
      default: return Q_NONE;
    endcase
  endfunction

  // Opcodes that write a destination register group.
  function automatic logic op_has_dst(input elk_op_e op);
    case (op)
      OP_GATHER, OP_SGATHER, OP_LOAD, OP_QK, OP_ACCRD: return 1'b1;
      OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR, OP_VADDI, OP_VMULI, OP_VMAXI:
      return 1'b1;
      OP_EXP2, OP_RECIP, OP_CEIL, OP_VMOV, OP_RMAX, OP_RSUM, OP_CVTFB, OP_CVTBF, OP_EXP2B, OP_RSUMB:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // RING ADVANCE
  localparam int unsigned ADVANCE_W = RING_SIZE_W + 1;

  // Ring write pointer after a store of the given bytes. The store has passed the ring
  // checks, so the pointer is below the size and the bytes do not exceed it. The wrapped
  // pointer is formed beside the plain sum through a carry-save row, and its sign picks
  // between them, so that the subtract does not wait for the add. One bit above the pointer
  // holds the sign because the pointer is below the size.
  function automatic logic [RING_SIZE_W-1:0] ring_advance(input logic [RING_SIZE_W-1:0] wptr,
                                                          input logic [RING_SIZE_W-1:0] size,
                                                          input logic [SCATTER_BYTES_W-1:0] bytes);
    logic [  ADVANCE_W-1:0] addend_a;
    logic [  ADVANCE_W-1:0] addend_b;
    logic [  ADVANCE_W-1:0] addend_c;
    logic [  ADVANCE_W-1:0] save_sum;
    logic [  ADVANCE_W-1:0] save_carry;
    logic [RING_SIZE_W-1:0] sum;
    logic [  ADVANCE_W-1:0] wrapped;
    addend_a = ADVANCE_W'(wptr);
    addend_b = ADVANCE_W'(bytes);
    addend_c = ~ADVANCE_W'(size);
    sum = RING_SIZE_W'(prefix_add(PREFIX_ADD_W'(addend_a), PREFIX_ADD_W'(addend_b), 1'b0));

    // wptr + bytes - size
    save_sum   = addend_a ^ addend_b ^ addend_c;
    save_carry = ((addend_a & addend_b) | (addend_a & addend_c) | (addend_b & addend_c)) << 1;
    wrapped    = ADVANCE_W'(prefix_add(PREFIX_ADD_W'(save_sum), PREFIX_ADD_W'(save_carry), 1'b1));

    return wrapped[ADVANCE_W-1] ? sum : wrapped[RING_SIZE_W-1:0];
  endfunction

  // Configuration after an instruction that decoded without a trap.
  function automatic elk_ctx_cfg_t cfg_apply(input elk_ctx_cfg_t cfg, input elk_op_e op,
                                             input logic [EFFECT_W-1:0] word);
    elk_ctx_cfg_t next;
    logic [RING_W-1:0] ring;
    logic [SCATTER_BYTES_W-1:0] bytes;
    logic [1:0] es;
    next  = cfg;
    es    = (op == OP_QSCATTER) ? 2'd0 : word[33:32];
    bytes = SCATTER_BYTES_W'(cfg.vl) << es;
    case (op)
      OP_CFG_VL: begin
        next.vl  = word[15:0];
        next.fmt = elk_kv_fmt_e'(word[17:16]);
      end
      OP_CFG_SEQ: begin
        next.seq.id      = word[57:50];
        next.seq.len     = word[49:34];
        next.seq.bt_base = word[33:0];
      end
      OP_CFG_GEOM: begin
        next.geom.page_shift = word[4:0];
        next.geom.head_shift = word[12:8];
        next.geom.k_off      = word[23:16];
        next.geom.v_off      = word[31:24];
      end
      OP_CFG_RBASE: begin
        ring = word[57:56];
        next.rings[ring].base = word[ADDR_W-1:0];
      end
      OP_CFG_RSIZE: begin
        ring = word[57:56];
        next.rings[ring].size = word[47:24];
        next.rings[ring].wptr = word[23:0];
      end
      OP_CFG_QOS: next.qos_class = word[CLASS_W-1:0];
      OP_SCATTER, OP_QSCATTER: begin
        ring = word[35:34];
        next.rings[ring].wptr = ring_advance(cfg.rings[ring].wptr, cfg.rings[ring].size, bytes);
      end
      OP_QLOAD: next.query_fmt = cfg.fmt;
      OP_ACCCLR: next.acc_fmt = cfg.fmt;
      default: ;
    endcase
    return next;
  endfunction

endpackage
