// Front end with the command queues, decode and APB registers.
module elk_frontend
  import elk_pkg::*;
  import elk_frontend_pkg::*;
#(
    localparam int unsigned MACS_W = $clog2(NUM_LANES * 32 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND PORT
    input  logic               cmd_valid_i,
    input  logic [  CTX_W-1:0] cmd_ctx_i,
    input  logic [       63:0] cmd_word_i,
    output logic [NUM_CTX-1:0] cmd_ready_o,

    // APB4 SLAVE
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // POOL ROOM
    input logic               quiesce_i,
    input logic [NUM_CTX-1:0] rob_room_i,
    input logic [NUM_CTX-1:0] preg_room_i,
    input logic [NUM_CTX-1:0] load_room_i,
    input logic [NUM_CTX-1:0] store_room_i,
    input logic [NUM_CTX-1:0] arith_room_i,
    input logic [NUM_CTX-1:0] store_data_room_i,

    // REGISTER ROOM
    output logic [NUM_CTX-1:0]      head_valid_o,  // next word has room in every other pool
    output logic [NUM_CTX-1:0][2:0] head_regs_o,
    output logic [NUM_CTX-1:0]      head_take_o,

    // DECODED INSTRUCTIONS
    output logic     dec_valid_o,
    output elk_dec_t dec_o,
    input  logic     dec_ready_i,

    // COMMIT, FLUSH, TRAPS
    input  logic                        cmt_valid_i,
    input  elk_cmt_t                    cmt_i,
    input  logic                        flush_valid_i,
    input  logic          [  CTX_W-1:0] flush_ctx_i,
    input  logic                        trap_valid_i,
    input  logic          [  CTX_W-1:0] trap_ctx_i,
    input  elk_trap_rec_t               trap_rec_i,
    output logic          [NUM_CTX-1:0] resume_o,

    // UNIT REGISTERS
    output elk_reg_req_t                     qos_reg_req_o,
    input  logic         [        31:0]      qos_reg_rdata_i,
    output logic                             xl_inv_valid_o,
    output logic         [SEQ_ID_W-1:0]      xl_inv_seq_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_rob_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_iq_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_preg_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_store_o,
    output logic         [        31:0]      ret_idle_o,
    output logic         [        15:0]      ret_wake_o,

    // CLAIM ENGINE
    output elk_claim_regs_t   claim_regs_o,
    input  logic              claim_busy_i,
    input  logic              claim_head_adv_i,
    input  logic              claim_result_valid_i,
    input  elk_claim_result_t claim_result_i,

    // COUNTER EVENTS
    input logic               cnt_rbeat_i,
    input logic [CLASS_W-1:0] cnt_rbeat_class_i,
    input logic               cnt_rbusy_i,
    input logic [ MACS_W-1:0] cnt_macs_i,
    input logic [        2:0] cnt_vrf_rd_i,
    input logic               cnt_walk_i,
    input logic               cnt_xl_stall_i,
    input logic [    TAG_W:0] cnt_tags_used_i,
    input logic               cnt_mac_busy_i,
    input logic               cnt_mac_wait_i,
    input logic               cnt_alu_busy_i,
    input logic               cnt_alu_wait_i,
    input logic               cnt_kv_conflict_i,
    input logic [ QSAT_W-1:0] cnt_qsat_i,
    input logic               cnt_copies_i,

    output logic cmdq_empty_o
);

  `include "elk_assert.svh"

  // PSTRB and PPROT are ignored by the register map. Commit's register fields are rename's.
  logic unused_inputs;
  assign unused_inputs = ^{pstrb_i, pprot_i, cmt_i.rob, cmt_i.dst, cmt_i.pdst, cmt_i.pold};

  // CONTEXT CONTROL
  logic [NUM_CTX-1:0]             trapped_q;
  logic [NUM_CTX-1:0]             blocked_q;  // a word trapped at decode, waiting for its flush
  logic [NUM_CTX-1:0][INUM_W-1:0] next_inum_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_next_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_next_d;
  logic [NUM_CTX-1:0]             flush_now;
  logic [NUM_CTX-1:0]             trap_now;
  logic [NUM_CTX-1:0]             resume;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_events
    assign flush_now[c] = flush_valid_i && (flush_ctx_i == CTX_W'(c));
    assign trap_now[c]  = trap_valid_i && (trap_ctx_i == CTX_W'(c));
  end

  // COMMAND QUEUES
  logic [NUM_CTX-1:0]       push;
  logic [NUM_CTX-1:0]       pop;
  logic [NUM_CTX-1:0][63:0] head_word;
  logic [NUM_CTX-1:0]       queue_empty;
  logic [NUM_CTX-1:0]       queue_full;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cmdq
    logic [$clog2(CMDQ_DEPTH+1)-1:0] count;

    // A trapped context takes words and drops them until it is resumed. The internal reset
    // gates ready directly, so that words are taken from the first edge after its release.
    assign cmd_ready_o[c] = rst_ni && !quiesce_i && (trapped_q[c] || !queue_full[c]);
    assign push[c] = cmd_valid_i && (cmd_ctx_i == CTX_W'(c)) && cmd_ready_o[c] && !trapped_q[c]
                  && !flush_now[c];

    elk_frontend_fifo #(
        .DEPTH(CMDQ_DEPTH),
        .WIDTH(64)
    ) u_cmdq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(flush_now[c]),
        .push_i (push[c]),
        .data_i (cmd_word_i),
        .pop_i  (pop[c]),
        .data_o (head_word[c]),
        .empty_o(queue_empty[c]),
        .full_o (queue_full[c]),
        .count_o(count)
    );

    `ELK_ASSERT(a_count_known, !$isunknown(count))
  end

  // CONFIGURATION STATE
  elk_ctx_cfg_t [NUM_CTX-1:0] spec_cfg;
  logic         [NUM_CTX-1:0] effect_room;
  logic                       fire;
  logic         [NUM_CTX-1:0] apply;
  logic         [  CTX_W-1:0] pick_ctx;
  elk_dec_t                   pick_dec;

  elk_cfg_state u_cfg_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dec_fire_i   (apply),
      .dec_word_i   (head_word),
      .spec_o       (spec_cfg),
      .effect_room_o(effect_room),
      .cmt_valid_i  (cmt_valid_i),
      .cmt_ctx_i    (cmt_i.ctx),
      .cmt_op_i     (cmt_i.op),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i)
  );

  // Registers a word writes, from the opcode and group size alone.
  function automatic logic [2:0] op_dst_regs(input elk_op_e op, input logic [2:0] nreg);
    case (op)
      OP_SGATHER, OP_QK, OP_RMAX, OP_RSUM, OP_RSUMB: return 3'd1;
      OP_GATHER, OP_LOAD, OP_ACCRD: return nreg;
      OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR, OP_VADDI, OP_VMULI, OP_VMAXI:
      return nreg;
      OP_EXP2, OP_RECIP, OP_CEIL, OP_VMOV, OP_CVTFB, OP_CVTBF: return nreg;
      OP_EXP2B: return (nreg + 3'd1) >> 1;
      default: return 3'd0;
    endcase
  endfunction

  // DECODE, ONE DECODER A CONTEXT
  elk_dec_t [NUM_CTX-1:0] head_dec;
  logic     [NUM_CTX-1:0] other_room;  // every pool but the registers
  logic     [NUM_CTX-1:0] eligible;
  logic     [NUM_CTX-1:0] waits_rob;  // a word ready to decode, held by one pool
  logic     [NUM_CTX-1:0] waits_preg;
  logic     [NUM_CTX-1:0] waits_iq;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_decode
    elk_op_e    head_op;
    elk_queue_e head_queue;
    logic       queue_room;
    logic       effect_ok;

    elk_decoder u_decoder (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (!queue_empty[c]),
        .word_i  (head_word[c]),
        .cfg_i   (spec_cfg[c]),
        .op_o    (head_dec[c].op),
        .queue_o (head_dec[c].queue),
        .is_mac_o(head_dec[c].is_mac),
        .trap_o  (head_dec[c].trap),
        .src_a_o (head_dec[c].src_a),
        .src_b_o (head_dec[c].src_b),
        .src_c_o (head_dec[c].src_c),
        .dst_o   (head_dec[c].dst),
        .snap_o  (head_dec[c].cfg)
    );

    assign head_dec[c].ctx  = CTX_W'(c);
    assign head_dec[c].inum = next_inum_q[c];
    assign head_dec[c].word = head_word[c];
    assign apply[c]         = pop[c] && (head_dec[c].trap == TRAP_NONE);

    // Room is judged from the opcode alone, to keep the decoder off the pick path.
    assign head_op          = word_op(head_word[c]);
    assign head_queue       = op_queue(head_op);

    always_comb begin
      case (head_queue)
        Q_LOAD:  queue_room = load_room_i[c];
        Q_STORE: begin
          queue_room = store_room_i[c] &&
                       ((head_op == OP_FENCE) || (head_op == OP_CLAIM) || store_data_room_i[c]);
        end
        Q_ARITH: queue_room = arith_room_i[c];
        default: queue_room = 1'b1;
      endcase
    end

    assign effect_ok = !op_has_effect(head_op) || effect_room[c];
    assign other_room[c] = !queue_empty[c] && !trapped_q[c] && !blocked_q[c] && rob_room_i[c]
                        && queue_room && effect_ok;
    assign eligible[c] = other_room[c] && preg_room_i[c];
    assign head_regs_o[c] = op_dst_regs(head_op, word_nreg(head_word[c]));

    assign waits_rob[c] = !queue_empty[c] && !trapped_q[c] && !blocked_q[c] && !rob_room_i[c];
    assign waits_preg[c] = !queue_empty[c] && !trapped_q[c] && !blocked_q[c] && !preg_room_i[c];
    assign waits_iq[c] = !queue_empty[c] && !trapped_q[c] && !blocked_q[c] && !queue_room;
  end

  // ROUND-ROBIN PICK
  logic                 out_valid_q;
  elk_dec_t             out_q;
  logic                 out_kill;
  logic                 out_free;
  logic     [CTX_W-1:0] last_q;
  logic                 pick_valid;

  always_comb begin
    pick_valid = 1'b0;
    pick_ctx   = last_q;
    for (int step = 1; step <= NUM_CTX; step++) begin
      logic [CTX_W-1:0] cand;
      cand = last_q + CTX_W'(step);
      if (!pick_valid && eligible[cand]) begin
        pick_valid = 1'b1;
        pick_ctx   = cand;
      end
    end
  end

  assign pick_dec = head_dec[pick_ctx];
  assign out_kill = out_valid_q && flush_now[out_q.ctx];
  assign out_free = !out_valid_q || dec_ready_i || out_kill;
  // A context being flushed is kept out of the fire rather than the pick, so that the flush does
  // not pass through the round robin. The cycle's pick is lost, which a flush can afford.
  assign fire     = pick_valid && out_free && !flush_now[pick_ctx];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pop
    assign pop[c] = fire && (pick_ctx == CTX_W'(c));
  end

  assign head_valid_o = other_room;
  assign head_take_o  = pop;

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      last_q      <= '0;
    end else begin
      if (fire) begin
        out_valid_q <= 1'b1;
        last_q      <= pick_ctx;
      end else if (out_free) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      out_q <= pick_dec;
    end
  end

  // A flushed instruction is withdrawn in the flush cycle, so rename never sees it.
  assign dec_valid_o = out_valid_q && !out_kill;
  assign dec_o       = out_q;

  // NUMBERING AND TRAP STATE
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign cmt_next_d[c] = (cmt_valid_i && (cmt_i.ctx == CTX_W'(c))) ? cmt_i.inum + 1'b1
                                                                      : cmt_next_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trapped_q[c]   <= 1'b0;
        blocked_q[c]   <= 1'b0;
        next_inum_q[c] <= '0;
        cmt_next_q[c]  <= '0;
      end else begin
        cmt_next_q[c] <= cmt_next_d[c];

        if (flush_now[c]) begin
          trapped_q[c] <= 1'b1;
        end else if (resume[c]) begin
          trapped_q[c] <= 1'b0;
        end

        if (flush_now[c]) begin
          blocked_q[c] <= 1'b0;
        end else if (pop[c] && !apply[c]) begin
          blocked_q[c] <= 1'b1;
        end

        // After a flush the next word takes the number of the oldest uncommitted instruction,
        // which is the trapping one.
        if (trap_now[c] && (trapped_q[c] || flush_now[c])) begin
          next_inum_q[c] <= trap_rec_i.inum;
        end else if (flush_now[c]) begin
          next_inum_q[c] <= cmt_next_d[c];
        end else if (pop[c]) begin
          next_inum_q[c] <= next_inum_q[c] + 1'b1;
        end
      end
    end
  end

  // REGISTER BLOCK AND COUNTERS
  logic [COUNTER_SLOTS-1:0][63:0] count;
  logic                           count_clear;
  logic [      NUM_CTX-1:0]       drained;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_drained
    assign drained[c] = queue_empty[c] && (next_inum_q[c] == cmt_next_q[c]);
  end

  // Counting from the numbers also covers instructions in the rename and dispatch registers,
  // which no idle signal of their own reports.
  assign cmdq_empty_o = &drained;

  elk_apb_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .hold_i              (quiesce_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .trapped_i           (trapped_q),
      .cmdq_empty_i        (queue_empty),
      .drained_i           (drained),
      .trap_valid_i        (trap_valid_i),
      .trap_ctx_i          (trap_ctx_i),
      .trap_rec_i          (trap_rec_i),
      .resume_o            (resume),
      .irq_o               (irq_o),
      .qos_reg_req_o       (qos_reg_req_o),
      .qos_reg_rdata_i     (qos_reg_rdata_i),
      .xl_inv_valid_o      (xl_inv_valid_o),
      .xl_inv_seq_o        (xl_inv_seq_o),
      .cap_rob_o           (cap_rob_o),
      .cap_iq_o            (cap_iq_o),
      .cap_preg_o          (cap_preg_o),
      .cap_store_o         (cap_store_o),
      .ret_idle_o          (ret_idle_o),
      .ret_wake_o          (ret_wake_o),
      .claim_regs_o        (claim_regs_o),
      .claim_busy_i        (claim_busy_i),
      .claim_head_adv_i    (claim_head_adv_i),
      .claim_result_valid_i(claim_result_valid_i),
      .claim_result_i      (claim_result_i),
      .count_i             (count),
      .count_clear_o       (count_clear)
  );

  assign resume_o = resume;

  // A decode stall cycle is one in which no word leaves decode while a waiting word is held by
  // a full pool. A cycle held by more than one pool counts for each.
  logic stall_rob;
  logic stall_preg;
  logic stall_iq;

  assign stall_rob  = !fire && |waits_rob;
  assign stall_preg = !fire && |waits_preg;
  assign stall_iq   = !fire && |waits_iq;

  elk_perf_counters #(
      .MACS_W(MACS_W)
  ) u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (count_clear),
      .rbeat_i      (cnt_rbeat_i),
      .rbeat_class_i(cnt_rbeat_class_i),
      .rbusy_i      (cnt_rbusy_i),
      .macs_i       (cnt_macs_i),
      .vrf_rd_i     (cnt_vrf_rd_i),
      .walk_i       (cnt_walk_i),
      .xl_stall_i   (cnt_xl_stall_i),
      .tags_used_i  (cnt_tags_used_i),
      .cmt_valid_i  (cmt_valid_i),
      .cmt_ctx_i    (cmt_i.ctx),
      .mac_busy_i   (cnt_mac_busy_i),
      .alu_busy_i   (cnt_alu_busy_i),
      .mac_wait_i   (cnt_mac_wait_i),
      .alu_wait_i   (cnt_alu_wait_i),
      .stall_rob_i  (stall_rob),
      .stall_preg_i (stall_preg),
      .stall_iq_i   (stall_iq),
      .kv_conflict_i(cnt_kv_conflict_i),
      .qsat_i       (cnt_qsat_i),
      .copies_i     (cnt_copies_i),
      .count_o      (count)
  );

  // ASSERTIONS
  `ELK_ASSERT_INIT(a_ctx_pow2, NUM_CTX == (1 << CTX_W))
  `ELK_ASSERT(a_dec_hold, dec_valid_o && !dec_ready_i |=> $stable(dec_o)
                          && (dec_valid_o || out_kill))
  `ELK_ASSERT(a_dec_known, dec_valid_o |-> !$isunknown(dec_o))
  `ELK_ASSERT(a_cmd_known, cmd_valid_i |-> !$isunknown({cmd_ctx_i, cmd_word_i}))
  `ELK_ASSERT(a_one_pop, $onehot0(pop))
  `ELK_ASSERT(a_trap_q_none, dec_valid_o && dec_o.trap != TRAP_NONE |-> dec_o.queue == Q_NONE)
  `ELK_ASSERT(a_trapped_empty, |(trapped_q & ~queue_empty) == 1'b0)
  `ELK_COVER(c_back_to_back, fire && out_valid_q && dec_ready_i && pick_ctx != out_q.ctx)
  `ELK_COVER(c_discard, cmd_valid_i && cmd_ready_o[cmd_ctx_i] && trapped_q[cmd_ctx_i])

endmodule
