// Stream slot of one context in the vector ALU.
module elk_valu_slot
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   in_valid_i,
    input elk_uop_t               in_i,
    input logic     [EPOCH_W-1:0] epoch_i,
    input logic                   flush_i,

    input logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_i,
    input logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid_i,
    input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done_i,

    input logic                    pick_i,
    input logic                    rewind_i,       // the beat picked last cycle was refused
    input logic       [SLOT_W-1:0] rewind_head_i,
    input valu_prog_t              rewind_prog_i,
    input logic                    release_i,      // the last beat of an instruction went through

    output logic                     head_valid_o,
    output valu_instr_t              head_o,
    output valu_prog_t               prog_o,
    output logic        [SLOT_W-1:0] head_ptr_o,
    output logic        [SLOT_W-2:0] alloc_index_o,
    output logic                     ready_o,
    output valu_reads_t              reads_o,
    output valu_follow_t             follow_o,
    output logic                     wait_o
);

  `include "elk_assert.svh"

  localparam int unsigned IDX_W = SLOT_W - 1;

  // DECODE
  // Only the fields an ALU operation uses are read from the uop.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic valu_instr_t decode(input elk_uop_t uop, input logic [EPOCH_W-1:0] epoch);
    valu_instr_t              instr;
    logic        [    VL_W:0] groups_vl;
    logic        [GIDX_W-1:0] limit;
    logic        [       2:0] nreg;

    instr        = '0;
    instr.ctx    = uop.dec.ctx;
    instr.rob    = uop.rob;
    instr.epoch  = epoch;
    instr.vl     = uop.dec.cfg.vl;
    instr.psrc_a = uop.psrc_a;
    instr.psrc_b = uop.psrc_b;
    instr.pdst   = uop.pdst;
    instr.imm    = uop.dec.word[31:0];
    nreg         = word_nreg(uop.dec.word);

    unique case (uop.dec.op)
      OP_VADD, OP_VADDR, OP_VADDI, OP_RSUM, OP_RSUMB, OP_EXP2, OP_EXP2B: instr.afn = AFN_ADD;
      OP_VMAX, OP_VMAXR, OP_VMAXI, OP_RMAX: instr.afn = AFN_MAX;
      default: instr.afn = AFN_PASS;
    endcase

    unique case (uop.dec.op)
      OP_VADD, OP_VMUL, OP_VMAX:    instr.kind = K_VV;
      OP_VADDR, OP_VMULR, OP_VMAXR: instr.kind = K_ROW;
      OP_VADDI, OP_VMULI, OP_VMAXI: instr.kind = K_IMM;
      OP_EXP2, OP_EXP2B:            instr.kind = K_EXP2;
      OP_RMAX, OP_RSUM, OP_RSUMB:   instr.kind = K_RED;
      OP_CVTFB:                     instr.kind = K_CVTFB;
      OP_CVTBF:                     instr.kind = K_CVTBF;
      default:                      instr.kind = K_UNARY;
    endcase

    unique case (uop.dec.op)
      OP_VMUL, OP_VMULR, OP_VMULI, OP_EXP2, OP_EXP2B: instr.entry = ENTRY_M;
      OP_VADD, OP_VADDR, OP_VADDI, OP_VMAX, OP_VMAXR, OP_VMAXI, OP_RMAX, OP_RSUM, OP_RSUMB:
      instr.entry = ENTRY_A;
      default: instr.entry = ENTRY_X;
    endcase

    unique case (uop.dec.op)
      OP_EXP2, OP_EXP2B: instr.xfn = XFN_EXP2;
      OP_RECIP:          instr.xfn = XFN_RECIP;
      OP_CEIL:           instr.xfn = XFN_CEIL;
      OP_VMOV:           instr.xfn = XFN_MOV;
      OP_CVTFB:          instr.xfn = XFN_CVTFB;
      OP_CVTBF:          instr.xfn = XFN_CVTBF;
      default:           instr.xfn = XFN_PASS;
    endcase

    instr.pack    = uop.dec.op inside {OP_CVTFB, OP_EXP2B};
    instr.half_in = uop.dec.op inside {OP_CVTBF, OP_RSUMB};
    instr.to_bf16 = uop.dec.op == OP_EXP2B;

    // Beat and group counts. A zero vl is illegal and never issued, and is clamped to one beat.
    if (uop.dec.op == OP_RSUMB) begin
      limit = GIDX_W'({nreg, 3'b000});
    end else begin
      limit = GIDX_W'({nreg, 2'b00});
    end
    groups_vl = ({1'b0, uop.dec.cfg.vl} + (VL_W + 1)'(LANES - 1)) >> LANE_SHIFT;
    if (groups_vl == '0) begin
      instr.ndata = GIDX_W'(1);
    end else if (groups_vl > (VL_W + 1)'(limit)) begin
      instr.ndata = limit;
    end else begin
      instr.ndata = GIDX_W'(groups_vl);
    end
    unique case (uop.dec.op)
      OP_RMAX, OP_RSUM, OP_RSUMB: instr.ngroups = GIDX_W'(GROUPS_PER_REG);
      OP_EXP2B:                   instr.ngroups = GIDX_W'({(nreg + 3'd1) >> 1, 2'b00});
      default:                    instr.ngroups = GIDX_W'({nreg, 2'b00});
    endcase
    return instr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRIES
  // Entries are held from arrival until the last beat of their instruction went through.
  valu_instr_t [ALU_SLOT_DEPTH-1:0] entry_q;
  logic        [        SLOT_W-1:0] alloc_q;
  logic        [        SLOT_W-1:0] head_q;
  logic        [        SLOT_W-1:0] release_q;
  valu_prog_t                       prog_q;
  valu_instr_t                      head_instr_q;
  valu_instr_t                      head;
  logic                             head_last;
  logic                             arriving;
  valu_instr_t                      arrival_instr;

  assign head          = head_instr_q;
  assign head_last     = beat_last(head, prog_q);
  assign arriving      = in_valid_i && !flush_i;
  assign arrival_instr = decode(in_i, epoch_i);

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !flush_i) begin
      entry_q[alloc_q[IDX_W-1:0]] <= arrival_instr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q   <= '0;
      head_q    <= '0;
      release_q <= '0;
      prog_q    <= '{phase: P_DATA, cnt: '0};
    end else if (flush_i) begin
      alloc_q   <= '0;
      head_q    <= '0;
      release_q <= '0;
      prog_q    <= '{phase: P_DATA, cnt: '0};
    end else begin
      if (in_valid_i) begin
        alloc_q <= alloc_q + SLOT_W'(1);
      end
      if (release_i) begin
        release_q <= release_q + SLOT_W'(1);
      end
      if (rewind_i) begin
        head_q <= rewind_head_i;
        prog_q <= rewind_prog_i;
      end else if (pick_i && head_last) begin
        head_q <= head_q + SLOT_W'(1);
        prog_q <= '{phase: P_DATA, cnt: '0};
      end else if (pick_i) begin
        prog_q <= beat_next(head, prog_q);
      end
    end
  end

  // HEAD COPY
  // The head instruction is kept in a register of its own, so that the pick reads it without
  // the entry select. It follows every move of the head and an arrival into an empty slot.
  // The pick comes late in the cycle, so it only chooses between two finished words.
  logic [SLOT_W-1:0] head_next;
  valu_instr_t       head_kept;
  valu_instr_t       head_moved;

  assign head_next = head_q + SLOT_W'(1);

  always_comb begin
    if (rewind_i) begin
      head_kept = entry_q[rewind_head_i[IDX_W-1:0]];
    end else if (arriving && head_q == alloc_q) begin
      head_kept = arrival_instr;
    end else begin
      head_kept = head_instr_q;
    end
    if (arriving && head_next == alloc_q) begin
      head_moved = arrival_instr;
    end else begin
      head_moved = entry_q[head_next[IDX_W-1:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    head_instr_q <= pick_i && head_last ? head_moved : head_kept;
  end

  assign head_valid_o  = head_q != alloc_q;
  assign head_o        = head;
  assign prog_o        = prog_q;
  assign head_ptr_o    = head_q;
  assign alloc_index_o = alloc_q[IDX_W-1:0];

  // WRITTEN-BIT LOOKAHEAD
  // The operands of the current beat and of the beat after it are looked up one cycle
  // ahead, and the pick selects between the two by whether it took this slot last cycle.
  // An instruction that arrives as either of them is looked up from the arriving uop, so a
  // new instruction in an empty slot can be picked in the cycle after it arrives. Its first
  // beat reads group 0 of its first source registers, so only that column of the written bits
  // is searched, which keeps the path from the issue unit short.
  function automatic logic reads_written(input valu_reads_t reads,
                                         input logic [NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written,
                                         input logic [NUM_VRF_WRITERS-1:0] done_valid,
                                         input elk_vrf_addr_t [NUM_VRF_WRITERS-1:0] done);
    return (!reads.a_need || group_written(written, done_valid, done, reads.a_addr)) &&
        (!reads.b_need || group_written(written, done_valid, done, reads.b_addr));
  endfunction

  valu_reads_t                cur_reads;
  valu_reads_t                nxt_reads;
  logic                       cur_known;
  logic                       nxt_known;
  valu_instr_t                nxt_instr;
  valu_prog_t                 nxt_prog;
  logic          [SLOT_W-1:0] nxt_head;
  logic                       next_arrives;  // the arrival is the instruction after the head
  logic                       arrival_b;  // the first beat of the arrival reads a second source
  logic                       arrival_ready;
  elk_vrf_addr_t              arrival_a;
  elk_vrf_addr_t              arrival_b_addr;
  valu_reads_t                arrival_reads;

  assign next_arrives = cur_known && head_last && nxt_head == alloc_q;
  assign arrival_b = in_i.dec.op inside {OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR,
                                         OP_EXP2, OP_EXP2B};
  assign arrival_a = '{preg: in_i.psrc_a[0], group: '0};
  assign arrival_b_addr = '{preg: in_i.psrc_b[0], group: '0};
  assign arrival_reads = '{
          a_need: 1'b1,
          a_addr: arrival_a,
          b_need: arrival_b,
          b_addr: arrival_b_addr
      };
  assign arrival_ready = group_written(
      written_i, wr_done_valid_i, wr_done_i, arrival_a
  ) && (!arrival_b || group_written(
      written_i, wr_done_valid_i, wr_done_i, arrival_b_addr
  ));

  always_comb begin
    nxt_head  = head_q + SLOT_W'(1);
    cur_known = head_q != alloc_q;
    if (head_last) begin
      nxt_instr = entry_q[nxt_head[IDX_W-1:0]];
      nxt_prog  = '{phase: P_DATA, cnt: '0};
      nxt_known = cur_known && nxt_head != alloc_q;
    end else begin
      nxt_instr = head;
      nxt_prog  = beat_next(head, prog_q);
      nxt_known = cur_known;
    end
    cur_reads = beat_reads(head, prog_q);
    nxt_reads = beat_reads(nxt_instr, nxt_prog);
  end

  // FOLLOWING BEAT
  // The pick also needs the reads of the beat after the one it may take, for the current beat
  // and for the beat after it, so these are looked up a cycle ahead as well. An arrival can be
  // the instruction of either, or of both when it arrives into an empty slot.
  localparam valu_prog_t FIRST = '{phase: P_DATA, cnt: '0};

  valu_follow_t              arrival_first;
  valu_follow_t              arrival_second;
  valu_follow_t              cur_follow;
  valu_follow_t              nxt_follow;
  logic         [SLOT_W-1:0] nxt_ptr;
  logic         [SLOT_W-1:0] after_ptr;

  assign arrival_first  = beat_follow(arriving, arrival_instr, FIRST);
  assign arrival_second = beat_follow(arriving && !beat_last(arrival_instr, FIRST), arrival_instr,
                                      beat_next(arrival_instr, FIRST));
  assign nxt_ptr        = head_last ? nxt_head : head_q;
  assign after_ptr      = nxt_ptr + SLOT_W'(1);

  always_comb begin
    if (!cur_known) begin
      cur_follow = arrival_second;
      nxt_follow = arrival_second;
    end else if (next_arrives) begin
      cur_follow = arrival_first;
      nxt_follow = arrival_second;
    end else begin
      cur_follow = beat_follow(nxt_known, nxt_instr, nxt_prog);
      if (!beat_last(nxt_instr, nxt_prog)) begin
        nxt_follow = beat_follow(1'b1, nxt_instr, beat_next(nxt_instr, nxt_prog));
      end else if (after_ptr == alloc_q) begin
        nxt_follow = arrival_first;
      end else begin
        nxt_follow = beat_follow(1'b1, entry_q[after_ptr[IDX_W-1:0]], FIRST);
      end
    end
  end

  logic         look_ok_q;
  logic         picked_q;
  logic         cur_known_q;
  logic         nxt_known_q;
  logic         cur_ready_q;
  logic         nxt_ready_q;
  valu_reads_t  cur_reads_q;
  valu_reads_t  nxt_reads_q;
  valu_follow_t cur_follow_q;
  valu_follow_t nxt_follow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_ok_q   <= 1'b0;
      picked_q    <= 1'b0;
      cur_known_q <= 1'b0;
      nxt_known_q <= 1'b0;
      cur_ready_q <= 1'b0;
      nxt_ready_q <= 1'b0;
      cur_reads_q  <= '0;
      nxt_reads_q  <= '0;
      cur_follow_q <= '0;
      nxt_follow_q <= '0;
    end else begin
      look_ok_q <= !rewind_i && !flush_i;
      picked_q  <= pick_i;
      if (cur_known) begin
        cur_known_q <= 1'b1;
        cur_ready_q <= reads_written(cur_reads, written_i, wr_done_valid_i, wr_done_i);
      end else begin
        cur_known_q <= arriving;
        cur_ready_q <= arrival_ready;
      end
      if (next_arrives) begin
        nxt_known_q <= arriving;
        nxt_ready_q <= arrival_ready;
      end else begin
        nxt_known_q <= nxt_known;
        nxt_ready_q <= reads_written(nxt_reads, written_i, wr_done_valid_i, wr_done_i);
      end
      cur_reads_q  <= cur_known ? cur_reads : arrival_reads;
      nxt_reads_q  <= next_arrives ? arrival_reads : nxt_reads;
      cur_follow_q <= cur_follow;
      nxt_follow_q <= nxt_follow;
    end
  end

  logic known;

  assign known    = look_ok_q && (picked_q ? nxt_known_q : cur_known_q);
  assign ready_o  = known && (picked_q ? nxt_ready_q : cur_ready_q);
  assign reads_o  = picked_q ? nxt_reads_q : cur_reads_q;
  assign follow_o = picked_q ? nxt_follow_q : cur_follow_q;
  assign wait_o   = known && !ready_o;

  // ASSERTIONS
  logic         [SLOT_W-1:0] held;
  valu_follow_t              follow_now;  // the following beat as found from the head now

  assign held       = alloc_q - release_q;
  assign follow_now = beat_follow(nxt_known, nxt_instr, nxt_prog);

  `ELK_ASSERT(a_credit_respected, in_valid_i && !flush_i |-> held < SLOT_W'(ALU_SLOT_DEPTH))
  `ELK_ASSERT(a_head_in_range, head_q - release_q <= held)
  `ELK_ASSERT(a_follow_ahead, known |-> follow_o.valid == follow_now.valid
              && (!follow_now.valid || follow_o == follow_now))
  `ELK_ASSERT(a_head_copy, head_q != alloc_q |-> head_instr_q == entry_q[head_q[IDX_W-1:0]])
  `ELK_ASSERT(a_pick_ready, pick_i |-> ready_o && head_valid_o)
  `ELK_ASSERT(a_no_pick_on_rewind, !(pick_i && rewind_i))
  `ELK_ASSERT(a_release_held, release_i |-> release_q != head_q || rewind_i)
  `ELK_ASSERT(a_ctx_matches, in_valid_i |-> in_i.dec.queue == Q_ARITH && !in_i.dec.is_mac)
  `ELK_ASSERT(a_vl_legal, in_valid_i |-> in_i.dec.cfg.vl != '0)
  `ELK_COVER(c_slot_full, held == SLOT_W'(ALU_SLOT_DEPTH))
  `ELK_COVER(c_waits, wait_o && head_valid_o)

endmodule
