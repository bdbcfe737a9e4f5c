// Shared widths, instruction encoding and inter-unit types.
package elk_pkg;

  import elk_cfg_pkg::*;
  export elk_cfg_pkg::*;

  // BUILD
  localparam int unsigned CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned GROUP_W = AXI_DATA_W;  // element group, AXI beat and bank word
  localparam int unsigned GROUP_BYTES = GROUP_W / 8;
  localparam int unsigned GROUPS_PER_REG = 4;
  localparam int unsigned GRP_W = 2;
  localparam int unsigned REG_BYTES = GROUPS_PER_REG * GROUP_BYTES;
  localparam int unsigned REG_W = 8 * REG_BYTES;
  localparam int unsigned MAX_GROUP_REGS = 4;  // registers in a register group
  localparam int unsigned NUM_BANKS = GROUPS_PER_REG;
  localparam int unsigned NUM_LANE_GROUPS = NUM_LANES / LANES_PER_GROUP;

  localparam int unsigned NUM_AREGS = 32;
  localparam int unsigned AREG_W = 5;
  localparam int unsigned PREG_W = $clog2(NUM_PREGS);

  localparam int unsigned NUM_ROB = 64;
  localparam int unsigned ROB_W = 6;
  localparam int unsigned IQ_DEPTH = 16;
  localparam int unsigned CMDQ_DEPTH = 16;
  localparam int unsigned INUM_W = 32;  // per-context instruction number

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned BURST_BEATS = 4;  // one register
  localparam int unsigned BURST_BYTES = BURST_BEATS * GROUP_BYTES;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned RROB_BEATS = NUM_TAGS * BURST_BEATS;

  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned NUM_WALKS = 4;
  localparam int unsigned WALK_W = 2;
  localparam int unsigned XLATE_ENTRIES = 64;
  localparam int unsigned XL_GATHERS = 16;  // gather numbers, one pin record each
  localparam int unsigned XL_GATHER_W = $clog2(XL_GATHERS);
  localparam int unsigned BT_LINE_BYTES = 64;
  localparam int unsigned WALK_BEATS = BT_LINE_BYTES / GROUP_BYTES;

  localparam int unsigned STORE_ENTRIES = 16;  // store-data entries of one group
  localparam int unsigned STORE_ENTRY_W = $clog2(STORE_ENTRIES);
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned QSAT_W = $clog2(REG_BYTES / 2 + 1);  // saturated elements of a QSCATTER

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 7;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned WALK_ID_BASE = NUM_TAGS;  // walk w uses ARID WALK_ID_BASE + w
  localparam int unsigned CLAIM_SLOTS = 4;  // claim reads in flight
  localparam int unsigned CLAIM_SLOT_W = $clog2(CLAIM_SLOTS);
  localparam int unsigned CLAIM_ID_BASE = WALK_ID_BASE + NUM_WALKS;  // claim slot k uses ARID CLAIM_ID_BASE + k

  localparam int unsigned SEQ_ID_W = 8;
  localparam int unsigned TOKEN_W = 16;
  localparam int unsigned BLOCK_W = TOKEN_W - 4;  // 16-token pages
  localparam int unsigned FRAME_W = 28;
  localparam int unsigned VL_W = 16;
  localparam int unsigned RING_SIZE_W = 24;
  localparam int unsigned FREE_IDX_W = 24;  // free ring words
  localparam int unsigned COUNT_W = 16;  // reference count of a frame

  localparam int unsigned HEAD_DIM = 128;
  localparam int unsigned QHEADS = 8;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned REG_ADDR_W = 12;

  localparam int unsigned ROOM_MARGIN = 4;  // pool slots a context needs before it is picked

  // EXECUTION STREAMS
  localparam int unsigned EPOCH_W = 2;  // flush epoch of a context
  localparam int unsigned MAC_SLOT_DEPTH = 4;  // MAC instructions one context's slot holds
  localparam int unsigned ALU_SLOT_DEPTH = 4;  // ALU instructions one context's slot holds
  localparam int unsigned NUM_VRF_WRITERS = 3;  // gather drain, MAC array, ALU

  // CLASS QUEUE ROOM
  localparam int unsigned CLASS_Q_DEPTH = 16;
  localparam int unsigned CLASS_FREE_W = $clog2(CLASS_Q_DEPTH + 1);
  localparam int unsigned MAX_GATHER_BURSTS = 2 * MAX_GROUP_REGS;  // a register can straddle a page

  // INSTRUCTION ENCODING
  typedef enum logic [5:0] {
    OP_CFG_VL    = 6'h01,
    OP_CFG_SEQ   = 6'h02,
    OP_CFG_GEOM  = 6'h03,
    OP_CFG_RBASE = 6'h04,
    OP_CFG_RSIZE = 6'h05,
    OP_CFG_QOS   = 6'h06,
    OP_GATHER    = 6'h08,
    OP_SGATHER   = 6'h09,
    OP_LOAD      = 6'h0a,
    OP_SCATTER   = 6'h0c,
    OP_FENCE     = 6'h0d,
    OP_QSCATTER  = 6'h0e,
    OP_CLAIM     = 6'h0f,
    OP_QLOAD     = 6'h10,
    OP_QK        = 6'h11,
    OP_PV        = 6'h12,
    OP_RESCALE   = 6'h13,
    OP_ACCRD     = 6'h14,
    OP_ACCCLR    = 6'h15,
    OP_VADD      = 6'h20,
    OP_VMUL      = 6'h21,
    OP_VMAX      = 6'h22,
    OP_VADDR     = 6'h24,
    OP_VMULR     = 6'h25,
    OP_VMAXR     = 6'h26,
    OP_VADDI     = 6'h28,
    OP_VMULI     = 6'h29,
    OP_VMAXI     = 6'h2a,
    OP_EXP2      = 6'h2c,
    OP_RECIP     = 6'h2d,
    OP_CEIL      = 6'h2e,
    OP_VMOV      = 6'h2f,
    OP_RMAX      = 6'h30,
    OP_RSUM      = 6'h31,
    OP_CVTFB     = 6'h32,
    OP_CVTBF     = 6'h33,
    OP_EXP2B     = 6'h34,
    OP_RSUMB     = 6'h35
  } elk_op_e;

  typedef enum logic [1:0] {
    KV_BF16 = 2'd0,
    KV_FP8  = 2'd1,
    KV_INT8 = 2'd2
  } elk_kv_fmt_e;

  typedef enum logic [1:0] {
    Q_NONE  = 2'd0,  // completes at dispatch (configuration, trapped)
    Q_LOAD  = 2'd1,
    Q_STORE = 2'd2,
    Q_ARITH = 2'd3
  } elk_queue_e;

  typedef enum logic [2:0] {
    TRAP_NONE     = 3'd0,
    TRAP_ILLEGAL  = 3'd1,
    TRAP_BT_FAULT = 3'd2,
    TRAP_BOUNDS   = 3'd3,
    TRAP_RING     = 3'd4,
    TRAP_BUS      = 3'd5,
    TRAP_NO_FRAME = 3'd6,
    TRAP_COUNT    = 3'd7
  } elk_trap_e;

  // Raw fields of a 64-bit instruction word.
  function automatic elk_op_e word_op(input logic [63:0] w);
    return elk_op_e'(w[63:58]);
  endfunction
  function automatic logic [AREG_W-1:0] word_vd(input logic [63:0] w);
    return w[57:53];
  endfunction
  function automatic logic [AREG_W-1:0] word_vs1(input logic [63:0] w);
    return w[52:48];
  endfunction
  function automatic logic [AREG_W-1:0] word_vs2(input logic [63:0] w);
    return w[47:43];
  endfunction
  function automatic logic [AREG_W-1:0] word_vs3(input logic [63:0] w);
    return w[42:38];
  endfunction
  function automatic logic [2:0] word_nreg(input logic [63:0] w);
    return {1'b0, w[37:36]} + 3'd1;
  endfunction

  // CONFIGURATION STATE
  typedef struct packed {
    logic [SEQ_ID_W-1:0] id;
    logic [TOKEN_W-1:0]  len;      // tokens
    logic [ADDR_W-7:0]   bt_base;  // block-table base, 64-byte units
  } elk_seq_cfg_t;

  typedef struct packed {
    logic [4:0] page_shift;  // log2 page bytes
    logic [4:0] head_shift;  // log2 bytes between KV heads
    logic [7:0] k_off;       // 4 KiB units
    logic [7:0] v_off;       // 4 KiB units
  } elk_geom_t;

  typedef struct packed {
    logic [ADDR_W-1:0]      base;
    logic [RING_SIZE_W-1:0] size;
    logic [RING_SIZE_W-1:0] wptr;
  } elk_ring_t;

  // Snapshot of a context's configuration that travels with each instruction.
  typedef struct packed {
    logic [VL_W-1:0]    vl;
    elk_kv_fmt_e        fmt;
    elk_seq_cfg_t       seq;
    elk_geom_t          geom;
    logic [CLASS_W-1:0] qos_class;
    elk_ring_t          ring;       // scatters: the named ring, wptr before this store
  } elk_cfg_snap_t;

  // DECODED AND RENAMED INSTRUCTIONS
  typedef struct packed {
    logic              valid;
    logic [AREG_W-1:0] base;
    logic [2:0]        n;      // registers, 1 to 4
  } elk_areg_grp_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [INUM_W-1:0] inum;
    logic [63:0]       word;
    elk_op_e           op;
    elk_queue_e        queue;
    logic              is_mac;  // arithmetic queue, MAC port
    elk_trap_e         trap;    // illegal or ring misalignment, found at decode
    elk_areg_grp_t     src_a;
    elk_areg_grp_t     src_b;
    elk_areg_grp_t     src_c;   // one register
    elk_areg_grp_t     dst;
    elk_cfg_snap_t     cfg;
  } elk_dec_t;

  typedef struct packed {
    elk_dec_t                              dec;
    logic [ROB_W-1:0]                      rob;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [PREG_W-1:0]                     psrc_c;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pold;    // previous mappings, released at map commit
  } elk_uop_t;

  // RENAMED AND DISPATCHED INSTRUCTIONS
  // After rename the register numbers of the source groups are no longer needed, and word bits
  // above 37 have been decoded into other fields.
  localparam int unsigned WORD_KEPT_W = 38;

  // QSCATTER fields, all inside the word bits kept after rename
  function automatic elk_kv_fmt_e word_qfmt(input logic [WORD_KEPT_W-1:0] w);
    return elk_kv_fmt_e'(w[33:32]);
  endfunction
  function automatic logic [15:0] word_qmul(input logic [WORD_KEPT_W-1:0] w);
    return w[15:0];
  endfunction

  typedef struct packed {
    logic       valid;
    logic [2:0] n;
  } elk_grp_size_t;

  // Rename output. Commit keeps the trap, the destinations and the sources in its entries and
  // passes the rest to issue.
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [INUM_W-1:0]                     inum;
    logic [WORD_KEPT_W-1:0]                word;
    elk_op_e                               op;
    elk_queue_e                            queue;
    logic                                  is_mac;
    elk_trap_e                             trap;
    elk_grp_size_t                         src_a;
    elk_grp_size_t                         src_b;
    elk_grp_size_t                         src_c;
    elk_areg_grp_t                         dst;
    elk_cfg_snap_t                         cfg;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [PREG_W-1:0]                     psrc_c;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pold;
  } elk_ren_t;

  // Dispatch register of the reorder buffer, with the fields that the issue queues read
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [INUM_W-1:0]                     inum;
    logic [WORD_KEPT_W-1:0]                word;
    elk_op_e                               op;
    elk_queue_e                            queue;
    logic                                  is_mac;
    elk_grp_size_t                         src_a;
    elk_grp_size_t                         src_b;
    elk_grp_size_t                         src_c;
    elk_grp_size_t                         dst;
    elk_cfg_snap_t                         cfg;
    logic [ROB_W-1:0]                      rob;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [PREG_W-1:0]                     psrc_c;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
  } elk_dsp_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_grp_size_t grp_size(input elk_areg_grp_t grp);
    elk_grp_size_t size;
    size.valid = grp.valid;
    size.n     = grp.n;
    return size;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic elk_areg_grp_t grp_unsize(input elk_grp_size_t size);
    elk_areg_grp_t grp;
    grp       = '0;
    grp.valid = size.valid;
    grp.n     = size.n;
    return grp;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_ren_t ren_pack(input elk_uop_t uop);
    elk_ren_t ren;
    ren.ctx    = uop.dec.ctx;
    ren.inum   = uop.dec.inum;
    ren.word   = uop.dec.word[WORD_KEPT_W-1:0];
    ren.op     = uop.dec.op;
    ren.queue  = uop.dec.queue;
    ren.is_mac = uop.dec.is_mac;
    ren.trap   = uop.dec.trap;
    ren.src_a  = grp_size(uop.dec.src_a);
    ren.src_b  = grp_size(uop.dec.src_b);
    ren.src_c  = grp_size(uop.dec.src_c);
    ren.dst    = uop.dec.dst;
    ren.cfg    = uop.dec.cfg;
    ren.psrc_a = uop.psrc_a;
    ren.psrc_b = uop.psrc_b;
    ren.psrc_c = uop.psrc_c;
    ren.pdst   = uop.pdst;
    ren.pold   = uop.pold;
    return ren;
  endfunction

  // The trap is left out, because only instructions without one are dispatched.
  function automatic elk_dsp_t dsp_pack(input elk_ren_t ren, input logic [ROB_W-1:0] rob);
    elk_dsp_t dsp;
    dsp.ctx    = ren.ctx;
    dsp.inum   = ren.inum;
    dsp.word   = ren.word;
    dsp.op     = ren.op;
    dsp.queue  = ren.queue;
    dsp.is_mac = ren.is_mac;
    dsp.src_a  = ren.src_a;
    dsp.src_b  = ren.src_b;
    dsp.src_c  = ren.src_c;
    dsp.dst    = grp_size(ren.dst);
    dsp.cfg    = ren.cfg;
    dsp.rob    = rob;
    dsp.psrc_a = ren.psrc_a;
    dsp.psrc_b = ren.psrc_b;
    dsp.psrc_c = ren.psrc_c;
    dsp.pdst   = ren.pdst;
    return dsp;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic elk_uop_t dsp_unpack(input elk_dsp_t dsp);
    elk_uop_t uop;
    uop                           = '0;
    uop.dec.ctx                   = dsp.ctx;
    uop.dec.inum                  = dsp.inum;
    uop.dec.word[WORD_KEPT_W-1:0] = dsp.word;
    uop.dec.op                    = dsp.op;
    uop.dec.queue                 = dsp.queue;
    uop.dec.is_mac                = dsp.is_mac;
    uop.dec.trap                  = TRAP_NONE;
    uop.dec.src_a                 = grp_unsize(dsp.src_a);
    uop.dec.src_b                 = grp_unsize(dsp.src_b);
    uop.dec.src_c                 = grp_unsize(dsp.src_c);
    uop.dec.dst                   = grp_unsize(dsp.dst);
    uop.dec.cfg                   = dsp.cfg;
    uop.rob                       = dsp.rob;
    uop.psrc_a                    = dsp.psrc_a;
    uop.psrc_b                    = dsp.psrc_b;
    uop.psrc_c                    = dsp.psrc_c;
    uop.pdst                      = dsp.pdst;
    return uop;
  endfunction

  // COMPLETION, COMMIT AND TRAP
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [ROB_W-1:0]  rob;
    elk_trap_e         trap;
    logic [ADDR_W-1:0] info;  // faulting token or address
  } elk_cpl_t;

  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    logic [INUM_W-1:0]                     inum;
    elk_op_e                               op;
    elk_areg_grp_t                         dst;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pold;
  } elk_cmt_t;

  // Source registers of an instruction, for the reader counts of rename.
  localparam int unsigned MAX_SRCS = 2 * MAX_GROUP_REGS + 1;

  typedef struct packed {
    logic [MAX_SRCS-1:0]             valid;
    logic [MAX_SRCS-1:0][PREG_W-1:0] preg;
  } elk_srcs_t;

  // Instructions that complete at allocation read no register and are not counted.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_srcs_t ren_srcs(input elk_ren_t ren);
    elk_srcs_t srcs;
    logic      counted;
    counted = (ren.queue != Q_NONE);
    for (int i = 0; i < MAX_GROUP_REGS; i++) begin
      srcs.valid[i] = counted && ren.src_a.valid && (3'(i) < ren.src_a.n);
      srcs.preg[i] = ren.psrc_a[i];
      srcs.valid[MAX_GROUP_REGS+i] = counted && ren.src_b.valid && (3'(i) < ren.src_b.n);
      srcs.preg[MAX_GROUP_REGS+i] = ren.psrc_b[i];
    end
    srcs.valid[MAX_SRCS-1] = counted && ren.src_c.valid;
    srcs.preg[MAX_SRCS-1]  = ren.psrc_c;
    return srcs;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    elk_trap_e         cause;
    logic              imprecise;
    logic [INUM_W-1:0] inum;
    logic [ADDR_W-1:0] info;
  } elk_trap_rec_t;

  // READ PATH
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [ROB_W-1:0]   rob;
    logic               committed;
    logic [CLASS_W-1:0] cls;
    logic [ADDR_W-1:0]  addr;
    logic [BEAT_W-1:0]  beats_m1;
    logic [PREG_W-1:0]  preg;
    logic [GRP_W-1:0]   group;      // group of the first beat
  } elk_burst_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    elk_burst_t       burst;
  } elk_grant_t;

  typedef enum logic [1:0] {
    XL_HIT   = 2'd0,
    XL_MISS  = 2'd1,  // walk started or joined; wait for its done
    XL_FAULT = 2'd2
  } elk_xl_status_e;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [SEQ_ID_W-1:0]    seq_id;
    logic [ADDR_W-7:0]      bt_base;
    logic [BLOCK_W-1:0]     block;
    logic [XL_GATHER_W-1:0] gather;   // kept from the gather's intake to its last retry
    logic                   first;    // first lookup of a pass of the gather
  } elk_xl_req_t;

  typedef struct packed {
    elk_xl_status_e     status;
    logic [WALK_W-1:0]  walk;
    logic [FRAME_W-1:0] frame;
    logic [15:0]        k_scale;
    logic [15:0]        v_scale;
  } elk_xl_rsp_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [WALK_W-1:0] walk;
  } elk_walk_req_t;

  // Block-table entry in memory.
  typedef struct packed {
    logic [15:0]        v_scale;
    logic [15:0]        k_scale;
    logic               valid;
    logic [2:0]         reserved;
    logic [FRAME_W-1:0] frame;
  } elk_bt_entry_t;

  // CLAIM ENGINE
  typedef struct packed {
    logic [ADDR_W-7:0]     count_base;  // 64-byte units
    logic [ADDR_W-7:0]     free_base;   // 64-byte units
    logic [FREE_IDX_W-1:0] free_size;
    logic [FREE_IDX_W-1:0] free_head;
    logic [FREE_IDX_W-1:0] free_tail;
    logic                  hold;
  } elk_claim_regs_t;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [INUM_W-1:0]  inum;
    logic [FRAME_W-1:0] frame;
    logic               copied;
  } elk_claim_result_t;

  // One 64-byte line read of the claim engine
  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic [CLAIM_SLOT_W-1:0] slot;
  } elk_claim_rd_t;

  // REGISTER FILE PORTS
  typedef struct packed {
    logic [PREG_W-1:0] preg;
    logic [GRP_W-1:0]  group;
  } elk_vrf_addr_t;

  typedef struct packed {
    logic [PREG_W-1:0]  preg;
    logic [GRP_W-1:0]   group;
    logic [GROUP_W-1:0] data;
  } elk_vrf_wr_t;

  // MAC and ALU writes carry the flush epoch of their context, and a stale one is dropped.
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [EPOCH_W-1:0] epoch;
    elk_vrf_wr_t        wr;
  } elk_vrf_ewr_t;

  localparam int unsigned VRF_RD_LAT = 2;  // grant to data

  // Group g of physical register p is held in bank (g + p) mod 4.
  function automatic logic [GRP_W-1:0] vrf_bank(input logic [PREG_W-1:0] preg,
                                                input logic [GRP_W-1:0] group);
    return group + GRP_W'(preg);
  endfunction

  // WRITTEN LOOKUP
  // The written bit of a group, or a write to it accepted in this cycle. Register numbers past the
  // last register read as unwritten.
  function automatic logic group_written(input logic [NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written,
                                         input logic [NUM_VRF_WRITERS-1:0] done_valid,
                                         input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0] done,
                                         input elk_vrf_addr_t addr);
    logic hit;
    hit = 32'(addr.preg) < NUM_PREGS && written[addr.preg][addr.group];
    for (int w = 0; w < NUM_VRF_WRITERS; w++) begin
      hit = hit | (done_valid[w] && done[w] == addr);
    end
    return hit;
  endfunction

  // PREFIX ADDER
  // Sums on long loops are written as a Kogge-Stone carry network, because synthesis otherwise
  // builds them as ripple chains that take much of the period. A narrower sum takes the low bits
  // of this one, which the bits above never change.
  localparam int unsigned PREFIX_ADD_W = 32;

  function automatic logic [PREFIX_ADD_W-1:0] prefix_add(
      input logic [PREFIX_ADD_W-1:0] a, input logic [PREFIX_ADD_W-1:0] b, input logic cin);
    logic [PREFIX_ADD_W-1:0] gen;
    logic [PREFIX_ADD_W-1:0] prop;
    logic [PREFIX_ADD_W-1:0] gen_next;
    logic [PREFIX_ADD_W-1:0] prop_next;
    logic [PREFIX_ADD_W-1:0] carry;
    gen  = a & b;
    prop = a ^ b;
    for (int d = 1; d < PREFIX_ADD_W; d = d * 2) begin
      for (int i = 0; i < PREFIX_ADD_W; i++) begin
        if (i >= d) begin
          gen_next[i]  = gen[i] | (prop[i] & gen[i-d]);
          prop_next[i] = prop[i] & prop[i-d];
        end else begin
          gen_next[i]  = gen[i];
          prop_next[i] = prop[i];
        end
      end
      gen  = gen_next;
      prop = prop_next;
    end
    carry[0] = cin;
    for (int i = 0; i < PREFIX_ADD_W - 1; i++) begin
      carry[i+1] = gen[i] | (prop[i] & cin);
    end
    return (a ^ b) ^ carry;
  endfunction

  // SPARE INDEX CODES
  // The entry that an index code reads in an array whose depth is not a power of two. A code
  // past the end reads an entry that its low bits already select, so the read multiplexer is no
  // larger than that of the codes in range.
  function automatic int unsigned code_entry(input int unsigned code, input int unsigned depth);
    int unsigned base;
    int unsigned rest;
    int unsigned offset;
    int unsigned half;
    base   = 0;
    rest   = depth;
    offset = code;
    for (int step = 0; step < 32; step++) begin
      offset = offset & ((1 << $clog2(rest)) - 1);
      if (offset < rest) begin
        return base + offset;
      end
      half   = 1 << ($clog2(rest) - 1);
      base   = base + half;
      rest   = rest - half;
      offset = offset - half;
    end
    return base;
  endfunction

  // INTERNAL REGISTER BUS, FRONT END TO UNITS
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } elk_reg_req_t;

  // IDLE AND POWER
  typedef struct packed {
    logic cmdq_empty;
    logic rob_empty;
    logic iq_empty;
    logic reads_idle;   // no queued burst, tag or walk
    logic stores_idle;  // store buffer empty and no write outstanding
  } elk_idle_t;

  // APB REGISTER MAP (byte addresses)
  localparam logic [APB_ADDR_W-1:0] APB_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] APB_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] APB_IRQ_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] APB_IRQ_ENABLE = 16'h000c;
  localparam logic [APB_ADDR_W-1:0] APB_RESUME = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] APB_XLATE_INV = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] APB_RET_IDLE = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] APB_CTX_STATUS = 16'h001c;
  localparam logic [APB_ADDR_W-1:0] APB_CAPS = 16'h0020;  // + 4 * ctx
  localparam logic [APB_ADDR_W-1:0] APB_RET_WAKE = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] APB_TRAP = 16'h0040;  // + 16 * ctx
  localparam logic [APB_ADDR_W-1:0] APB_CNT_CYCLES = 16'h0100;  // 64-bit counters, low word first
  localparam logic [APB_ADDR_W-1:0] APB_CNT_RBEATS = 16'h0108;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_RBUSY = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_MACS = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_VRF_RD = 16'h0120;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_WALKS = 16'h0128;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_XL_STALL = 16'h0130;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_TAGS_USED = 16'h0138;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_COMMITS = 16'h0140;  // + 8 * ctx
  localparam logic [APB_ADDR_W-1:0] APB_CNT_MAC_BUSY = 16'h0160;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_ALU_BUSY = 16'h0168;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_MAC_WAIT = 16'h0170;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_ALU_WAIT = 16'h0178;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_CLASS = 16'h0180;  // + 8 * class
  localparam logic [APB_ADDR_W-1:0] APB_CNT_STALL_ROB = 16'h01c0;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_STALL_PREG = 16'h01c8;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_STALL_IQ = 16'h01d0;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_KV_CONFLICT = 16'h01d8;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_QSAT = 16'h01e0;
  localparam logic [APB_ADDR_W-1:0] APB_CNT_COPIES = 16'h01e8;
  localparam logic [APB_ADDR_W-1:0] APB_CLAIM_CTRL = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] APB_COUNT_BASE_LO = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] APB_COUNT_BASE_HI = 16'h020c;
  localparam logic [APB_ADDR_W-1:0] APB_FREE_BASE_LO = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] APB_FREE_BASE_HI = 16'h0214;
  localparam logic [APB_ADDR_W-1:0] APB_FREE_SIZE = 16'h0218;
  localparam logic [APB_ADDR_W-1:0] APB_FREE_HEAD = 16'h021c;
  localparam logic [APB_ADDR_W-1:0] APB_FREE_TAIL = 16'h0220;
  localparam logic [APB_ADDR_W-1:0] APB_CLAIM_RESULT = 16'h0240;  // + 8 * ctx
  localparam logic [APB_ADDR_W-1:0] APB_QOS_BASE = 16'h0400;  // 4 KiB forwarded to the scheduler

  // Scheduler registers, offsets inside APB_QOS_BASE.
  localparam logic [REG_ADDR_W-1:0] QOS_WEIGHT = 12'h000;  // + 4 * class
  localparam logic [REG_ADDR_W-1:0] QOS_QUOTA = 12'h020;  // + 4 * class, read tags
  localparam logic [REG_ADDR_W-1:0] QOS_CREDIT = 12'h040;  // + 4 * class, beats in flight
  localparam logic [REG_ADDR_W-1:0] QOS_HP_LIMIT = 12'h060;
  localparam logic [REG_ADDR_W-1:0] QOS_MODE = 12'h064;  // 0 credit-aware WFQ, 1 two-level table
  localparam logic [REG_ADDR_W-1:0] QOS_HIGH_TBL = 12'h100;  // + 4 * entry
  localparam logic [REG_ADDR_W-1:0] QOS_LOW_TBL = 12'h200;  // + 4 * entry

endpackage
