// Physical-register free list.
module elk_preg_free_list
  import elk_pkg::*;
#(
    localparam int unsigned SLOTS = MAX_GROUP_REGS,
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input  logic [SLOT_COUNT_W-1:0]             alloc_count_i,  // candidates taken this cycle
    input  logic [       CTX_W-1:0]             alloc_ctx_i,
    output logic [       SLOTS-1:0][PREG_W-1:0] cand_o,
    output logic [SLOT_COUNT_W-1:0]             cand_count_o,
    output logic [   NUM_PREGS-1:0]             alloc_mask_o,  // registers taken this cycle

    // MAP COMMIT AND FLUSH
    input logic                                map_valid_i,
    input logic [       CTX_W-1:0]             map_ctx_i,
    input logic [SLOT_COUNT_W-1:0]             map_count_i,
    input logic [       SLOTS-1:0][PREG_W-1:0] map_pdst_i,
    input logic [       SLOTS-1:0][PREG_W-1:0] map_pold_i,
    input logic                                flush_valid_i,
    input logic [       CTX_W-1:0]             flush_ctx_i,
    input logic [   NUM_PREGS-1:0]             hold_i,  // bursts, readers or a producer remain

    // STATE FOR CHECKS
    output logic [NUM_PREGS-1:0]            free_o,
    output logic [NUM_PREGS-1:0]            spec_o,
    output logic [NUM_PREGS-1:0]            deferred_o,
    output logic [NUM_PREGS-1:0][CTX_W-1:0] owner_o,

    // REFILL ROOM
    output logic plenty_o  // four candidates are certain next cycle
);

  `include "elk_assert.svh"

  localparam int unsigned MAPPED = NUM_AREGS * NUM_CTX;
  localparam int unsigned PLENTY = 2 * SLOTS;

  logic [   NUM_PREGS-1:0]             free_q;
  logic [   NUM_PREGS-1:0]             spec_q;  // allocated, mapping not yet committed
  logic [   NUM_PREGS-1:0]             deferred_q;  // released while still held
  logic [   NUM_PREGS-1:0][ CTX_W-1:0] owner_q;
  logic [       SLOTS-1:0][PREG_W-1:0] cand_q;
  logic [SLOT_COUNT_W-1:0]             cand_count_q;

  // HELPERS
  function automatic logic [PREG_W-1:0] encode(input logic [NUM_PREGS-1:0] onehot);
    logic [PREG_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_PREGS; i++) begin
      if (onehot[i]) begin
        index = index | PREG_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [NUM_PREGS-1:0] decode(input logic [PREG_W-1:0] index);
    return NUM_PREGS'(1) << index;
  endfunction

  // REFILL PICKS
  // Two registers are taken from each end of the free vector. A prefix scan from each end marks
  // where the first and the second free register have been passed, so the picks and their
  // counts come from log-depth ORs. Find-first carry chains here were the latest path of the
  // whole block.
  logic [NUM_PREGS-1:0]                low_one;  // a free register at or below
  logic [NUM_PREGS-1:0]                low_two;  // two free registers at or below
  logic [NUM_PREGS-1:0]                high_one;  // a free register at or above
  logic [NUM_PREGS-1:0]                high_two;  // two free registers at or above
  logic [NUM_PREGS-1:0]                low_first;
  logic [NUM_PREGS-1:0]                low_second;
  logic [NUM_PREGS-1:0]                high_first;
  logic [NUM_PREGS-1:0]                high_second;
  logic [    SLOTS-1:0][   PREG_W-1:0] pick;
  logic [    SLOTS-1:0]                pick_valid;
  logic [    SLOTS-1:0][NUM_PREGS-1:0] pick_mask;

  always_comb begin
    low_one  = free_q;
    low_two  = '0;
    high_one = free_q;
    high_two = '0;
    for (int span = 1; span < NUM_PREGS; span *= 2) begin
      low_two  = low_two | (low_two << span) | (low_one & (low_one << span));
      low_one  = low_one | (low_one << span);
      high_two = high_two | (high_two >> span) | (high_one & (high_one >> span));
      high_one = high_one | (high_one >> span);
    end
  end

  assign low_first   = low_one & ~(low_one << 1);
  assign low_second  = low_two & ~(low_two << 1);
  assign high_first  = high_one & ~(high_one >> 1);
  assign high_second = high_two & ~(high_two >> 1);

  assign pick[0] = encode(low_first);
  assign pick[1] = encode(low_second);
  assign pick[2] = encode(high_first);
  assign pick[3] = encode(high_second);
  assign pick_mask = {high_second, high_first, low_second, low_first};

  // The high picks count only above the second low pick, so the four never repeat: the third
  // needs three free registers and the fourth four.
  assign pick_valid[0] = low_one[NUM_PREGS-1];
  assign pick_valid[1] = low_two[NUM_PREGS-1];
  assign pick_valid[2] = |(low_two & (high_one >> 1));
  assign pick_valid[3] = |(low_two & (high_two >> 1));

  // CANDIDATE SLOTS
  logic [SLOT_COUNT_W-1:0]             keep;
  logic [       SLOTS-1:0][PREG_W-1:0] cand_d;
  logic [SLOT_COUNT_W-1:0]             cand_count_d;
  logic [   NUM_PREGS-1:0]             taken_mask;
  logic [   NUM_PREGS-1:0]             alloc_mask;

  assign keep = cand_count_q - alloc_count_i;

  always_comb begin
    cand_d       = cand_q;
    cand_count_d = keep;
    taken_mask   = '0;
    alloc_mask   = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (SLOT_COUNT_W'(i) < alloc_count_i) begin
        alloc_mask = alloc_mask | decode(cand_q[i]);
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (SLOT_COUNT_W'(i) < keep) begin
        cand_d[i] = cand_q[SLOT_W'(SLOT_COUNT_W'(i)+alloc_count_i)];
      end else if (pick_valid[SLOT_W'(SLOT_COUNT_W'(i)-keep)]) begin
        cand_d[i]    = pick[SLOT_W'(SLOT_COUNT_W'(i)-keep)];
        cand_count_d = cand_count_d + 1'b1;
        taken_mask   = taken_mask | pick_mask[SLOT_W'(SLOT_COUNT_W'(i)-keep)];
      end
    end
  end

  // RELEASE
  logic [NUM_PREGS-1:0] map_pdst_mask;
  logic [NUM_PREGS-1:0] map_pold_mask;
  logic [NUM_PREGS-1:0] spec_after_map;
  logic [NUM_PREGS-1:0] flush_mask;
  logic [NUM_PREGS-1:0] release_mask;

  always_comb begin
    map_pdst_mask = '0;
    map_pold_mask = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (map_valid_i && (SLOT_COUNT_W'(i) < map_count_i)) begin
        map_pdst_mask = map_pdst_mask | decode(map_pdst_i[i]);
        map_pold_mask = map_pold_mask | decode(map_pold_i[i]);
      end
    end
  end

  assign spec_after_map = spec_q & ~map_pdst_mask;

  for (genvar p = 0; p < NUM_PREGS; p++) begin : g_flush
    assign flush_mask[p] = flush_valid_i && spec_after_map[p] && (owner_q[p] == flush_ctx_i);
  end

  assign release_mask = map_pold_mask | flush_mask;

  // PLENTY FLAG
  // Eight free registers in one cycle leave at least four after the next refill, whatever is
  // allocated in between, so the flag can be registered and still promise a full refill.
  logic plenty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plenty_q <= 1'b0;
    end else begin
      plenty_q <= $countones(free_q) >= PLENTY;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PREGS; p++) begin
        free_q[p] <= (p >= MAPPED + SLOTS);
      end
      spec_q     <= '0;
      deferred_q <= '0;
      for (int p = 0; p < NUM_PREGS; p++) begin
        owner_q[p] <= (p < MAPPED) ? CTX_W'(p / NUM_AREGS) : '0;
      end
      for (int i = 0; i < SLOTS; i++) begin
        cand_q[i] <= PREG_W'(MAPPED + i);
      end
      cand_count_q <= SLOT_COUNT_W'(SLOTS);
    end else begin
      free_q       <= (free_q & ~taken_mask) | ((release_mask | deferred_q) & ~hold_i);
      deferred_q   <= (release_mask | deferred_q) & hold_i;
      spec_q       <= (spec_after_map & ~flush_mask) | alloc_mask;
      cand_q       <= cand_d;
      cand_count_q <= cand_count_d;
      for (int p = 0; p < NUM_PREGS; p++) begin
        if (alloc_mask[p]) begin
          owner_q[p] <= alloc_ctx_i;
        end
      end
    end
  end

  assign cand_o       = cand_q;
  assign cand_count_o = cand_count_q;
  assign alloc_mask_o = alloc_mask;
  assign free_o       = free_q;
  assign spec_o       = spec_q;
  assign deferred_o   = deferred_q;
  assign owner_o      = owner_q;
  assign plenty_o     = plenty_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks are computed as signals so that the assertions sample them like any other net.
  logic [SLOT_COUNT_W-1:0] cand_bits;
  logic                    cand_overlap;
  logic                    pdst_foreign;

  function automatic logic [NUM_PREGS-1:0] owned_by(input logic [CTX_W-1:0] c);
    logic [NUM_PREGS-1:0] mask;
    for (int p = 0; p < NUM_PREGS; p++) begin
      mask[p] = (owner_q[p] == c);
    end
    return mask;
  endfunction

  always_comb begin
    cand_bits    = '0;
    cand_overlap = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (SLOT_COUNT_W'(i) < cand_count_q) begin
        cand_bits = cand_bits + 1'b1;
        cand_overlap = cand_overlap | free_q[cand_q[i]] | spec_q[cand_q[i]] | deferred_q[cand_q[i]];
        for (int j = 0; j < i; j++) begin
          cand_overlap = cand_overlap | (cand_q[i] == cand_q[j]);
        end
      end
    end
  end

  always_comb begin
    pdst_foreign = 1'b0;
    for (int p = 0; p < NUM_PREGS; p++) begin
      pdst_foreign = pdst_foreign | (map_pdst_mask[p] && (owner_q[p] != map_ctx_i));
    end
  end

  `ELK_ASSERT_INIT(a_enough_spare, NUM_PREGS >= MAPPED + SLOTS)
  `ELK_ASSERT(a_pick_counts,
              pick_valid == {$countones(free_q) >= 4, $countones(free_q) >= 3,
                             $countones(free_q) >= 2, $countones(free_q) >= 1})
  `ELK_ASSERT(a_alloc_available, alloc_count_i <= cand_count_q)
  `ELK_ASSERT(a_count_range, cand_count_q <= SLOT_COUNT_W'(SLOTS))
  `ELK_ASSERT(a_states_disjoint,
              (free_q & spec_q) == '0 && (free_q & deferred_q) == '0 && (spec_q & deferred_q) == '0)
  `ELK_ASSERT(a_cand_unique, !cand_overlap)
  `ELK_ASSERT(a_total, $countones(free_q) + $countones(spec_q) + $countones(deferred_q)
              + int'(cand_bits) + MAPPED == NUM_PREGS)
  `ELK_ASSERT(a_pdst_speculative, (map_pdst_mask & ~spec_q) == '0)
  `ELK_ASSERT(a_pdst_owner, !pdst_foreign)
  `ELK_ASSERT(a_pold_held, (map_pold_mask & (free_q | spec_q | deferred_q)) == '0)
  `ELK_ASSERT(a_pold_owner, (map_pold_mask & ~owned_by(map_ctx_i)) == '0)
  `ELK_ASSERT(a_free_not_held, (free_q & hold_i) == '0)
  `ELK_ASSERT(a_no_alloc_on_flush,
              !(flush_valid_i && flush_ctx_i == alloc_ctx_i && alloc_count_i != '0))
  `ELK_ASSERT_KNOWN(a_hold_known, hold_i)
  `ELK_COVER(c_deferred, |deferred_q)
  `ELK_COVER(c_deferred_freed, |(deferred_q & ~hold_i))
  `ELK_ASSERT(a_plenty_refill, plenty_q |=> cand_count_q == SLOT_COUNT_W'(SLOTS))
  `ELK_COVER(c_empty, cand_count_q == '0)
`endif

endmodule
