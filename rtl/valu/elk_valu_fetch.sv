// Vector ALU instruction queue and the two operand read streams.
module elk_valu_fetch
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     ai_valid_i,
    input  elk_uop_t ai_i,
    output logic     ai_ready_o,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic                        a_valid_o,
    output elk_vrf_addr_t               a_addr_o,
    input  logic                        a_ready_i,
    input  logic                        a_rvalid_i,
    input  logic          [GROUP_W-1:0] a_rdata_i,
    output logic                        b_valid_o,
    output elk_vrf_addr_t               b_addr_o,
    input  logic                        b_ready_i,
    input  logic                        b_rvalid_i,
    input  logic          [GROUP_W-1:0] b_rdata_i,

    output logic        head_valid_o,
    output valu_instr_t head_o,
    output logic        head_killed_o,
    output logic        head_passed_o,  // both read streams are past the head entry
    input  logic        head_free_i,

    output logic               opa_valid_o,
    output logic [GROUP_W-1:0] opa_data_o,
    input  logic               opa_pop_i,
    output logic               opb_valid_o,
    output logic [GROUP_W-1:0] opb_data_o,
    input  logic               opb_pop_i
);

  `include "elk_assert.svh"

  localparam int unsigned IDX_W = QPTR_W - 1;

  // DECODE
  // Only the fields an ALU operation uses are read from the uop.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic valu_instr_t decode(input elk_uop_t uop);
    valu_instr_t              instr;
    logic        [    VL_W:0] groups_vl;
    logic        [GIDX_W-1:0] ngroups;
    logic        [GIDX_W-1:0] ndata;

    instr        = '0;
    instr.ctx    = uop.dec.ctx;
    instr.rob    = uop.rob;
    instr.vl     = uop.dec.cfg.vl;
    instr.psrc_a = uop.psrc_a;
    instr.psrc_b = uop.psrc_b;
    instr.pdst   = uop.pdst;
    instr.imm    = uop.dec.word[31:0];
    instr.entry  = ENTRY_X;
    instr.afn    = AFN_PASS;
    instr.xfn    = XFN_PASS;
    instr.kind   = K_UNARY;

    unique case (uop.dec.op)
      OP_VADD, OP_VADDR, OP_VADDI, OP_RSUM: instr.afn = AFN_ADD;
      OP_VMAX, OP_VMAXR, OP_VMAXI, OP_RMAX: instr.afn = AFN_MAX;
      OP_EXP2: instr.afn = AFN_ADD;
      default: instr.afn = AFN_PASS;
    endcase

    unique case (uop.dec.op)
      OP_VADD, OP_VMUL, OP_VMAX:    instr.kind = K_VV;
      OP_VADDR, OP_VMULR, OP_VMAXR: instr.kind = K_ROW;
      OP_VADDI, OP_VMULI, OP_VMAXI: instr.kind = K_IMM;
      OP_EXP2:                      instr.kind = K_EXP2;
      OP_RMAX, OP_RSUM:             instr.kind = K_RED;
      OP_CVTFB:                     instr.kind = K_CVTFB;
      OP_CVTBF:                     instr.kind = K_CVTBF;
      default:                      instr.kind = K_UNARY;
    endcase

    unique case (uop.dec.op)
      OP_VMUL, OP_VMULR, OP_VMULI, OP_EXP2: instr.entry = ENTRY_M;
      OP_VADD, OP_VADDR, OP_VADDI, OP_VMAX, OP_VMAXR, OP_VMAXI, OP_RMAX, OP_RSUM:
      instr.entry = ENTRY_A;
      default: instr.entry = ENTRY_X;
    endcase

    unique case (uop.dec.op)
      OP_EXP2:  instr.xfn = XFN_EXP2;
      OP_RECIP: instr.xfn = XFN_RECIP;
      OP_CEIL:  instr.xfn = XFN_CEIL;
      OP_VMOV:  instr.xfn = XFN_MOV;
      OP_CVTFB: instr.xfn = XFN_CVTFB;
      OP_CVTBF: instr.xfn = XFN_CVTBF;
      default:  instr.xfn = XFN_PASS;
    endcase

    // Group counts. A zero vl is illegal and never issued, and is clamped to one group.
    ngroups   = GIDX_W'({word_nreg(uop.dec.word), 2'b00});
    groups_vl = ({1'b0, uop.dec.cfg.vl} + (VL_W + 1)'(LANES - 1)) >> $clog2(LANES);
    if (groups_vl == '0) begin
      ndata = GIDX_W'(1);
    end else if (groups_vl > (VL_W + 1)'(ngroups)) begin
      ndata = ngroups;
    end else begin
      ndata = GIDX_W'(groups_vl);
    end
    instr.ngroups = ngroups;
    instr.ndata   = ndata;
    instr.nread_a = (instr.kind == K_CVTBF) ? (ndata + GIDX_W'(1)) >> 1 : ndata;
    unique case (instr.kind)
      K_VV:          instr.nread_b = ndata;
      K_ROW, K_EXP2: instr.nread_b = GIDX_W'(ROW_GROUPS);
      default:       instr.nread_b = '0;
    endcase
    unique case (instr.kind)
      K_RED:   instr.out_start = '0;
      K_CVTFB: instr.out_start = (ndata + GIDX_W'(1)) >> 1;
      default: instr.out_start = ndata;
    endcase
    return instr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INSTRUCTION QUEUE
  valu_instr_t [QUEUE_DEPTH-1:0] entry_q;
  logic        [QUEUE_DEPTH-1:0] killed_q;
  logic        [     QPTR_W-1:0] alloc_ptr_q;
  logic        [     QPTR_W-1:0] head_ptr_q;
  logic        [     QPTR_W-1:0] a_ptr_q;
  logic        [     QPTR_W-1:0] b_ptr_q;
  logic        [     GIDX_W-1:0] a_cnt_q;
  logic        [     GIDX_W-1:0] b_cnt_q;
  logic                          ai_fire;

  // No instruction is taken in reset or in the cycle it ends.
  logic                          run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign ai_ready_o = run_q && (alloc_ptr_q - head_ptr_q) != QPTR_W'(QUEUE_DEPTH);
  assign ai_fire    = ai_valid_i && ai_ready_o;

  always_ff @(posedge clk_i) begin
    if (ai_fire) begin
      entry_q[alloc_ptr_q[IDX_W-1:0]] <= decode(ai_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (flush_valid_i && entry_q[slot].ctx == flush_ctx_i) begin
          killed_q[slot] <= 1'b1;
        end
      end
      if (ai_fire) begin
        killed_q[alloc_ptr_q[IDX_W-1:0]] <= flush_valid_i && ai_i.dec.ctx == flush_ctx_i;
      end
    end
  end

  // READ STREAM A
  /* verilator lint_off UNUSEDSIGNAL */
  valu_instr_t       a_entry;  // a read stream uses its own fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic              a_present;
  logic              a_killed;
  logic              a_room;
  logic              a_grant;
  logic              a_advance;
  logic        [1:0] a_reg;

  assign a_entry = entry_q[a_ptr_q[IDX_W-1:0]];
  assign a_present = a_ptr_q != alloc_ptr_q;
  assign a_killed = killed_q[a_ptr_q[IDX_W-1:0]];
  assign a_valid_o = a_present && !a_killed && a_cnt_q < a_entry.nread_a && a_room;
  assign a_reg = 2'(a_cnt_q >> 2);
  assign a_addr_o = '{preg: a_entry.psrc_a[a_reg], group: a_cnt_q[GRP_W-1:0]};
  assign a_grant = a_valid_o && a_ready_i;
  assign a_advance = a_present
      && (a_killed || a_cnt_q >= a_entry.nread_a
          || (a_grant && a_cnt_q + GIDX_W'(1) == a_entry.nread_a));

  // READ STREAM B
  // Vector sources read one cycle behind stream A for the same group, so the two streams
  // never meet on a bank again. Row operands read ahead freely.
  /* verilator lint_off UNUSEDSIGNAL */
  valu_instr_t              b_entry;  // a read stream uses its own fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     b_present;
  logic                     b_killed;
  logic                     b_room;
  logic                     b_grant;
  logic                     b_advance;
  logic                     b_behind_a;
  logic        [       1:0] b_reg;
  logic        [QPTR_W-1:0] a_dist;
  logic        [QPTR_W-1:0] b_dist;

  assign b_entry = entry_q[b_ptr_q[IDX_W-1:0]];
  assign b_present = b_ptr_q != alloc_ptr_q;
  assign b_killed = killed_q[b_ptr_q[IDX_W-1:0]];
  assign a_dist = a_ptr_q - head_ptr_q;
  assign b_dist = b_ptr_q - head_ptr_q;
  assign b_behind_a = b_entry.kind != K_VV || a_dist > b_dist
      || (a_ptr_q == b_ptr_q && a_cnt_q > b_cnt_q);
  assign b_valid_o = b_present && !b_killed && b_cnt_q < b_entry.nread_b && b_room && b_behind_a;
  assign b_reg = (b_entry.kind == K_VV) ? 2'(b_cnt_q >> 2) : 2'd0;
  assign b_addr_o = '{preg: b_entry.psrc_b[b_reg], group: b_cnt_q[GRP_W-1:0]};
  assign b_grant = b_valid_o && b_ready_i;
  assign b_advance  = b_present
      && (b_killed || b_cnt_q >= b_entry.nread_b
          || (b_grant && b_cnt_q + GIDX_W'(1) == b_entry.nread_b));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      head_ptr_q  <= '0;
      a_ptr_q     <= '0;
      b_ptr_q     <= '0;
      a_cnt_q     <= '0;
      b_cnt_q     <= '0;
    end else begin
      if (ai_fire) begin
        alloc_ptr_q <= alloc_ptr_q + QPTR_W'(1);
      end
      if (head_free_i) begin
        head_ptr_q <= head_ptr_q + QPTR_W'(1);
      end
      if (a_advance) begin
        a_ptr_q <= a_ptr_q + QPTR_W'(1);
        a_cnt_q <= '0;
      end else if (a_grant) begin
        a_cnt_q <= a_cnt_q + GIDX_W'(1);
      end
      if (b_advance) begin
        b_ptr_q <= b_ptr_q + QPTR_W'(1);
        b_cnt_q <= '0;
      end else if (b_grant) begin
        b_cnt_q <= b_cnt_q + GIDX_W'(1);
      end
    end
  end

  // HEAD
  assign head_valid_o  = head_ptr_q != alloc_ptr_q;
  assign head_o        = entry_q[head_ptr_q[IDX_W-1:0]];
  assign head_killed_o = killed_q[head_ptr_q[IDX_W-1:0]];
  assign head_passed_o = a_ptr_q != head_ptr_q && b_ptr_q != head_ptr_q;

  // OPERAND QUEUES
  elk_valu_opq u_opq_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .grant_i      (a_grant),
      .grant_ctx_i  (a_entry.ctx),
      .rvalid_i     (a_rvalid_i),
      .rdata_i      (a_rdata_i),
      .room_o       (a_room),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .head_valid_o (opa_valid_o),
      .head_data_o  (opa_data_o),
      .pop_i        (opa_pop_i)
  );

  elk_valu_opq u_opq_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .grant_i      (b_grant),
      .grant_ctx_i  (b_entry.ctx),
      .rvalid_i     (b_rvalid_i),
      .rdata_i      (b_rdata_i),
      .room_o       (b_room),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .head_valid_o (opb_valid_o),
      .head_data_o  (opb_data_o),
      .pop_i        (opb_pop_i)
  );

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(a_ai_valid_known, ai_valid_i)
  // The offer is held from the first cycle the unit could take it.
  logic ai_stalled;

  assign ai_stalled = run_q && ai_valid_i && !ai_ready_o && !flush_valid_i;

  `ELK_ASSERT(a_ai_handshake, ai_stalled |=> flush_valid_i || ai_valid_i && $stable(ai_i))
  `ELK_ASSERT(a_ai_is_alu, ai_valid_i |-> ai_i.dec.queue == Q_ARITH && !ai_i.dec.is_mac)
  `ELK_ASSERT(a_ai_vl_legal, ai_valid_i |-> ai_i.dec.cfg.vl != '0)
  `ELK_ASSERT(a_a_handshake, a_valid_o && !a_ready_i && !flush_valid_i |=> a_valid_o && $stable
                             (a_addr_o))
  `ELK_ASSERT(a_b_handshake, b_valid_o && !b_ready_i && !flush_valid_i |=> b_valid_o && $stable
                             (b_addr_o))
  `ELK_ASSERT(a_a_in_range, a_dist <= alloc_ptr_q - head_ptr_q)
  `ELK_ASSERT(a_b_in_range, b_dist <= alloc_ptr_q - head_ptr_q)
  `ELK_ASSERT(a_free_passed, head_free_i |-> head_valid_o && head_passed_o)
  `ELK_COVER(c_queue_full, !ai_ready_o)
  `ELK_COVER(c_b_waits_for_a, b_present && !b_killed && b_entry.kind == K_VV && !b_behind_a)

endmodule
