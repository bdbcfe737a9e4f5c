// Issue-queue entry types.
package elk_issue_pkg;

  import elk_pkg::*;

  localparam int unsigned IQ_WINDOW_W = 8;  // covers the 64 numbers a context can hold

  typedef enum logic [1:0] {
    IQ_LOAD  = 2'd0,
    IQ_STORE = 2'd1,
    IQ_ARITH = 2'd2
  } elk_iq_kind_e;

  // Gathers and loads, for the gather unit
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [IQ_WINDOW_W-1:0]                inum;
    elk_op_e                               op;
    logic [2:0]                            nreg;       // dst.n
    logic [33:0]                           word;       // tokens, head, K or V, load offset
    elk_kv_fmt_e                           fmt;
    elk_seq_cfg_t                          seq;
    elk_geom_t                             geom;
    logic [CLASS_W-1:0]                    qos_class;
    logic [ROB_W-1:0]                      rob;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
  } elk_iq_load_t;

  // A CLAIM names no ring, so its sequence and page size travel in the ring field.
  localparam int unsigned CLAIM_PAD_W = $bits(elk_ring_t) - $bits(elk_seq_cfg_t) - 5;

  typedef struct packed {
    elk_seq_cfg_t           seq;
    logic [4:0]             page_shift;
    logic [CLAIM_PAD_W-1:0] pad;
  } elk_iq_claim_t;

  typedef union packed {
    elk_ring_t     ring;
    elk_iq_claim_t claim;
  } elk_iq_ring_u;

  // Scatters, fences and claims, for the scatter unit
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [INUM_W-1:0]  inum;
    elk_op_e            op;
    logic [3:0]         word;       // bits 35:32, ring and element size or format
    logic [15:0]        qmul;       // bits 15:0, QSCATTER multiplier or CLAIM token
    logic [VL_W-1:0]    vl;
    logic [CLASS_W-1:0] qos_class;
    elk_iq_ring_u       ring;
    logic [ROB_W-1:0]   rob;
    logic [PREG_W-1:0]  psrc;       // psrc_a[0]
  } elk_iq_store_t;

  // MAC array and vector ALU instructions
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [IQ_WINDOW_W-1:0]                inum;
    elk_op_e                               op;
    logic                                  is_mac;
    logic [37:0]                           word;    // register count, immediate, slices
    elk_kv_fmt_e                           fmt;
    logic [VL_W-1:0]                       vl;
    logic [ROB_W-1:0]                      rob;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b;
    logic [PREG_W-1:0]                     psrc_c;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
  } elk_iq_arith_t;

  localparam int unsigned IQ_LOAD_W = $bits(elk_iq_load_t);
  localparam int unsigned IQ_STORE_W = $bits(elk_iq_store_t);
  localparam int unsigned IQ_ARITH_W = $bits(elk_iq_arith_t);

  // LOAD ENTRIES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_iq_load_t iq_load_pack(input elk_uop_t uop);
    elk_iq_load_t entry;
    entry.ctx       = uop.dec.ctx;
    entry.inum      = uop.dec.inum[IQ_WINDOW_W-1:0];
    entry.op        = uop.dec.op;
    entry.nreg      = uop.dec.dst.n;
    entry.word      = uop.dec.word[33:0];
    entry.fmt       = uop.dec.cfg.fmt;
    entry.seq       = uop.dec.cfg.seq;
    entry.geom      = uop.dec.cfg.geom;
    entry.qos_class = uop.dec.cfg.qos_class;
    entry.rob       = uop.rob;
    entry.pdst      = uop.pdst;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic elk_uop_t iq_load_unpack(input elk_iq_load_t entry);
    elk_uop_t uop;
    uop                   = '0;
    uop.dec.ctx           = entry.ctx;
    uop.dec.inum          = INUM_W'(entry.inum);
    uop.dec.op            = entry.op;
    uop.dec.queue         = Q_LOAD;
    uop.dec.dst.n         = entry.nreg;
    uop.dec.word[33:0]    = entry.word;
    uop.dec.cfg.fmt       = entry.fmt;
    uop.dec.cfg.seq       = entry.seq;
    uop.dec.cfg.geom      = entry.geom;
    uop.dec.cfg.qos_class = entry.qos_class;
    uop.rob               = entry.rob;
    uop.pdst              = entry.pdst;
    return uop;
  endfunction

  // STORE ENTRIES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_iq_store_t iq_store_pack(input elk_uop_t uop);
    elk_iq_store_t entry;
    entry.ctx       = uop.dec.ctx;
    entry.inum      = uop.dec.inum;
    entry.op        = uop.dec.op;
    entry.word      = uop.dec.word[35:32];
    entry.qmul      = uop.dec.word[15:0];
    entry.vl        = uop.dec.cfg.vl;
    entry.qos_class = uop.dec.cfg.qos_class;
    if (uop.dec.op == OP_CLAIM) begin
      entry.ring.claim = '{
          seq: uop.dec.cfg.seq,
          page_shift: uop.dec.cfg.geom.page_shift,
          pad: '0
      };
    end else begin
      entry.ring.ring = uop.dec.cfg.ring;
    end
    entry.rob  = uop.rob;
    entry.psrc = uop.psrc_a[0];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic elk_uop_t iq_store_unpack(input elk_iq_store_t entry);
    elk_uop_t uop;
    uop                   = '0;
    uop.dec.ctx           = entry.ctx;
    uop.dec.inum          = entry.inum;
    uop.dec.op            = entry.op;
    uop.dec.queue         = Q_STORE;
    uop.dec.word[35:32]   = entry.word;
    uop.dec.word[15:0]    = entry.qmul;
    uop.dec.cfg.vl        = entry.vl;
    uop.dec.cfg.qos_class = entry.qos_class;
    if (entry.op == OP_CLAIM) begin
      uop.dec.cfg.seq             = entry.ring.claim.seq;
      uop.dec.cfg.geom.page_shift = entry.ring.claim.page_shift;
    end else begin
      uop.dec.cfg.ring = entry.ring.ring;
    end
    uop.rob       = entry.rob;
    uop.psrc_a[0] = entry.psrc;
    return uop;
  endfunction

  // ARITHMETIC ENTRIES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elk_iq_arith_t iq_arith_pack(input elk_uop_t uop);
    elk_iq_arith_t entry;
    entry.ctx    = uop.dec.ctx;
    entry.inum   = uop.dec.inum[IQ_WINDOW_W-1:0];
    entry.op     = uop.dec.op;
    entry.is_mac = uop.dec.is_mac;
    entry.word   = uop.dec.word[37:0];
    entry.fmt    = uop.dec.cfg.fmt;
    entry.vl     = uop.dec.cfg.vl;
    entry.rob    = uop.rob;
    entry.psrc_a = uop.psrc_a;
    entry.psrc_b = uop.psrc_b;
    entry.psrc_c = uop.psrc_c;
    entry.pdst   = uop.pdst;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic elk_uop_t iq_arith_unpack(input elk_iq_arith_t entry);
    elk_uop_t uop;
    uop                = '0;
    uop.dec.ctx        = entry.ctx;
    uop.dec.inum       = INUM_W'(entry.inum);
    uop.dec.op         = entry.op;
    uop.dec.queue      = Q_ARITH;
    uop.dec.is_mac     = entry.is_mac;
    uop.dec.word[37:0] = entry.word;
    uop.dec.cfg.fmt    = entry.fmt;
    uop.dec.cfg.vl     = entry.vl;
    uop.rob            = entry.rob;
    uop.psrc_a         = entry.psrc_a;
    uop.psrc_b         = entry.psrc_b;
    uop.psrc_c         = entry.psrc_c;
    uop.pdst           = entry.pdst;
    return uop;
  endfunction

endpackage
