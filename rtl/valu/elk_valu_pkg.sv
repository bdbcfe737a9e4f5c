// Vector ALU types for decoded instructions and beat control.
package elk_valu_pkg;

  import elk_pkg::*;

  // SIZES
  localparam int unsigned LANES = GROUP_W / 32;  // FP32 elements of one element group
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned TAIL1_BEATS = (2 * QHEADS + LANES - 1) / LANES;
  localparam int unsigned TAIL2_BEATS = (QHEADS + LANES - 1) / LANES;
  localparam int unsigned NUM_CHAINS = 4 * QHEADS;  // four partial sums of every row
  localparam int unsigned CHAIN_W = $clog2(NUM_CHAINS);
  localparam int unsigned MAX_GROUPS = MAX_GROUP_REGS * GROUPS_PER_REG;
  localparam int unsigned GIDX_W = $clog2(2 * MAX_GROUPS + 1);  // beat or group index or count
  localparam int unsigned SLOT_W = $clog2(ALU_SLOT_DEPTH) + 1;  // slot pointer with wrap bit
  localparam int unsigned ENTRY_W = CTX_W + SLOT_W - 1;  // slot entry of any context
  localparam int unsigned NUM_ENTRIES = NUM_CTX * ALU_SLOT_DEPTH;
  // The pick is four cycles ahead of the issue register, or five for a slow beat, so the
  // queue covers the 17 beats between a pick and the queue plus the queue head.
  localparam int unsigned OUT_DEPTH = 19;
  localparam int unsigned OCNT_W = $clog2(OUT_DEPTH + 1);

  // Stages from the issue register to the last lane register, by entry point.
  localparam int unsigned LAT_M = 11;
  localparam int unsigned LAT_A = 8;
  localparam int unsigned LAT_X = 5;
  localparam int unsigned LAT_W = 4;

  // Partial sums written by a reduction beat are readable by a beat picked three cycles later.
  localparam int unsigned CHAIN_GAP = 3;

  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;

  // OPERATION CLASSES
  typedef enum logic [2:0] {
    K_VV,     // two vector sources
    K_ROW,    // vector and row operand
    K_IMM,    // vector and immediate
    K_EXP2,   // vector times immediate plus row, then exp2
    K_UNARY,
    K_CVTFB,
    K_CVTBF,
    K_RED     // row reduction
  } valu_kind_e;

  typedef enum logic [1:0] {
    ENTRY_M,
    ENTRY_A,
    ENTRY_X
  } valu_entry_e;

  typedef enum logic [1:0] {
    AFN_PASS,
    AFN_ADD,
    AFN_MAX
  } valu_afn_e;

  typedef enum logic [2:0] {
    XFN_PASS,
    XFN_EXP2,
    XFN_RECIP,
    XFN_CEIL,
    XFN_MOV,
    XFN_CVTFB,
    XFN_CVTBF
  } valu_xfn_e;

  typedef enum logic [1:0] {
    P_DATA,
    P_TAIL1,  // S0 + S1 and S2 + S3 of every row
    P_TAIL2   // the final sums, written as the result
  } valu_phase_e;

  // DECODED INSTRUCTION
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    logic [EPOCH_W-1:0]                    epoch;
    valu_kind_e                            kind;
    valu_entry_e                           entry;
    valu_afn_e                             afn;
    valu_xfn_e                             xfn;
    logic                                  pack;     // two beats per BF16 destination group
    logic                                  half_in;  // a beat reads half a group of BF16
    logic                                  to_bf16;  // result rounded to BF16 at the output
    logic [VL_W-1:0]                       vl;
    logic [GIDX_W-1:0]                     ndata;    // data beats
    logic [GIDX_W-1:0]                     ngroups;  // groups of the destination
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [31:0]                           imm;
  } valu_instr_t;

  // Position of a slot inside its instruction
  typedef struct packed {
    valu_phase_e       phase;
    logic [GIDX_W-1:0] cnt;
  } valu_prog_t;

  // Register-file reads of one beat
  typedef struct packed {
    logic          a_need;
    elk_vrf_addr_t a_addr;
    logic          b_need;
    elk_vrf_addr_t b_addr;
  } valu_reads_t;

  // Reads of the beat that follows a slot's current beat
  typedef struct packed {
    logic        valid;
    logic        vv;     // two different groups of two vector sources
    valu_reads_t reads;
  } valu_follow_t;

  // BEAT CONTROL
  typedef struct packed {
    logic                                  valid;
    logic                                  dead;
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    logic [EPOCH_W-1:0]                    epoch;
    valu_entry_e                           entry;
    valu_afn_e                             afn;
    valu_xfn_e                             xfn;
    logic                                  push;       // writes one destination group
    logic                                  pack_lo;    // low half of a BF16 group
    logic                                  pack_hi;    // high half, joined with the held half
    logic                                  to_bf16;
    logic                                  last;       // completes the instruction
    logic [PREG_W-1:0]                     preg;
    logic [GRP_W-1:0]                      group;
    logic [GIDX_W-1:0]                     zero_from;  // zero groups after the last beat
    logic [GIDX_W-1:0]                     zero_to;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [LANES-1:0]                      mask;       // elements below vl
    logic [LANES-1:0]                      wb;         // lane result goes to a partial sum
    logic [LANES-1:0][CHAIN_W-1:0]         wb_chain;
  } valu_ctl_t;

  // Issue-stage operands of one lane. Partial sums are selected in the stage after issue.
  typedef struct packed {
    logic [31:0]        x;
    logic [31:0]        y;
    logic [31:0]        z;
    logic               x_acc;
    logic               x_init;
    logic [CHAIN_W-1:0] x_chain;
    logic               y_acc;
    logic               y_init;
    logic [CHAIN_W-1:0] y_chain;
  } valu_opnd_t;

  // Special results of the function unit
  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_NAN,
    SPECIAL_INF,
    SPECIAL_ZERO
  } valu_special_e;

  function automatic logic [LAT_W-1:0] entry_latency(input valu_entry_e entry);
    unique case (entry)
      ENTRY_M: return LAT_W'(LAT_M);
      ENTRY_A: return LAT_W'(LAT_A);
      default: return LAT_W'(LAT_X);
    endcase
  endfunction

  // Subnormal FP32 inputs are read as zero of the same sign.
  function automatic logic [31:0] fp32_ftz(input logic [31:0] value);
    return (value[30:23] == 8'd0) ? {value[31], 31'd0} : value;
  endfunction

  function automatic logic fp32_is_nan(input logic [30:0] value);
    return value[30:23] == 8'hff && value[22:0] != '0;
  endfunction

  // Nearest even, subnormals to zero, canonical NaN.
  function automatic logic [15:0] fp32_to_bf16(input logic [31:0] value);
    logic round_up;
    round_up = value[15] && (value[14:0] != '0 || value[16]);
    if (fp32_is_nan(value[30:0])) begin
      return BF16_QNAN;
    end else if (value[30:23] == 8'd0) begin
      return {value[31], 15'd0};
    end
    return value[31:16] + 16'(round_up);
  endfunction

  function automatic logic [31:0] bf16_to_fp32(input logic [15:0] value);
    if (value[14:7] == 8'hff && value[6:0] != '0) begin
      return FP32_QNAN;
    end else if (value[14:7] == 8'd0) begin
      return {value[15], 31'd0};
    end
    return {value, 16'd0};
  endfunction

  // BEAT SEQUENCE
  // Data beats, then for a reduction the two combining steps. Each function reads only the
  // fields of the instruction it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic beat_last(input valu_instr_t instr, input valu_prog_t prog);
    unique case (prog.phase)
      P_DATA:  return instr.kind != K_RED && prog.cnt + GIDX_W'(1) == instr.ndata;
      P_TAIL1: return 1'b0;
      default: return prog.cnt == GIDX_W'(TAIL2_BEATS - 1);
    endcase
  endfunction

  function automatic valu_prog_t beat_next(input valu_instr_t instr, input valu_prog_t prog);
    valu_prog_t next;
    next.phase = prog.phase;
    next.cnt   = prog.cnt + GIDX_W'(1);
    unique case (prog.phase)
      P_DATA: begin
        if (prog.cnt + GIDX_W'(1) == instr.ndata) begin
          next = '{phase: P_TAIL1, cnt: '0};
        end
      end
      P_TAIL1: begin
        if (prog.cnt == GIDX_W'(TAIL1_BEATS - 1)) begin
          next = '{phase: P_TAIL2, cnt: '0};
        end
      end
      default: ;
    endcase
    return next;
  endfunction

  // Stream A reads vs1 in group order, and stream B reads vs2 in step with it or the row
  // group that the beat's elements use.
  function automatic valu_reads_t beat_reads(input valu_instr_t instr, input valu_prog_t prog);
    valu_reads_t                         reads;
    logic        [           GIDX_W-1:0] a_index;
    logic        [GIDX_W+LANE_SHIFT-1:0] row_elem;
    reads    = '0;
    a_index  = instr.half_in ? prog.cnt >> 1 : prog.cnt;
    row_elem = ({{LANE_SHIFT{1'b0}}, prog.cnt} << LANE_SHIFT) & (GIDX_W + LANE_SHIFT)'(QHEADS - 1);
    if (prog.phase == P_DATA) begin
      reads.a_need = 1'b1;
      reads.a_addr = '{preg: instr.psrc_a[2'(a_index>>2)], group: a_index[GRP_W-1:0]};
      unique case (instr.kind)
        K_VV: begin
          reads.b_need = 1'b1;
          reads.b_addr = '{preg: instr.psrc_b[2'(prog.cnt>>2)], group: prog.cnt[GRP_W-1:0]};
        end
        K_ROW, K_EXP2: begin
          reads.b_need = 1'b1;
          reads.b_addr = '{preg: instr.psrc_b[0], group: GRP_W'(row_elem >> LANE_SHIFT)};
        end
        default: ;
      endcase
    end
    return reads;
  endfunction

  function automatic valu_follow_t beat_follow(input logic valid, input valu_instr_t instr,
                                               input valu_prog_t prog);
    valu_follow_t follow;
    follow.valid = valid;
    follow.reads = beat_reads(instr, prog);
    follow.vv    = instr.kind == K_VV && prog.phase == P_DATA
        && follow.reads.a_addr != follow.reads.b_addr;
    return follow;
  endfunction

  function automatic valu_entry_e beat_entry(input valu_instr_t instr, input valu_prog_t prog);
    return (prog.phase == P_DATA) ? instr.entry : ENTRY_A;
  endfunction

  function automatic logic beat_push(input valu_instr_t instr, input valu_prog_t prog);
    unique case (prog.phase)
      P_DATA: begin
        if (instr.kind == K_RED) begin
          return 1'b0;
        end else if (instr.pack) begin
          return prog.cnt[0] || prog.cnt + GIDX_W'(1) == instr.ndata;
        end
        return 1'b1;
      end
      P_TAIL1: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // A beat writes partial sums that a later beat of its reduction reads: data beats, whose
  // sums come back after 32 / LANES beats, and the first combining step.
  function automatic logic beat_writes_sums(input valu_instr_t instr, input valu_prog_t prog);
    return instr.kind == K_RED && prog.phase != P_TAIL2;
  endfunction

  // Whether a beat must wait for the sums of the same reduction's beat picked distance
  // cycles before it.
  function automatic logic chain_hazard(input valu_phase_e phase, input valu_phase_e older,
                                        input int unsigned distance);
    int unsigned offset;
    offset = (distance * LANES) % NUM_CHAINS;
    unique case (phase)
      P_DATA:  return older == P_DATA && (offset < LANES || offset > NUM_CHAINS - LANES);
      P_TAIL1: return older == P_DATA;
      default: return 1'b1;
    endcase
  endfunction

  // PARTIAL SUMS A LANE READS
  // These follow the operand rules of elk_valu_beat, so that the row reduction selects each
  // lane's operands from the few partial sums that lane can ever read.
  function automatic logic lane_reads_x(input int unsigned lane, input int unsigned chain);
    int unsigned slot;
    for (int unsigned beat = 0; beat < TAIL1_BEATS; beat++) begin
      slot = beat * LANES + lane;
      if (slot < 2 * QHEADS && chain == (slot / QHEADS) * 2 * QHEADS + slot % QHEADS) begin
        return 1'b1;
      end
    end
    for (int unsigned beat = 0; beat < TAIL2_BEATS; beat++) begin
      slot = beat * LANES + lane;
      if (slot < QHEADS && chain == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic lane_reads_y(input int unsigned lane, input int unsigned chain);
    int unsigned slot;
    if (chain % LANES == lane) begin
      return 1'b1;
    end
    for (int unsigned beat = 0; beat < TAIL1_BEATS; beat++) begin
      slot = beat * LANES + lane;
      if (slot < 2 * QHEADS && chain == (slot / QHEADS) * 2 * QHEADS + QHEADS + slot % QHEADS) begin
        return 1'b1;
      end
    end
    for (int unsigned beat = 0; beat < TAIL2_BEATS; beat++) begin
      slot = beat * LANES + lane;
      if (slot < QHEADS && chain == 3 * QHEADS + slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
