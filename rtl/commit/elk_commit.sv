// Reorder buffer and in-order commit.
module elk_commit
  import elk_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    ren_valid_i,
    input  elk_ren_t                                ren_i,
    output logic                                    ren_ready_o,
    output logic                                    dsp_valid_o,
    output elk_dsp_t                                dsp_o,
    input  logic                                    dsp_ready_i,
    input  logic                                    cpl_load_valid_i,
    input  elk_cpl_t                                cpl_load_i,
    input  logic                                    cpl_store_valid_i,
    input  elk_cpl_t                                cpl_store_i,
    input  logic                                    cpl_mac_valid_i,
    input  elk_cpl_t                                cpl_mac_i,
    input  logic                                    cpl_alu_valid_i,
    input  elk_cpl_t                                cpl_alu_i,
    input  logic          [        1:0]             slot_valid_i,  // MAC, ALU stream slot entry
    input  logic          [        1:0][  ROB_W-1:0] slot_rob_i,
    input  logic                                    rd_err_valid_i,
    input  logic          [  CTX_W-1:0]             rd_err_ctx_i,
    input  logic          [ ADDR_W-1:0]             rd_err_info_i,
    input  logic                                    wr_err_valid_i,
    input  logic          [  CTX_W-1:0]             wr_err_ctx_i,
    input  logic          [ ADDR_W-1:0]             wr_err_info_i,
    output logic                                    cmt_valid_o,
    output elk_cmt_t                                cmt_o,
    output logic                                    map_valid_o,
    output elk_cmt_t                                map_o,
    output logic          [        3:0]             read_done_valid_o,
    output elk_srcs_t     [        3:0]             read_done_o,
    output logic                                    flush_valid_o,
    output logic          [  CTX_W-1:0]             flush_ctx_o,
    output logic                                    trap_valid_o,
    output logic          [  CTX_W-1:0]             trap_ctx_o,
    output elk_trap_rec_t                           trap_rec_o,
    input  logic          [NUM_CTX-1:0]             resume_i,
    output logic          [NUM_CTX-1:0][INUM_W-1:0] cmt_inum_o,
    output logic          [NUM_CTX-1:0][INUM_W-1:0] safe_inum_o,
    input  logic          [NUM_CTX-1:0][       7:0] cap_rob_i,
    output logic          [NUM_CTX-1:0]             rob_room_o,
    output logic                                    rob_empty_o,
    output logic          [NUM_CTX-1:0][EPOCH_W-1:0] epoch_o
);

  `include "elk_assert.svh"

  localparam int unsigned ROB_COUNT_W = ROB_W + 1;
  localparam int unsigned INFO_W = TOKEN_W;  // widest precise information word (t0)
  localparam int unsigned NUM_CPL = 4;
  localparam int unsigned ROOM_W = 9;

  // ENTRY STATE
  logic [NUM_ROB-1:0] busy_q;
  logic [NUM_ROB-1:0] busy_d;
  logic [NUM_ROB-1:0] done_q;
  logic [NUM_ROB-1:0] done_d;
  logic [NUM_ROB-1:0] hazard_q;  // may still trap after dispatch
  logic [NUM_ROB-1:0] hazard_d;
  elk_trap_e [NUM_ROB-1:0] trap_q;
  elk_trap_e [NUM_ROB-1:0] trap_d;
  logic [NUM_ROB-1:0][INFO_W-1:0] info_q;
  logic [NUM_ROB-1:0][INFO_W-1:0] info_d;
  logic [NUM_ROB-1:0][CTX_W-1:0] entry_ctx_q;
  logic [NUM_ROB-1:0][ROB_W-1:0] entry_num_q;  // low bits of the instruction number
  logic [NUM_ROB-1:0][ROB_W-1:0] next_q;  // younger entry of the same context
  elk_op_e [NUM_ROB-1:0] entry_op_q;
  elk_areg_grp_t [NUM_ROB-1:0] entry_dst_q;
  logic [NUM_ROB-1:0][MAX_GROUP_REGS-1:0][PREG_W-1:0] entry_pdst_q;
  logic [NUM_ROB-1:0][MAX_GROUP_REGS-1:0][PREG_W-1:0] entry_pold_q;
  elk_srcs_t [NUM_ROB-1:0] entry_srcs_q;
  logic [NUM_ROB-1:0] past_q;  // can no longer trap
  logic [NUM_ROB-1:0] past_d;
  logic [NUM_ROB-1:0] mapped_q;  // mapping committed
  logic [NUM_ROB-1:0] mapped_d;

  // CONTEXT STATE
  logic [NUM_CTX-1:0][ROB_W-1:0] head_q;
  logic [NUM_CTX-1:0][ROB_W-1:0] head_d;
  logic [NUM_CTX-1:0][ROB_W-1:0] tail_q;
  logic [NUM_CTX-1:0][ROB_W-1:0] tail_d;
  logic [NUM_CTX-1:0][ROB_COUNT_W-1:0] count_q;
  logic [NUM_CTX-1:0][ROB_COUNT_W-1:0] count_d;
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_inum_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_inum_d;
  logic [NUM_CTX-1:0][INUM_W-1:0] safe_inum_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] safe_inum_d;
  logic [NUM_CTX-1:0] trapped_q;  // record held, commits stopped
  logic [NUM_CTX-1:0] trapped_d;
  logic [NUM_CTX-1:0] pending_q;  // flush not yet sent
  logic [NUM_CTX-1:0] pending_d;
  elk_trap_rec_t [NUM_CTX-1:0] rec_q;
  elk_trap_rec_t [NUM_CTX-1:0] rec_d;
  logic [ROB_COUNT_W-1:0] free_count_q;
  logic [ROB_COUNT_W-1:0] free_count_d;
  logic [CTX_W-1:0] commit_rr_q;
  logic [NUM_CTX-1:0][ROB_W-1:0] map_ptr_q;  // oldest entry whose mapping is not committed
  logic [NUM_CTX-1:0][ROB_W-1:0] map_ptr_d;
  logic [NUM_CTX-1:0][ROB_COUNT_W-1:0] unmapped_q;
  logic [NUM_CTX-1:0][ROB_COUNT_W-1:0] unmapped_d;
  logic [CTX_W-1:0] map_rr_q;
  logic [CTX_W-1:0] flush_rr_q;

  // OUTPUT REGISTERS
  logic dsp_valid_q;
  elk_dsp_t dsp_q;
  logic cmt_valid_q;
  elk_cmt_t cmt_q;
  logic map_valid_q;
  elk_cmt_t map_q;

  // ALLOCATION
  logic [NUM_ROB-1:0] free_vec;
  logic free_any;
  logic [ROB_W-1:0] alloc_idx;
  logic [CTX_W-1:0] ren_ctx;
  logic ren_drop;
  logic ren_forward;
  logic dsp_kill;
  logic dsp_space;
  logic alloc;
  elk_trap_e alloc_trap;
  logic [INFO_W-1:0] alloc_info;

  // MAP COMMIT SELECTION
  logic [NUM_CTX-1:0] map_ok;
  logic [NUM_CTX-1:0] map_first;
  logic map_go;
  logic [CTX_W-1:0] map_ctx;
  logic [ROB_W-1:0] map_entry;

  // COMMIT SELECTION
  logic [NUM_CTX-1:0] head_ok;
  logic [NUM_CTX-1:0] head_trap;
  logic cmt_go;
  logic [CTX_W-1:0] cmt_ctx;
  logic [ROB_W-1:0] cmt_entry;

  // TRAPS AND FLUSH
  logic [NUM_CTX-1:0] rd_err_hit;
  logic [NUM_CTX-1:0] wr_err_hit;
  logic [NUM_CTX-1:0] resume_ok;
  logic [NUM_CTX-1:0] flush_cand;
  logic [NUM_ROB-1:0] flush_hit;

  // COMPLETION PORTS
  logic [NUM_CPL-1:0] cpl_valid;
  elk_cpl_t [NUM_CPL-1:0] cpl;
  logic unused_cpl_info;

  // SAFE NUMBER
  logic [NUM_CTX-1:0][INUM_W-1:0] first_hazard;

  assign cpl_valid = {cpl_alu_valid_i, cpl_mac_valid_i, cpl_store_valid_i, cpl_load_valid_i};
  assign cpl = {cpl_alu_i, cpl_mac_i, cpl_store_i, cpl_load_i};
  assign unused_cpl_info = ^{cpl_load_i.info[ADDR_W-1:INFO_W], cpl_store_i.info[ADDR_W-1:INFO_W],
                             cpl_mac_i.info[ADDR_W-1:INFO_W], cpl_alu_i.info[ADDR_W-1:INFO_W]};

  // FREE LIST
  assign free_vec = ~busy_q;
  assign free_any = |free_vec;

  always_comb begin
    alloc_idx = '0;
    for (int e = NUM_ROB - 1; e >= 0; e--) begin
      if (free_vec[e]) begin
        alloc_idx = ROB_W'(e);
      end
    end
  end

  // ALLOCATION AND DISPATCH
  // Words of a trapped context are still in the pipeline only until its flush, so they are
  // taken and dropped rather than allocated.
  assign ren_ctx = ren_i.ctx;
  assign ren_drop = trapped_q[ren_ctx];
  assign ren_forward = (ren_i.queue != Q_NONE);
  assign dsp_kill = dsp_valid_q && flush_valid_o && (dsp_q.ctx == flush_ctx_o);
  assign dsp_valid_o = dsp_valid_q && !dsp_kill;
  assign dsp_o = dsp_q;
  assign dsp_space = !dsp_valid_o || dsp_ready_i;
  assign ren_ready_o = ren_drop || (free_any && (!ren_forward || dsp_space));
  assign alloc = ren_valid_i && ren_ready_o && !ren_drop;

  assign alloc_trap = ren_forward ? TRAP_NONE : ren_i.trap;
  assign alloc_info = (alloc_trap == TRAP_RING) ? INFO_W'(ren_i.word[35:34]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsp_valid_q <= 1'b0;
    end else if (alloc && ren_forward) begin
      dsp_valid_q <= 1'b1;
    end else if (dsp_ready_i || dsp_kill) begin
      dsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc && ren_forward) begin
      dsp_q <= dsp_pack(ren_i, alloc_idx);
    end
  end

  // ROUND ROBIN
  // The first requesting context after the last one served, or the last one if none requests
  function automatic logic [CTX_W-1:0] rr_next(input logic [NUM_CTX-1:0] req,
                                               input logic [CTX_W-1:0] last);
    rr_next = last;
    for (int i = NUM_CTX; i >= 1; i--) begin
      if (req[CTX_W'(last+CTX_W'(i))]) begin
        rr_next = CTX_W'(last + CTX_W'(i));
      end
    end
  endfunction

  // MAP COMMIT SELECTION
  // Mappings commit in program order per context, once the entry and every older one of its
  // context can no longer trap. A context whose head is not mapped yet goes first, because
  // the head cannot commit before its mapping.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      map_ok[c] = (unmapped_q[c] != '0) && !trapped_q[c] && past_q[map_ptr_q[c]];
      map_first[c] = map_ok[c] && !mapped_q[head_q[c]];
    end
  end

  assign map_go  = |map_ok;
  assign map_ctx = (map_first != '0) ? rr_next(map_first, map_rr_q) : rr_next(map_ok, map_rr_q);

  assign map_entry = map_ptr_q[map_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= 1'b0;
      map_rr_q    <= '0;
    end else begin
      map_valid_q <= map_go;
      if (map_go) begin
        map_rr_q <= map_ctx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_go) begin
      map_q.ctx  <= map_ctx;
      map_q.rob  <= map_entry;
      map_q.inum <= cmt_inum_q[map_ctx] + INUM_W'(count_q[map_ctx] - unmapped_q[map_ctx]);
      map_q.op   <= entry_op_q[map_entry];
      map_q.dst  <= entry_dst_q[map_entry];
      map_q.pdst <= entry_pdst_q[map_entry];
      map_q.pold <= entry_pold_q[map_entry];
    end
  end

  assign map_valid_o = map_valid_q;
  assign map_o = map_q;

  // COMMIT SELECTION
  // A head whose mapping is not committed yet commits together with it.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      head_ok[c] = (count_q[c] != '0) && !trapped_q[c] && done_q[head_q[c]] &&
                   (trap_q[head_q[c]] == TRAP_NONE) &&
                   (mapped_q[head_q[c]] || (map_go && (map_ctx == CTX_W'(c))));
      head_trap[c] = (count_q[c] != '0) && !trapped_q[c] && done_q[head_q[c]] &&
                     (trap_q[head_q[c]] != TRAP_NONE);
    end
  end

  // Round robin from the context after the last one that committed.
  assign cmt_go  = |head_ok;
  assign cmt_ctx = rr_next(head_ok, commit_rr_q);

  assign cmt_entry = head_q[cmt_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_valid_q <= 1'b0;
      commit_rr_q <= '0;
    end else begin
      cmt_valid_q <= cmt_go;
      if (cmt_go) begin
        commit_rr_q <= cmt_ctx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmt_go) begin
      cmt_q.ctx  <= cmt_ctx;
      cmt_q.rob  <= cmt_entry;
      cmt_q.inum <= cmt_inum_q[cmt_ctx];
      cmt_q.op   <= entry_op_q[cmt_entry];
      cmt_q.dst  <= entry_dst_q[cmt_entry];
      cmt_q.pdst <= entry_pdst_q[cmt_entry];
      cmt_q.pold <= entry_pold_q[cmt_entry];
    end
  end

  assign cmt_valid_o = cmt_valid_q;
  assign cmt_o = cmt_q;

  // FLUSH SELECTION
  // A context whose commit or map commit event is on the outputs this cycle is flushed one
  // cycle later, so that no unit sees either event and a flush of one context together.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      flush_cand[c] = pending_q[c] && !(cmt_valid_q && (cmt_q.ctx == CTX_W'(c)))
                   && !(map_valid_q && (map_q.ctx == CTX_W'(c)));
    end
  end

  assign flush_valid_o = |flush_cand;
  assign flush_ctx_o   = rr_next(flush_cand, flush_rr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_rr_q <= '0;
    end else if (flush_valid_o) begin
      flush_rr_q <= flush_ctx_o;
    end
  end

  assign trap_valid_o = flush_valid_o;
  assign trap_ctx_o   = flush_ctx_o;
  assign trap_rec_o   = rec_q[flush_ctx_o];

  // FLUSH EPOCHS
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (flush_valid_o) begin
      epoch_q[flush_ctx_o] <= epoch_q[flush_ctx_o] + EPOCH_W'(1);
    end
  end

  assign epoch_o = epoch_q;

  always_comb begin
    for (int e = 0; e < NUM_ROB; e++) begin
      flush_hit[e] = flush_valid_o && busy_q[e] && (entry_ctx_q[e] == flush_ctx_o);
    end
  end

  // TRAP RECORDS
  // A bus error takes priority over a precise trap of the same cycle. Its record holds the
  // same oldest instruction, so software still restarts there, and the error is not lost.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_err_hit[c] = rd_err_valid_i && (rd_err_ctx_i == CTX_W'(c));
      wr_err_hit[c] = wr_err_valid_i && (wr_err_ctx_i == CTX_W'(c));
      resume_ok[c]  = resume_i[c] && trapped_q[c] && !pending_q[c];
    end
  end

  always_comb begin
    trapped_d = trapped_q;
    pending_d = pending_q;
    rec_d = rec_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      cmt_inum_d[c] = cmt_inum_q[c] + INUM_W'(cmt_go && (cmt_ctx == CTX_W'(c)));
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      if ((rd_err_hit[c] || wr_err_hit[c]) && (!trapped_q[c] || resume_ok[c])) begin
        trapped_d[c] = 1'b1;
        pending_d[c] = 1'b1;
        rec_d[c].cause = TRAP_BUS;
        rec_d[c].imprecise = 1'b1;
        rec_d[c].inum = cmt_inum_d[c];
        rec_d[c].info = rd_err_hit[c] ? rd_err_info_i : wr_err_info_i;
      end else if (head_trap[c]) begin
        trapped_d[c] = 1'b1;
        pending_d[c] = 1'b1;
        rec_d[c].cause = trap_q[head_q[c]];
        rec_d[c].imprecise = 1'b0;
        rec_d[c].inum = cmt_inum_q[c];
        rec_d[c].info = ADDR_W'(info_q[head_q[c]]);
      end else if (resume_ok[c]) begin
        trapped_d[c] = 1'b0;
      end
      if (flush_valid_o && (flush_ctx_o == CTX_W'(c))) begin
        pending_d[c]  = 1'b0;
        cmt_inum_d[c] = rec_q[c].inum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trapped_q <= '0;
      pending_q <= '0;
      rec_q <= '0;
      cmt_inum_q <= '0;
    end else begin
      trapped_q <= trapped_d;
      pending_q <= pending_d;
      rec_q <= rec_d;
      cmt_inum_q <= cmt_inum_d;
    end
  end

  // ENTRY STATUS
  // Slot entries and completions without a trap mark entries past their trap point.
  logic [NUM_ROB-1:0] past_set;

  always_comb begin
    past_set = '0;
    for (int s = 0; s < 2; s++) begin
      past_set = past_set | ({{(NUM_ROB - 1) {1'b0}}, slot_valid_i[s]} << slot_rob_i[s]);
    end
    for (int p = 0; p < NUM_CPL; p++) begin
      past_set = past_set | ({{(NUM_ROB - 1) {1'b0}}, cpl_valid[p] && (cpl[p].trap == TRAP_NONE)}
                             << cpl[p].rob);
    end
  end

  always_comb begin
    busy_d   = busy_q & ~flush_hit;
    done_d   = done_q;
    past_d   = past_q;
    mapped_d = mapped_q;
    hazard_d = hazard_q;
    trap_d   = trap_q;
    info_d   = info_q;

    if (cmt_go) begin
      busy_d[cmt_entry] = 1'b0;
    end
    if (map_go) begin
      mapped_d[map_entry] = 1'b1;
    end
    past_d = past_q | past_set;

    for (int p = 0; p < NUM_CPL; p++) begin
      if (cpl_valid[p]) begin
        done_d[cpl[p].rob]   = 1'b1;
        hazard_d[cpl[p].rob] = (cpl[p].trap != TRAP_NONE);
        trap_d[cpl[p].rob]   = cpl[p].trap;
        info_d[cpl[p].rob]   = cpl[p].info[INFO_W-1:0];
      end
    end

    if (alloc) begin
      busy_d[alloc_idx]   = 1'b1;
      done_d[alloc_idx]   = !ren_forward;
      past_d[alloc_idx]   = !ren_forward && (alloc_trap == TRAP_NONE);
      mapped_d[alloc_idx] = 1'b0;
      hazard_d[alloc_idx] = (ren_i.trap != TRAP_NONE) || (ren_i.queue == Q_LOAD) ||
                            (ren_i.op == OP_CLAIM);
      trap_d[alloc_idx]   = alloc_trap;
      info_d[alloc_idx]   = alloc_info;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      done_q   <= '0;
      past_q   <= '0;
      mapped_q <= '0;
      hazard_q <= '0;
      trap_q   <= {NUM_ROB{TRAP_NONE}};
      info_q   <= '0;
    end else begin
      busy_q   <= busy_d;
      done_q   <= done_d;
      past_q   <= past_d;
      mapped_q <= mapped_d;
      hazard_q <= hazard_d;
      trap_q   <= trap_d;
      info_q   <= info_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_ctx_q[alloc_idx]  <= ren_ctx;
      entry_num_q[alloc_idx]  <= ren_i.inum[ROB_W-1:0];
      entry_op_q[alloc_idx]   <= ren_i.op;
      entry_dst_q[alloc_idx]  <= ren_i.dst;
      entry_pdst_q[alloc_idx] <= ren_i.pdst;
      entry_pold_q[alloc_idx] <= ren_i.pold;
      entry_srcs_q[alloc_idx] <= ren_srcs(ren_i);
      if (count_q[ren_ctx] != '0) begin
        next_q[tail_q[ren_ctx]] <= alloc_idx;
      end
    end
  end

  // CONTEXT ORDER
  // The list of a context is linked through next_q. When its last entry commits in the cycle
  // a new one is allocated, the new entry becomes the head directly.
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;
    free_count_d = free_count_q;
    map_ptr_d = map_ptr_q;
    unmapped_d = unmapped_q;

    for (int c = 0; c < NUM_CTX; c++) begin
      if (cmt_go && (cmt_ctx == CTX_W'(c))) begin
        count_d[c] = count_d[c] - ROB_COUNT_W'(1);
        head_d[c] = next_q[head_q[c]];
        free_count_d = free_count_d + ROB_COUNT_W'(1);
      end
      if (map_go && (map_ctx == CTX_W'(c))) begin
        unmapped_d[c] = unmapped_d[c] - ROB_COUNT_W'(1);
        map_ptr_d[c]  = next_q[map_ptr_q[c]];
      end
      if (alloc && (ren_ctx == CTX_W'(c))) begin
        if (count_d[c] == '0) begin
          head_d[c] = alloc_idx;
        end
        if (unmapped_d[c] == '0) begin
          map_ptr_d[c] = alloc_idx;
        end
        unmapped_d[c] = unmapped_d[c] + ROB_COUNT_W'(1);
        count_d[c] = count_d[c] + ROB_COUNT_W'(1);
        tail_d[c] = alloc_idx;
        free_count_d = free_count_d - ROB_COUNT_W'(1);
      end
      if (flush_valid_o && (flush_ctx_o == CTX_W'(c))) begin
        count_d[c]    = '0;
        unmapped_d[c] = '0;
        free_count_d  = free_count_d + count_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      map_ptr_q <= '0;
      unmapped_q <= '0;
      free_count_q <= ROB_COUNT_W'(NUM_ROB);
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      map_ptr_q <= map_ptr_d;
      unmapped_q <= unmapped_d;
      free_count_q <= free_count_d;
    end
  end

  // SAFE NUMBER
  // Entries of a context hold consecutive numbers from cmt_inum, so their low bits, taken from
  // cmt_inum upwards with wrap, give their age. The oldest entry that may still trap (an
  // uncompleted load-queue instruction or CLAIM, or a trapped one) bounds the safe number. The
  // number of that entry is its own low bits under the high bits of cmt_inum, plus one if it
  // wrapped.
  //
  // The tree is cut by a register after its third level, with the high bits and the end of the
  // context taken in the same cycle, so the safe number lags the entries by two cycles. That is
  // conservative, because it only grows between flushes. It can fall one behind cmt_inum when
  // the context holds no hazard. In the cycle after a flush the cut still holds the flushed
  // entries, so the number keeps the value the flush gave it.
  localparam int unsigned CUT = 8;  // tree nodes held between the halves
  localparam int unsigned HIGH_W = INUM_W - ROB_W;

  logic [NUM_CTX-1:0] flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        flushed_q[c] <= flush_valid_o && (flush_ctx_o == CTX_W'(c));
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_safe
    logic [ROB_W-1:0] base;
    logic [2*NUM_ROB-2:0][ROB_W+1:0] tree;  // {no hazard, wrapped, number}, leaves last
    logic [2*CUT-2:0][ROB_W+1:0] top;
    logic [CUT-1:0][ROB_W+1:0] cut_q;
    logic [HIGH_W-1:0] high_q;
    logic [INUM_W-1:0] end_q;
    logic [HIGH_W-1:0] high_next;

    assign base = cmt_inum_q[c][ROB_W-1:0];

    always_comb begin
      tree = '1;
      for (int e = 0; e < NUM_ROB; e++) begin
        tree[NUM_ROB-1+e] = (busy_q[e] && hazard_q[e] && (entry_ctx_q[e] == CTX_W'(c))) ?
                            {1'b0, entry_num_q[e] < base, entry_num_q[e]} : '1;
      end
      for (int n = NUM_ROB - 2; n >= CUT - 1; n--) begin
        tree[n] = (tree[2*n+1] < tree[2*n+2]) ? tree[2*n+1] : tree[2*n+2];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cut_q  <= '1;
        high_q <= '0;
        end_q  <= '0;
      end else begin
        cut_q  <= tree[CUT-1+:CUT];
        high_q <= cmt_inum_q[c][INUM_W-1:ROB_W];
        end_q  <= cmt_inum_q[c] + INUM_W'(count_q[c]);
      end
    end

    assign high_next = high_q + HIGH_W'(1);

    always_comb begin
      top = '1;
      for (int k = 0; k < CUT; k++) begin
        top[CUT-1+k] = cut_q[k];
      end
      for (int n = CUT - 2; n >= 0; n--) begin
        top[n] = (top[2*n+1] < top[2*n+2]) ? top[2*n+1] : top[2*n+2];
      end
      if (top[0][ROB_W+1]) begin
        first_hazard[c] = end_q;
      end else begin
        first_hazard[c] = {top[0][ROB_W] ? high_next : high_q, top[0][ROB_W-1:0]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      safe_inum_d[c] = flushed_q[c] ? safe_inum_q[c] : first_hazard[c];
      if (flush_valid_o && (flush_ctx_o == CTX_W'(c))) begin
        safe_inum_d[c] = rec_q[c].inum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_inum_q <= '0;
    end else begin
      safe_inum_q <= safe_inum_d;
    end
  end

  assign cmt_inum_o  = cmt_inum_q;
  assign safe_inum_o = safe_inum_q;

  // READS DONE
  // A completed instruction has read all its sources. A completion in the flush cycle of its
  // context is not reported, because rename clears the context's reader counts then.
  logic [NUM_CPL-1:0] read_done_valid_q;
  elk_srcs_t [NUM_CPL-1:0] read_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_CPL; p++) begin
        read_done_valid_q[p] <= cpl_valid[p] && !(flush_valid_o && (flush_ctx_o == cpl[p].ctx));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_CPL; p++) begin
      if (cpl_valid[p]) begin
        read_done_q[p] <= entry_srcs_q[cpl[p].rob];
      end
    end
  end

  assign read_done_valid_o = read_done_valid_q;
  assign read_done_o = read_done_q;

  // ROOM AND IDLE
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rob_room_o[c] = (ROOM_W'(count_q[c]) + ROOM_W'(ROOM_MARGIN) <= ROOM_W'(cap_rob_i[c])) &&
                      (free_count_q >= ROB_COUNT_W'(ROOM_MARGIN));
    end
  end

  assign rob_empty_o = (free_count_q == ROB_COUNT_W'(NUM_ROB));

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ROB_COUNT_W+CTX_W-1:0] held_total;

  logic [ROB_W-1:0] map_num;  // low bits of the number the map commit is due at

  assign map_num = cmt_inum_q[map_ctx][ROB_W-1:0]
                 + ROB_W'(count_q[map_ctx] - unmapped_q[map_ctx]);

  always_comb begin
    held_total = (ROB_COUNT_W + CTX_W)'(free_count_q);
    for (int c = 0; c < NUM_CTX; c++) begin
      held_total = held_total + (ROB_COUNT_W + CTX_W)'(count_q[c]);
    end
  end

  `ELK_ASSERT_INIT(a_ctx_pow2, (1 << CTX_W) == NUM_CTX)
  `ELK_ASSERT_INIT(a_rob_size, NUM_ROB == (1 << ROB_W))

  // Rename withdraws a word in the flush cycle of its context, which may come while the word
  // waits for an entry or for dispatch space. A refused word leaves no state here.
  `ELK_ASSERT_HS_DROP(a_ren_hold, ren_valid_i, ren_ready_o, ren_i,
                      flush_valid_o && flush_ctx_o == $past(ren_i.ctx))
  `ELK_ASSERT(a_dsp_hold, dsp_valid_o && !dsp_ready_i |=> (dsp_valid_o && $stable(dsp_o)
                          ) || dsp_kill)
  `ELK_ASSERT_KNOWN(a_ren_valid_known, ren_valid_i)
  `ELK_ASSERT_KNOWN(a_dsp_valid_known, dsp_valid_o)
  `ELK_ASSERT_KNOWN(a_cmt_valid_known, cmt_valid_o)
  `ELK_ASSERT_KNOWN(a_flush_valid_known, flush_valid_o)
  `ELK_ASSERT_KNOWN(a_epoch_known, epoch_o)
  `ELK_ASSERT_KNOWN(a_cpl_valid_known, cpl_valid)
  `ELK_ASSERT_KNOWN(a_err_valid_known, {rd_err_valid_i, wr_err_valid_i})

  // allocation
  `ELK_ASSERT(a_alloc_free, alloc |-> !busy_q[alloc_idx])
  `ELK_ASSERT(a_alloc_number,
              alloc |-> (ren_i.inum == cmt_inum_q[ren_ctx] + INUM_W'(count_q[ren_ctx])))
  `ELK_ASSERT(a_decode_trap_none, ren_valid_i && (ren_i.trap != TRAP_NONE) |-> !ren_forward)
  `ELK_ASSERT(a_count_total, held_total == (ROB_COUNT_W + CTX_W)'(NUM_ROB))
  `ELK_ASSERT(a_free_count, free_count_q == ROB_COUNT_W'($countones(free_vec)))

  // commit
  `ELK_ASSERT(a_cmt_done,
              cmt_go |-> busy_q[cmt_entry] && done_q[cmt_entry] && (trap_q[cmt_entry] == TRAP_NONE))
  `ELK_ASSERT(
      a_cmt_order,
      cmt_go |-> (entry_ctx_q[cmt_entry] == cmt_ctx) && (entry_num_q[cmt_entry] == cmt_inum_q[cmt_ctx][ROB_W-1:0]))
  `ELK_ASSERT(a_cmt_not_trapped, cmt_go |-> !trapped_q[cmt_ctx])
  `ELK_ASSERT(a_cmt_mapped,
              cmt_go |-> mapped_q[cmt_entry] || (map_go && (map_entry == cmt_entry)))

  // map commit
  `ELK_ASSERT(a_map_past,
              map_go |-> busy_q[map_entry] && past_q[map_entry] && !mapped_q[map_entry])
  `ELK_ASSERT(a_map_order, map_go |-> (entry_ctx_q[map_entry] == map_ctx) &&
              (entry_num_q[map_entry] == map_num))
  `ELK_ASSERT(a_flush_not_map, flush_valid_o && map_valid_o |-> map_o.ctx != flush_ctx_o)

  // completion
  for (genvar p = 0; p < NUM_CPL; p++) begin : g_cpl_check
    `ELK_ASSERT(a_cpl_busy,
                cpl_valid[p] |-> busy_q[cpl[p].rob] && !done_q[cpl[p].rob] &&
                (entry_ctx_q[cpl[p].rob] == cpl[p].ctx))
    `ELK_ASSERT(a_cpl_trap_hazard,
                cpl_valid[p] && (cpl[p].trap != TRAP_NONE) |-> hazard_q[cpl[p].rob])
    for (genvar q = p + 1; q < NUM_CPL; q++) begin : g_pair
      `ELK_ASSERT(a_cpl_distinct, cpl_valid[p] && cpl_valid[q] |-> cpl[p].rob != cpl[q].rob)
    end
  end

  // traps and flush
  `ELK_ASSERT(a_flush_trapped, flush_valid_o |-> trapped_q[flush_ctx_o] && pending_q[flush_ctx_o])
  `ELK_ASSERT(a_flush_not_commit, flush_valid_o && cmt_valid_o |-> cmt_o.ctx != flush_ctx_o)
  `ELK_ASSERT(a_no_words_after_flush, ren_valid_i && trapped_q[ren_ctx] |-> pending_q[ren_ctx])

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_check
    `ELK_ASSERT(a_unmapped_count, unmapped_q[c] <= count_q[c])
    `ELK_ASSERT(a_mapped_head, (unmapped_q[c] != count_q[c]) |-> mapped_q[head_q[c]])
    `ELK_ASSERT(a_safe_ahead, $signed(safe_inum_q[c] - cmt_inum_q[c]) >= -1)
    `ELK_ASSERT(a_trap_number,
                head_trap[c] |-> (entry_num_q[head_q[c]] == cmt_inum_q[c][ROB_W-1:0]))
    `ELK_ASSERT(a_count_cap, count_q[c] <= ROB_COUNT_W'(NUM_ROB))
  end

  `ELK_COVER(c_two_pending, $countones(pending_q) > 1)
  `ELK_COVER(
      c_err_with_commit,
      (rd_err_valid_i || wr_err_valid_i) && cmt_go && (cmt_ctx == (rd_err_valid_i ? rd_err_ctx_i : wr_err_ctx_i)))
  `ELK_COVER(c_err_with_trap, rd_err_valid_i && head_trap[rd_err_ctx_i])
  `ELK_COVER(c_flush_deferred, |pending_q && !flush_valid_o)
  `ELK_COVER(c_full, free_count_q == '0)
  `ELK_COVER(c_map_ahead, map_go && !done_q[map_entry])
  `ELK_COVER(c_map_with_commit, map_go && cmt_go && (map_entry == cmt_entry))
`endif

endmodule
