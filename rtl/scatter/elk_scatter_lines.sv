// Combining lines: byte merge, close rules, gather probe and write ordering.
module elk_scatter_lines
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       piece_valid_i,
    input  elk_piece_t piece_i,
    output logic       piece_ready_o,

    input  logic                 probe_valid_i,
    input  logic [    CTX_W-1:0] probe_ctx_i,
    input  logic [   ADDR_W-1:0] probe_addr_i,
    input  logic [   BEAT_W-1:0] probe_beats_m1_i,
    output logic [NUM_LINES-1:0] probe_lines_o,
    output logic [NUM_LINES-1:0] lines_busy_o,

    input  logic [NUM_CTX-1:0][NUM_GENS-1:0] gen_busy_i,
    input  logic [NUM_CTX-1:0][   GEN_W-1:0] gen_i,
    input  logic [NUM_CTX-1:0]               close_ctx_i,   // fence of the context
    input  logic                             quiesce_i,
    output logic [NUM_CTX-1:0]               ctx_busy_o,
    output logic [NUM_CTX-1:0]               strict_wait_o,

    output logic                    aw_valid_o,
    output logic [      LINE_W-1:0] aw_line_o,
    output logic [      ADDR_W-1:0] aw_addr_o,
    output logic [     CLASS_W-1:0] aw_cls_o,
    input  logic                    aw_take_i,
    input  logic [      LINE_W-1:0] w_line_i,
    output logic [8*LINE_BYTES-1:0] w_data_o,
    output logic [  LINE_BYTES-1:0] w_mask_o,
    input  logic                    b_valid_i,
    input  logic [      LINE_W-1:0] b_line_i,
    output logic [       CTX_W-1:0] b_ctx_o,
    output logic [      ADDR_W-1:0] b_addr_o,

    output logic idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned TIMER_W = $clog2(IDLE_CLOSE + 1);
  localparam int unsigned LADDR_W = ADDR_W - 6;

  // LINE TABLE
  elk_line_state_e [NUM_LINES-1:0] state_q;
  logic [NUM_LINES-1:0][CTX_W-1:0] ctx_q;
  logic [NUM_LINES-1:0][RING_W-1:0] ring_q;
  logic [NUM_LINES-1:0][CLASS_W-1:0] cls_q;
  logic [NUM_LINES-1:0][GEN_W-1:0] gen_q;
  logic [NUM_LINES-1:0] strict_q;
  logic [NUM_LINES-1:0][LADDR_W-1:0] laddr_q;
  logic [NUM_LINES-1:0][LINE_BYTES-1:0] mask_q;
  logic [NUM_LINES-1:0][8*LINE_BYTES-1:0] data_q;
  logic [NUM_LINES-1:0][NUM_LINES-1:0] dep_q;  // older lines of the same address
  logic [NUM_LINES-1:0][TIMER_W-1:0] timer_q;

  // Open line of each ring of each context
  logic [NUM_CTX-1:0][NUM_RINGS-1:0] open_valid_q;
  logic [NUM_CTX-1:0][NUM_RINGS-1:0][LINE_W-1:0] open_idx_q;

  logic [NUM_LINES-1:0] busy;

  always_comb begin
    for (int i = 0; i < NUM_LINES; i++) begin
      busy[i] = (state_q[i] != LS_FREE);
    end
  end

  assign lines_busy_o = busy;

  always_comb begin
    ctx_busy_o = '0;
    for (int i = 0; i < NUM_LINES; i++) begin
      if (busy[i]) ctx_busy_o[ctx_q[i]] = 1'b1;
    end
  end

  // PIECE MERGE
  logic                  p_open;
  logic [    LINE_W-1:0] p_open_idx;
  logic                  p_match;
  logic                  free_found;
  logic [    LINE_W-1:0] free_line;
  logic [ NUM_LINES-1:0] p_same_addr;
  logic                  p_merge;
  logic                  p_alloc;
  logic [LINE_BYTES-1:0] p_mask_new;

  // A line hit by last cycle's probe closes now and takes no more bytes.
  assign p_open     = open_valid_q[piece_i.ctx][piece_i.ring];
  assign p_open_idx = open_idx_q[piece_i.ctx][piece_i.ring];
  assign p_match    = p_open && !probe_lines_o[p_open_idx] &&
                      (laddr_q[p_open_idx] == piece_i.addr[ADDR_W-1:6]);

  always_comb begin
    free_found = 1'b0;
    free_line  = '0;
    for (int i = NUM_LINES - 1; i >= 0; i--) begin
      p_same_addr[i] = busy[i] && (laddr_q[i] == piece_i.addr[ADDR_W-1:6]);
      if (!busy[i]) begin
        free_found = 1'b1;
        free_line  = LINE_W'(i);
      end
    end
  end

  assign p_merge       = piece_valid_i && p_match;
  assign p_alloc       = piece_valid_i && !p_match && free_found;
  assign piece_ready_o = p_merge || p_alloc;
  assign p_mask_new    = p_merge ? (mask_q[p_open_idx] | piece_i.mask) : piece_i.mask;

  // PROBE
  // A burst covers at most PROBE_SPAN lines after its first. Each line address, less each
  // distance, is compared for equality with the burst's first line, which keeps the probe
  // address out of any carry chain.
  localparam int unsigned PROBE_SPAN = (LINE_BYTES - GROUP_BYTES + (1 << BEAT_W) * GROUP_BYTES - 1) /
      LINE_BYTES;
  localparam int unsigned SPAN_W = $clog2(PROBE_SPAN + 1);

  logic [LADDR_W-1:0] probe_first;
  logic [ SPAN_W-1:0] probe_span;
  logic [NUM_LINES-1:0] probe_hit;

  assign probe_first = probe_addr_i[ADDR_W-1:6];
  assign probe_span  = SPAN_W'(({3'd0, probe_addr_i[5:0]} +
                                (9'({1'b0, probe_beats_m1_i} + 1'b1) << GB_SHIFT) - 9'd1) >> 6);

  always_comb begin
    for (int i = 0; i < NUM_LINES; i++) begin
      probe_hit[i] = 1'b0;
      for (int k = 0; k <= PROBE_SPAN; k++) begin
        if ((SPAN_W'(k) <= probe_span) && (laddr_q[i] - LADDR_W'(k) == probe_first)) begin
          probe_hit[i] = 1'b1;
        end
      end
      probe_hit[i] = probe_hit[i] && probe_valid_i && busy[i] && (ctx_q[i] == probe_ctx_i);
    end
  end

  // WRITE ORDER
  // A line waits for the reads of its context's gathers older than its youngest store.
  logic [NUM_LINES-1:0] older_reads;
  logic [NUM_LINES-1:0] can_write;
  logic                 aw_found;
  logic [   LINE_W-1:0] aw_pick;

  always_comb begin
    aw_found = 1'b0;
    aw_pick  = '0;
    for (int i = NUM_LINES - 1; i >= 0; i--) begin
      logic [GEN_W-1:0] span;
      logic [GEN_W-1:0] age;
      older_reads[i] = 1'b0;
      span = gen_i[ctx_q[i]] - gen_q[i];
      for (int k = 0; k < NUM_GENS; k++) begin
        age = GEN_W'(k) - gen_q[i];
        if (gen_busy_i[ctx_q[i]][k] && (age > span || (strict_q[i] && age == '0))) begin
          older_reads[i] = 1'b1;
        end
      end
      can_write[i] = (state_q[i] == LS_CLOSED) && (dep_q[i] == '0) && !older_reads[i];
      if (can_write[i]) begin
        aw_found = 1'b1;
        aw_pick  = LINE_W'(i);
      end
    end
  end

  always_comb begin
    strict_wait_o = '0;
    for (int i = 0; i < NUM_LINES; i++) begin
      if (state_q[i] == LS_CLOSED && strict_q[i] && older_reads[i]) strict_wait_o[ctx_q[i]] = 1'b1;
    end
  end

  assign aw_valid_o = aw_found;
  assign aw_line_o  = aw_pick;
  assign aw_addr_o  = {laddr_q[aw_pick], 6'd0};
  assign aw_cls_o   = cls_q[aw_pick];
  assign w_data_o   = data_q[w_line_i];
  assign w_mask_o   = mask_q[w_line_i];
  assign b_ctx_o    = ctx_q[b_line_i];
  assign b_addr_o   = {laddr_q[b_line_i], 6'd0};

  // LINE UPDATE
  // A probed line closes in the cycle after the probe, from the registered hits, so that the
  // probe's address compare does not reach the line state. The merge of that cycle already
  // leaves the line alone, so the line holds the same bytes as if it had closed at the probe.
  logic [NUM_LINES-1:0] close_now;

  always_comb begin
    for (int i = 0; i < NUM_LINES; i++) begin
      // Open lines are also closed when a store finds no free line, so the merge never waits
      // for the idle time. A new line closes every open line of its address in any ring or
      // context, because bytes merged into the older line would be written first and lost.
      close_now[i] = (state_q[i] == LS_OPEN) &&
                     (probe_lines_o[i] || close_ctx_i[ctx_q[i]] || quiesce_i ||
                      timer_q[i] == TIMER_W'(IDLE_CLOSE) ||
                      (p_alloc && ((p_open && p_open_idx == LINE_W'(i)) || p_same_addr[i])) ||
                      (piece_valid_i && !p_match && !free_found));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= '{default: LS_FREE};
      ctx_q         <= '0;
      ring_q        <= '0;
      cls_q         <= '0;
      gen_q         <= '0;
      strict_q      <= '0;
      laddr_q       <= '0;
      mask_q        <= '0;
      dep_q         <= '0;
      timer_q       <= '0;
      open_valid_q  <= '0;
      open_idx_q    <= '0;
      probe_lines_o <= '0;
    end else begin
      probe_lines_o <= probe_hit;

      for (int i = 0; i < NUM_LINES; i++) begin
        if (state_q[i] == LS_OPEN && timer_q[i] != TIMER_W'(IDLE_CLOSE)) begin
          timer_q[i] <= timer_q[i] + TIMER_W'(1);
        end
        if (close_now[i]) begin
          state_q[i] <= LS_CLOSED;
          if (open_idx_q[ctx_q[i]][ring_q[i]] == LINE_W'(i)) begin
            open_valid_q[ctx_q[i]][ring_q[i]] <= 1'b0;
          end
        end
        if (b_valid_i) begin
          dep_q[i][b_line_i] <= 1'b0;
        end
      end

      if (p_merge) begin
        mask_q[p_open_idx] <= p_mask_new;
        gen_q[p_open_idx] <= piece_i.gen;
        strict_q[p_open_idx] <= piece_i.strict;
        timer_q[p_open_idx] <= '0;
        if (p_mask_new == '1) begin
          state_q[p_open_idx]                     <= LS_CLOSED;
          open_valid_q[piece_i.ctx][piece_i.ring] <= 1'b0;
        end
      end

      if (p_alloc) begin
        state_q[free_line] <= (piece_i.mask == '1) ? LS_CLOSED : LS_OPEN;
        ctx_q[free_line] <= piece_i.ctx;
        ring_q[free_line] <= piece_i.ring;
        cls_q[free_line] <= piece_i.cls;
        gen_q[free_line] <= piece_i.gen;
        strict_q[free_line] <= piece_i.strict;
        laddr_q[free_line] <= piece_i.addr[ADDR_W-1:6];
        mask_q[free_line] <= piece_i.mask;
        dep_q[free_line] <= p_same_addr & ~((NUM_LINES)'(b_valid_i) << b_line_i);
        timer_q[free_line] <= '0;
        open_valid_q[piece_i.ctx][piece_i.ring] <= (piece_i.mask != '1);
        open_idx_q[piece_i.ctx][piece_i.ring] <= free_line;
      end

      if (aw_take_i) begin
        state_q[aw_pick] <= LS_ISSUED;
      end
      if (b_valid_i) begin
        state_q[b_line_i] <= LS_FREE;
      end
    end
  end

  // Line bytes are data, so they are not reset.
  always_ff @(posedge clk_i) begin
    if (p_merge || p_alloc) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (piece_i.mask[b] || p_alloc) begin
          data_q[p_merge?p_open_idx : free_line][8*b+:8] <= piece_i.data[8*b+:8];
        end
      end
    end
  end

  assign idle_o = (busy == '0);

  // ASSERTIONS
  `ELK_ASSERT(TakeWritable, aw_take_i |-> aw_valid_o)
  `ELK_ASSERT(BIssued, b_valid_i |-> state_q[b_line_i] == LS_ISSUED)
  `ELK_ASSERT(MergeIntoOpen, p_merge |-> state_q[p_open_idx] == LS_OPEN)
  // A ring smaller than a store's span lets a younger store overwrite bytes of the open line.
  `ELK_COVER(CoverOverwrite, p_merge && (mask_q[p_open_idx] & piece_i.mask) != '0)
  `ELK_ASSERT(AllocFree, p_alloc |-> state_q[free_line] == LS_FREE)
  for (genvar i = 0; i < NUM_LINES; i++) begin : g_check
    for (genvar j = 0; j < NUM_LINES; j++) begin : g_pair
      if (i != j) begin : g_other
        `ELK_ASSERT(OneWritePerAddress,
                    state_q[i] == LS_ISSUED && state_q[j] == LS_ISSUED |-> laddr_q[i] != laddr_q[j])
        `ELK_ASSERT(NoBytesBehindYounger,
                    p_merge && p_open_idx == LINE_W'(i) && busy[j] |-> !dep_q[j][i])
      end
    end
  end
  `ELK_ASSERT(
      ProbeSpan,
      probe_valid_i |-> (((probe_addr_i + ((ADDR_W'(probe_beats_m1_i) + ADDR_W'(1)) << GB_SHIFT) - ADDR_W'(1)) >> 6) - ADDR_W'(probe_first)) == ADDR_W'(probe_span))
  `ELK_ASSERT_KNOWN(AwValidKnown, aw_valid_o)
  `ELK_COVER(CoverProbeClose, |(probe_lines_o & close_now))
  `ELK_COVER(CoverIdleClose, |close_now && !quiesce_i && !probe_valid_i)
  `ELK_COVER(CoverSameAddress, p_alloc && (p_same_addr != '0))

endmodule
