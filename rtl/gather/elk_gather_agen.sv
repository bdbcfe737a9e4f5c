// Gather burst generation, zero and scale writes, and completion tracking.
module elk_gather_agen
  import elk_pkg::*;
  import elk_gather_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         job_valid_i,
    input  elk_gjob_t    job_i,
    input  elk_gblocks_t blocks_i,
    output logic         job_ready_o,

    output logic                   burst_valid_o,
    output elk_burst_t             burst_o,
    output logic       [CPL_W-1:0] burst_cpl_o,
    input  logic                   burst_ready_i,
    input  logic                   accept_valid_i,
    input  logic       [CPL_W-1:0] accept_cpl_i,

    output logic                    dw_valid_o,
    output logic        [CTX_W-1:0] dw_ctx_o,
    output elk_vrf_wr_t             dw_o,
    input  logic                    dw_ready_i,

    output logic                                  init_valid_o,
    output logic [MAX_GROUP_REGS-1:0]             init_mask_o,
    output logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] init_preg_o,
    output logic [         CTX_W-1:0]             init_ctx_o,
    output logic [         ROB_W-1:0]             init_rob_o,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    output logic [NUM_CLASSES-1:0][CPL_W:0] read_end_o,  // reads of each class ended this cycle

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned ELEMS = GROUP_BYTES / 2;  // BF16 scales in a group
  localparam int unsigned OFF_W = 13;  // byte offset inside a block, up to 4 KiB
  localparam int unsigned SAT_W = 3;

  // COMPLETION TABLE
  logic     [CPL_SLOTS-1:0]             cs_valid_q;
  logic     [CPL_SLOTS-1:0]             cs_read_q;  // gather or load, counted for class room
  logic     [CPL_SLOTS-1:0][CLASS_W-1:0] cs_cls_q;
  logic     [CPL_SLOTS-1:0]             cs_done_q;
  logic     [CPL_SLOTS-1:0][BCNT_W-1:0] cs_count_q;
  elk_cpl_t [CPL_SLOTS-1:0]             cs_cpl_q;
  logic                                 cs_free_valid;
  logic     [    CPL_W-1:0]             cs_free;
  logic                                 cs_pick_valid;
  logic     [    CPL_W-1:0]             cs_pick;

  always_comb begin
    cs_free_valid = 1'b0;
    cs_free       = '0;
    cs_pick_valid = 1'b0;
    cs_pick       = '0;
    for (int i = CPL_SLOTS - 1; i >= 0; i--) begin
      if (!cs_valid_q[i]) begin
        cs_free_valid = 1'b1;
        cs_free       = CPL_W'(i);
      end
      if (cs_valid_q[i] && cs_done_q[i] && cs_count_q[i] == '0) begin
        cs_pick_valid = 1'b1;
        cs_pick       = CPL_W'(i);
      end
    end
  end

  assign cpl_o       = cs_cpl_q[cs_pick];
  assign cpl_valid_o = cs_pick_valid && !(flush_valid_i && flush_ctx_i == cpl_o.ctx);

  // Completion waits until the last zero or scale write has left the drain pipeline, so a
  // flush can never stop a write of a gather that has already completed.
  localparam int unsigned DONE_DELAY = 3;
  logic         [DONE_DELAY-1:0]            dd_valid_q;
  logic         [DONE_DELAY-1:0][CPL_W-1:0] dd_id_q;
  logic         [DONE_DELAY-1:0][CTX_W-1:0] dd_ctx_q;

  // GENERATION STAGE
  logic                                     bg_valid_q;
  // Translation fields of the job are spent by the time it gets here.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_gjob_t                                job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  elk_gblocks_t                             blocks_q;
  logic         [    GIDX_W-1:0]            grp_q;
  logic         [     CPL_W-1:0]            cpl_id_q;

  logic                                     flush_bg;
  logic         [    GIDX_W-1:0]            total;
  logic                                     in_data;
  logic                                     step;
  logic                                     step_any;  // would step without a flush
  logic                                     last_any;
  logic         [    GIDX_W-1:0]            grp_next;
  logic                                     last_step;
  logic                                     load;
  logic                                     load_trap;

  assign flush_bg = flush_valid_i && (flush_ctx_i == job_q.ctx);
  assign total    = GIDX_W'(job_q.nregs) << 2;
  assign in_data  = (job_q.op != GJ_SGATHER) && (grp_q < job_q.data_groups);

  // BURST SHAPE
  // A burst ends at the register, the logical block, the 4 KiB page or the last token.
  logic [       10:0] pos;
  logic [        3:0] tok_idx;
  logic [TOKEN_W-1:0] tok;
  logic [        7:0] tok_byte;
  logic               blk;  // second block of the two a data gather can span
  logic [  OFF_W-1:0] blk_off;
  logic [  OFF_W-1:0] blk_left;
  logic [ ADDR_W-1:0] addr;
  logic [       12:0] page_left;
  logic [  SAT_W-1:0] left_reg;
  logic [  SAT_W-1:0] left_blk;
  logic [  SAT_W-1:0] left_page;
  logic [  SAT_W-1:0] left_data;
  logic [  SAT_W-1:0] beats;

  function automatic logic [SAT_W-1:0] sat4(input logic [OFF_W-1:0] groups);
    return (groups > OFF_W'(4)) ? SAT_W'(4) : SAT_W'(groups);
  endfunction

  always_comb begin
    pos      = 11'(grp_q) << GB_SHIFT;
    tok_idx  = job_q.tok_wide ? 4'(pos >> 8) : 4'(pos >> 7);
    tok_byte = job_q.tok_wide ? pos[7:0] : {1'b0, pos[6:0]};
    tok      = job_q.t0 + TOKEN_W'(tok_idx);
    blk      = (tok[TOKEN_W-1:4] != job_q.t0[TOKEN_W-1:4]);
    blk_off  = job_q.tok_wide ? {1'b0, tok[3:0], tok_byte} : {2'b0, tok[3:0], tok_byte[6:0]};
    blk_left = (job_q.tok_wide ? OFF_W'(4096) : OFF_W'(2048)) - blk_off;
    if (job_q.op == GJ_LOAD) begin
      addr     = job_q.offset + ADDR_W'(pos);
      left_blk = SAT_W'(4);
    end else begin
      // A data gather holds at most eight tokens, so it spans at most two blocks.
      addr     = blocks_q.base[blk] + ADDR_W'(blk_off);
      left_blk = sat4(blk_left >> GB_SHIFT);
    end
    page_left = 13'd4096 - {1'b0, addr[11:0]};
    left_page = sat4(page_left >> GB_SHIFT);
    left_reg  = SAT_W'(4) - SAT_W'(grp_q[1:0]);
    left_data = sat4(OFF_W'(job_q.data_groups - grp_q));
    beats     = left_reg;
    if (left_blk < beats) beats = left_blk;
    if (left_page < beats) beats = left_page;
    if (left_data < beats) beats = left_data;
  end

  assign burst_o = '{
          ctx: job_q.ctx,
          rob: job_q.rob,
          committed: 1'b0,
          cls: job_q.cls,
          addr: addr,
          beats_m1: BEAT_W'(beats - SAT_W'(1)),
          preg: job_q.pdst[grp_q[3:2]],
          group: grp_q[1:0]
      };
  assign burst_cpl_o = cpl_id_q;
  assign burst_valid_o = bg_valid_q && in_data && !flush_bg;

  // ZERO AND SCALE WRITES
  logic [GROUP_W-1:0] scale_data;

  always_comb begin
    logic [      7:0] elem;
    logic [BLK_W-1:0] eblk;
    scale_data = '0;
    for (int e = 0; e < ELEMS; e++) begin
      elem = 8'(grp_q[1:0]) * 8'(ELEMS) + 8'(e);
      eblk = BLK_W'(((job_q.t0 + TOKEN_W'(elem)) >> 4) - (job_q.t0 >> 4));
      for (int k = 0; k < MAX_BLOCKS; k++) begin
        if (elem < job_q.nt && eblk == BLK_W'(k)) scale_data[16*e+:16] = blocks_q.scale[k];
      end
    end
  end

  assign dw_valid_o = bg_valid_q && !in_data && !flush_bg;
  assign dw_ctx_o = job_q.ctx;
  assign dw_o = '{
          preg: job_q.pdst[grp_q[3:2]],
          group: grp_q[1:0],
          data: (job_q.op == GJ_SGATHER) ? scale_data : '0
      };

  // STEP
  // The job ready is taken from the step as it would be without a flush, so no flush reaches
  // the intake ready. A flushed job in this stage is dropped whether or not one replaces it.
  always_comb begin
    grp_next = in_data ? grp_q + GIDX_W'(beats) : grp_q + GIDX_W'(1);
    step_any = bg_valid_q && (in_data ? burst_ready_i : dw_ready_i);
    step     = step_any && !flush_bg;
  end

  assign last_any      = step_any && (grp_next == total);
  assign last_step     = last_any && !flush_bg;

  assign job_ready_o   = cs_free_valid && (!bg_valid_q || last_any);
  assign load          = job_valid_i && job_ready_o;
  assign load_trap     = load && (job_i.trap != TRAP_NONE);

  assign init_valid_o  = load && !load_trap;
  assign init_ctx_o    = job_i.ctx;
  assign init_rob_o    = job_i.rob;
  assign init_preg_o   = job_i.pdst;
  always_comb begin
    for (int r = 0; r < MAX_GROUP_REGS; r++) begin
      init_mask_o[r] = (3'(r) < job_i.nregs);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_valid_q <= 1'b0;
      job_q      <= '0;
      grp_q      <= '0;
      cpl_id_q   <= '0;
    end else begin
      if (last_any || flush_bg) begin
        bg_valid_q <= 1'b0;
      end else if (step) begin
        grp_q <= grp_next;
      end
      if (load && !load_trap) begin
        bg_valid_q <= 1'b1;
        job_q      <= job_i;
        grp_q      <= '0;
        cpl_id_q   <= cs_free;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && !load_trap) begin
      blocks_q <= blocks_i;
    end
  end

  // COMPLETION UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_valid_q <= '0;
      cs_read_q  <= '0;
      cs_cls_q   <= '0;
      cs_done_q  <= '0;
      cs_count_q <= '0;
      cs_cpl_q   <= '0;
    end else begin
      for (int i = 0; i < CPL_SLOTS; i++) begin
        logic inc;
        logic dec;
        inc = burst_valid_o && burst_ready_i && (cpl_id_q == CPL_W'(i));
        dec = accept_valid_i && (accept_cpl_i == CPL_W'(i));
        if (inc && !dec) begin
          cs_count_q[i] <= cs_count_q[i] + BCNT_W'(1);
        end else if (dec && !inc) begin
          cs_count_q[i] <= cs_count_q[i] - BCNT_W'(1);
        end
      end
      if (dd_valid_q[DONE_DELAY-1]) begin
        cs_done_q[dd_id_q[DONE_DELAY-1]] <= 1'b1;
      end
      if (cs_pick_valid) begin
        cs_valid_q[cs_pick] <= 1'b0;
      end
      if (flush_valid_i) begin
        for (int i = 0; i < CPL_SLOTS; i++) begin
          if (cs_cpl_q[i].ctx == flush_ctx_i) begin
            cs_valid_q[i] <= 1'b0;
          end
        end
      end
      if (load) begin
        cs_valid_q[cs_free] <= 1'b1;
        cs_read_q[cs_free] <= (job_i.op != GJ_SGATHER);
        cs_cls_q[cs_free] <= job_i.cls;
        cs_done_q[cs_free] <= load_trap;
        cs_count_q[cs_free] <= '0;
        cs_cpl_q[cs_free] <= '{
            ctx: job_i.ctx,
            rob: job_i.rob,
            trap: job_i.trap,
            info: job_i.info
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dd_valid_q <= '0;
      dd_id_q    <= '0;
      dd_ctx_q   <= '0;
    end else begin
      dd_valid_q <= {dd_valid_q[DONE_DELAY-2:0], last_step};
      dd_id_q    <= {dd_id_q[DONE_DELAY-2:0], cpl_id_q};
      dd_ctx_q   <= {dd_ctx_q[DONE_DELAY-2:0], job_q.ctx};
      if (flush_valid_i) begin
        for (int i = 0; i < DONE_DELAY - 1; i++) begin
          if (dd_ctx_q[i] == flush_ctx_i) dd_valid_q[i+1] <= 1'b0;
        end
      end
    end
  end

  // ENDED READS
  // A slot ends when it completes or is flushed, and a gather or load that ends leaves the
  // issue unit's class-room count.
  always_comb begin
    read_end_o = '0;
    for (int i = 0; i < CPL_SLOTS; i++) begin
      if (cs_valid_q[i] && cs_read_q[i] &&
          ((cs_pick_valid && (cs_pick == CPL_W'(i))) ||
           (flush_valid_i && (cs_cpl_q[i].ctx == flush_ctx_i)))) begin
        read_end_o[cs_cls_q[i]] = read_end_o[cs_cls_q[i]] + (CPL_W + 1)'(1);
      end
    end
  end

  assign idle_o = !bg_valid_q && (cs_valid_q == '0) && (dd_valid_q == '0);

  // ASSERTIONS
  `ELK_ASSERT(BeatsInRange, burst_valid_o |-> beats != '0 && beats <= SAT_W'(4))
  `ELK_ASSERT(BurstInRegister, burst_valid_o |-> (grp_q[1:0] + 3'(beats)) <= 3'd4)
  `ELK_ASSERT(BurstInPage,
              burst_valid_o |-> ({1'b0, addr[11:0]} + (13'(beats) << GB_SHIFT)) <= 13'd4096)
  `ELK_ASSERT(AcceptCounted,
              accept_valid_i |-> cs_valid_q[accept_cpl_i] && cs_count_q[accept_cpl_i] != '0)
  `ELK_ASSERT(LoadSlotFree, load |-> !cs_valid_q[cs_free])
  `ELK_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `ELK_COVER(CoverZeroWrite, dw_valid_o && dw_ready_i && job_q.op == GJ_GATHER)
  `ELK_COVER(CoverScaleWrite, dw_valid_o && dw_ready_i && job_q.op == GJ_SGATHER)
  `ELK_COVER(CoverPageSplit, burst_valid_o && left_page < left_reg)
  `ELK_COVER(CoverBlockSplit, burst_valid_o && left_blk < left_reg)

endmodule
