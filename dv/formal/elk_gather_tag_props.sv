module elk_gather_tag_props
  import elk_pkg::*;
#(
    parameter int unsigned BC_W = BEAT_W + 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   grant_valid_i,
    input elk_grant_t                             grant_i,
    input logic                                   beat_in_i,
    input logic       [    TAG_W-1:0]             rtag_i,
    input logic                                   rrob_we_i,
    input logic       [ NUM_TAGS-1:0]             busy_i,
    input logic       [ NUM_TAGS-1:0]             discard_i,
    input logic       [ NUM_TAGS-1:0][  BC_W-1:0] beats_i,
    input logic       [ NUM_TAGS-1:0][  BC_W-1:0] rcv_i,
    input logic       [ NUM_TAGS-1:0][  BC_W-1:0] iss_i,
    input logic       [ NUM_TAGS-1:0][  BC_W-1:0] out_i,
    input logic       [ NUM_TAGS-1:0][PREG_W-1:0] preg_i,
    input logic                                   release_i,
    input logic       [    TAG_W-1:0]             release_tag_i,
    input logic                                   take_drain_i,
    input logic       [    TAG_W-1:0]             drain_tag_i,
    input logic                                   sa_valid_i,
    input logic                                   sa_drain_i,
    input logic       [    TAG_W-1:0]             sa_tag_i,
    input logic       [   PREG_W-1:0]             sa_preg_i,
    input logic                                   sb_valid_i,
    input logic                                   sb_drain_i,
    input logic       [    TAG_W-1:0]             sb_tag_i,
    input logic       [   PREG_W-1:0]             sb_preg_i,
    input logic                                   sc_valid_i,
    input logic                                   sc_drain_i,
    input logic       [   PREG_W-1:0]             sc_preg_i,
    input logic                                   vrf_wr_valid_i,
    input logic       [NUM_PREGS-1:0]             pending_i
);

  // TAG USE MODEL
  // A tag is in use from its grant to its release, owes the beats not yet arrived, and holds
  // the kept beats not yet sent to the drain.
  logic [NUM_TAGS-1:0]           in_use_q;
  logic [NUM_TAGS-1:0][BC_W-1:0] owed_q;
  logic [NUM_TAGS-1:0][BC_W-1:0] held_q;
  logic [   TAG_W-1:0]           sc_tag_q;  // tag of the write in the last drain stage
  logic                          sc_tag_valid_q;
  logic [NUM_TAGS-1:0]           in_pipe;  // drain read in flight
  logic [NUM_TAGS-1:0]           in_write;

  // Per tag: counts in order, drain reads in flight equal to those issued and not yet out, a
  // registered beat owed to its tag, and every drain entry carries the register of its tag.
  logic [NUM_TAGS-1:0]           counts_sane;
  logic                          stages_sane;

  always_comb begin
    stages_sane = (sc_tag_valid_q == sc_drain_i) &&
                  (!(sa_valid_i && sa_drain_i) || (in_use_q[sa_tag_i] && sa_preg_i == preg_i[sa_tag_i])) &&
                  (!(sb_valid_i && sb_drain_i) || (in_use_q[sb_tag_i] && sb_preg_i == preg_i[sb_tag_i])) &&
                  (!in_write[sc_tag_q] || (in_use_q[sc_tag_q] && sc_preg_i == preg_i[sc_tag_q]));
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      logic [BC_W-1:0] reads;
      reads = BC_W'(sa_valid_i && sa_drain_i && sa_tag_i == TAG_W'(t)) +
              BC_W'(sb_valid_i && sb_drain_i && sb_tag_i == TAG_W'(t));
      counts_sane[t] = in_use_q[t] ?
          (beats_i[t] != '0 && beats_i[t] <= BC_W'(BURST_BEATS) && rcv_i[t] <= beats_i[t] &&
           owed_q[t] == beats_i[t] - rcv_i[t] && iss_i[t] <= rcv_i[t] && out_i[t] <= iss_i[t] &&
           reads == iss_i[t] - out_i[t] && (discard_i[t] || held_q[t] == rcv_i[t] - iss_i[t])) :
          (owed_q[t] == '0 && reads == '0);
      counts_sane[t] &= !(beat_in_i && rtag_i == TAG_W'(t)) ||
                        (in_use_q[t] && rcv_i[t] < beats_i[t]);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      in_pipe[t] = (sa_valid_i && sa_drain_i && sa_tag_i == TAG_W'(t)) ||
                   (sb_valid_i && sb_drain_i && sb_tag_i == TAG_W'(t));
      in_write[t] = sc_valid_i && sc_drain_i && sc_tag_valid_q && sc_tag_q == TAG_W'(t);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q       <= '0;
      owed_q         <= '0;
      held_q         <= '0;
      sc_tag_q       <= '0;
      sc_tag_valid_q <= 1'b0;
    end else begin
      if (beat_in_i) begin
        owed_q[rtag_i] <= owed_q[rtag_i] - BC_W'(1);
      end
      if (rrob_we_i) begin
        held_q[rtag_i] <= held_q[rtag_i] + BC_W'(1);
      end
      if (take_drain_i) begin
        held_q[drain_tag_i] <= held_q[drain_tag_i] - BC_W'(1);
      end
      if (rrob_we_i && take_drain_i && rtag_i == drain_tag_i) begin
        held_q[rtag_i] <= held_q[rtag_i];
      end
      if (release_i) begin
        in_use_q[release_tag_i] <= 1'b0;
      end
      if (grant_valid_i) begin
        in_use_q[grant_i.tag] <= 1'b1;
        owed_q[grant_i.tag]   <= BC_W'(grant_i.burst.beats_m1) + BC_W'(1);
        held_q[grant_i.tag]   <= '0;
      end
      if (sb_valid_i) begin
        sc_tag_q       <= sb_tag_i;
        sc_tag_valid_q <= sb_drain_i;
      end
    end
  end

`ifdef FORMAL
  // FORMAL CHECKS
  tag_granted_free :
  assert property (@(posedge clk_i) !rst_ni || !grant_valid_i ||
                   (!in_use_q[grant_i.tag] && owed_q[grant_i.tag] == '0 &&
                    !in_pipe[grant_i.tag] && !in_write[grant_i.tag]));
  tag_freed_done :
  assert property (@(posedge clk_i) !rst_ni || !release_i ||
                   (in_use_q[release_tag_i] && owed_q[release_tag_i] == '0 &&
                    !in_pipe[release_tag_i] &&
                    (discard_i[release_tag_i] || held_q[release_tag_i] == '0)));
  beat_on_used_tag :
  assert property (@(posedge clk_i) !rst_ni || !beat_in_i || (in_use_q[rtag_i] && busy_i[rtag_i]));
  buffer_write_on_used_tag :
  assert property (@(posedge clk_i) !rst_ni || !rrob_we_i || busy_i[rtag_i]);
  drain_to_pending :
  assert property (@(posedge clk_i) !rst_ni || !(vrf_wr_valid_i && sc_drain_i) ||
                   pending_i[sc_preg_i]);
  table_tracks_use :
  assert property (@(posedge clk_i) !rst_ni || busy_i == in_use_q);
  counts_in_order :
  assert property (@(posedge clk_i) !rst_ni || (&counts_sane));
  drain_stages_consistent :
  assert property (@(posedge clk_i) !rst_ni || stages_sane);
`else
  // SIMULATION CHECKS
  int unsigned failures = 0;

  tag_granted_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_i |-> !in_use_q[grant_i.tag] && owed_q[grant_i.tag] == '0 &&
                                     !in_pipe[grant_i.tag] && !in_write[grant_i.tag])
  else begin
    failures++;
    $error("tag_granted_free");
  end
  tag_freed_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_i |-> in_use_q[release_tag_i] && owed_q[release_tag_i] == '0 &&
                                 !in_pipe[release_tag_i] &&
                                 (discard_i[release_tag_i] || held_q[release_tag_i] == '0))
  else begin
    failures++;
    $error("tag_freed_done");
  end
  beat_on_used_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_in_i |-> in_use_q[rtag_i] && busy_i[rtag_i])
  else begin
    failures++;
    $error("beat_on_used_tag");
  end
  buffer_write_on_used_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rrob_we_i |-> busy_i[rtag_i])
  else begin
    failures++;
    $error("buffer_write_on_used_tag");
  end
  drain_to_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vrf_wr_valid_i && sc_drain_i |-> pending_i[sc_preg_i])
  else begin
    failures++;
    $error("drain_to_pending");
  end
  table_tracks_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i == in_use_q)
  else begin
    failures++;
    $error("table_tracks_use");
  end
  counts_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &counts_sane)
  else begin
    failures++;
    $error("counts_in_order");
  end
  drain_stages_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_sane)
  else begin
    failures++;
    $error("drain_stages_consistent");
  end
`endif

endmodule
