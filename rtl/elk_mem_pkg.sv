// Ordering signals between the gather and scatter units.
package elk_mem_pkg;

  import elk_pkg::*;

  localparam int unsigned NUM_LINES = 8;  // combining lines, AWID = line index
  localparam int unsigned LINE_W = $clog2(NUM_LINES);
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned NUM_GENS = 8;  // store generations per context
  localparam int unsigned GEN_W = $clog2(NUM_GENS);

  // Gather to scatter
  typedef struct packed {
    logic probe_valid;  // a burst asks which store lines it must wait for
    logic [CTX_W-1:0] probe_ctx;
    logic [ADDR_W-1:0] probe_addr;
    logic [BEAT_W-1:0] probe_beats_m1;
    logic [NUM_CTX-1:0] reads_busy;  // bursts of the context queued or in flight
    logic [NUM_CTX-1:0][NUM_GENS-1:0] gen_busy;  // the same, by store generation of their gather
  } elk_ord_g2s_t;

  // Scatter to gather
  typedef struct packed {
    logic [NUM_LINES-1:0] probe_lines;  // lines the probed burst waits for, from the next cycle
    logic [NUM_LINES-1:0] lines_busy;  // lines not yet acknowledged
    logic [NUM_CTX-1:0] merge_busy;  // committed stores whose bytes are not yet in lines
    logic [NUM_CTX-1:0][GEN_W-1:0] gen;  // store generation that new gathers take
  } elk_ord_s2g_t;

endpackage
