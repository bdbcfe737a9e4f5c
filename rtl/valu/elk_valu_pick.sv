// Vector ALU pick: one slot a cycle, oldest first, with its register-file reads.
module elk_valu_pick
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CTX_W-1:0] arrive_ctx_i,  // ai arrival, for the age order
    input logic             arrive_i,

    input logic        [NUM_CTX-1:0]             head_valid_i,
    input valu_instr_t [NUM_CTX-1:0]             head_i,
    input valu_prog_t  [NUM_CTX-1:0]             prog_i,
    input logic        [NUM_CTX-1:0][SLOT_W-1:0] head_ptr_i,
    input logic        [NUM_CTX-1:0]             next_valid_i,
    input valu_instr_t [NUM_CTX-1:0]             next_i,
    input logic        [NUM_CTX-1:0][SLOT_W-2:0] alloc_index_i,
    input logic        [NUM_CTX-1:0]             ready_i,
    input valu_reads_t [NUM_CTX-1:0]             reads_i,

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

    output logic        r3_valid_o,
    output logic        r3_dead_o,
    output valu_instr_t r3_instr_o,
    output valu_prog_t  r3_prog_o,
    output logic        r3_swap_o,
    output logic        r3_twice_o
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
    elk_vrf_addr_t     b_addr;
  } valu_rbeat_t;

  valu_rbeat_t r1_q;
  valu_rbeat_t r2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  valu_rbeat_t r3_q;  // only the instruction and its progress go on
  /* verilator lint_on UNUSEDSIGNAL */
  logic r2_b_read_q;
  logic r3_b_read_q;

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
  logic [ GRP_W-1:0] kv_bank_next;
  logic              refuse;
  logic              flush_r1;
  logic [ LAT_W-1:0] remain_q;  // cycles until the youngest picked beat leaves the lanes
  logic [OCNT_W-1:0] inflight_q;  // writing beats picked and not yet in the result queue
  logic              out_room;

  assign kv_bank = vrf_bank(kv_addr_i.preg, kv_addr_i.group);
  assign kv_bank_next = kv_bank + GRP_W'(1);
  assign flush_r1 = flush_valid_i && flush_ctx_i == r1_q.slot;
  assign out_room = ({1'b0, inflight_q} + {1'b0, out_count_i}) < (OCNT_W + 1)'(OUT_DEPTH);

  // The MAC's KV request of the next cycle is not known yet. It usually walks to the next
  // bank, so stream B avoids that one, and a refusal of stream B takes the beat back.
  assign refuse = r1_q.valid && !r1_q.dead && r1_q.b_need && kv_valid_i && vrf_bank(
      r1_q.b_addr.preg, r1_q.b_addr.group
  ) == kv_bank;

  logic        [NUM_CTX-1:0] cand;
  logic        [NUM_CTX-1:0] bank_ok;
  logic        [NUM_CTX-1:0] swap;
  logic        [NUM_CTX-1:0] twice;  // both sources are one group
  valu_reads_t [NUM_CTX-1:0] reads;
  logic        [NUM_CTX-1:0] chain_ok;
  logic        [NUM_CTX-1:0] order_ok;
  logic        [NUM_CTX-1:0] room_ok;

  // A bank is free for stream A if neither the KV read nor the stream B read of the beat
  // picked last cycle uses it, and for stream B in the next cycle if the KV read's next bank
  // is another. The two sources of a VADD, VMUL or VMAX may be read either way round, which
  // takes a beat past most of these conflicts.
  function automatic logic banks_free(
      input valu_reads_t beat, input logic kv_valid, input logic [GRP_W-1:0] kv_now,
      input logic [GRP_W-1:0] kv_next, input logic b_pending, input logic [GRP_W-1:0] b_bank);
    logic [GRP_W-1:0] a_bank;
    logic [GRP_W-1:0] next_b_bank;
    a_bank      = vrf_bank(beat.a_addr.preg, beat.a_addr.group);
    next_b_bank = vrf_bank(beat.b_addr.preg, beat.b_addr.group);
    return !(beat.a_need && kv_valid && a_bank == kv_now)
        && !(beat.a_need && b_pending && a_bank == b_bank)
        && !(beat.b_need && kv_valid && next_b_bank == kv_next);
  endfunction

  // Whether a stream B read on bank keeps the following beat from reading in the next cycle.
  function automatic logic follow_blocked(input valu_reads_t beat, input logic either_way,
                                          input logic [GRP_W-1:0] bank);
    return beat.a_need && vrf_bank(beat.a_addr.preg, beat.a_addr.group) == bank &&
        !(either_way && beat.b_need && vrf_bank(beat.b_addr.preg, beat.b_addr.group) != bank);
  endfunction

  logic [GRP_W-1:0] r1_b_bank;
  logic             r1_b_pending;

  assign r1_b_bank    = vrf_bank(r1_q.b_addr.preg, r1_q.b_addr.group);
  assign r1_b_pending = r1_q.valid && r1_q.b_need;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      valu_reads_t straight;
      valu_reads_t swapped;
      valu_reads_t following;
      valu_instr_t follow_instr;
      valu_prog_t  follow_prog;
      logic        follow_vv;
      logic        avoid;
      logic        straight_ok;
      logic        swapped_ok;

      // Both sources in one group are read once, on stream A.
      straight = reads_i[ctx];
      twice[ctx] = head_i[ctx].kind == K_VV && prog_i[ctx].phase == P_DATA
          && reads_i[ctx].a_addr == reads_i[ctx].b_addr;
      if (twice[ctx]) begin
        straight.b_need = 1'b0;
      end
      swapped = straight;
      swapped.a_addr = straight.b_addr;
      swapped.b_addr = straight.a_addr;
      straight_ok =
          banks_free(straight, kv_valid_i, kv_bank, kv_bank_next, r1_b_pending, r1_b_bank);
      swapped_ok = head_i[ctx].kind == K_VV && prog_i[ctx].phase == P_DATA && !twice[ctx]
          && banks_free(swapped, kv_valid_i, kv_bank, kv_bank_next, r1_b_pending, r1_b_bank);

      // Of the two ways to read a VADD, VMUL or VMAX beat, take the one whose stream B read
      // leaves a bank free for the stream A read of the slot's following beat.
      if (beat_last(head_i[ctx], prog_i[ctx])) begin
        follow_instr = next_i[ctx];
        follow_prog  = '{phase: P_DATA, cnt: '0};
      end else begin
        follow_instr = head_i[ctx];
        follow_prog  = beat_next(head_i[ctx], prog_i[ctx]);
      end
      following = beat_reads(follow_instr, follow_prog);
      follow_vv = follow_instr.kind == K_VV && follow_prog.phase == P_DATA
          && following.a_addr != following.b_addr;
      avoid = (!beat_last(head_i[ctx], prog_i[ctx]) || next_valid_i[ctx]) && follow_blocked(
          following, follow_vv, vrf_bank(straight.b_addr.preg, straight.b_addr.group)) &&
          !follow_blocked(following, follow_vv,
                          vrf_bank(straight.a_addr.preg, straight.a_addr.group));
      bank_ok[ctx] = straight_ok || swapped_ok;
      swap[ctx] = !straight_ok || (swapped_ok && avoid);
      reads[ctx] = swap[ctx] ? swapped : straight;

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
      order_ok[ctx] = entry_latency(beat_entry(head_i[ctx], prog_i[ctx])) > remain_q;
      room_ok[ctx] = !beat_push(head_i[ctx], prog_i[ctx]) || out_room;

      cand[ctx] = head_valid_i[ctx] && ready_i[ctx] && bank_ok[ctx] && chain_ok[ctx]
          && order_ok[ctx] && room_ok[ctx]
          && !(flush_valid_i && 32'(flush_ctx_i) == 32'(ctx))
          && !(refuse && 32'(r1_q.slot) == 32'(ctx));
    end
  end

  // OLDEST FIRST
  logic [CTX_W-1:0] pick_ctx;
  logic             pick;

  always_comb begin
    pick_o = '0;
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
      pick_o[ctx] = wins;
    end
  end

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
  // Stream A reads in the pick cycle and stream B one cycle later, and the pick keeps both
  // off the banks of the KV read and of each other, so every request is granted.
  valu_instr_t picked;
  valu_prog_t  picked_prog;
  valu_reads_t picked_reads;

  assign picked       = head_i[pick_ctx];
  assign picked_prog  = prog_i[pick_ctx];
  assign picked_reads = reads[pick_ctx];

  assign a_valid_o    = pick && picked_reads.a_need;
  assign a_addr_o     = picked_reads.a_addr;
  assign b_valid_o    = r1_q.valid && !r1_q.dead && r1_q.b_need && !refuse && !flush_r1;
  assign b_addr_o     = r1_q.b_addr;

  // SLOT UPDATES
  always_comb begin
    rewind_o = '0;
    release_o = '0;
    rewind_o[r1_q.slot] = refuse && !flush_r1;
    release_o[r1_q.slot] = r1_q.valid && !r1_q.dead && r1_q.last && !refuse && !flush_r1;
  end

  assign rewind_head_o = r1_q.head;
  assign rewind_prog_o = r1_q.prog;

  // PIPELINE TO THE ISSUE REGISTER
  valu_rbeat_t picked_beat;

  always_comb begin
    picked_beat        = '0;
    picked_beat.valid  = pick;
    picked_beat.slot   = pick_ctx;
    picked_beat.instr  = picked;
    picked_beat.prog   = picked_prog;
    picked_beat.head   = head_ptr_i[pick_ctx];
    picked_beat.last   = beat_last(picked, picked_prog);
    picked_beat.push   = beat_push(picked, picked_prog);
    picked_beat.sums   = beat_writes_sums(picked, picked_prog);
    picked_beat.a_read = a_valid_o;
    picked_beat.swap   = swap[pick_ctx];
    picked_beat.twice  = twice[pick_ctx];
    picked_beat.b_need = picked_reads.b_need;
    picked_beat.b_addr = picked_reads.b_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_q        <= '0;
      r2_q        <= '0;
      r3_q        <= '0;
      r2_b_read_q <= 1'b0;
      r3_b_read_q <= 1'b0;
      remain_q    <= '0;
      inflight_q  <= '0;
    end else begin
      r1_q        <= picked_beat;

      r2_q        <= r1_q;
      r2_q.valid  <= r1_q.valid && !refuse;
      r2_q.dead   <= r1_q.dead || flush_r1;
      r2_b_read_q <= b_valid_o;

      r3_q        <= r2_q;
      r3_q.dead   <= r2_q.dead || (flush_valid_i && flush_ctx_i == r2_q.slot);
      r3_b_read_q <= r2_b_read_q;

      if (pick) begin
        remain_q <= entry_latency(beat_entry(picked, picked_prog)) - LAT_W'(1);
      end else if (remain_q != '0) begin
        remain_q <= remain_q - LAT_W'(1);
      end
      inflight_q <= inflight_q + OCNT_W'(pick && picked_beat.push)
          - OCNT_W'(refuse && r1_q.push) - OCNT_W'(retire_push_i);
    end
  end

  assign r3_valid_o = r3_q.valid;
  assign r3_dead_o  = r3_q.dead || (flush_valid_i && flush_ctx_i == r3_q.slot);
  assign r3_instr_o = r3_q.instr;
  assign r3_prog_o  = r3_q.prog;
  assign r3_swap_o  = r3_q.swap;
  assign r3_twice_o = r3_q.twice;

  // ASSERTIONS
  // A dead beat in r1 read A already, and its data still arrives.
  logic r1_a_read_q;
  logic r2_a_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_a_read_q <= 1'b0;
      r2_a_read_q <= 1'b0;
    end else begin
      r1_a_read_q <= a_valid_o;
      r2_a_read_q <= r1_a_read_q;
    end
  end

  `ELK_ASSERT(a_a_granted, a_valid_o |-> a_gnt_i)
  `ELK_ASSERT(a_b_granted, b_valid_o |-> b_gnt_i)
  `ELK_ASSERT(a_a_rvalid, a_rvalid_i == r2_a_read_q)
  `ELK_ASSERT(a_b_rvalid, b_rvalid_i == r3_b_read_q)
  `ELK_ASSERT(a_one_pick, $onehot0(pick_o))
  `ELK_ASSERT(a_a_not_kv_bank, a_valid_o && kv_valid_i |-> vrf_bank(a_addr_o.preg, a_addr_o.group
                               ) != kv_bank)
  `ELK_ASSERT(a_a_not_b_bank, a_valid_o && b_valid_o |-> vrf_bank(a_addr_o.preg, a_addr_o.group
                              ) != vrf_bank(b_addr_o.preg, b_addr_o.group))
  `ELK_ASSERT(a_inflight_bound, 32'(inflight_q) <= OUT_DEPTH)
  `ELK_ASSERT(a_retire_counted, retire_push_i |-> inflight_q != '0)
  `ELK_ASSERT(a_live_beat_read, r3_q.valid && !r3_q.dead |-> r3_b_read_q == r3_q.b_need)
  `ELK_ASSERT_KNOWN(a_kv_valid_known, kv_valid_i)
  `ELK_COVER(c_refused, refuse)
  `ELK_COVER(c_chain_wait, |(head_valid_i & ready_i & ~chain_ok))
  `ELK_COVER(c_bank_wait, |(head_valid_i & ready_i & ~bank_ok))
  `ELK_COVER(c_order_wait, |(head_valid_i & ready_i & ~order_ok))
  `ELK_COVER(c_interleave, pick && r1_q.valid && r1_q.slot != pick_ctx)

endmodule
