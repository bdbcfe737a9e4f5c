// Claim engine, which makes a shared frame private to one sequence for CLAIM.
module elk_scatter_claim
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_valid_i,
    input  elk_claim_start_t             start_i,
    output logic                         idle_o,
    output logic                         busy_o,
    input  logic                         flush_valid_i,
    input  logic             [CTX_W-1:0] flush_ctx_i,

    // Hold belongs to the order block, and the ring size to the register block.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_claim_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            head_adv_o,

    output logic                             rd_valid_o,
    output elk_claim_rd_t                    rd_o,
    input  logic                             rd_ready_i,
    input  logic                             r_valid_i,
    input  logic          [CLAIM_SLOT_W-1:0] r_slot_i,
    input  logic          [  AXI_DATA_W-1:0] r_data_i,
    // Bit 0 tells DECERR from SLVERR, which are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [             1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             r_last_i,

    output logic                    wr_valid_o,
    output logic [      ADDR_W-1:0] wr_addr_o,
    output logic [CLAIM_SLOT_W-1:0] wr_slot_o,
    input  logic                    wr_take_i,
    input  logic [CLAIM_SLOT_W-1:0] w_slot_i,
    output logic [8*LINE_BYTES-1:0] w_data_o,
    output logic [  LINE_BYTES-1:0] w_mask_o,
    input  logic                    w_done_i,
    input  logic [CLAIM_SLOT_W-1:0] w_done_slot_i,
    input  logic                    b_valid_i,
    input  logic                    b_err_i,

    output logic              err_valid_o,
    output logic [ CTX_W-1:0] err_ctx_o,
    output logic [ADDR_W-1:0] err_info_o,
    input  logic              err_ready_i,

    output logic                inv_valid_o,
    output logic [SEQ_ID_W-1:0] inv_seq_o,
    input  logic                inv_ready_i,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,
    input  logic     cpl_ready_i,

    input  logic                           cmt_valid_i,
    input  logic              [ CTX_W-1:0] cmt_ctx_i,
    input  logic              [INUM_W-1:0] cmt_inum_i,
    output logic                           result_valid_o,
    output elk_claim_result_t              result_o,
    output logic                           copy_o
);

  `include "elk_assert.svh"

  localparam int unsigned LADDR_W = ADDR_W - 6;  // 64-byte line address
  localparam int unsigned LINE_IDX_W = 18;  // lines of a 16 MiB page
  localparam int unsigned BEAT_CNT_W = (LINE_BEATS > 1) ? $clog2(LINE_BEATS) : 1;
  localparam int unsigned READ_GAP = 16;  // cycles from one read offer to the next
  localparam int unsigned GAP_W = $clog2(READ_GAP);
  localparam int unsigned MAX_WRITES = 8;  // writes between AW and B
  localparam int unsigned WOUT_W = $clog2(MAX_WRITES + 1);

  typedef enum logic [3:0] {
    CS_IDLE       = 4'd0,
    CS_BOUNDS     = 4'd1,
    CS_ENTRY      = 4'd2,
    CS_ENTRY_TEST = 4'd3,
    CS_COUNT      = 4'd4,
    CS_COUNT_TEST = 4'd5,
    CS_FREE_TEST  = 4'd6,
    CS_FREE       = 4'd7,
    CS_SETUP      = 4'd8,
    CS_COPY       = 4'd9,
    CS_UPDATE     = 4'd10,
    CS_INV        = 4'd11,
    CS_DONE       = 4'd12,
    CS_DRAIN      = 4'd13
  } claim_state_e;

  // REQUEST
  claim_state_e                  state_q;
  logic            [  CTX_W-1:0] ctx_q;
  logic            [  ROB_W-1:0] rob_q;
  elk_claim_args_t               args_q;
  logic                          abort_q;  // flushed or failed, drains and never completes
  logic                          flush_hit;
  logic            [BLOCK_W-1:0] block;

  assign flush_hit = flush_valid_i && (flush_ctx_i == ctx_q) && (state_q != CS_IDLE);
  assign block     = args_q.token[TOKEN_W-1:4];

  // TABLE VALUES
  elk_bt_entry_t               entry_q;
  logic          [COUNT_W-1:0] count_q;
  logic          [FRAME_W-1:0] new_frame_q;
  logic          [        3:0] free_word_q;
  logic          [LADDR_W-1:0] single_line_q;  // line of the entry, count or ring read
  logic          [LADDR_W-1:0] entry_line_q;
  logic          [LADDR_W-1:0] count_line_q;  // count of the old frame
  logic          [LADDR_W-1:0] new_count_line_q;

  // LINE ADDRESS ADDER
  // One adder serves every table address, each in the state before the address is used.
  logic          [LADDR_W-1:0] add_base;
  logic          [LADDR_W-1:0] add_offset;
  logic          [LADDR_W-1:0] line_sum;

  always_comb begin
    case (state_q)
      CS_BOUNDS: begin
        add_base   = args_q.seq.bt_base;
        add_offset = LADDR_W'(args_q.token[TOKEN_W-1:7]);
      end
      CS_ENTRY_TEST: begin
        add_base   = regs_i.count_base;
        add_offset = LADDR_W'(entry_q.frame[FRAME_W-1:5]);
      end
      CS_FREE_TEST: begin
        add_base   = regs_i.free_base;
        add_offset = LADDR_W'(regs_i.free_head[FREE_IDX_W-1:4]);
      end
      default: begin
        add_base   = regs_i.count_base;
        add_offset = LADDR_W'(new_frame_q[FRAME_W-1:5]);
      end
    endcase
  end

  assign line_sum = add_base + add_offset;

  // R BEATS
  // A beat is registered with the beat number of its slot before it is written into the line.
  logic [ CLAIM_SLOTS-1:0]                   slot_rd_q;  // read offered, last beat not in
  logic [ CLAIM_SLOTS-1:0]                   slot_full_q;  // line in, not yet written
  logic [ CLAIM_SLOTS-1:0]                   slot_err_q;
  logic [ CLAIM_SLOTS-1:0]                   slot_wr_q;  // AW taken, W beats not yet sent
  logic [ CLAIM_SLOTS-1:0]                   slot_busy;
  logic [ CLAIM_SLOTS-1:0][  LINE_IDX_W-1:0] slot_line_q;
  logic [ CLAIM_SLOTS-1:0][  BEAT_CNT_W-1:0] beat_q;
  logic [ CLAIM_SLOTS-1:0][8*LINE_BYTES-1:0] slot_data_q;
  logic                                      rb_valid_q;
  logic [CLAIM_SLOT_W-1:0]                   rb_slot_q;
  logic [  BEAT_CNT_W-1:0]                   rb_beat_q;
  logic                                      rb_err_q;
  logic                                      rb_last_q;
  logic [  AXI_DATA_W-1:0]                   rb_data_q;
  logic                                      rd_done;
  logic                                      rd_failed;

  assign slot_busy = slot_rd_q | slot_full_q | slot_wr_q;
  assign rd_done   = rb_valid_q && rb_last_q;
  assign rd_failed = rd_done && (slot_err_q[rb_slot_q] || rb_err_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_valid_q <= 1'b0;
      beat_q     <= '0;
    end else begin
      rb_valid_q <= r_valid_i;
      if (r_valid_i) begin
        beat_q[r_slot_i] <= r_last_i ? '0 : beat_q[r_slot_i] + BEAT_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      rb_slot_q <= r_slot_i;
      rb_beat_q <= beat_q[r_slot_i];
      rb_err_q  <= r_resp_i[1];
      rb_last_q <= r_last_i;
      rb_data_q <= r_data_i;
    end
    if (rb_valid_q) begin
      slot_data_q[rb_slot_q][rb_beat_q*AXI_DATA_W+:AXI_DATA_W] <= rb_data_q;
    end
  end

  // READ OFFERS
  // A read offered before a flush is still sent, and its beats are dropped.
  logic                             cr_valid_q;
  elk_claim_rd_t                    cr_q;
  logic          [       GAP_W-1:0] gap_q;
  logic                             single_sent_q;
  logic                             single_want;
  logic                             copy_want;
  logic                             rd_start;
  logic                             rd_accept;
  logic          [     LADDR_W-1:0] src_q;  // first line of the old frame
  logic          [     LADDR_W-1:0] dst_q;  // first line of the new frame
  logic          [  LINE_IDX_W-1:0] next_line_q;
  logic          [  LINE_IDX_W-1:0] last_m1_q;  // line before the last of the page
  logic                             read_last_q;  // next_line_q is the last line
  logic                             reads_done_q;
  logic          [CLAIM_SLOT_W-1:0] alloc_q;

  assign single_want = (state_q inside {CS_ENTRY, CS_COUNT, CS_FREE}) && !single_sent_q;
  assign copy_want   = (state_q == CS_COPY) && !reads_done_q && !slot_busy[alloc_q];
  assign rd_start    = !abort_q && !cr_valid_q && (gap_q == '0) && (single_want || copy_want);
  assign rd_accept   = cr_valid_q && rd_ready_i;
  assign rd_valid_o  = cr_valid_q;
  assign rd_o        = cr_q;

  // WRITE OFFERS
  // An offer not yet taken is withdrawn by a flush, so nothing is written after it.
  logic                    cw_valid_q;
  logic [      ADDR_W-1:0] cw_addr_q;
  logic [CLAIM_SLOT_W-1:0] cw_slot_q;
  logic [CLAIM_SLOT_W-1:0] wr_slot_q;
  logic [      WOUT_W-1:0] wout_q;
  logic [  LINE_IDX_W-1:0] b_line_q;  // copy line of the next B
  logic                    copy_wr_start;
  logic                    upd_wr_start;
  logic                    wr_take;
  logic                    copy_end;

  assign copy_wr_start = (state_q == CS_COPY) && !abort_q && !cw_valid_q &&
                         slot_full_q[wr_slot_q] && (wout_q != WOUT_W'(MAX_WRITES));
  assign wr_valid_o = cw_valid_q && !abort_q;
  assign wr_addr_o = cw_addr_q;
  assign wr_slot_o = cw_slot_q;
  assign wr_take = wr_valid_o && wr_take_i;
  assign copy_end      = (state_q == CS_COPY) && reads_done_q && (slot_busy == '0) &&
                         (wout_q == '0) && !cw_valid_q;

  // UPDATES
  // The update lines repeat one 64-bit word, and the mask picks the count or the entry.
  logic                  upd_phase_q;
  logic [           1:0] upd_step_q;  // 0 new count, 1 entry, 2 old count
  logic                  upd_sent_q;
  logic                  upd_issued_q;  // an update write was taken, so invalidate
  logic                  head_pending_q;  // next B is that of the new count
  logic [          63:0] upd_word_q;
  logic [LINE_BYTES-1:0] upd_mask_q;
  logic [   LADDR_W-1:0] upd_line_q;
  logic [   LADDR_W-1:0] upd_line;
  logic [          63:0] upd_word;
  logic [LINE_BYTES-1:0] upd_mask;
  logic [   COUNT_W-1:0] count_m1;

  assign upd_wr_start = (state_q == CS_UPDATE) && !abort_q && !cw_valid_q && !upd_sent_q;
  assign count_m1     = count_q - COUNT_W'(1);

  always_comb begin
    case (upd_step_q)
      2'd0: begin
        upd_line = new_count_line_q;
        upd_word = {4{COUNT_W'(1)}};
        upd_mask = LINE_BYTES'(2'b11) << {new_frame_q[4:0], 1'b0};
      end
      2'd1: begin
        upd_line = entry_line_q;
        upd_word = {entry_q.v_scale, entry_q.k_scale, entry_q.valid, entry_q.reserved, new_frame_q};
        upd_mask = LINE_BYTES'(8'hff) << {args_q.token[6:4], 3'b000};
      end
      default: begin
        upd_line = count_line_q;
        upd_word = {4{count_m1}};
        upd_mask = LINE_BYTES'(2'b11) << {entry_q.frame[4:0], 1'b0};
      end
    endcase
  end

  assign w_data_o   = upd_phase_q ? {(LINE_BYTES / 8) {upd_word_q}} : slot_data_q[w_slot_i];
  assign w_mask_o   = upd_phase_q ? upd_mask_q : '1;
  assign head_adv_o = b_valid_i && head_pending_q;

  // ERRORS
  // The entry read reports its error as a block-table fault, every other access as a bus error.
  logic               err_valid_q;
  logic [ ADDR_W-1:0] err_info_q;
  logic               rd_bus_err;
  logic               wr_bus_err;
  logic               new_err;
  logic [LADDR_W-1:0] err_line;

  assign rd_bus_err = rd_failed && (state_q != CS_ENTRY);
  assign wr_bus_err = b_valid_i && b_err_i;
  assign new_err    = !abort_q && !flush_hit && (rd_bus_err || wr_bus_err);

  always_comb begin
    if (rd_bus_err) begin
      err_line = (state_q == CS_COPY) ? (src_q | LADDR_W'(slot_line_q[rb_slot_q])) : single_line_q;
    end else if (upd_phase_q) begin
      err_line = upd_line_q;
    end else begin
      err_line = dst_q | LADDR_W'(b_line_q);
    end
  end

  assign err_valid_o = err_valid_q && !flush_hit;
  assign err_ctx_o   = ctx_q;
  assign err_info_o  = err_info_q;

  // COMPLETION
  elk_trap_e               cpl_trap_q;
  logic      [TOKEN_W-1:0] cpl_info_q;
  logic      [FRAME_W-1:0] res_frame_q;
  logic                    res_copied_q;
  logic                    cpl_take;
  logic                    drain_done;
  logic      [        4:0] line_shift;

  assign cpl_valid_o = (state_q == CS_DONE) && !abort_q;
  assign cpl_o = '{ctx: ctx_q, rob: rob_q, trap: cpl_trap_q, info: ADDR_W'(cpl_info_q)};
  assign cpl_take = cpl_valid_o && cpl_ready_i && !flush_hit;
  assign inv_valid_o = (state_q == CS_INV);
  assign inv_seq_o = args_q.seq.id;
  assign drain_done  = !cr_valid_q && (slot_rd_q == '0) && (slot_wr_q == '0) && (wout_q == '0) &&
                       !err_valid_q;
  assign idle_o = (state_q == CS_IDLE);
  assign busy_o = !idle_o;

  // Pages below 64 bytes copy one line, and the page shift is never above 24.
  always_comb begin
    if (args_q.page_shift <= 5'd6) begin
      line_shift = '0;
    end else if (args_q.page_shift >= 5'd24) begin
      line_shift = 5'd18;
    end else begin
      line_shift = args_q.page_shift - 5'd6;
    end
  end

  // STEPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= CS_IDLE;
      ctx_q            <= '0;
      rob_q            <= '0;
      args_q           <= '0;
      abort_q          <= 1'b0;
      entry_q          <= '0;
      count_q          <= '0;
      new_frame_q      <= '0;
      free_word_q      <= '0;
      single_line_q    <= '0;
      entry_line_q     <= '0;
      count_line_q     <= '0;
      new_count_line_q <= '0;
      slot_rd_q        <= '0;
      slot_full_q      <= '0;
      slot_err_q       <= '0;
      slot_wr_q        <= '0;
      slot_line_q      <= '0;
      cr_valid_q       <= 1'b0;
      cr_q             <= '0;
      gap_q            <= '0;
      single_sent_q    <= 1'b0;
      src_q            <= '0;
      dst_q            <= '0;
      next_line_q      <= '0;
      last_m1_q        <= '0;
      read_last_q      <= 1'b0;
      reads_done_q     <= 1'b0;
      alloc_q          <= '0;
      cw_valid_q       <= 1'b0;
      cw_addr_q        <= '0;
      cw_slot_q        <= '0;
      wr_slot_q        <= '0;
      wout_q           <= '0;
      b_line_q         <= '0;
      upd_phase_q      <= 1'b0;
      upd_step_q       <= '0;
      upd_sent_q       <= 1'b0;
      upd_issued_q     <= 1'b0;
      head_pending_q   <= 1'b0;
      upd_word_q       <= '0;
      upd_mask_q       <= '0;
      upd_line_q       <= '0;
      err_valid_q      <= 1'b0;
      err_info_q       <= '0;
      cpl_trap_q       <= TRAP_NONE;
      cpl_info_q       <= '0;
      res_frame_q      <= '0;
      res_copied_q     <= 1'b0;
    end else begin
      // Slots
      if (rb_valid_q) begin
        slot_err_q[rb_slot_q] <= slot_err_q[rb_slot_q] | rb_err_q;
        if (rb_last_q) begin
          slot_rd_q[rb_slot_q]   <= 1'b0;
          slot_full_q[rb_slot_q] <= 1'b1;
        end
      end
      if (w_done_i) begin
        slot_wr_q[w_done_slot_i] <= 1'b0;
      end

      // Read offer
      if (rd_start) begin
        cr_valid_q <= 1'b1;
        if (single_want) begin
          cr_q          <= '{addr: {single_line_q, 6'd0}, slot: '0};
          single_sent_q <= 1'b1;
          slot_rd_q[0]  <= 1'b1;
          slot_err_q[0] <= 1'b0;
        end else begin
          cr_q                 <= '{addr: {src_q | LADDR_W'(next_line_q), 6'd0}, slot: alloc_q};
          slot_rd_q[alloc_q]   <= 1'b1;
          slot_err_q[alloc_q]  <= 1'b0;
          slot_line_q[alloc_q] <= next_line_q;
          alloc_q              <= alloc_q + CLAIM_SLOT_W'(1);
          next_line_q          <= next_line_q + LINE_IDX_W'(1);
          read_last_q          <= (next_line_q == last_m1_q);
          reads_done_q         <= read_last_q;
        end
      end
      if (rd_accept) begin
        cr_valid_q <= 1'b0;
        gap_q      <= GAP_W'(READ_GAP - 2);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end

      // Write offer
      if (copy_wr_start) begin
        cw_valid_q <= 1'b1;
        cw_addr_q  <= {dst_q | LADDR_W'(slot_line_q[wr_slot_q]), 6'd0};
        cw_slot_q  <= wr_slot_q;
        wr_slot_q  <= wr_slot_q + CLAIM_SLOT_W'(1);
      end
      if (upd_wr_start) begin
        cw_valid_q <= 1'b1;
        cw_addr_q  <= {upd_line, 6'd0};
        cw_slot_q  <= '0;
        upd_sent_q <= 1'b1;
        upd_word_q <= upd_word;
        upd_mask_q <= upd_mask;
        upd_line_q <= upd_line;
      end
      if (wr_take) begin
        cw_valid_q <= 1'b0;
        if (upd_phase_q) begin
          upd_issued_q <= 1'b1;
          if (upd_step_q == 2'd0) head_pending_q <= 1'b1;
        end else begin
          slot_full_q[cw_slot_q] <= 1'b0;
          slot_wr_q[cw_slot_q]   <= 1'b1;
        end
      end else if (abort_q) begin
        cw_valid_q <= 1'b0;
      end
      wout_q <= wout_q + WOUT_W'(wr_take) - WOUT_W'(b_valid_i);
      if (b_valid_i) begin
        head_pending_q <= 1'b0;
        if (!upd_phase_q) b_line_q <= b_line_q + LINE_IDX_W'(1);
      end

      // Errors
      if (new_err) begin
        err_valid_q <= 1'b1;
        err_info_q  <= {err_line, 6'd0};
      end else if (flush_hit || err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (new_err || flush_hit) begin
        abort_q <= 1'b1;
      end

      // Steps
      if (abort_q && !(state_q inside {CS_IDLE, CS_DRAIN, CS_INV})) begin
        state_q <= CS_DRAIN;
      end else begin
        case (state_q)
          CS_IDLE: begin
            if (start_valid_i) begin
              state_q       <= CS_BOUNDS;
              ctx_q         <= start_i.ctx;
              rob_q         <= start_i.rob;
              args_q        <= start_i.args;
              abort_q       <= 1'b0;
              slot_full_q   <= '0;
              single_sent_q <= 1'b0;
              upd_phase_q   <= 1'b0;
              upd_step_q    <= '0;
              upd_sent_q    <= 1'b0;
            end
          end
          CS_BOUNDS: begin
            if (args_q.token >= args_q.seq.len) begin
              state_q    <= CS_DONE;
              cpl_trap_q <= TRAP_BOUNDS;
              cpl_info_q <= args_q.token;
            end else begin
              state_q       <= CS_ENTRY;
              entry_line_q  <= line_sum;
              single_line_q <= line_sum;
            end
          end
          CS_ENTRY: begin
            if (slot_full_q[0]) begin
              slot_full_q[0] <= 1'b0;
              single_sent_q  <= 1'b0;
              entry_q        <= slot_data_q[0][64*args_q.token[6:4]+:64];
              if (slot_err_q[0]) begin
                state_q    <= CS_DONE;
                cpl_trap_q <= TRAP_BT_FAULT;
                cpl_info_q <= TOKEN_W'(block);
              end else begin
                state_q <= CS_ENTRY_TEST;
              end
            end
          end
          CS_ENTRY_TEST: begin
            if (!entry_q.valid) begin
              state_q    <= CS_DONE;
              cpl_trap_q <= TRAP_BT_FAULT;
              cpl_info_q <= TOKEN_W'(block);
            end else begin
              state_q       <= CS_COUNT;
              count_line_q  <= line_sum;
              single_line_q <= line_sum;
            end
          end
          CS_COUNT: begin
            if (slot_full_q[0]) begin
              state_q        <= CS_COUNT_TEST;
              slot_full_q[0] <= 1'b0;
              single_sent_q  <= 1'b0;
              count_q        <= slot_data_q[0][16*entry_q.frame[4:0]+:16];
            end
          end
          CS_COUNT_TEST: begin
            if (count_q == '0) begin
              state_q    <= CS_DONE;
              cpl_trap_q <= TRAP_COUNT;
              cpl_info_q <= TOKEN_W'(block);
            end else if (count_q == COUNT_W'(1)) begin
              state_q      <= CS_DONE;
              cpl_trap_q   <= TRAP_NONE;
              res_frame_q  <= entry_q.frame;
              res_copied_q <= 1'b0;
            end else begin
              state_q <= CS_FREE_TEST;
            end
          end
          CS_FREE_TEST: begin
            if (regs_i.free_head == regs_i.free_tail) begin
              state_q    <= CS_DONE;
              cpl_trap_q <= TRAP_NO_FRAME;
              cpl_info_q <= TOKEN_W'(block);
            end else begin
              state_q       <= CS_FREE;
              single_line_q <= line_sum;
              free_word_q   <= regs_i.free_head[3:0];
            end
          end
          CS_FREE: begin
            if (slot_full_q[0]) begin
              state_q        <= CS_SETUP;
              slot_full_q[0] <= 1'b0;
              single_sent_q  <= 1'b0;
              new_frame_q    <= slot_data_q[0][32*free_word_q+:FRAME_W];
            end
          end
          CS_SETUP: begin
            state_q          <= CS_COPY;
            new_count_line_q <= line_sum;
            src_q            <= LADDR_W'((FRAME_W + LINE_IDX_W)'(entry_q.frame) << line_shift);
            dst_q            <= LADDR_W'((FRAME_W + LINE_IDX_W)'(new_frame_q) << line_shift);
            last_m1_q        <= ~({LINE_IDX_W{1'b1}} << line_shift) & ~LINE_IDX_W'(1);
            read_last_q      <= (line_shift == '0);
            reads_done_q     <= 1'b0;
            next_line_q      <= '0;
            alloc_q          <= '0;
            wr_slot_q        <= '0;
            b_line_q         <= '0;
          end
          CS_COPY: begin
            if (copy_end) begin
              state_q     <= CS_UPDATE;
              upd_phase_q <= 1'b1;
            end
          end
          CS_UPDATE: begin
            if (b_valid_i && !b_err_i) begin
              upd_sent_q <= 1'b0;
              if (upd_step_q == 2'd2) begin
                state_q      <= CS_INV;
                cpl_trap_q   <= TRAP_NONE;
                res_frame_q  <= new_frame_q;
                res_copied_q <= 1'b1;
              end else begin
                upd_step_q <= upd_step_q + 2'd1;
              end
            end
          end
          CS_INV: begin
            if (inv_ready_i) begin
              state_q      <= abort_q ? CS_IDLE : CS_DONE;
              upd_issued_q <= 1'b0;
            end
          end
          CS_DONE: begin
            if (cpl_take) state_q <= CS_IDLE;
          end
          CS_DRAIN: begin
            if (drain_done) state_q <= upd_issued_q ? CS_INV : CS_IDLE;
          end
          default: state_q <= CS_IDLE;
        endcase
      end
    end
  end

  // RESULTS
  // Each context keeps the result of its last completed claim until that claim commits.
  logic              [NUM_CTX-1:0][FRAME_W-1:0] ctx_frame_q;
  logic              [NUM_CTX-1:0]              ctx_copied_q;
  logic                                         result_valid_q;
  elk_claim_result_t                            result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_frame_q    <= '0;
      ctx_copied_q   <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      if (cpl_take && (cpl_trap_q == TRAP_NONE)) begin
        ctx_frame_q[ctx_q]  <= res_frame_q;
        ctx_copied_q[ctx_q] <= res_copied_q;
      end
      result_valid_q <= cmt_valid_i;
      if (cmt_valid_i) begin
        result_q <= '{
            ctx: cmt_ctx_i,
            inum: cmt_inum_i,
            frame: ctx_frame_q[cmt_ctx_i],
            copied: ctx_copied_q[cmt_ctx_i]
        };
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;
  assign copy_o         = result_valid_q && result_q.copied;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                    cpl_due_q;  // started and neither completed nor flushed
  logic                    flushed_q;
  logic                    flush_hit_q;
  logic [  CLAIM_SLOT_W:0] reads_out_q;
  logic [             1:0] upd_step_prev_q;
  logic [CLAIM_SLOT_W-1:0] rd_slot;
  logic                    err_drop;
  logic                    step_in_order;

  assign rd_slot = single_want ? '0 : alloc_q;
  assign err_drop = flush_hit || flush_hit_q;
  assign step_in_order = (upd_step_q == upd_step_prev_q) || (upd_step_q == '0) ||
                         (upd_step_q == upd_step_prev_q + 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_due_q       <= 1'b0;
      flushed_q       <= 1'b0;
      flush_hit_q     <= 1'b0;
      reads_out_q     <= '0;
      upd_step_prev_q <= '0;
    end else begin
      flush_hit_q     <= flush_hit;
      upd_step_prev_q <= upd_step_q;
      if (start_valid_i && idle_o) begin
        cpl_due_q <= 1'b1;
        flushed_q <= 1'b0;
      end else if (cpl_take || flush_hit) begin
        cpl_due_q <= 1'b0;
      end
      if (flush_hit) flushed_q <= 1'b1;
      reads_out_q <= reads_out_q + (CLAIM_SLOT_W + 1)'(rd_accept) - (CLAIM_SLOT_W + 1)'(rd_done);
    end
  end

  `ELK_ASSERT(OneClaimAtATime, start_valid_i |-> idle_o)
  `ELK_ASSERT(ReadOnlyWhenBusy, rd_valid_o |-> busy_o)
  `ELK_ASSERT(WriteOnlyWhenBusy, wr_valid_o |-> busy_o)
  `ELK_ASSERT(ReadsInFlight, reads_out_q <= (CLAIM_SLOT_W + 1)'(CLAIM_SLOTS))
  `ELK_ASSERT(ReadSlotFree, rd_start |-> !slot_busy[rd_slot])
  `ELK_ASSERT(ReadGap, rd_accept |=> !rd_valid_o [* (READ_GAP - 1)])
  `ELK_ASSERT(BeatOfOpenRead, r_valid_i |-> slot_rd_q[r_slot_i])
  `ELK_ASSERT(BeatLast, r_valid_i |-> r_last_i == (beat_q[r_slot_i] == BEAT_CNT_W'(LINE_BEATS - 1)))
  `ELK_ASSERT(CplOncePerStart, cpl_take |-> cpl_due_q)
  `ELK_ASSERT(NoCplAfterFlush, cpl_valid_o |-> cpl_due_q)
  `ELK_ASSERT(UpdateOneAtATime, wr_take && upd_phase_q |-> wout_q == '0)
  `ELK_ASSERT(UpdateInOrder, step_in_order)
  `ELK_ASSERT(UpdateAfterCopy, upd_wr_start |-> slot_busy == '0)
  `ELK_ASSERT(WDoneOfTakenWrite, w_done_i && !upd_phase_q |-> slot_wr_q[w_done_slot_i])
  `ELK_ASSERT(BExpected, b_valid_i |-> wout_q != '0)
  `ELK_ASSERT(WritesBounded, wout_q <= WOUT_W'(MAX_WRITES))
  `ELK_ASSERT_HS(ReadHs, rd_valid_o, rd_ready_i, rd_o)
  `ELK_ASSERT_HS_DROP(WriteHs, wr_valid_o, wr_take_i, {wr_addr_o, wr_slot_o}, abort_q)
  `ELK_ASSERT_HS_DROP(ErrHs, err_valid_o, err_ready_i, {err_ctx_o, err_info_o}, err_drop)
  `ELK_ASSERT_HS(InvHs, inv_valid_o, inv_ready_i, inv_seq_o)
  `ELK_ASSERT_HS_DROP(CplHs, cpl_valid_o, cpl_ready_i, cpl_o, abort_q)
  `ELK_ASSERT_KNOWN(RdValidKnown, rd_valid_o)
  `ELK_ASSERT_KNOWN(WrValidKnown, wr_valid_o)
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)

  `ELK_COVER(CoverCopy, state_q == CS_UPDATE && wr_take && upd_step_q == 2'd2)
  `ELK_COVER(CoverCountOne, cpl_take && cpl_trap_q == TRAP_NONE && !res_copied_q)
  `ELK_COVER(CoverBounds, cpl_take && cpl_trap_q == TRAP_BOUNDS)
  `ELK_COVER(CoverInvalidEntry, cpl_take && cpl_trap_q == TRAP_BT_FAULT && !slot_err_q[0])
  `ELK_COVER(CoverEntryReadError, cpl_take && cpl_trap_q == TRAP_BT_FAULT && slot_err_q[0])
  `ELK_COVER(CoverCountZero, cpl_take && cpl_trap_q == TRAP_COUNT)
  `ELK_COVER(CoverNoFrame, cpl_take && cpl_trap_q == TRAP_NO_FRAME)
  `ELK_COVER(CoverReadBusError, new_err && rd_bus_err)
  `ELK_COVER(CoverWriteBusError, new_err && !rd_bus_err)
  `ELK_COVER(CoverFlushCopy, flush_hit && state_q == CS_COPY)
  `ELK_COVER(CoverFlushUpdate, flush_hit && state_q == CS_UPDATE)
  `ELK_COVER(CoverHeadAfterFlush, head_adv_o && flushed_q)
`endif

endmodule
