// Vector ALU types: decoded instructions and the beat control of the lane pipeline.
package elk_valu_pkg;

  import elk_pkg::*;

  // SIZES
  localparam int unsigned LANES = GROUP_W / 32;  // FP32 elements of one element group
  localparam int unsigned ROW_GROUPS = (QHEADS * 32 + GROUP_W - 1) / GROUP_W;
  localparam int unsigned TAIL1_BEATS = (2 * QHEADS + LANES - 1) / LANES;
  localparam int unsigned TAIL2_BEATS = (QHEADS + LANES - 1) / LANES;
  localparam int unsigned NUM_CHAINS = 4 * QHEADS;  // four partial sums of every row
  localparam int unsigned CHAIN_W = $clog2(NUM_CHAINS);
  localparam int unsigned MAX_GROUPS = MAX_GROUP_REGS * GROUPS_PER_REG;
  localparam int unsigned GIDX_W = $clog2(MAX_GROUPS + 1);  // group index or count
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH) + 1;
  // A read holds its slot from the grant until the beat that pops it, four cycles for the
  // first source when the second reads one cycle behind, so six slots keep one read a cycle.
  localparam int unsigned OPND_DEPTH = 6;
  localparam int unsigned OUT_DEPTH = 14;

  // Stages from the issue register to the last lane register, by entry point.
  localparam int unsigned LAT_M = 11;
  localparam int unsigned LAT_A = 8;
  localparam int unsigned LAT_X = 5;
  localparam int unsigned LAT_W = 4;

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

  typedef enum logic [2:0] {
    P_ROW,
    P_DATA,
    P_TAIL1,
    P_TAIL2,
    P_OUT,
    P_DONE
  } valu_phase_e;

  // DECODED INSTRUCTION
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    valu_kind_e                            kind;
    valu_entry_e                           entry;
    valu_afn_e                             afn;
    valu_xfn_e                             xfn;
    logic [VL_W-1:0]                       vl;
    logic [GIDX_W-1:0]                     ndata;      // groups holding elements below vl
    logic [GIDX_W-1:0]                     ngroups;    // groups of the destination
    logic [GIDX_W-1:0]                     nread_a;
    logic [GIDX_W-1:0]                     nread_b;
    logic [GIDX_W-1:0]                     out_start;  // first group written after the data
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [31:0]                           imm;
  } valu_instr_t;

  // BEAT CONTROL
  typedef struct packed {
    logic                          valid;
    logic                          dead;
    logic [CTX_W-1:0]              ctx;
    logic [ROB_W-1:0]              rob;
    valu_entry_e                   entry;
    valu_afn_e                     afn;
    valu_xfn_e                     xfn;
    logic                          push;      // writes one destination group
    logic                          pack_lo;   // low half of a BF16 group, held for the next beat
    logic                          pack_hi;   // high half, joined with the held half
    logic                          last;
    logic [PREG_W-1:0]             preg;
    logic [GRP_W-1:0]              group;
    logic [LANES-1:0]              mask;      // elements below vl
    logic [LANES-1:0]              wb;        // lane result goes to a partial sum
    logic [LANES-1:0][CHAIN_W-1:0] wb_chain;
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

  // Result queue entry, beside the register-file write
  typedef struct packed {
    logic             last;
    logic             dead;
    logic [CTX_W-1:0] ctx;
    logic [ROB_W-1:0] rob;
  } valu_out_tag_t;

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

endpackage
