// Auxiliary operand fetch of the MAC slots into per-entry operand latches.
module elk_mac_aux
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SLOT ENTRIES
    /* verilator lint_off UNUSEDSIGNAL */  // the fetch reads the operand fields only
    input mac_instr_t [NUM_ENTRIES-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CTX-1:0][SLOT_PTR_W-1:0] head_i,
    input logic enq_i,
    input logic [ENTRY_W-1:0] enq_entry_i,
    input logic new_a_i,
    input logic new_b_i,
    input logic [GRP_W-1:0] new_a_first_i,
    input logic [GRP_W-1:0] new_a_last_i,
    input logic [GRP_W-1:0] new_b_first_i,
    input logic [GRP_W-1:0] new_b_last_i,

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

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    // OPERANDS
    output logic [NUM_ENTRIES-1:0]                                   ready_o,
    output logic [NUM_ENTRIES-1:0][MAX_TOKENS-1:0][QHEADS-1:0][15:0] prob_o,
    output logic [NUM_ENTRIES-1:0][MAX_TOKENS-1:0][      15:0]       scale_o,
    output logic [NUM_ENTRIES-1:0][    QHEADS-1:0][  RK_W-1:0]       rk_o,
    output logic                                                     busy_o
);

  `include "elk_assert.svh"

  localparam int unsigned GB_LOG = $clog2(GROUP_BYTES);

  // ENTRY STATE
  logic [NUM_ENTRIES-1:0]            a_todo_q;
  logic [NUM_ENTRIES-1:0]            b_todo_q;
  logic [NUM_ENTRIES-1:0][GRP_W-1:0] a_next_q;
  logic [NUM_ENTRIES-1:0][GRP_W-1:0] a_last_q;
  logic [NUM_ENTRIES-1:0][GRP_W-1:0] b_next_q;
  logic [NUM_ENTRIES-1:0][GRP_W-1:0] b_last_q;
  logic [NUM_ENTRIES-1:0][      1:0] inflight_q;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_ready
    assign ready_o[e] = !a_todo_q[e] && !b_todo_q[e] && inflight_q[e] == 2'd0;
  end

  // CANDIDATE OF EACH CONTEXT
  // The first entry from the head that still needs a group. Entries past the last one never do.
  logic          [NUM_CTX-1:0]              cand_valid;
  logic          [NUM_CTX-1:0][ENTRY_W-1:0] cand_entry;
  logic          [NUM_CTX-1:0]              cand_b;
  elk_vrf_addr_t [NUM_CTX-1:0]              cand_addr;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      cand_valid[c] = 1'b0;
      cand_entry[c] = ENTRY_W'(c * MAC_SLOT_DEPTH);
      for (int k = MAC_SLOT_DEPTH - 1; k >= 0; k--) begin
        logic [ENTRY_W-1:0] e;
        e = ENTRY_W'(c * MAC_SLOT_DEPTH) + ENTRY_W'(SLOT_PTR_W'(head_i[c] + SLOT_PTR_W'(k)));
        if (a_todo_q[e] || b_todo_q[e]) begin
          cand_valid[c] = 1'b1;
          cand_entry[c] = e;
        end
      end
      cand_b[c] = !a_todo_q[cand_entry[c]];
      cand_addr[c].preg = cand_b[c] ? entry_i[cand_entry[c]].scale_reg :
          entry_i[cand_entry[c]].prob_reg;
      cand_addr[c].group = cand_b[c] ? b_next_q[cand_entry[c]] : a_next_q[cand_entry[c]];
    end
  end

  // WRITTEN LOOKUP, ONE CYCLE AHEAD
  // The bit is kept with the address it was looked up for, and a request goes out only while
  // the candidate still has that address.
  elk_vrf_addr_t [NUM_CTX-1:0] look_addr_q;
  logic          [NUM_CTX-1:0] look_ok_q;
  logic          [NUM_CTX-1:0] eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_addr_q <= '0;
      look_ok_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        look_addr_q[c] <= cand_addr[c];
        look_ok_q[c] <= cand_valid[c] && group_written(
            written_i, wr_done_valid_i, wr_done_i, cand_addr[c]
        );
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_eligible
    assign eligible[c] = cand_valid[c] && look_ok_q[c] && look_addr_q[c] == cand_addr[c];
  end

  // PICK, ROUND ROBIN OVER CONTEXTS
  logic [CTX_W-1:0] rr_q;
  logic [CTX_W-1:0] sel;
  logic             fire;
  logic             fire_live;

  always_comb begin
    aux_valid_o = 1'b0;
    sel = rr_q;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      logic [CTX_W-1:0] c;
      c = CTX_W'((32'(rr_q) + 32'(k)) % NUM_CTX);
      if (eligible[c]) begin
        aux_valid_o = 1'b1;
        sel = c;
      end
    end
  end

  assign aux_addr_o = cand_addr[sel];
  assign fire = aux_valid_o && aux_gnt_i;
  assign fire_live = fire && !(flush_valid_i && flush_ctx_i == sel);

  // READS IN FLIGHT
  // A flush kills the tags of its context, so that a late return never lands in a reused entry.
  logic [VRF_RD_LAT-1:0]              tag_valid_q;
  logic [VRF_RD_LAT-1:0][  CTX_W-1:0] tag_ctx_q;
  logic [VRF_RD_LAT-1:0][ENTRY_W-1:0] tag_entry_q;
  logic [VRF_RD_LAT-1:0]              tag_b_q;
  logic [VRF_RD_LAT-1:0][  GRP_W-1:0] tag_grp_q;
  logic [VRF_RD_LAT-1:0]              tag_sent_q;
  logic                               ret_valid;
  logic [   ENTRY_W-1:0]              ret_entry;
  logic [     GRP_W-1:0]              ret_grp;
  logic                               ret_b;

  assign ret_valid = tag_valid_q[VRF_RD_LAT-1];
  assign ret_entry = tag_entry_q[VRF_RD_LAT-1];
  assign ret_grp   = tag_grp_q[VRF_RD_LAT-1];
  assign ret_b     = tag_b_q[VRF_RD_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_ctx_q   <= '0;
      tag_entry_q <= '0;
      tag_b_q     <= '0;
      tag_grp_q   <= '0;
      tag_sent_q  <= '0;
      rr_q        <= '0;
    end else begin
      tag_valid_q[0] <= fire_live;
      tag_ctx_q[0]   <= sel;
      tag_entry_q[0] <= cand_entry[sel];
      tag_b_q[0]     <= cand_b[sel];
      tag_grp_q[0]   <= aux_addr_o.group;
      tag_sent_q[0]  <= fire;
      for (int s = 1; s < VRF_RD_LAT; s++) begin
        tag_valid_q[s] <= tag_valid_q[s-1] && !(flush_valid_i && flush_ctx_i == tag_ctx_q[s-1]);
        tag_ctx_q[s]   <= tag_ctx_q[s-1];
        tag_entry_q[s] <= tag_entry_q[s-1];
        tag_b_q[s]     <= tag_b_q[s-1];
        tag_grp_q[s]   <= tag_grp_q[s-1];
        tag_sent_q[s]  <= tag_sent_q[s-1];
      end
      if (fire) begin
        rr_q <= CTX_W'((32'(sel) + 1) % NUM_CTX);
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_todo_q   <= '0;
      b_todo_q   <= '0;
      a_next_q   <= '0;
      a_last_q   <= '0;
      b_next_q   <= '0;
      b_last_q   <= '0;
      inflight_q <= '0;
    end else begin
      if (fire) begin
        if (cand_b[sel]) begin
          b_next_q[cand_entry[sel]] <= b_next_q[cand_entry[sel]] + GRP_W'(1);
          b_todo_q[cand_entry[sel]] <= b_next_q[cand_entry[sel]] != b_last_q[cand_entry[sel]];
        end else begin
          a_next_q[cand_entry[sel]] <= a_next_q[cand_entry[sel]] + GRP_W'(1);
          a_todo_q[cand_entry[sel]] <= a_next_q[cand_entry[sel]] != a_last_q[cand_entry[sel]];
        end
      end
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        inflight_q[e] <= inflight_q[e] + 2'(fire_live && cand_entry[sel] == ENTRY_W'(e)) -
            2'(ret_valid && ret_entry == ENTRY_W'(e));
      end

      if (flush_valid_i) begin
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          if (e / MAC_SLOT_DEPTH == int'(flush_ctx_i)) begin
            a_todo_q[e]   <= 1'b0;
            b_todo_q[e]   <= 1'b0;
            inflight_q[e] <= 2'd0;
          end
        end
      end

      if (enq_i) begin
        a_todo_q[enq_entry_i] <= new_a_i;
        b_todo_q[enq_entry_i] <= new_b_i;
        a_next_q[enq_entry_i] <= new_a_first_i;
        a_last_q[enq_entry_i] <= new_a_last_i;
        b_next_q[enq_entry_i] <= new_b_first_i;
        b_last_q[enq_entry_i] <= new_b_last_i;
      end
    end
  end

  // OPERAND LATCHES
  // Each returning group fills every token or head whose bytes it holds.
  /* verilator lint_off UNUSEDSIGNAL */  // the return reads the kind and offsets only
  mac_instr_t                              ret_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [MAX_TOKENS-1:0][       8:0] prob_byte;
  logic       [MAX_TOKENS-1:0][       8:0] scale_byte;
  logic       [MAX_TOKENS-1:0][       8:0] mask_byte;
  logic       [MAX_TOKENS-1:0][     127:0] prob_pick;
  logic       [MAX_TOKENS-1:0][GB_LOG-2:0] scale_word;

  assign ret_instr = entry_i[ret_entry];

  always_comb begin
    for (int j = 0; j < MAX_TOKENS; j++) begin
      prob_byte[j]  = 9'({ret_instr.po, 4'd0}) + 9'(j * 16);
      scale_byte[j] = 9'({ret_instr.so, 1'b0}) + 9'(j * 2);
      scale_word[j] = scale_byte[j][GB_LOG-1:1];
      mask_byte[j]  = 9'(ret_instr.mo) + 9'(j);
    end
  end

  // A small-build group holds the probabilities of one token only.
  if (GROUP_BYTES >= 32) begin : g_prob_wide
    localparam int unsigned PLACE_W = $clog2(GROUP_BYTES / 16);

    always_comb begin
      for (int j = 0; j < MAX_TOKENS; j++) begin
        logic [PLACE_W-1:0] place;
        place = PLACE_W'(prob_byte[j] >> 4);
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
    if (ret_valid) begin
      for (int j = 0; j < MAX_TOKENS; j++) begin
        if (ret_b) begin
          if (GRP_W'(scale_byte[j] >> GB_LOG) == ret_grp) begin
            scale_o[ret_entry][j] <= aux_rdata_i[32'(scale_word[j])*16+:16];
          end
        end else if (ret_instr.kind == SLOT_PV) begin
          if (GRP_W'(prob_byte[j] >> GB_LOG) == ret_grp) begin
            prob_o[ret_entry][j] <= prob_pick[j];
          end
        end else if (ret_instr.kind == SLOT_QK) begin
          if (GRP_W'(mask_byte[j] >> GB_LOG) == ret_grp) begin
            prob_o[ret_entry][j][0][QHEADS-1:0] <= aux_rdata_i[32'(mask_byte[j][GB_LOG-1:0])*8+:8];
          end
        end
      end
      if (!ret_b && ret_instr.kind == SLOT_RESCALE) begin
        for (int h = 0; h < QHEADS; h++) begin
          if (GRP_W'((h * 4) >> GB_LOG) == ret_grp) begin
            rk_o[ret_entry][h] <= fp32_to_rk(aux_rdata_i[((h*4)%GROUP_BYTES)*8+:32]);
          end
        end
      end
    end
  end

  assign busy_o = |{a_todo_q, b_todo_q, tag_sent_q};

  // ASSERTIONS
  `ELK_ASSERT(AuxReturn, tag_sent_q[VRF_RD_LAT-1] |-> aux_rvalid_i)
  `ELK_ASSERT(AuxNoStray, aux_rvalid_i |-> tag_sent_q[VRF_RD_LAT-1])
  `ELK_ASSERT(AuxInflightBound, fire |-> inflight_q[cand_entry[sel]] != 2'd3)
  `ELK_ASSERT(
      AuxEnqueueIdle,
      enq_i |-> !a_todo_q[enq_entry_i] && !b_todo_q[enq_entry_i] && inflight_q[enq_entry_i] == 2'd0)
  `ELK_ASSERT_KNOWN(AuxValidKnown, aux_valid_o)
  `ELK_COVER(CoverAuxRefused, aux_valid_o && !aux_gnt_i)

`ifndef SYNTHESIS
  // Every mask byte of a queued QK is latched before the entry turns ready. Entries are checked
  // from the cycle after their enqueue until a flush of their context.
  logic [NUM_ENTRIES-1:0][MAX_TOKENS-1:0] mask_seen_q;
  logic [NUM_ENTRIES-1:0]                 mask_check_q;
  logic [    NUM_CTX-1:0]                 mask_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_seen_q  <= '0;
      mask_check_q <= '0;
    end else begin
      if (ret_valid && !ret_b && ret_instr.kind == SLOT_QK) begin
        for (int j = 0; j < MAX_TOKENS; j++) begin
          if (GRP_W'(mask_byte[j] >> GB_LOG) == ret_grp) begin
            mask_seen_q[ret_entry][j] <= 1'b1;
          end
        end
      end
      if (flush_valid_i) begin
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          if (e / MAC_SLOT_DEPTH == int'(flush_ctx_i)) begin
            mask_check_q[e] <= 1'b0;
          end
        end
      end
      if (enq_i) begin
        mask_seen_q[enq_entry_i]  <= '0;
        mask_check_q[enq_entry_i] <= 1'b1;
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_mask_check
    logic [MAX_TOKENS-1:0] need;

    assign need = MAX_TOKENS'((1 << entry_i[e].ntok) - 1);

    `ELK_ASSERT(MaskBeforeReady,
                mask_check_q[e] && entry_i[e].mk && ready_o[e] |-> (need & ~mask_seen_q[e]) == '0)
  end

  // A masked QK at the front of the fetch whose mask group is not yet written
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_mask_wait
    assign mask_wait[c] = cand_valid[c] && !cand_b[c] && entry_i[cand_entry[c]].mk &&
        look_addr_q[c] == cand_addr[c] && !look_ok_q[c];
  end

  `ELK_COVER(CoverMaskWait, mask_wait != '0)
`endif

endmodule
