// MAC array instruction queue, operand fetch and slot sequencer.
module elk_mac_ctrl
  import elk_pkg::*;
  import elk_mac_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned RD_CREDITS = 8,
    parameter int unsigned LC_CREDITS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  logic     mi_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // previous mappings are for commit
    input  elk_uop_t mi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     mi_ready_o,

    // AUXILIARY READ PORT
    output logic                        aux_valid_o,
    output elk_vrf_addr_t               aux_addr_o,
    input  logic                        aux_ready_i,
    input  logic                        aux_rvalid_i,
    input  logic          [GROUP_W-1:0] aux_rdata_i,

    // KV READ PORT
    output logic          kv_valid_o,
    output elk_vrf_addr_t kv_addr_o,
    input  logic          kv_ready_i,

    // FLUSH AND LANES
    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,
    input logic             lanes_on_i,

    // SCORE BUFFERS AND CREDITS
    input  logic              sbuf_free_i,
    input  logic [SBUF_W-1:0] sbuf_idx_i,
    output logic              sbuf_alloc_o,
    output logic [   TOK_W:0] sbuf_ntok_o,
    input  logic              rd_ret_i,
    input  logic              lc_ret_i,

    // SLOT OUT
    output mac_slot_t                        slot_o,
    output logic      [QHEADS-1:0][    15:0] prob_o,
    output logic      [      15:0]           pscale_o,
    output logic      [QHEADS-1:0][RK_W-1:0] rk_o,
    output logic                             busy_o
);

  `include "elk_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned GB_LOG = $clog2(GROUP_BYTES);
  localparam int unsigned RDC_W = $clog2(RD_CREDITS + 1);
  localparam int unsigned LCC_W = $clog2(LC_CREDITS + 1);

  // QUEUE STATE
  mac_instr_t [DEPTH-1:0]                                   entry_q;
  logic       [DEPTH-1:0]                                   used_q;
  logic       [DEPTH-1:0]                                   killed_q;
  logic       [DEPTH-1:0]                                   a_todo_q;
  logic       [DEPTH-1:0]                                   b_todo_q;
  logic       [DEPTH-1:0][     GRP_W-1:0]                   a_next_q;
  logic       [DEPTH-1:0][     GRP_W-1:0]                   a_last_q;
  logic       [DEPTH-1:0][     GRP_W-1:0]                   b_next_q;
  logic       [DEPTH-1:0][     GRP_W-1:0]                   b_last_q;
  logic       [DEPTH-1:0][           1:0]                   inflight_q;
  logic       [PTR_W-1:0]                                   rd_ptr_q;
  logic       [PTR_W-1:0]                                   wr_ptr_q;

  // Operand latches, data only
  logic       [DEPTH-1:0][MAX_TOKENS-1:0][QHEADS-1:0][15:0] prob_q;
  logic       [DEPTH-1:0][MAX_TOKENS-1:0][      15:0]       scale_q;
  logic       [DEPTH-1:0][    QHEADS-1:0][  RK_W-1:0]       rk_q;

  // ENQUEUE
  mac_instr_t                                               new_instr;
  logic       [     63:0]                                   word;
  logic       [      8:0]                                   byte_first;
  logic       [      8:0]                                   byte_end;
  logic                                                     new_a;
  logic                                                     new_b;
  logic       [GRP_W-1:0]                                   new_a_first;
  logic       [GRP_W-1:0]                                   new_a_last;
  logic       [GRP_W-1:0]                                   new_b_first;
  logic       [GRP_W-1:0]                                   new_b_last;
  logic                                                     enq;
  logic                                                     pop;

  always_comb begin
    word = mi_i.dec.word;
    new_instr = '0;
    unique case (mi_i.dec.op)
      OP_QLOAD:   new_instr.kind = SLOT_QLOAD;
      OP_QK:      new_instr.kind = SLOT_QK;
      OP_PV:      new_instr.kind = SLOT_PV;
      OP_RESCALE: new_instr.kind = SLOT_RESCALE;
      OP_ACCRD:   new_instr.kind = SLOT_ACCRD;
      default:    new_instr.kind = SLOT_CLEAR;
    endcase
    new_instr.ctx = mi_i.dec.ctx;
    new_instr.rob = mi_i.rob;
    new_instr.fmt = mi_i.dec.cfg.fmt;
    new_instr.nreg = word_nreg(word);
    new_instr.ntok = (mi_i.dec.cfg.fmt == KV_BF16) ?
        (TOK_W + 1)'((32'(word_nreg(word)) * REG_BYTES) >> 8) :
        (TOK_W + 1)'((32'(word_nreg(word)) * REG_BYTES) >> 7);
    new_instr.slice = (mi_i.dec.op == OP_ACCRD) ? word[5:0] : {1'b0, word[4:0]};
    new_instr.so = word[6:0];
    new_instr.po = word[11:8];
    new_instr.src = mi_i.psrc_a;
    new_instr.prob_reg = mi_i.psrc_b[0];
    new_instr.scale_reg = mi_i.psrc_c;
    new_instr.dst = mi_i.pdst;

    // Auxiliary groups: probabilities or rescale exponents from vs2, INT8 scales from vs3.
    new_a = 1'b0;
    new_b = 1'b0;
    new_a_first = '0;
    new_a_last = '0;
    byte_first = 9'({new_instr.po, 4'd0});
    byte_end = 9'({new_instr.po, 4'd0}) + 9'({new_instr.ntok, 4'd0}) - 9'd1;
    if (new_instr.kind == SLOT_PV) begin
      new_a = 1'b1;
      new_a_first = GRP_W'(byte_first >> GB_LOG);
      new_a_last = GRP_W'(byte_end >> GB_LOG);
    end else if (new_instr.kind == SLOT_RESCALE) begin
      new_a = 1'b1;
      new_a_last = GRP_W'(31 >> GB_LOG);
    end
    byte_first = 9'({new_instr.so, 1'b0});
    byte_end = 9'({new_instr.so, 1'b0}) + 9'({new_instr.ntok, 1'b0}) - 9'd1;
    new_b = (new_instr.kind == SLOT_PV || new_instr.kind == SLOT_QK) && new_instr.fmt == KV_INT8;
    new_b_first = GRP_W'(byte_first >> GB_LOG);
    new_b_last = GRP_W'(byte_end >> GB_LOG);
  end

  assign mi_ready_o = !(&used_q);
  assign enq = mi_valid_i && mi_ready_o && !(flush_valid_i && flush_ctx_i == mi_i.dec.ctx);

  // AUXILIARY FETCH
  logic [     PTR_W-1:0]            aux_sel;
  logic                             aux_any;
  logic                             aux_fire;
  logic                             aux_is_b;
  logic [VRF_RD_LAT-1:0]            atag_valid_q;
  logic [VRF_RD_LAT-1:0][PTR_W-1:0] atag_entry_q;
  logic [VRF_RD_LAT-1:0]            atag_b_q;
  logic [VRF_RD_LAT-1:0][GRP_W-1:0] atag_grp_q;
  logic [     PTR_W-1:0]            ret_entry;
  logic [     GRP_W-1:0]            ret_grp;

  always_comb begin
    aux_any = 1'b0;
    aux_sel = rd_ptr_q;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      logic [PTR_W-1:0] e;
      e = rd_ptr_q + PTR_W'(i);
      if (used_q[e] && !killed_q[e] && (a_todo_q[e] || b_todo_q[e])) begin
        aux_any = 1'b1;
        aux_sel = e;
      end
    end
    aux_is_b = !a_todo_q[aux_sel];
    aux_addr_o.preg = aux_is_b ? entry_q[aux_sel].scale_reg : entry_q[aux_sel].prob_reg;
    aux_addr_o.group = aux_is_b ? b_next_q[aux_sel] : a_next_q[aux_sel];
  end

  assign aux_valid_o = aux_any && !(flush_valid_i && flush_ctx_i == entry_q[aux_sel].ctx);
  assign aux_fire = aux_valid_o && aux_ready_i;
  assign ret_entry = atag_entry_q[VRF_RD_LAT-1];
  assign ret_grp = atag_grp_q[VRF_RD_LAT-1];

  // HEAD AND SLOT SEQUENCE
  /* verilator lint_off UNUSEDSIGNAL */  // operand offsets are read where the operands return
  mac_instr_t                   head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         head_valid;
  logic                         head_ready;
  logic        [SLOT_CNT_W-1:0] cnt_q;
  logic        [    SBUF_W-1:0] cur_sbuf_q;
  elk_kv_fmt_e [   NUM_CTX-1:0] q_fmt_q;
  elk_kv_fmt_e [   NUM_CTX-1:0] acc_fmt_q;
  logic                         prev_acc_valid_q;  // rescale or clear issued last cycle
  logic        [     CTX_W-1:0] prev_ctx_q;
  logic        [     RDC_W-1:0] rd_cred_q;
  logic        [     LCC_W-1:0] lc_cred_q;
  logic        [  SLOT_CNT_W:0] nslots;
  logic                         last_slot;
  logic                         needs_kv;
  logic                         lane_state;
  logic                         credit_ok;
  logic                         bubble;
  logic                         flush_hit;
  logic                         go;
  logic                         fire;
  logic        [           2:0] glog;
  logic        [           8:0] img_group;
  logic        [           9:0] first_elem;
  logic        [           6:0] dim0;
  elk_kv_fmt_e                  layout;
  mac_slot_t                    slot;

  assign head = entry_q[rd_ptr_q];
  assign head_valid = used_q[rd_ptr_q];
  assign head_ready = head_valid && !killed_q[rd_ptr_q] && !a_todo_q[rd_ptr_q] &&
      !b_todo_q[rd_ptr_q] && inflight_q[rd_ptr_q] == 2'd0;

  always_comb begin
    nslots = (head.kind == SLOT_RESCALE || head.kind == SLOT_CLEAR) ? (SLOT_CNT_W + 1)'(1) :
        (SLOT_CNT_W + 1)'({head.nreg, 2'b00});
    last_slot = (SLOT_CNT_W + 1)'(cnt_q) == nslots - (SLOT_CNT_W + 1)'(1);
    needs_kv = head.kind == SLOT_QK || head.kind == SLOT_PV || head.kind == SLOT_QLOAD;
    lane_state = head.kind != SLOT_QK && head.kind != SLOT_ACCRD;
    credit_ok = !(head.kind == SLOT_QK && cnt_q == '0 && !sbuf_free_i) &&
        !(head.kind == SLOT_ACCRD && rd_cred_q == '0) &&
        !(lane_state && last_slot && lc_cred_q == '0);
    bubble = prev_acc_valid_q && prev_ctx_q == head.ctx && head.kind == SLOT_PV;
    flush_hit = flush_valid_i && flush_ctx_i == head.ctx;
    go = head_ready && lanes_on_i && credit_ok && !bubble && !flush_hit;
    fire = go && (!needs_kv || kv_ready_i);
  end

  assign kv_valid_o = go && needs_kv;
  assign kv_addr_o.preg = head.src[cnt_q[SLOT_CNT_W-1:2]];
  assign kv_addr_o.group = cnt_q[1:0];

  always_comb begin
    slot = '0;
    slot.valid = fire;
    slot.live = fire;
    slot.kind = head.kind;
    slot.ctx = head.ctx;
    slot.fmt = head.fmt;
    slot.last = last_slot;
    slot.rob = head.rob;
    slot.sbuf = (cnt_q == '0) ? sbuf_idx_i : cur_sbuf_q;
    slot.preg = (head.kind == SLOT_QK) ? head.dst[0] : head.dst[cnt_q[SLOT_CNT_W-1:2]];
    slot.dgroup = cnt_q[1:0];

    // Token and group inside the token
    glog = (head.fmt == KV_BF16) ? 3'($clog2(256 / GROUP_BYTES)) : 3'($clog2(128 / GROUP_BYTES));
    slot.token = TOK_W'(cnt_q >> glog);
    slot.grp = TGRP_W'(cnt_q & ((SLOT_CNT_W'(1) << glog) - SLOT_CNT_W'(1)));
    slot.tok_first = slot.grp == '0;
    slot.tok_last = 32'(slot.grp) == (32'(1) << glog) - 1;
    slot.kscale = scale_q[rd_ptr_q][slot.token];

    // Query load and readout place a run of dimensions of one head
    img_group = 9'({head.slice, 2'b00}) + 9'(cnt_q);
    layout = head.fmt;
    if (head.kind == SLOT_ACCRD) begin
      layout = acc_fmt_q[head.ctx];
      first_elem = 10'(img_group) * 10'(GROUP_BYTES / 4);
    end else begin
      first_elem = 10'(img_group) * 10'(GROUP_BYTES / 2);
    end
    dim0 = first_elem[6:0];
    if (head.kind == SLOT_QLOAD || head.kind == SLOT_ACCRD) begin
      slot.fmt  = layout;
      slot.head = first_elem[9:7];
      if (layout == KV_BF16) begin
        slot.grp = TGRP_W'(dim0 >> (GB_LOG - 1));
        slot.off = OFF_W'(dim0 & 7'(GROUP_BYTES / 2 - 1));
      end else begin
        slot.grp = TGRP_W'(dim0 >> GB_LOG);
        slot.off = OFF_W'(dim0 & 7'(GROUP_BYTES - 1));
      end
    end
  end

  assign slot_o = slot;
  assign prob_o = prob_q[rd_ptr_q][slot.token];
  assign pscale_o = scale_q[rd_ptr_q][slot.token];
  assign rk_o = rk_q[rd_ptr_q];
  assign sbuf_alloc_o = fire && head.kind == SLOT_QK && cnt_q == '0;
  assign sbuf_ntok_o = head.ntok;
  // A killed head leaves only once its operand reads have returned, so that no late return lands
  // in a reused entry.
  assign pop = head_valid && ((killed_q[rd_ptr_q] && inflight_q[rd_ptr_q] == 2'd0) ||
      (fire && last_slot));
  assign busy_o = |used_q;

  // SEQUENCER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      cur_sbuf_q <= '0;
      q_fmt_q <= {NUM_CTX{KV_BF16}};
      acc_fmt_q <= {NUM_CTX{KV_BF16}};
      prev_acc_valid_q <= 1'b0;
      prev_ctx_q <= '0;
      rd_cred_q <= RDC_W'(RD_CREDITS);
      lc_cred_q <= LCC_W'(LC_CREDITS);
    end else begin
      if (pop) begin
        cnt_q <= '0;
      end else if (fire) begin
        cnt_q <= cnt_q + SLOT_CNT_W'(1);
      end
      if (sbuf_alloc_o) begin
        cur_sbuf_q <= sbuf_idx_i;
      end
      if (fire && head.kind == SLOT_QLOAD && cnt_q == '0) begin
        q_fmt_q[head.ctx] <= head.fmt;
      end
      if (fire && head.kind == SLOT_CLEAR) begin
        acc_fmt_q[head.ctx] <= head.fmt;
      end
      prev_acc_valid_q <= fire && (head.kind == SLOT_RESCALE || head.kind == SLOT_CLEAR);
      prev_ctx_q <= head.ctx;
      rd_cred_q <= rd_cred_q - RDC_W'(fire && head.kind == SLOT_ACCRD) + RDC_W'(rd_ret_i);
      lc_cred_q <= lc_cred_q - LCC_W'(fire && lane_state && last_slot) + LCC_W'(lc_ret_i);
    end
  end

  // QUEUE AND AUXILIARY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      used_q <= '0;
      killed_q <= '0;
      a_todo_q <= '0;
      b_todo_q <= '0;
      a_next_q <= '0;
      a_last_q <= '0;
      b_next_q <= '0;
      b_last_q <= '0;
      inflight_q <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      atag_valid_q <= '0;
      atag_entry_q <= '0;
      atag_b_q <= '0;
      atag_grp_q <= '0;
    end else begin
      // Operand requests and returns
      if (aux_fire) begin
        if (aux_is_b) begin
          b_next_q[aux_sel] <= b_next_q[aux_sel] + GRP_W'(1);
          b_todo_q[aux_sel] <= b_next_q[aux_sel] != b_last_q[aux_sel];
        end else begin
          a_next_q[aux_sel] <= a_next_q[aux_sel] + GRP_W'(1);
          a_todo_q[aux_sel] <= a_next_q[aux_sel] != a_last_q[aux_sel];
        end
      end
      for (int e = 0; e < DEPTH; e++) begin
        inflight_q[e] <= inflight_q[e] + 2'(aux_fire && aux_sel == PTR_W'(e)) -
            2'(atag_valid_q[VRF_RD_LAT-1] && ret_entry == PTR_W'(e));
      end
      atag_valid_q <= {atag_valid_q[VRF_RD_LAT-2:0], aux_fire};
      atag_entry_q <= {atag_entry_q[VRF_RD_LAT-2:0], aux_sel};
      atag_b_q <= {atag_b_q[VRF_RD_LAT-2:0], aux_is_b};
      atag_grp_q <= {atag_grp_q[VRF_RD_LAT-2:0], aux_addr_o.group};

      // Flush marks the context's entries
      if (flush_valid_i) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (entry_q[e].ctx == flush_ctx_i) begin
            killed_q[e] <= 1'b1;
          end
        end
      end

      if (pop) begin
        used_q[rd_ptr_q] <= 1'b0;
        killed_q[rd_ptr_q] <= 1'b0;
        a_todo_q[rd_ptr_q] <= 1'b0;
        b_todo_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end

      if (enq) begin
        entry_q[wr_ptr_q] <= new_instr;
        used_q[wr_ptr_q] <= 1'b1;
        killed_q[wr_ptr_q] <= 1'b0;
        a_todo_q[wr_ptr_q] <= new_a;
        b_todo_q[wr_ptr_q] <= new_b;
        a_next_q[wr_ptr_q] <= new_a_first;
        a_last_q[wr_ptr_q] <= new_a_last;
        b_next_q[wr_ptr_q] <= new_b_first;
        b_last_q[wr_ptr_q] <= new_b_last;
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
    end
  end

  // OPERAND LATCHES
  // Each returning group fills every token or head whose bytes it holds.
  logic [MAX_TOKENS-1:0][       8:0] prob_byte;
  logic [MAX_TOKENS-1:0][       8:0] scale_byte;
  logic [MAX_TOKENS-1:0][     127:0] prob_pick;
  logic [MAX_TOKENS-1:0][GB_LOG-2:0] scale_word;

  always_comb begin
    for (int j = 0; j < MAX_TOKENS; j++) begin
      prob_byte[j]  = 9'({entry_q[ret_entry].po, 4'd0}) + 9'(j * 16);
      scale_byte[j] = 9'({entry_q[ret_entry].so, 1'b0}) + 9'(j * 2);
      scale_word[j] = scale_byte[j][GB_LOG-1:1];
    end
  end

  // A small-build group holds the probabilities of one token only.
  if (GROUP_BYTES >= 32) begin : g_prob_wide
    localparam int unsigned SLOT_W = $clog2(GROUP_BYTES / 16);

    always_comb begin
      for (int j = 0; j < MAX_TOKENS; j++) begin
        logic [SLOT_W-1:0] place;
        place = SLOT_W'(prob_byte[j] >> 4);
        prob_pick[j] = aux_rdata_i[32'(place)*128+:128];
      end
    end
  end else begin : g_prob_narrow
    always_comb begin
      for (int j = 0; j < MAX_TOKENS; j++) begin
        prob_pick[j] = aux_rdata_i[127:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (atag_valid_q[VRF_RD_LAT-1] && aux_rvalid_i) begin
      for (int j = 0; j < MAX_TOKENS; j++) begin
        if (atag_b_q[VRF_RD_LAT-1]) begin
          if (GRP_W'(scale_byte[j] >> GB_LOG) == ret_grp) begin
            scale_q[ret_entry][j] <= aux_rdata_i[32'(scale_word[j])*16+:16];
          end
        end else if (entry_q[ret_entry].kind == SLOT_PV) begin
          if (GRP_W'(prob_byte[j] >> GB_LOG) == ret_grp) begin
            prob_q[ret_entry][j] <= prob_pick[j];
          end
        end
      end
      if (!atag_b_q[VRF_RD_LAT-1] && entry_q[ret_entry].kind == SLOT_RESCALE) begin
        for (int h = 0; h < QHEADS; h++) begin
          if (GRP_W'((h * 4) >> GB_LOG) == ret_grp) begin
            rk_q[ret_entry][h] <= fp32_to_rk(aux_rdata_i[((h*4)%GROUP_BYTES)*8+:32]);
          end
        end
      end
    end
  end

  // ASSERTIONS
  logic kv_wait;
  logic aux_wait;
  logic mac_op;

  assign kv_wait  = kv_valid_o && !kv_ready_i && !flush_valid_i;
  assign aux_wait = aux_valid_o && !aux_ready_i && !flush_valid_i;
  assign mac_op   = mi_i.dec.op inside {OP_QLOAD, OP_QK, OP_PV, OP_RESCALE, OP_ACCRD, OP_ACCCLR};

  `ELK_ASSERT_KNOWN(MiValidKnown, mi_valid_i)
  `ELK_ASSERT(MiIsMac, mi_valid_i |-> mi_i.dec.is_mac && mac_op)
  // A flush may drop a request of its context before the grant.
  `ELK_ASSERT(KvHold, kv_wait |=> flush_valid_i || kv_valid_o && $stable(kv_addr_o))
  `ELK_ASSERT(AuxHold, aux_wait |=> flush_valid_i || aux_valid_o && $stable(aux_addr_o))
  `ELK_ASSERT(AuxReturn, atag_valid_q[VRF_RD_LAT-1] |-> aux_rvalid_i)
  `ELK_ASSERT(AuxNoStray, aux_rvalid_i |-> atag_valid_q[VRF_RD_LAT-1])
  `ELK_ASSERT(QkFormat, fire && head.kind == SLOT_QK |-> head.fmt == q_fmt_q[head.ctx])
  `ELK_ASSERT(PvFormat, fire && head.kind == SLOT_PV |-> head.fmt == acc_fmt_q[head.ctx])
  `ELK_ASSERT(RdCredit, rd_cred_q <= RDC_W'(RD_CREDITS))
  `ELK_ASSERT(LcCredit, lc_cred_q <= LCC_W'(LC_CREDITS))
  `ELK_ASSERT(InflightBound, aux_fire |-> inflight_q[aux_sel] != 2'd3)
  `ELK_COVER(CoverBubble, bubble && head_ready)
  `ELK_COVER(CoverKilledHead, head_valid && killed_q[rd_ptr_q])

endmodule
