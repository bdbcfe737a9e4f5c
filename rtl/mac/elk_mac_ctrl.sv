// MAC array stream slots, oldest-first pick and the KV request register.
module elk_mac_ctrl
  import elk_pkg::*;
  import elk_mac_pkg::*;
#(
    parameter int unsigned RD_CREDITS = 8,
    parameter int unsigned LC_CREDITS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  logic                   mi_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // previous mappings are for commit
    input  elk_uop_t               mi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [NUM_CTX-1:0] mi_credit_o,

    // WRITTEN BITS
    input logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_i,
    input logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid_i,
    input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done_i,

    // AUXILIARY READ PORT
    output logic                        aux_valid_o,
    output elk_vrf_addr_t               aux_addr_o,
    input  logic                        aux_gnt_i,
    input  logic                        aux_rvalid_i,
    input  logic          [GROUP_W-1:0] aux_rdata_i,

    // KV READ PORT
    output logic          kv_valid_o,
    output elk_vrf_addr_t kv_addr_o,
    input  logic          kv_gnt_i,

    // FLUSH, EPOCHS AND LANES
    input logic                            flush_valid_i,
    input logic [  CTX_W-1:0]              flush_ctx_i,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,
    input logic                            lanes_on_i,

    // SCORE BUFFERS AND CREDITS
    input  logic                   sbuf_free_i,
    input  logic      [SBUF_W-1:0] sbuf_idx_i,
    output logic                   sbuf_alloc_o,
    output mac_slot_t              sbuf_slot_o,
    output logic      [   TOK_W:0] sbuf_ntok_o,
    input  logic                   rd_ret_i,
    input  logic                   lc_ret_i,

    // SLOT OUT
    output mac_slot_t                        slot_o,
    output logic      [QHEADS-1:0][    15:0] prob_o,
    output logic      [      15:0]           pscale_o,
    output logic      [QHEADS-1:0][RK_W-1:0] rk_o,
    output logic                             busy_o,
    output logic                             wait_o
);

  `include "elk_assert.svh"

  localparam int unsigned GB_LOG = $clog2(GROUP_BYTES);
  localparam int unsigned RDC_W = $clog2(RD_CREDITS + 1);
  localparam int unsigned LCC_W = $clog2(LC_CREDITS + 1);
  localparam int unsigned DEPTH = MAC_SLOT_DEPTH;

  // SLOT STATE
  mac_instr_t  [NUM_ENTRIES-1:0]                  entry_q;
  logic        [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;  // row entry arrived before column
  logic        [    NUM_CTX-1:0][ SLOT_PTR_W-1:0] head_q;
  logic        [    NUM_CTX-1:0][ SLOT_PTR_W-1:0] tail_q;
  logic        [    NUM_CTX-1:0][   SLOT_PTR_W:0] count_q;
  logic        [    NUM_CTX-1:0][ SLOT_CNT_W-1:0] cnt_q;  // next slot of the head instruction
  logic        [    NUM_CTX-1:0][     SBUF_W-1:0] cur_sbuf_q;
  logic        [    NUM_CTX-1:0]                  kv_ok_q;  // next KV group is written
  logic        [    NUM_CTX-1:0]                  qload_wait_q;  // query load picked last cycle
  logic        [    NUM_CTX-1:0]                  qload_byte_q;  // 8-bit pass of the group next
  logic        [    NUM_CTX-1:0]                  credit_q;
  elk_kv_fmt_e [    NUM_CTX-1:0]                  q_fmt_q;
  elk_kv_fmt_e [    NUM_CTX-1:0]                  acc_fmt_q;
  logic        [      RDC_W-1:0]                  rd_cred_q;
  logic        [      LCC_W-1:0]                  lc_cred_q;

  // ENQUEUE
  mac_instr_t                                     new_instr;
  logic        [           63:0]                  word;
  logic        [            8:0]                  byte_first;
  logic        [            8:0]                  byte_end;
  logic                                           new_a;
  logic                                           new_b;
  logic        [      GRP_W-1:0]                  new_a_first;
  logic        [      GRP_W-1:0]                  new_a_last;
  logic        [      GRP_W-1:0]                  new_b_first;
  logic        [      GRP_W-1:0]                  new_b_last;
  logic                                           enq;
  logic        [    ENTRY_W-1:0]                  enq_entry;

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
    new_instr.epoch = epoch_i[mi_i.dec.ctx];
    new_instr.rob = mi_i.rob;
    new_instr.fmt = mi_i.dec.cfg.fmt;
    new_instr.nreg = word_nreg(word);
    new_instr.ntok = (mi_i.dec.cfg.fmt == KV_BF16) ?
        (TOK_W + 1)'((32'(word_nreg(word)) * REG_BYTES) >> 8) :
        (TOK_W + 1)'((32'(word_nreg(word)) * REG_BYTES) >> 7);
    new_instr.slice = (mi_i.dec.op == OP_ACCRD) ? word[5:0] : {1'b0, word[4:0]};
    new_instr.so = word[6:0];
    new_instr.po = word[11:8];
    new_instr.mk = mi_i.dec.op == OP_QK && word[16];
    new_instr.mo = word[15:8];
    new_instr.src = mi_i.psrc_a;
    new_instr.prob_reg = mi_i.psrc_b[0];
    new_instr.scale_reg = mi_i.psrc_c;
    new_instr.dst = mi_i.pdst;

    // Auxiliary groups: probabilities, masks or rescale exponents from vs2, INT8 scales from vs3.
    new_a = 1'b0;
    new_a_first = '0;
    new_a_last = '0;
    if (new_instr.mk) begin
      byte_first = 9'(new_instr.mo);
      byte_end   = 9'(new_instr.mo) + 9'(new_instr.ntok) - 9'd1;
    end else begin
      byte_first = 9'({new_instr.po, 4'd0});
      byte_end   = 9'({new_instr.po, 4'd0}) + 9'({new_instr.ntok, 4'd0}) - 9'd1;
    end
    if (new_instr.kind == SLOT_PV || new_instr.mk) begin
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

  assign enq = mi_valid_i && !(flush_valid_i && flush_ctx_i == mi_i.dec.ctx);
  assign enq_entry = ENTRY_W'(32'(mi_i.dec.ctx) * DEPTH) + ENTRY_W'(tail_q[mi_i.dec.ctx]);

  // OPERAND FETCH
  logic [NUM_ENTRIES-1:0]                                   aux_ready;
  logic [NUM_ENTRIES-1:0][MAX_TOKENS-1:0][QHEADS-1:0][15:0] prob_q;
  logic [NUM_ENTRIES-1:0][MAX_TOKENS-1:0][      15:0]       scale_q;
  logic [NUM_ENTRIES-1:0][    QHEADS-1:0][  RK_W-1:0]       rk_q;
  logic                                                     aux_busy;

  elk_mac_aux u_aux (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_i        (entry_q),
      .head_i         (head_q),
      .enq_i          (enq),
      .enq_entry_i    (enq_entry),
      .new_a_i        (new_a),
      .new_b_i        (new_b),
      .new_a_first_i  (new_a_first),
      .new_a_last_i   (new_a_last),
      .new_b_first_i  (new_b_first),
      .new_b_last_i   (new_b_last),
      .written_i      (written_i),
      .wr_done_valid_i(wr_done_valid_i),
      .wr_done_i      (wr_done_i),
      .aux_valid_o    (aux_valid_o),
      .aux_addr_o     (aux_addr_o),
      .aux_gnt_i      (aux_gnt_i),
      .aux_rvalid_i   (aux_rvalid_i),
      .aux_rdata_i    (aux_rdata_i),
      .flush_valid_i  (flush_valid_i),
      .flush_ctx_i    (flush_ctx_i),
      .ready_o        (aux_ready),
      .prob_o         (prob_q),
      .scale_o        (scale_q),
      .rk_o           (rk_q),
      .busy_o         (aux_busy)
  );

  // NEXT SLOT OF EACH CONTEXT
  // Everything below comes from registers, so the pick only chooses among ready candidates.
  logic          [NUM_CTX-1:0][ENTRY_W-1:0]       head_entry;
  mac_instr_t    [NUM_CTX-1:0]                    head;
  logic          [NUM_CTX-1:0]                    has;
  logic          [NUM_CTX-1:0]                    has_next;
  logic          [NUM_CTX-1:0]                    needs_kv;
  logic          [NUM_CTX-1:0]                    last_slot;
  logic          [NUM_CTX-1:0]                    lane_state;
  logic          [NUM_CTX-1:0]                    credit_ok;
  logic          [NUM_CTX-1:0]                    bubble;
  logic          [NUM_CTX-1:0]                    eligible;
  logic          [NUM_CTX-1:0]                    flush_hit;
  mac_slot_t     [NUM_CTX-1:0]                    cand_slot;
  logic          [NUM_CTX-1:0][ QHEADS-1:0][15:0] cand_prob;
  logic          [NUM_CTX-1:0][       15:0]       cand_pscale;
  elk_vrf_addr_t [NUM_CTX-1:0]                    cand_addr;
  elk_vrf_addr_t [NUM_CTX-1:0]                    next_addr;
  elk_vrf_addr_t [NUM_CTX-1:0]                    new_addr;
  logic          [NUM_CTX-1:0]                    look_stay;
  logic          [NUM_CTX-1:0]                    look_next;
  logic          [NUM_CTX-1:0]                    look_new;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [SLOT_CNT_W:0] nslots;
      logic [SLOT_CNT_W-1:0] cnt;
      logic [SLOT_CNT_W-1:0] cnt_next;
      logic [ENTRY_W-1:0] behind;
      logic [2:0] glog;
      logic [8:0] img_group;
      logic [9:0] first_elem;
      logic [6:0] dim0;
      elk_kv_fmt_e layout;
      mac_slot_t s;

      cnt = cnt_q[c];
      head_entry[c] = ENTRY_W'(c * DEPTH) + ENTRY_W'(head_q[c]);
      behind = ENTRY_W'(c * DEPTH) + ENTRY_W'(SLOT_PTR_W'(head_q[c] + SLOT_PTR_W'(1)));
      head[c] = entry_q[head_entry[c]];
      has[c] = count_q[c] != '0;
      has_next[c] = count_q[c] > (SLOT_PTR_W + 1)'(1);
      flush_hit[c] = flush_valid_i && flush_ctx_i == CTX_W'(c);

      nslots = (head[c].kind == SLOT_RESCALE || head[c].kind == SLOT_CLEAR) ?
          (SLOT_CNT_W + 1)'(ACC_ROWS) : (SLOT_CNT_W + 1)'({head[c].nreg, 2'b00});
      last_slot[c] = (SLOT_CNT_W + 1)'(cnt) == nslots - (SLOT_CNT_W + 1)'(1) &&
          (head[c].kind != SLOT_QLOAD || qload_byte_q[c]);
      needs_kv[c] = head[c].kind inside {SLOT_QK, SLOT_PV, SLOT_QLOAD};
      lane_state[c] = head[c].kind != SLOT_QK && head[c].kind != SLOT_ACCRD;
      credit_ok[c] = !(head[c].kind == SLOT_QK && cnt == '0 && !sbuf_free_i) &&
          !(head[c].kind == SLOT_ACCRD && rd_cred_q == '0) &&
          !(lane_state[c] && last_slot[c] && lc_cred_q == '0);
      bubble[c] = qload_wait_q[c] && head[c].kind == SLOT_QK;
      eligible[c] = has[c] && aux_ready[head_entry[c]] && lanes_on_i && credit_ok[c] &&
          !bubble[c] && (!needs_kv[c] || kv_ok_q[c]);

      // KV groups: this one, the one after, and the first of the entry behind the head
      cnt_next = cnt + SLOT_CNT_W'(1);
      cand_addr[c].preg = head[c].src[cnt[SLOT_CNT_W-1:2]];
      cand_addr[c].group = cnt[1:0];
      next_addr[c].preg = head[c].src[cnt_next[SLOT_CNT_W-1:2]];
      next_addr[c].group = cnt_next[1:0];
      new_addr[c].preg = entry_q[behind].src[0];
      new_addr[c].group = '0;
      look_stay[c] = group_written(written_i, wr_done_valid_i, wr_done_i, cand_addr[c]);
      look_next[c] = group_written(written_i, wr_done_valid_i, wr_done_i, next_addr[c]);
      look_new[c] = group_written(written_i, wr_done_valid_i, wr_done_i, new_addr[c]);

      // Slot fields
      s = '0;
      s.valid = 1'b1;
      s.live = 1'b1;
      s.kind = head[c].kind;
      s.ctx = CTX_W'(c);
      s.epoch = head[c].epoch;
      s.fmt = head[c].fmt;
      s.last = last_slot[c];
      s.rob = head[c].rob;
      s.sbuf = (cnt == '0) ? sbuf_idx_i : cur_sbuf_q[c];
      s.preg = (head[c].kind == SLOT_QK) ? head[c].dst[0] : head[c].dst[cnt[SLOT_CNT_W-1:2]];
      s.dgroup = cnt[1:0];
      glog = (head[c].fmt == KV_BF16) ? 3'($clog2(256 / GROUP_BYTES)) :
          3'($clog2(128 / GROUP_BYTES));
      s.token = TOK_W'(cnt >> glog);
      s.grp = TGRP_W'(cnt & ((SLOT_CNT_W'(1) << glog) - SLOT_CNT_W'(1)));
      s.tok_first = s.grp == '0;
      s.tok_last = 32'(s.grp) == (32'(1) << glog) - 1;
      if (head[c].kind == SLOT_RESCALE || head[c].kind == SLOT_CLEAR) begin
        s.grp = TGRP_W'(cnt);
      end
      s.kscale = scale_q[head_entry[c]][s.token];

      // The latch of an unmasked entry holds stale probabilities, so its mask is forced to ones.
      s.mask = head[c].mk ? prob_q[head_entry[c]][s.token][0][QHEADS-1:0] : '1;

      // Query load and readout place a run of dimensions of one head. Every query group is
      // loaded twice, in the BF16 layout and then in the 8-bit one, because the lanes keep the
      // query in both and a later QLOAD may change the format.
      img_group = 9'({head[c].slice, 2'b00}) + 9'(cnt);
      layout = qload_byte_q[c] ? KV_FP8 : KV_BF16;
      if (head[c].kind == SLOT_ACCRD) begin
        layout = acc_fmt_q[c];
        first_elem = 10'(img_group) * 10'(GROUP_BYTES / 4);
      end else begin
        first_elem = 10'(img_group) * 10'(GROUP_BYTES / 2);
      end
      dim0 = first_elem[6:0];
      if (head[c].kind == SLOT_QLOAD || head[c].kind == SLOT_ACCRD) begin
        s.fmt  = layout;
        s.head = first_elem[9:7];
        if (layout == KV_BF16) begin
          s.grp = TGRP_W'(dim0 >> (GB_LOG - 1));
          s.off = OFF_W'(dim0 & 7'(GROUP_BYTES / 2 - 1));
        end else begin
          s.grp = TGRP_W'(dim0 >> GB_LOG);
          s.off = OFF_W'(dim0 & 7'(GROUP_BYTES - 1));
        end
      end
      cand_slot[c]   = s;
      cand_prob[c]   = prob_q[head_entry[c]][s.token];
      cand_pscale[c] = scale_q[head_entry[c]][s.token];
    end
  end

  // OLDEST-FIRST PICK
  logic [NUM_CTX-1:0] pick;
  logic [  CTX_W-1:0] pick_ctx;
  logic [NUM_CTX-1:0] fire;
  logic [NUM_CTX-1:0] take;
  logic               take_any;

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      pick[c] = eligible[c];
      for (int d = 0; d < NUM_CTX; d++) begin
        if (d != c && eligible[d] && older_q[head_entry[d]][head_entry[c]]) begin
          pick[c] = 1'b0;
        end
      end
      if (pick[c]) begin
        pick_ctx = CTX_W'(c);
      end
    end
  end

  // The register file always grants the KV read (KvNeverRefused), so the pick never waits.
  assign fire     = pick;
  assign take     = fire & ~flush_hit;
  assign take_any = |take;

  // ISSUE REGISTER
  mac_slot_t                            issue_q;
  logic          [QHEADS-1:0][    15:0] issue_prob_q;
  logic          [      15:0]           issue_pscale_q;
  logic          [QHEADS-1:0][RK_W-1:0] issue_rk_q;
  logic                                 kv_valid_q;
  elk_vrf_addr_t                        kv_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= '0;
      kv_valid_q <= 1'b0;
      kv_addr_q  <= '0;
    end else begin
      issue_q       <= cand_slot[pick_ctx];
      issue_q.valid <= take_any;
      kv_valid_q    <= take_any && needs_kv[pick_ctx];
      kv_addr_q     <= cand_addr[pick_ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    issue_prob_q   <= cand_prob[pick_ctx];
    issue_pscale_q <= cand_pscale[pick_ctx];
    issue_rk_q     <= rk_q[head_entry[pick_ctx]];
  end

  assign kv_valid_o = kv_valid_q;
  assign kv_addr_o  = kv_addr_q;

  always_comb begin
    slot_o      = issue_q;
    slot_o.read = kv_valid_q;
  end

  assign prob_o       = issue_prob_q;
  assign pscale_o     = issue_pscale_q;
  assign rk_o         = issue_rk_q;

  // SCORE BUFFER ALLOCATION
  assign sbuf_alloc_o = take_any && head[pick_ctx].kind == SLOT_QK && cnt_q[pick_ctx] == '0;
  assign sbuf_slot_o  = cand_slot[pick_ctx];
  assign sbuf_ntok_o  = head[pick_ctx].ntok;

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      cnt_q        <= '0;
      cur_sbuf_q   <= '0;
      kv_ok_q      <= '0;
      qload_wait_q <= '0;
      qload_byte_q <= '0;
      credit_q     <= '0;
      q_fmt_q      <= {NUM_CTX{KV_BF16}};
      acc_fmt_q    <= {NUM_CTX{KV_BF16}};
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic enq_c;
        logic pop_c;
        enq_c = enq && mi_i.dec.ctx == CTX_W'(c);
        pop_c = fire[c] && last_slot[c];
        if (flush_hit[c]) begin
          head_q[c]       <= tail_q[c];
          count_q[c]      <= '0;
          cnt_q[c]        <= '0;
          kv_ok_q[c]      <= 1'b0;
          qload_wait_q[c] <= 1'b0;
          qload_byte_q[c] <= 1'b0;
          credit_q[c]     <= 1'b0;
        end else begin
          count_q[c] <= count_q[c] + (SLOT_PTR_W + 1)'(enq_c) - (SLOT_PTR_W + 1)'(pop_c);
          if (pop_c) begin
            head_q[c]  <= head_q[c] + SLOT_PTR_W'(1);
            cnt_q[c]   <= '0;
            kv_ok_q[c] <= has_next[c] && look_new[c];
          end else if (fire[c] && head[c].kind == SLOT_QLOAD && !qload_byte_q[c]) begin
            kv_ok_q[c] <= look_stay[c];
          end else if (fire[c]) begin
            cnt_q[c]   <= cnt_q[c] + SLOT_CNT_W'(1);
            kv_ok_q[c] <= look_next[c];
          end else begin
            kv_ok_q[c] <= has[c] && look_stay[c];
          end
          if (enq_c) begin
            tail_q[c] <= tail_q[c] + SLOT_PTR_W'(1);
          end
          qload_wait_q[c] <= fire[c] && head[c].kind == SLOT_QLOAD;
          if (fire[c] && head[c].kind == SLOT_QLOAD) begin
            qload_byte_q[c] <= !qload_byte_q[c];
          end
          credit_q[c] <= pop_c;
        end
        if (take[c] && head[c].kind == SLOT_QK && cnt_q[c] == '0) begin
          cur_sbuf_q[c] <= sbuf_idx_i;
        end
        if (take[c] && head[c].kind == SLOT_QLOAD && cnt_q[c] == '0) begin
          q_fmt_q[c] <= head[c].fmt;
        end
        if (take[c] && head[c].kind == SLOT_CLEAR) begin
          acc_fmt_q[c] <= head[c].fmt;
        end
      end
    end
  end

  // The issue unit refills its credits itself in the flush cycle.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_credit
    assign mi_credit_o[c] = credit_q[c] && !flush_hit[c];
  end

  // ENTRIES AND AGE ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      older_q <= '0;
    end else if (enq) begin
      entry_q[enq_entry] <= new_instr;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        older_q[enq_entry][e] <= 1'b0;
        older_q[e][enq_entry] <= 1'b1;
      end
    end
  end

  // QUEUE CREDITS
  logic rd_take;
  logic lc_take;

  assign rd_take = take_any && head[pick_ctx].kind == SLOT_ACCRD;
  assign lc_take = take_any && lane_state[pick_ctx] && last_slot[pick_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cred_q <= RDC_W'(RD_CREDITS);
      lc_cred_q <= LCC_W'(LC_CREDITS);
    end else begin
      rd_cred_q <= rd_cred_q - RDC_W'(rd_take) + RDC_W'(rd_ret_i);
      lc_cred_q <= lc_cred_q - LCC_W'(lc_take) + LCC_W'(lc_ret_i);
    end
  end

  // STATUS
  assign busy_o = (|count_q) || issue_q.valid || aux_busy;
  assign wait_o = |(has & needs_kv & ~look_stay);

  // ASSERTIONS
  logic mac_op;

  assign mac_op = mi_i.dec.op inside {OP_QLOAD, OP_QK, OP_PV, OP_RESCALE, OP_ACCRD, OP_ACCCLR};

  `ELK_ASSERT_KNOWN(MiValidKnown, mi_valid_i)
  `ELK_ASSERT(MiIsMac, mi_valid_i |-> mi_i.dec.is_mac && mac_op)
  `ELK_ASSERT(SlotCredit, enq |-> count_q[mi_i.dec.ctx] < (SLOT_PTR_W + 1)'(DEPTH))
  `ELK_ASSERT(PickOne, $onehot0(pick))
  `ELK_ASSERT(KvNeverRefused, kv_valid_o |-> kv_gnt_i)
  `ELK_ASSERT(KvWritten, kv_valid_o |-> written_i[kv_addr_o.preg][kv_addr_o.group])
  `ELK_ASSERT(AuxWritten, aux_valid_o |-> written_i[aux_addr_o.preg][aux_addr_o.group])
  `ELK_ASSERT(KvHasSlot, kv_valid_o |-> issue_q.valid)
  `ELK_ASSERT(
      QkFormat,
      take_any && head[pick_ctx].kind == SLOT_QK |-> head[pick_ctx].fmt == q_fmt_q[pick_ctx])
  `ELK_ASSERT(
      PvFormat,
      take_any && head[pick_ctx].kind == SLOT_PV |-> head[pick_ctx].fmt == acc_fmt_q[pick_ctx])
  `ELK_ASSERT(SlotContext, has[pick_ctx] && pick != '0 |-> head[pick_ctx].ctx == pick_ctx)
  `ELK_ASSERT(MaskInRegister,
              enq && new_instr.mk |-> 9'(new_instr.mo) + 9'(new_instr.ntok) <= 9'(REG_BYTES))
  `ELK_ASSERT(MaskOnlyQk, enq && new_instr.mk |-> new_instr.kind == SLOT_QK && new_a)
  `ELK_ASSERT(RdCredit, rd_cred_q <= RDC_W'(RD_CREDITS))
  `ELK_ASSERT(LcCredit, lc_cred_q <= LCC_W'(LC_CREDITS))

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_qload_check
    `ELK_ASSERT(QloadBothLayouts, qload_byte_q[c] |-> has[c] && head[c].kind == SLOT_QLOAD)
  end

  `ELK_COVER(CoverSwitch, take_any && issue_q.valid && issue_q.ctx != pick_ctx)
  `ELK_COVER(CoverStalledWhileOtherGoes, take_any && (has & needs_kv & ~kv_ok_q) != '0)
  `ELK_COVER(CoverBubble, bubble != '0 && pick != '0)
  `ELK_COVER(CoverMaskStraddle, enq && new_instr.mk && new_a_first != new_a_last)

endmodule
