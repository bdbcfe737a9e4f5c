// Two-level arbitration table of the QoS scheduler.
module elk_qos_table
  import elk_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned BYTES_W = 9    // burst bytes
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       wr_valid_i,
    input  logic                       wr_high_i,
    input  logic [$clog2(ENTRIES)-1:0] wr_index_i,
    input  logic [        CLASS_W-1:0] wr_class_i,
    input  logic [                7:0] wr_weight_i,
    input  logic                       rd_high_i,
    input  logic [$clog2(ENTRIES)-1:0] rd_index_i,
    output logic [        CLASS_W-1:0] rd_class_o,
    output logic [                7:0] rd_weight_o,
    input  logic [                7:0] hp_limit_i,
    input  logic [    NUM_CLASSES-1:0] elig_i,
    output logic                       pick_valid_o,
    output logic [        CLASS_W-1:0] pick_class_o,
    input  logic                       pick_i,
    input  logic [        BYTES_W-1:0] pick_bytes_i,
    input  logic                       cancel_i
);

  `include "elk_assert.svh"

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned REMAIN_W = 16;  // signed bytes left in the current entry
  localparam int unsigned HP_W = 21;  // high-priority bytes since the last low burst
  localparam int unsigned LEVELS = 2;
  localparam int unsigned HIGH = 1;
  localparam int unsigned LOW = 0;

  // TABLE STORAGE AND CLASS MASKS
  logic [LEVELS-1:0][    ENTRIES-1:0][CLASS_W-1:0] class_q;
  logic [LEVELS-1:0][    ENTRIES-1:0][        7:0] weight_q;
  logic [LEVELS-1:0][NUM_CLASSES-1:0][ENTRIES-1:0] mask_q;  // entries of class c with weight
  logic [LEVELS-1:0][NUM_CLASSES-1:0]              present;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q  <= '0;
      weight_q <= '0;
      mask_q   <= '0;
    end else if (wr_valid_i) begin
      class_q[wr_high_i][wr_index_i]  <= wr_class_i;
      weight_q[wr_high_i][wr_index_i] <= wr_weight_i;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        mask_q[wr_high_i][c][wr_index_i] <= (wr_class_i == CLASS_W'(c)) && (wr_weight_i != '0);
      end
    end
  end

  assign rd_class_o  = class_q[rd_high_i][rd_index_i];
  assign rd_weight_o = weight_q[rd_high_i][rd_index_i];

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        present[l][c] = |mask_q[l][c];
      end
    end
  end

  // CURRENT ENTRY OF EACH LEVEL
  logic [LEVELS-1:0]               cur_valid_q;
  logic [LEVELS-1:0][ ENTRIES-1:0] cur_above_q;  // entries after the current one
  logic [LEVELS-1:0][ CLASS_W-1:0] cur_class_q;
  logic [LEVELS-1:0][REMAIN_W-1:0] cur_remain_q;
  logic [  HP_W-1:0]               hp_sent_q;

  logic [LEVELS-1:0]               any;
  logic [LEVELS-1:0]               ok;
  logic [LEVELS-1:0]               serve;
  logic [LEVELS-1:0]               advance;
  logic                            hp_allowed;
  logic [  HP_W-1:0]               hp_budget;
  logic                            level;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      any[l] = |(present[l] & elig_i);
      ok[l] = cur_valid_q[l] && !cur_remain_q[l][REMAIN_W-1] && (cur_remain_q[l] != '0) &&
              elig_i[cur_class_q[l]];
    end
  end

  // HIGH-PRIORITY LIMIT
  // The limit counts 4 KiB units of high-priority bytes and 255 is unlimited. A limit of 0 lets
  // the high table send only while no listed low-table class is eligible.
  assign hp_budget = HP_W'(hp_limit_i) << 12;
  assign hp_allowed = (hp_limit_i == 8'hff) || (hp_sent_q < hp_budget);

  assign serve[HIGH] = any[HIGH] && (hp_allowed || !any[LOW]);
  assign serve[LOW] = !serve[HIGH] && any[LOW];
  assign level = serve[HIGH];

  assign pick_valid_o = enable_i && ((serve[HIGH] && ok[HIGH]) || (serve[LOW] && ok[LOW]));
  assign pick_class_o = cur_class_q[level];

  // NEXT ENTRY SEARCH
  // The search takes two cycles: the entries of eligible classes are registered first, and the
  // next entry after the current one is found from them and registered in the second. A result
  // is used only if the current entry has not moved since it was started. The current entry is
  // held as the mask of the entries after it, to keep an index decode and its carry chain out of
  // the search cycle. An empty mask stands for the last entry, so the search starts at entry 0.
  logic [LEVELS-1:0][ENTRIES-1:0] cand_d;
  logic [LEVELS-1:0][ENTRIES-1:0] cand_q;
  logic [LEVELS-1:0]              found;
  logic [LEVELS-1:0][  IDX_W-1:0] found_index;
  logic [LEVELS-1:0][ENTRIES-1:0] found_above;
  logic [LEVELS-1:0]              next_found_q;
  logic [LEVELS-1:0][  IDX_W-1:0] next_index_q;
  logic [LEVELS-1:0][ENTRIES-1:0] next_above_q;
  logic [LEVELS-1:0]              next_fresh_q;

  always_comb begin
    cand_d = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        cand_d[l] |= mask_q[l][c] & {ENTRIES{elig_i[c]}};
      end
    end
  end

  always_comb begin
    logic [ENTRIES-1:0] upper;
    logic [ENTRIES-1:0] reach_upper;
    logic [ENTRIES-1:0] reach_all;
    logic [ENTRIES-1:0] reach;
    logic [ENTRIES-1:0] first;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      upper = cand_q[l] & cur_above_q[l];

      // Fill upward from the lowest candidate
      reach_upper = upper;
      reach_all = cand_q[l];
      for (int unsigned span = 1; span < ENTRIES; span <<= 1) begin
        reach_upper |= reach_upper << span;
        reach_all |= reach_all << span;
      end

      // Wrap to the lowest candidate
      reach = reach_upper[ENTRIES-1] ? reach_upper : reach_all;
      first = reach & ~(reach << 1);
      found[l] = |cand_q[l];
      found_above[l] = reach << 1;

      found_index[l] = '0;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (first[i]) begin
          found_index[l] |= IDX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
      next_found_q <= '0;
      next_index_q <= '0;
      next_above_q <= '0;
      next_fresh_q <= '0;
    end else begin
      cand_q <= cand_d;
      next_found_q <= found;
      next_index_q <= found_index;
      next_above_q <= found_above;
      next_fresh_q <= ~advance & {LEVELS{enable_i}};
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      advance[l] = enable_i && serve[l] && !ok[l] && next_fresh_q[l] && !cancel_i;
    end
  end

  // STATE UPDATE
  // A pick is charged at once. A cancelled pick gives back its bytes and the high-priority
  // count. The table neither moves nor takes a pick in the cycle of a cancel, so a cancel always
  // restores the entry its pick charged.
  logic                saved_level_q;
  logic [REMAIN_W-1:0] saved_remain_q;
  logic [    HP_W-1:0] saved_hp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= '0;
      cur_above_q <= '0;
      cur_class_q <= '0;
      cur_remain_q <= '0;
      hp_sent_q <= '0;
      saved_level_q <= 1'b0;
      saved_remain_q <= '0;
      saved_hp_q <= '0;
    end else if (!enable_i) begin
      cur_valid_q <= '0;
      cur_above_q <= '0;
      hp_sent_q   <= '0;
    end else if (cancel_i) begin
      cur_remain_q[saved_level_q] <= saved_remain_q;
      hp_sent_q <= saved_hp_q;
    end else begin
      for (int unsigned l = 0; l < LEVELS; l++) begin
        if (advance[l]) begin
          cur_valid_q[l] <= next_found_q[l];
          if (next_found_q[l]) begin
            cur_above_q[l]  <= next_above_q[l];
            cur_class_q[l]  <= class_q[l][next_index_q[l]];
            cur_remain_q[l] <= REMAIN_W'(weight_q[l][next_index_q[l]]) << 6;
          end
        end
      end
      if (pick_i) begin
        saved_level_q <= level;
        saved_remain_q <= cur_remain_q[level];
        saved_hp_q <= hp_sent_q;
        cur_remain_q[level] <= cur_remain_q[level] - REMAIN_W'(pick_bytes_i);
        if (level == 1'b0) begin
          hp_sent_q <= '0;
        end else begin
          hp_sent_q <= (hp_sent_q > ~HP_W'(pick_bytes_i)) ? '1 : hp_sent_q + HP_W'(pick_bytes_i);
        end
      end
    end
  end

  // ASSERTIONS
  `ELK_ASSERT(pick_offered, pick_i |-> pick_valid_o)
  `ELK_ASSERT(pick_eligible, pick_valid_o |-> elig_i[pick_class_o])
  `ELK_ASSERT(one_level, !(serve[HIGH] && serve[LOW]))
  `ELK_ASSERT(cancel_after_pick, cancel_i && enable_i |-> $past(pick_i))
  `ELK_ASSERT(high_within_limit,
              pick_i && level && any[LOW] |-> hp_limit_i == 8'hff || hp_sent_q < hp_budget)
  `ELK_COVER(cover_high_limited, enable_i && any[HIGH] && !hp_allowed && any[LOW])
  `ELK_COVER(cover_overdraw,
             enable_i && pick_i && level && (cur_remain_q[HIGH] < REMAIN_W'(pick_bytes_i)))
  `ELK_COVER(cover_cancel, enable_i && cancel_i)

  for (genvar l = 0; l < LEVELS; l++) begin : g_level_check
    `ELK_ASSERT(above_is_upper_mask,
                !cur_above_q[l][0] && ((cur_above_q[l] << 1) & ~cur_above_q[l]) == '0)
  end

endmodule
