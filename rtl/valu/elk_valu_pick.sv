// Oldest-first slot pick of the vector ALU with its register reads.
module elk_valu_pick
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CTX_W-1:0] arrive_ctx_i,  // ai arrival, for the age order
    input logic             arrive_i,

    input logic         [NUM_CTX-1:0]             head_valid_i,
    input valu_instr_t  [NUM_CTX-1:0]             head_i,
    input valu_prog_t   [NUM_CTX-1:0]             prog_i,
    input logic         [NUM_CTX-1:0][SLOT_W-1:0] head_ptr_i,
    input valu_follow_t [NUM_CTX-1:0]             follow_i,
    input logic         [NUM_CTX-1:0][SLOT_W-2:0] alloc_index_i,
    input logic         [NUM_CTX-1:0]             ready_i,
    input valu_reads_t  [NUM_CTX-1:0]             reads_i,

    output logic       [NUM_CTX-1:0] pick_o,
    output logic       [NUM_CTX-1:0] rewind_o,
    output logic       [ SLOT_W-1:0] rewind_head_o,
    output valu_prog_t               rewind_prog_o,
    output logic       [NUM_CTX-1:0] release_o,

    input logic          kv_valid_i,
    input elk_vrf_addr_t kv_addr_i,

    output logic          a_valid_o,
    output elk_vrf_addr_t a_addr_o,
    input  logic          a_gnt_i,
    input  logic          a_rvalid_i,
    output logic          b_valid_o,
    output elk_vrf_addr_t b_addr_o,
    input  logic          b_gnt_i,
    input  logic          b_rvalid_i,

    input logic              retire_push_i,  // a writing beat leaves the lanes
    input logic [OCNT_W-1:0] out_count_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic        rd_valid_o,
    output logic        rd_dead_o,
    output valu_instr_t rd_instr_o,
    output valu_prog_t  rd_prog_o,
    output logic        rd_swap_o,
    output logic        rd_twice_o,
    output logic        rd_slow_o,
    output logic        rd_b_late_o
);

  `include "elk_assert.svh"

  localparam int unsigned IDX_W = SLOT_W - 1;

  // Beat between the pick and the issue register
  typedef struct packed {
    logic              valid;
    logic              dead;
    logic [CTX_W-1:0]  slot;
    valu_instr_t       instr;
    valu_prog_t        prog;
    logic [SLOT_W-1:0] head;
    logic              last;
    logic              push;
    logic              sums;    // writes partial sums
    logic              a_read;
    logic              swap;    // stream A reads vs2, stream B vs1
    logic              twice;   // stream A data is both sources
    logic              b_need;
    logic              b_late;  // stream B reads two cycles after the pick
    logic              slow;    // built in r4 rather than r3
    elk_vrf_addr_t     b_addr;
  } valu_rbeat_t;

  valu_rbeat_t r1_q;
  valu_rbeat_t r2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  valu_rbeat_t r3_q;
  valu_rbeat_t r4_q;
  valu_rbeat_t rd_beat;  // only the instruction and its progress go on
  valu_rbeat_t b_beat;  // the beat that reads stream B in this cycle
  /* verilator lint_on UNUSEDSIGNAL */

  // AGE ORDER
  // older_q[e][f]: entry e arrived before entry f. An arrival is younger than every entry.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  logic [ENTRY_W-1:0] arrive_entry;

  assign arrive_entry = ENTRY_W'({arrive_ctx_i, alloc_index_i[arrive_ctx_i]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (arrive_i) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        older_q[arrive_entry][entry] <= 1'b0;
        older_q[entry][arrive_entry] <= 32'(entry) != 32'(arrive_entry);
      end
    end
  end

  // ELIGIBILITY
  logic [ GRP_W-1:0] kv_bank;
  logic [ LAT_W-1:0] remain_q;  // cycles until the youngest picked beat leaves the lanes
  logic [OCNT_W-1:0] inflight_q;  // writing beats picked and not yet in the result queue
  logic              out_room;

  assign kv_bank  = vrf_bank(kv_addr_i.preg, kv_addr_i.group);
  assign out_room = ({1'b0, inflight_q} + {1'b0, out_count_i}) < (OCNT_W + 1)'(OUT_DEPTH);

  // Stream B of this cycle belongs to the beat in r1 or, for a late read, to the beat in r2.
  // Never both, because a beat with a stream B read is not picked right after a late one.
  logic             r1_b_now;
  logic             r2_b_now;
  logic             b_now;
  logic             b_pending;
  logic [GRP_W-1:0] b_bank;
  logic             b_busy_next;  // stream B of the next cycle is taken by the beat in r1
  logic             refuse;
  logic             refuse_r1;
  logic             refuse_r2;
  logic             flush_b;
  logic             flush_r1;
  logic             flush_r2;
  logic             kill_r1;  // the beat in r1 follows a refused beat of its slot

  assign r1_b_now    = r1_q.valid && r1_q.b_need && !r1_q.b_late;
  assign r2_b_now    = r2_q.valid && r2_q.b_need && r2_q.b_late;
  assign b_pending   = r1_b_now || r2_b_now;
  assign b_beat      = r2_b_now ? r2_q : r1_q;
  assign b_bank      = vrf_bank(b_beat.b_addr.preg, b_beat.b_addr.group);
  assign b_busy_next = r1_q.valid && r1_q.b_need && r1_q.b_late;
  assign b_now       = b_pending && !b_beat.dead;
  assign flush_b     = flush_valid_i && flush_ctx_i == b_beat.slot;
  assign flush_r1    = flush_valid_i && flush_ctx_i == r1_q.slot;
  assign flush_r2    = flush_valid_i && flush_ctx_i == r2_q.slot;

  // The MAC's KV requests of the next two cycles are not known yet. They usually walk the
  // banks in order, so stream B avoids the bank the KV read will then be on, and a refusal
  // of stream B takes the beat back.
  assign refuse      = b_now && kv_valid_i && b_bank == kv_bank;
  assign refuse_r1   = refuse && !r2_b_now;
  assign refuse_r2   = refuse && r2_b_now;
  assign kill_r1     = refuse_r2 && r1_q.valid && r1_q.slot == r2_q.slot;

  logic                      slow_after;  // a slow beat was picked in the last cycle
  logic                      slow_sums;  // or in the two cycles before
  logic        [NUM_CTX-1:0] slow;
  logic        [NUM_CTX-1:0] base_ok;  // eligible but for the banks
  logic        [NUM_CTX-1:0] twice;  // both sources are one group
  logic        [NUM_CTX-1:0] can_swap;
  valu_reads_t [NUM_CTX-1:0] straight;
  valu_reads_t [NUM_CTX-1:0] swapped;
  logic        [NUM_CTX-1:0] straight_blocks;
  logic        [NUM_CTX-1:0] swapped_blocks;
  logic        [NUM_CTX-1:0] chain_ok;
  logic        [NUM_CTX-1:0] order_ok;
  logic        [NUM_CTX-1:0] room_ok;

  // Stream A must miss the banks of this cycle's KV read and stream B read. Stream B reads
  // one cycle after the pick, off the KV read's next bank and only if no late read holds that
  // cycle, or two cycles after the pick, off the bank after that.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic a_free(input valu_reads_t beat, input logic kv_valid,
                                  input logic [GRP_W-1:0] kv_now, input logic b_busy,
                                  input logic [GRP_W-1:0] b_now_bank);
    logic [GRP_W-1:0] a_bank;
    a_bank = vrf_bank(beat.a_addr.preg, beat.a_addr.group);
    return !(beat.a_need && kv_valid && a_bank == kv_now)
        && !(beat.a_need && b_busy && a_bank == b_now_bank);
  endfunction

  function automatic logic b_free(input valu_reads_t beat, input logic kv_valid,
                                  input logic [GRP_W-1:0] kv_then, input logic port_busy);
    return !beat.b_need ||
        (!port_busy && !(kv_valid && vrf_bank(beat.b_addr.preg, beat.b_addr.group) == kv_then));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Whether a stream B read on bank keeps the following beat from reading in the next cycle.
  function automatic logic follow_blocked(input valu_reads_t beat, input logic either_way,
                                          input logic [GRP_W-1:0] bank);
    return beat.a_need && vrf_bank(beat.a_addr.preg, beat.a_addr.group) == bank &&
        !(either_way && beat.b_need && vrf_bank(beat.b_addr.preg, beat.b_addr.group) != bank);
  endfunction

  assign slow_after = r1_q.valid && r1_q.slow;
  assign slow_sums  = (r2_q.valid && r2_q.slow) || (r3_q.valid && r3_q.slow);

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      valu_reads_t following;
      logic        follow_vv;
      logic        has_follow;

      // Both sources in one group are read once, on stream A.
      straight[ctx] = reads_i[ctx];
      twice[ctx] = head_i[ctx].kind == K_VV && prog_i[ctx].phase == P_DATA
          && reads_i[ctx].a_addr == reads_i[ctx].b_addr;
      if (twice[ctx]) begin
        straight[ctx].b_need = 1'b0;
      end
      swapped[ctx] = straight[ctx];
      swapped[ctx].a_addr = straight[ctx].b_addr;
      swapped[ctx].b_addr = straight[ctx].a_addr;
      can_swap[ctx] = head_i[ctx].kind == K_VV && prog_i[ctx].phase == P_DATA && !twice[ctx];

      // A stream B read one cycle after the pick must leave a bank free for the stream A read
      // of the slot's following beat. Where neither way round does, stream B reads a cycle
      // later, and the following beat can go at once if it needs stream A only.
      following  = follow_i[ctx].reads;
      follow_vv  = follow_i[ctx].vv;
      has_follow = follow_i[ctx].valid;
      straight_blocks[ctx] = has_follow && straight[ctx].b_need && follow_blocked(
          following, follow_vv, vrf_bank(straight[ctx].b_addr.preg, straight[ctx].b_addr.group));
      swapped_blocks[ctx] = has_follow && follow_blocked(
          following, follow_vv, vrf_bank(swapped[ctx].b_addr.preg, swapped[ctx].b_addr.group));

      chain_ok[ctx] = 1'b1;
      if (head_i[ctx].kind == K_RED) begin
        if (r1_q.valid && 32'(r1_q.slot) == 32'(ctx) && r1_q.sums && chain_hazard(
                prog_i[ctx].phase, r1_q.prog.phase, 1
            )) begin
          chain_ok[ctx] = 1'b0;
        end
        if (r2_q.valid && 32'(r2_q.slot) == 32'(ctx) && r2_q.sums && chain_hazard(
                prog_i[ctx].phase, r2_q.prog.phase, CHAIN_GAP - 1
            )) begin
          chain_ok[ctx] = 1'b0;
        end
      end

      // A beat may only leave the lanes after every older beat, which also keeps two beats
      // from entering one stage together.
      slow[ctx] = slow_after || (head_i[ctx].kind == K_RED && slow_sums);
      order_ok[ctx] = entry_latency(beat_entry(head_i[ctx], prog_i[ctx])) + LAT_W'(slow[ctx]) >
          remain_q;
      room_ok[ctx] = !beat_push(head_i[ctx], prog_i[ctx]) || out_room;

      base_ok[ctx] = head_valid_i[ctx] && ready_i[ctx] && chain_ok[ctx] && order_ok[ctx]
          && room_ok[ctx];
    end
  end

  // PICK FOR EVERY KV BANK
  // The KV request comes late in the cycle, so the pick and its stream A address are formed
  // for each bank it may use, and for none, and the request selects among them at the end.
  localparam int unsigned KV_CASES = 5;  // the four banks, then no KV read

  logic          [        KV_CASES-1:0][NUM_CTX-1:0] bank_ok_case;
  logic          [        KV_CASES-1:0][NUM_CTX-1:0] swap_case;
  logic          [        KV_CASES-1:0][NUM_CTX-1:0] late_case;
  logic          [        KV_CASES-1:0][NUM_CTX-1:0] pick_case;
  logic          [        KV_CASES-1:0]              a_need_case;
  elk_vrf_addr_t [        KV_CASES-1:0]              a_addr_case;
  logic          [$clog2(KV_CASES)-1:0]              kv_case;
  logic          [         NUM_CTX-1:0]              bank_ok;
  logic          [         NUM_CTX-1:0]              swap;
  logic          [         NUM_CTX-1:0]              late;

  always_comb begin
    for (int case_index = 0; case_index < KV_CASES; case_index++) begin
      logic               kv_on;
      logic [  GRP_W-1:0] kv_now;
      logic               refused;
      logic [NUM_CTX-1:0] cand;

      kv_on   = case_index < KV_CASES - 1;
      kv_now  = GRP_W'(case_index);
      refused = b_now && kv_on && b_bank == kv_now;

      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic straight_a;
        logic swapped_a;
        logic straight_soon;
        logic swapped_soon;
        logic straight_late;
        logic swapped_late;

        straight_a = a_free(straight[ctx], kv_on, kv_now, b_pending, b_bank);
        swapped_a = can_swap[ctx] && a_free(swapped[ctx], kv_on, kv_now, b_pending, b_bank);
        straight_soon = straight_a && b_free(straight[ctx], kv_on, kv_now + GRP_W'(1), b_busy_next);
        swapped_soon = swapped_a && b_free(swapped[ctx], kv_on, kv_now + GRP_W'(1), b_busy_next);
        straight_late = straight_a && straight[ctx].b_need &&
            b_free(straight[ctx], kv_on, kv_now + GRP_W'(2), 1'b0);
        swapped_late = swapped_a && b_free(swapped[ctx], kv_on, kv_now + GRP_W'(2), 1'b0);

        // Choice in order: straight and soon, swapped and soon, each only if it leaves the
        // following beat a bank, then straight and late, swapped and late, then either soon one.
        bank_ok_case[case_index][ctx] = straight_soon || swapped_soon;
        if (straight_soon && !straight_blocks[ctx]) begin
          swap_case[case_index][ctx] = 1'b0;
          late_case[case_index][ctx] = 1'b0;
        end else if (swapped_soon && !swapped_blocks[ctx]) begin
          swap_case[case_index][ctx] = 1'b1;
          late_case[case_index][ctx] = 1'b0;
        end else if (straight_late) begin
          swap_case[case_index][ctx] = 1'b0;
          late_case[case_index][ctx] = 1'b1;
        end else if (swapped_late) begin
          swap_case[case_index][ctx] = 1'b1;
          late_case[case_index][ctx] = 1'b1;
        end else begin
          swap_case[case_index][ctx] = !straight_soon;
          late_case[case_index][ctx] = 1'b0;
        end

        cand[ctx] = base_ok[ctx] && bank_ok_case[case_index][ctx]
            && !(refused && 32'(b_beat.slot) == 32'(ctx));
      end

      // Oldest first
      pick_case[case_index]   = '0;
      a_need_case[case_index] = 1'b0;
      a_addr_case[case_index] = '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic wins;
        wins = cand[ctx];
        for (int other = 0; other < NUM_CTX; other++) begin
          if (other != ctx && cand[other]
              && !older_q[ENTRY_W'({CTX_W'(ctx), head_ptr_i[ctx][IDX_W-1:0]})]
                         [ENTRY_W'({CTX_W'(other), head_ptr_i[other][IDX_W-1:0]})]) begin
            wins = 1'b0;
          end
        end
        pick_case[case_index][ctx] = wins;
        if (wins) begin
          a_need_case[case_index] = straight[ctx].a_need;
          a_addr_case[case_index] = swap_case[case_index][ctx] ? swapped[ctx].a_addr
                                                                : straight[ctx].a_addr;
        end
      end
    end
  end

  // CASE SELECT
  // Each spare code of kv_case reads the last case (code_entry), so no read passes the end.
  localparam int unsigned CASE_CODES = 1 << $clog2(KV_CASES);

  logic          [CASE_CODES-1:0][NUM_CTX-1:0] bank_ok_code;
  logic          [CASE_CODES-1:0][NUM_CTX-1:0] swap_code;
  logic          [CASE_CODES-1:0][NUM_CTX-1:0] late_code;
  logic          [CASE_CODES-1:0][NUM_CTX-1:0] pick_code;
  logic          [CASE_CODES-1:0]              a_need_code;
  elk_vrf_addr_t [CASE_CODES-1:0]              a_addr_code;

  for (genvar code = 0; code < CASE_CODES; code++) begin : g_case
    localparam int unsigned CASE = code_entry(code, KV_CASES);

    assign bank_ok_code[code] = bank_ok_case[CASE];
    assign swap_code[code]    = swap_case[CASE];
    assign late_code[code]    = late_case[CASE];
    assign pick_code[code]    = pick_case[CASE];
    assign a_need_code[code]  = a_need_case[CASE];
    assign a_addr_code[code]  = a_addr_case[CASE];
  end

  assign kv_case = kv_valid_i ? $clog2(KV_CASES)'(kv_bank) : $clog2(KV_CASES)'(KV_CASES - 1);
  assign pick_o  = pick_code[kv_case];
  assign bank_ok = bank_ok_code[kv_case];
  assign swap    = swap_code[kv_case];
  assign late    = late_code[kv_case];

  logic [CTX_W-1:0] pick_ctx;
  logic             pick;

  always_comb begin
    pick_ctx = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (pick_o[ctx]) begin
        pick_ctx = CTX_W'(ctx);
      end
    end
  end

  assign pick = |pick_o;

  // READ REQUESTS
  // Stream A reads in the pick cycle and stream B one or two cycles later, and the pick keeps
  // both off the banks of the KV read and of each other, so every request is granted.
  valu_instr_t picked;
  valu_prog_t  picked_prog;
  /* verilator lint_off UNUSEDSIGNAL */
  valu_reads_t picked_reads;  // stream A comes from the KV bank cases
  /* verilator lint_on UNUSEDSIGNAL */

  assign picked       = head_i[pick_ctx];
  assign picked_prog  = prog_i[pick_ctx];
  assign picked_reads = swap[pick_ctx] ? swapped[pick_ctx] : straight[pick_ctx];

  assign a_valid_o    = a_need_code[kv_case] && |pick_code[kv_case];
  assign a_addr_o     = a_addr_code[kv_case];
  assign b_valid_o    = b_now && !refuse && !flush_b;
  assign b_addr_o     = b_beat.b_addr;

  // SLOT UPDATES
  // A beat is taken back at its stream B read, together with a later beat of its slot in r1.
  // An instruction releases its entry once its last beat is past every read.
  always_comb begin
    rewind_o = '0;
    release_o = '0;
    rewind_o[b_beat.slot] = refuse && !flush_b;
    release_o[r2_q.slot] = r2_q.valid && !r2_q.dead && r2_q.last && !refuse_r2 && !flush_r2;
  end

  assign rewind_head_o = b_beat.head;
  assign rewind_prog_o = b_beat.prog;

  // PIPELINE TO THE ISSUE REGISTER
  valu_rbeat_t picked_beat;

  always_comb begin
    picked_beat = '0;
    picked_beat.valid = pick;
    // A flush arrives late, so it does not stop the pick. The beat of a context flushed in the
    // pick cycle reads stream A and goes on dead, like one flushed a cycle later.
    picked_beat.dead = flush_valid_i && flush_ctx_i == pick_ctx;
    picked_beat.slot = pick_ctx;
    picked_beat.instr = picked;
    picked_beat.prog = picked_prog;
    picked_beat.head = head_ptr_i[pick_ctx];
    picked_beat.last = beat_last(picked, picked_prog);
    picked_beat.push = beat_push(picked, picked_prog);
    picked_beat.sums = beat_writes_sums(picked, picked_prog);
    picked_beat.a_read = a_valid_o;
    picked_beat.swap = swap[pick_ctx];
    picked_beat.twice = twice[pick_ctx];
    picked_beat.b_need = picked_reads.b_need;
    picked_beat.b_late = late[pick_ctx] && picked_reads.b_need;
    picked_beat.slow = picked_beat.b_late || slow[pick_ctx];
    picked_beat.b_addr = picked_reads.b_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_q       <= '0;
      r2_q       <= '0;
      r3_q       <= '0;
      r4_q       <= '0;
      remain_q   <= '0;
      inflight_q <= '0;
    end else begin
      r1_q       <= picked_beat;

      r2_q       <= r1_q;
      r2_q.valid <= r1_q.valid && !refuse_r1 && !kill_r1;
      r2_q.dead  <= r1_q.dead || flush_r1;

      r3_q       <= r2_q;
      r3_q.valid <= r2_q.valid && !refuse_r2;
      r3_q.dead  <= r2_q.dead || flush_r2;

      r4_q       <= r3_q;
      r4_q.dead  <= r3_q.dead || (flush_valid_i && flush_ctx_i == r3_q.slot);

      if (pick) begin
        remain_q <= entry_latency(beat_entry(picked, picked_prog)) - LAT_W'(1) +
            LAT_W'(picked_beat.slow);
      end else if (remain_q != '0) begin
        remain_q <= remain_q - LAT_W'(1);
      end
      inflight_q <= inflight_q + OCNT_W'(pick && picked_beat.push)
          - OCNT_W'(refuse_r1 && r1_q.push) - OCNT_W'(refuse_r2 && r2_q.push)
          - OCNT_W'(kill_r1 && r1_q.push) - OCNT_W'(retire_push_i);
    end
  end

  // A beat that reads stream B late is built a cycle later, and so is the beat picked after
  // it and a reduction beat picked two or three cycles after it. Two beats then never meet at
  // the beat assembly, and partial sums are never read sooner than the pick order promises.
  logic rd_from_r4;

  assign rd_from_r4  = r4_q.valid && r4_q.slow;
  assign rd_beat     = rd_from_r4 ? r4_q : r3_q;
  assign rd_valid_o  = rd_from_r4 || (r3_q.valid && !r3_q.slow);
  assign rd_dead_o   = rd_beat.dead || (flush_valid_i && flush_ctx_i == rd_beat.slot);
  assign rd_instr_o  = rd_beat.instr;
  assign rd_prog_o   = rd_beat.prog;
  assign rd_swap_o   = rd_beat.swap;
  assign rd_twice_o  = rd_beat.twice;
  assign rd_slow_o   = rd_beat.slow;
  assign rd_b_late_o = rd_beat.b_late;

  // ASSERTIONS
  // A dead beat in r1 read A already, and its data still arrives.
  logic       r1_a_read_q;
  logic       r2_a_read_q;
  logic [2:0] b_read_q;  // stream B reads of the last three cycles

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_a_read_q <= 1'b0;
      r2_a_read_q <= 1'b0;
      b_read_q    <= '0;
    end else begin
      r1_a_read_q <= a_valid_o;
      r2_a_read_q <= r1_a_read_q;
      b_read_q    <= {b_read_q[1:0], b_valid_o};
    end
  end

  `ELK_ASSERT(a_a_granted, a_valid_o |-> a_gnt_i)
  `ELK_ASSERT(a_b_granted, b_valid_o |-> b_gnt_i)
  `ELK_ASSERT(a_a_rvalid, a_rvalid_i == r2_a_read_q)
  `ELK_ASSERT(a_b_rvalid, b_rvalid_i == b_read_q[1])
  `ELK_ASSERT(a_one_pick, $onehot0(pick_o))
  `ELK_ASSERT(a_one_b_read, !(r1_b_now && r2_b_now))
  `ELK_ASSERT(a_a_not_kv_bank, a_valid_o && kv_valid_i |-> vrf_bank(a_addr_o.preg, a_addr_o.group
                               ) != kv_bank)
  `ELK_ASSERT(a_a_not_b_bank, a_valid_o && b_valid_o |-> vrf_bank(a_addr_o.preg, a_addr_o.group
                              ) != vrf_bank(b_addr_o.preg, b_addr_o.group))
  `ELK_ASSERT(a_inflight_bound, 32'(inflight_q) <= OUT_DEPTH)
  `ELK_ASSERT(a_retire_counted, retire_push_i |-> inflight_q != '0)
  `ELK_ASSERT(a_one_built, !(rd_from_r4 && r3_q.valid && !r3_q.slow))
  `ELK_ASSERT(
      a_live_beat_read,
      rd_valid_o && !rd_beat.dead && rd_beat.b_need |-> (rd_beat.slow && !rd_beat.b_late ? b_read_q[2] : b_read_q[1]))
  `ELK_ASSERT_KNOWN(a_kv_valid_known, kv_valid_i)
  `ELK_COVER(c_refused, refuse_r1)
  `ELK_COVER(c_refused_late, refuse_r2)
  `ELK_COVER(c_late_read, pick && picked_beat.b_late)
  `ELK_COVER(c_chain_wait, |(head_valid_i & ready_i & ~chain_ok))
  `ELK_COVER(c_bank_wait, |(head_valid_i & ready_i & ~bank_ok))
  `ELK_COVER(c_order_wait, |(head_valid_i & ready_i & ~order_ok))
  `ELK_COVER(c_interleave, pick && r1_q.valid && r1_q.slot != pick_ctx)

endmodule
