// Unit testbench of the block-table translator.
interface xl_if (
    input logic clk
);
  import elk_pkg::*;

  logic                           rst_n;
  logic                           req_valid;
  elk_xl_req_t                    req;
  logic          [   BLOCK_W-1:0] last_block;
  logic                           req_ready;
  logic                           rsp_valid;
  elk_xl_rsp_t                    rsp;
  logic                           walk_done_valid;
  logic          [    WALK_W-1:0] walk_done;
  logic                           walk_valid;
  elk_walk_req_t                  walk;
  logic                           walk_ready;
  logic                           rvalid;
  logic          [  AXI_ID_W-1:0] rid;
  logic          [AXI_DATA_W-1:0] rdata;
  logic          [           1:0] rresp;
  logic                           rlast;
  logic                           rready;
  logic                           inv_valid;
  logic          [  SEQ_ID_W-1:0] inv_seq;
  logic                           flush_valid;
  logic          [     CTX_W-1:0] flush_ctx;
  logic                           cnt_walk;
  logic                           idle;
endinterface

module tb_xlate;
  import elk_pkg::*;

  localparam int unsigned LINE_ENTRIES = 8;
  localparam int unsigned NUM_LINES = XLATE_ENTRIES / LINE_ENTRIES;
  localparam int unsigned LINE_IDX_W = BLOCK_W - 3;
  localparam int unsigned NUM_SEQS = 6;
  localparam int unsigned NUM_STREAMS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned STUCK_CYCLES = 4000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  xl_if xif (.clk(clk));

  elk_xlate dut (
      .clk_i            (clk),
      .rst_ni           (xif.rst_n),
      .req_valid_i      (xif.req_valid),
      .req_i            (xif.req),
      .req_last_block_i (xif.last_block),
      .req_ready_o      (xif.req_ready),
      .rsp_valid_o      (xif.rsp_valid),
      .rsp_o            (xif.rsp),
      .walk_done_valid_o(xif.walk_done_valid),
      .walk_done_o      (xif.walk_done),
      .walk_valid_o     (xif.walk_valid),
      .walk_o           (xif.walk),
      .walk_ready_i     (xif.walk_ready),
      .rvalid_i         (xif.rvalid),
      .rid_i            (xif.rid),
      .rdata_i          (xif.rdata),
      .rresp_i          (xif.rresp),
      .rlast_i          (xif.rlast),
      .rready_o         (xif.rready),
      .inv_valid_i      (xif.inv_valid),
      .inv_seq_i        (xif.inv_seq),
      .flush_valid_i    (xif.flush_valid),
      .flush_ctx_i      (xif.flush_ctx),
      .cnt_walk_o       (xif.cnt_walk),
      .idle_o           (xif.idle)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_xlate: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // CYCLE SAMPLE
  typedef struct {
    logic                  lookup;
    elk_xl_req_t           req;
    logic [BLOCK_W-1:0]    last_block;
    logic                  req_ready;
    logic                  rsp_valid;
    elk_xl_rsp_t           rsp;
    logic                  done_valid;
    logic [WALK_W-1:0]     done;
    logic                  walk_valid;
    elk_walk_req_t         walk;
    logic                  walk_ready;
    logic                  rvalid;
    logic [AXI_ID_W-1:0]   rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0]            rresp;
    logic                  rlast;
    logic                  rready;
    logic                  inv_valid;
    logic [SEQ_ID_W-1:0]   inv_seq;
    logic                  cnt_walk;
    logic                  idle;
  } sample_t;

  typedef struct {
    bit          fault;
    logic [27:0] frame;
    logic [15:0] k_scale;
    logic [15:0] v_scale;
  } entry_t;

  typedef enum {
    W_FREE,
    W_ISSUE,
    W_DATA,
    W_FINISH
  } walk_state_e;

  // MEMORY: BLOCK TABLES
  class bt_memory;
    logic [63:0] word[longint unsigned];  // by byte address of an 8-byte entry
    bit          error_line[longint unsigned];  // by line address

    function logic [63:0] read_entry(longint unsigned addr);
      return word.exists(addr) ? word[addr] : 64'h0;
    endfunction

    function logic [BT_LINE_BYTES*8-1:0] read_line(longint unsigned line_addr);
      logic [BT_LINE_BYTES*8-1:0] line;
      for (int e = 0; e < LINE_ENTRIES; e++) line[64*e+:64] = read_entry(line_addr + 8 * e);
      return line;
    endfunction

    static function logic [63:0] make_entry(bit valid);
      elk_bt_entry_t e;
      e.valid = valid;
      e.reserved = 3'($urandom);
      e.frame = FRAME_W'({$urandom, $urandom});
      e.k_scale = 16'($urandom);
      e.v_scale = 16'($urandom);
      return e;
    endfunction
  endclass

  // SEQUENCES
  class sequence_desc;
    logic        [SEQ_ID_W-1:0] id;
    logic        [  ADDR_W-7:0] base;  // 64-byte units
    int unsigned                blocks;
  endclass

  // REFERENCE MODEL OF THE TRANSLATOR
  class xl_model;
    bit                                    line_valid   [  NUM_LINES];
    bit                                    line_fresh   [  NUM_LINES];
    int unsigned                           line_seq     [  NUM_LINES];
    int unsigned                           line_idx     [  NUM_LINES];
    entry_t                                line_entry   [  NUM_LINES] [LINE_ENTRIES];
    bit                                    plru         [NUM_LINES-1];

    walk_state_e                           wstate       [  NUM_WALKS];
    int unsigned                           wseq         [  NUM_WALKS];
    int unsigned                           widx         [  NUM_WALKS];
    longint unsigned                       waddr        [  NUM_WALKS];
    bit                                    wkilled      [  NUM_WALKS];
    bit                                    werr         [  NUM_WALKS];
    bit                                    wspec        [  NUM_WALKS];  // next-line fetch
    longint unsigned                       spec_errors_dropped;
    longint unsigned                       end_refusals;
    int unsigned                           wbeat        [  NUM_WALKS];
    logic            [BT_LINE_BYTES*8-1:0] wbuf         [  NUM_WALKS];
    longint unsigned                       wage         [  NUM_WALKS];
    longint unsigned                       alloc_serial;
    int                                    issue        [          $];

    // outputs expected in the next cycle
    bit                                    rsp_valid;
    elk_xl_rsp_t                           rsp;
    bit                                    done_valid;
    int unsigned                           done;
    bit                                    cnt_walk;
    longint unsigned                       prefetches;
    longint unsigned                       joins;
    longint unsigned                       no_slot;

    function new();
      reset();
    endfunction

    function void reset();
      spec_errors_dropped = 0;
      end_refusals = 0;
      for (int l = 0; l < NUM_LINES; l++) begin
        line_valid[l] = 0;
        line_fresh[l] = 0;
      end
      for (int n = 0; n < NUM_LINES - 1; n++) plru[n] = 0;
      for (int w = 0; w < NUM_WALKS; w++) begin
        wstate[w]  = W_FREE;
        wkilled[w] = 0;
        wspec[w] = 0;
      end
      issue.delete();
      alloc_serial = 0;
      prefetches = 0;
      joins = 0;
      no_slot = 0;
      rsp_valid = 0;
      done_valid = 0;
      cnt_walk = 0;
    endfunction

    function int plru_victim();
      int node = 0;
      int line = 0;
      for (int level = 0; level < 3; level++) begin
        line = 2 * line + plru[node];
        node = 2 * node + 1 + plru[node];
      end
      return line;
    endfunction

    function void plru_touch(int line);
      int node = 0;
      for (int level = 0; level < 3; level++) begin
        bit right = (line >> (2 - level)) & 1;
        plru[node] = !right;
        node = 2 * node + 1 + right;
      end
    endfunction

    function bit walk_live(int w);
      return (wstate[w] == W_ISSUE || wstate[w] == W_DATA) && !wkilled[w];
    endfunction

    function bit walk_busy(int w);
      return wstate[w] != W_FREE;
    endfunction

    // Walk named when a miss finds no slot: the oldest one still waiting for its data.
    function int wait_walk();
      int best = -1;
      for (int w = 0; w < NUM_WALKS; w++) begin
        if ((wstate[w] == W_ISSUE || wstate[w] == W_DATA) && (best < 0 || wage[w] < wage[best]))
          best = w;
      end
      return best;
    endfunction

    function void step(sample_t s);
      int unsigned req_line = s.req.block >> 3;
      int unsigned req_entry = s.req.block & 7;
      bit req_inv = s.inv_valid && s.inv_seq == s.req.seq_id;
      int hit = -1;
      int joined = -1;
      int free = -1;
      int free_count = 0;
      bit next_cached = 0;
      bit next_walked = 0;
      bit prefetch = 0;
      bit demand = 0;
      int alloc_line;
      int finishing = -1;
      int rw = -1;
      bit install = 0;
      bit issue_pop = s.walk_valid && s.walk_ready;
      int tree_victim = plru_victim();  // from the tree at the start of the cycle

      // lookup against the state before this edge
      for (int l = 0; l < NUM_LINES; l++) begin
        if (line_valid[l] && line_seq[l] == s.req.seq_id && line_idx[l] == req_line && !req_inv)
          hit = l;
        if (line_valid[l] && line_seq[l] == s.req.seq_id && line_idx[l] == req_line + 1)
          next_cached = 1;
      end
      for (int w = NUM_WALKS - 1; w >= 0; w--) begin
        if (walk_live(w) && wseq[w] == s.req.seq_id && widx[w] == req_line && !req_inv) joined = w;
        if (walk_live(w) && wseq[w] == s.req.seq_id && widx[w] == req_line + 1) next_walked = 1;
        if (wstate[w] == W_FREE) begin
          free = w;
          free_count++;
        end
      end
      rsp_valid = s.lookup;
      if (s.lookup) begin
        rsp = '0;
        if (hit >= 0) begin
          entry_t e = line_entry[hit][req_entry];
          rsp.status = e.fault ? XL_FAULT : XL_HIT;
          rsp.frame = e.frame;
          rsp.k_scale = e.k_scale;
          rsp.v_scale = e.v_scale;
          // The fetch stays inside the sequence's table.
          prefetch = line_fresh[hit] && req_line < (s.last_block >> 3) && !next_cached &&
                     !next_walked && free_count >= 2;
          if (line_fresh[hit] && req_line == (s.last_block >> 3)) end_refusals++;
        end else begin
          rsp.status = XL_MISS;
          if (joined >= 0) rsp.walk = WALK_W'(joined);
          else if (free >= 0) rsp.walk = WALK_W'(free);
          else rsp.walk = WALK_W'(wait_walk());
          demand = joined < 0 && free >= 0;
          if (joined >= 0) joins++;
          else if (free < 0) no_slot++;
        end
      end

      // done and counter outputs of the next cycle
      for (int w = 0; w < NUM_WALKS; w++) if (wstate[w] == W_FINISH) finishing = w;
      done_valid = finishing >= 0;
      if (finishing >= 0) done = finishing;
      cnt_walk = issue_pop;

      // R beat and install
      if (s.rvalid) begin
        rw = int'(s.rid) - int'(WALK_ID_BASE);
        wbuf[rw][(WALK_BEATS>1?wbeat[rw] : 0)*AXI_DATA_W+:AXI_DATA_W] = s.rdata;
        werr[rw] = werr[rw] || s.rresp != 2'b00;
        install = s.rlast && !(wkilled[rw] || (s.inv_valid && s.inv_seq == wseq[rw]));
        // A fetch that no lookup joined drops a line with an error response.
        if (s.rlast && install && wspec[rw] && !(s.lookup && joined == rw) && werr[rw]) begin
          install = 0;
          spec_errors_dropped++;
        end
      end

      // lines: hit touch, invalidate, install
      if (s.lookup && hit >= 0) begin
        line_fresh[hit] = 0;
        plru_touch(hit);
      end
      if (s.inv_valid) begin
        for (int l = 0; l < NUM_LINES; l++) if (line_seq[l] == s.inv_seq) line_valid[l] = 0;
      end
      if (install) begin
        int victim = -1;
        for (int l = 0; l < NUM_LINES; l++) if (!line_valid[l] && victim < 0) victim = l;
        if (victim < 0) victim = tree_victim;
        line_valid[victim] = 1;
        line_fresh[victim] = 1;
        line_seq[victim]   = wseq[rw];
        line_idx[victim]   = widx[rw];
        for (int e = 0; e < LINE_ENTRIES; e++) begin
          elk_bt_entry_t raw = wbuf[rw][64*e+:64];
          line_entry[victim][e].fault   = werr[rw] || !raw.valid;
          line_entry[victim][e].frame   = line_entry[victim][e].fault ? '0 : raw.frame;
          line_entry[victim][e].k_scale = line_entry[victim][e].fault ? '0 : raw.k_scale;
          line_entry[victim][e].v_scale = line_entry[victim][e].fault ? '0 : raw.v_scale;
        end
        plru_touch(victim);
      end

      // walks
      if (s.inv_valid) begin
        for (int w = 0; w < NUM_WALKS; w++) if (wseq[w] == s.inv_seq) wkilled[w] = 1;
      end
      if (s.lookup && hit < 0 && joined >= 0) wspec[joined] = 0;
      if (finishing >= 0) wstate[finishing] = W_FREE;
      if (issue_pop) begin
        wstate[issue[0]] = W_DATA;
        void'(issue.pop_front());
      end
      if (s.rvalid) begin
        wbeat[rw]++;
        if (s.rlast) wstate[rw] = W_FINISH;
      end
      if (prefetch) prefetches++;
      if (demand || prefetch) begin
        alloc_line = prefetch ? req_line + 1 : req_line;
        wstate[free] = W_ISSUE;
        wseq[free] = s.req.seq_id;
        widx[free] = alloc_line;
        waddr[free] = (longint'(s.req.bt_base) + alloc_line) << 6;
        wkilled[free] = 0;
        werr[free] = 0;
        wspec[free] = prefetch;
        wbeat[free] = 0;
        wbuf[free] = '0;
        wage[free] = alloc_serial++;
        issue.push_back(free);
      end
    endfunction
  endclass

  // STREAMS OF LOOKUPS, AS THE GATHER UNIT MAKES THEM
  typedef struct {
    int unsigned     seq;
    int unsigned     block;
    bit              waiting;
    int unsigned     walk;
    bit              in_flight;
    longint unsigned since;
    entry_t          expected;   // memory contents in the cycle of the lookup
  } stream_t;

  typedef struct {
    int unsigned     walk;
    longint unsigned addr;
    longint unsigned ready;
    int unsigned     beats;
    int              error_beat;
  } mem_read_t;

  class xl_env;
    virtual xl_if    vif;
    xl_model         model;
    bt_memory        mem;
    sequence_desc    seqs           [   NUM_SEQS];
    stream_t         streams        [NUM_STREAMS];
    mem_read_t       reads          [          $];
    int              lookup_order   [          $];
    int unsigned     miss_open      [  NUM_WALKS];
    longint unsigned walks_issued;
    longint unsigned cnt_walks;
    longint unsigned lookups;
    longint unsigned hits;
    longint unsigned faults;
    longint unsigned misses;
    longint unsigned invalidates;
    longint unsigned killed_walks;
    sample_t         prev;
    bit              prev_valid;
    bit              after_reset;
    bit              trace                         = $test$plusargs("trace");
    int unsigned     lookup_pct;
    int unsigned     walk_ready_pct;
    int unsigned     inv_per_mille;
    int unsigned     latency_max;
    bit              traffic_on;

    function new(virtual xl_if v);
      vif = v;
      model = new();
      mem = new();
      lookup_pct = 80;
      walk_ready_pct = 70;
      inv_per_mille = 3;
      latency_max = 40;
      traffic_on = 1;
    endfunction

    // random block tables in separate regions, with invalid entries, tails and error lines
    function void build_tables();
      for (int i = 0; i < NUM_SEQS; i++) begin
        sequence_desc d = new();
        d.id = SEQ_ID_W'(17 * i + $urandom_range(0, 16));
        d.base = (ADDR_W - 6)'(longint'(i + 1) << 14) + (ADDR_W - 6)'($urandom_range(0, 255));
        d.blocks = (i == 0) ? 1 : $urandom_range(2, 120);
        seqs[i] = d;
        fill_table(i, 1);
      end
    endfunction

    function void fill_table(int i, bit all);
      longint unsigned base = longint'(seqs[i].base) << 6;
      int unsigned lines = (seqs[i].blocks + 7) / 8;
      for (int b = 0; b < lines * 8; b++) begin
        if (all || $urandom_range(0, 2) == 0) begin
          bit valid = (b < seqs[i].blocks) && ($urandom_range(0, 99) >= 8);
          mem.word[base+8*b] = bt_memory::make_entry(valid);
        end
      end
      for (int l = 0; l < lines; l++) begin
        mem.error_line[base+64*l] = ($urandom_range(0, 99) < 6);
      end
    endfunction

    function void clear();
      model.reset();
      reads.delete();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        streams[s].seq = $urandom_range(0, NUM_SEQS - 1);
        streams[s].block = $urandom_range(0, seqs[streams[s].seq].blocks - 1);
        streams[s].waiting = 0;
        streams[s].in_flight = 0;
        streams[s].since = cycle;
      end
      for (int w = 0; w < NUM_WALKS; w++) miss_open[w] = 0;
      lookup_order.delete();
      prev_valid = 0;
      after_reset = 1;
      walks_issued = 0;
      cnt_walks = 0;
      lookups = 0;
      hits = 0;
      faults = 0;
      misses = 0;
      invalidates = 0;
      killed_walks = 0;
    endfunction

    function void idle_inputs();
      vif.req_valid <= 1'b0;
      vif.req <= '0;
      vif.last_block <= '1;
      vif.walk_ready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
      vif.inv_valid <= 1'b0;
      vif.inv_seq <= '0;
      vif.flush_valid <= 1'b0;
      vif.flush_ctx <= '0;
    endfunction

    task reset_dut(int unsigned cycles);
      vif.rst_n <= 1'b0;
      idle_inputs();
      repeat (cycles) @(posedge vif.clk);
      clear();
      @(negedge vif.clk);
      vif.rst_n <= 1'b1;
      drive_lookup();
    endtask

    function sample_t capture();
      sample_t s;
      s.lookup = vif.req_valid && vif.req_ready;
      s.req = vif.req;
      s.last_block = vif.last_block;
      s.req_ready = vif.req_ready;
      s.rsp_valid = vif.rsp_valid;
      s.rsp = vif.rsp;
      s.done_valid = vif.walk_done_valid;
      s.done = vif.walk_done;
      s.walk_valid = vif.walk_valid;
      s.walk = vif.walk;
      s.walk_ready = vif.walk_ready;
      s.rvalid = vif.rvalid;
      s.rid = vif.rid;
      s.rdata = vif.rdata;
      s.rresp = vif.rresp;
      s.rlast = vif.rlast;
      s.rready = vif.rready;
      s.inv_valid = vif.inv_valid;
      s.inv_seq = vif.inv_seq;
      s.cnt_walk = vif.cnt_walk;
      s.idle = vif.idle;
      return s;
    endfunction

    // Every walk reads a line that holds at least one entry of its sequence.
    function bit inside_table(longint unsigned addr);
      for (int i = 0; i < NUM_SEQS; i++) begin
        longint unsigned base = longint'(seqs[i].base) << 6;
        if (addr >= base && addr < base + 64 * ((seqs[i].blocks + 7) / 8)) return 1;
      end
      return 0;
    endfunction

    function entry_t truth(int unsigned seq_index, int unsigned block);
      entry_t t;
      longint unsigned base = longint'(seqs[seq_index].base) << 6;
      elk_bt_entry_t raw = mem.read_entry(base + 8 * block);
      longint unsigned line_addr = base + 64 * (block / 8);
      t.fault   = !raw.valid || (mem.error_line.exists(line_addr) && mem.error_line[line_addr]);
      t.frame   = raw.frame;
      t.k_scale = raw.k_scale;
      t.v_scale = raw.v_scale;
      return t;
    endfunction

    // CLOCK EDGE
    function void on_edge();
      sample_t s = capture();
      bit model_walk_valid = model.issue.size() != 0;
      bit model_idle = 1;

      for (int w = 0; w < NUM_WALKS; w++) if (model.wstate[w] != W_FREE) model_idle = 0;

      // outputs against the model
      if (s.rsp_valid !== model.rsp_valid) fail("rsp_valid differs from the model");
      if (s.rsp_valid && model.rsp_valid && s.rsp !== model.rsp) begin
        fail($sformatf("response %p, model %p", s.rsp, model.rsp));
      end
      if (s.done_valid !== model.done_valid ||
          (s.done_valid && s.done !== WALK_W'(model.done))) begin
        fail("walk_done differs from the model");
      end
      if (s.cnt_walk !== model.cnt_walk) fail("cnt_walk differs from the model");
      if (s.walk_valid !== model_walk_valid) fail("walk_valid differs from the model");
      if (s.walk_valid && model_walk_valid &&
          (s.walk.walk !== WALK_W'(model.issue[0]) ||
           s.walk.addr !== ADDR_W'(model.waddr[model.issue[0]]))) begin
        fail($sformatf(
             "walk %0d at %h, model %0d at %h",
             s.walk.walk,
             s.walk.addr,
             model.issue[0],
             model.waddr[model.issue[0]]
             ));
      end
      if (s.idle !== model_idle) fail("idle_o differs from the model");
      if (after_reset) begin
        if (s.req_ready !== 1'b0 || s.rready !== 1'b0) fail("ready high in the first cycle");
        after_reset = 0;
      end else if (s.req_ready !== 1'b1 || s.rready !== 1'b1) begin
        fail("ready low out of reset");
      end
      if (prev_valid && prev.walk_valid && !prev.walk_ready &&
          (!s.walk_valid || s.walk !== prev.walk)) begin
        fail("walk request changed while stalled");
      end

      // responses against memory, and the gather-side protocol
      if (s.rsp_valid) check_response(s);
      if (s.lookup && lookup_order.size() != 0) begin
        int i = lookup_order[lookup_order.size()-1];
        streams[i].expected = truth(streams[i].seq, streams[i].block);
      end
      if (s.done_valid) begin
        if (s.rsp_valid && s.rsp.status == XL_MISS && s.rsp.walk == s.done) begin
          fail("walk_done in the cycle of a miss naming the same walk");
        end
        miss_open[s.done] = 0;
        for (int i = 0; i < NUM_STREAMS; i++) begin
          if (streams[i].waiting && streams[i].walk == s.done) streams[i].waiting = 0;
        end
      end
      if (s.rsp_valid && s.rsp.status == XL_MISS) begin
        miss_open[s.rsp.walk]++;
      end

      // memory side
      if (s.walk_valid && s.walk_ready) begin
        mem_read_t r;
        r.walk = s.walk.walk;
        r.addr = s.walk.addr;
        r.ready = cycle + $urandom_range(2, latency_max);
        r.beats = 0;
        r.error_beat = (mem.error_line.exists(r.addr) && mem.error_line[r.addr]) ?
            $urandom_range(0, WALK_BEATS - 1) : -1;
        reads.push_back(r);
        walks_issued++;
        if ((s.walk.addr & 63) != 0) fail("walk address not line aligned");
        if (!inside_table(s.walk.addr)) fail($sformatf("walk at %h reads past a block table", s.walk.addr));
      end
      if (s.cnt_walk) cnt_walks++;
      if (s.rvalid && s.rlast && model.wkilled[int'(s.rid)-int'(WALK_ID_BASE)]) killed_walks++;

      if (trace) begin
        $display(
            "T%0d lk=%0b seq=%0d blk=%0d | rsp=%0b %s w%0d | done=%0b %0d | walk=%0b/%0b %0d %h | r=%0b id=%0d last=%0b | inv=%0b %0d",
            cycle, s.lookup, s.req.seq_id, s.req.block, s.rsp_valid, s.rsp.status.name(),
            s.rsp.walk, s.done_valid, s.done, s.walk_valid, s.walk_ready, s.walk.walk, s.walk.addr,
            s.rvalid, s.rid, s.rlast, s.inv_valid, s.inv_seq);
      end
      model.step(s);
      prev = s;
      prev_valid = 1;
    endfunction

    function void check_response(sample_t s);
      int i;
      if (lookup_order.size() == 0) begin
        fail("response with no lookup");
        return;
      end
      i = lookup_order.pop_front();
      streams[i].in_flight = 0;
      lookups++;
      case (s.rsp.status)
        XL_HIT, XL_FAULT: begin
          entry_t t = streams[i].expected;
          if (s.rsp.status == XL_HIT) hits++;
          else faults++;
          if (t.fault != (s.rsp.status == XL_FAULT)) begin
            fail($sformatf(
                 "seq %0d block %0d: status %s, memory says fault %0b",
                 seqs[streams[i].seq].id,
                 streams[i].block,
                 s.rsp.status.name(),
                 t.fault
                 ));
          end else if (!t.fault && (s.rsp.frame !== t.frame || s.rsp.k_scale !== t.k_scale ||
                                    s.rsp.v_scale !== t.v_scale)) begin
            fail($sformatf(
                 "seq %0d block %0d: frame %h, memory %h",
                 seqs[streams[i].seq].id,
                 streams[i].block,
                 s.rsp.frame,
                 t.frame
                 ));
          end
          advance(i);
        end
        XL_MISS: begin
          misses++;
          streams[i].waiting = 1;
          streams[i].walk = s.rsp.walk;
        end
        default: fail("unknown response status");
      endcase
    endfunction

    function void advance(int i);
      streams[i].since = cycle;
      if ($urandom_range(0, 9) == 0) begin
        streams[i].seq   = $urandom_range(0, NUM_SEQS - 1);
        streams[i].block = $urandom_range(0, seqs[streams[i].seq].blocks - 1);
      end else begin
        streams[i].block = (streams[i].block + 1) % seqs[streams[i].seq].blocks;
      end
    endfunction

    // CLOCK LOW
    function void drive();
      drive_lookup();
      drive_r();
      vif.walk_ready <= ($urandom_range(0, 99) < walk_ready_pct);
      drive_invalidate();
    endfunction

    function void drive_lookup();
      int start = $urandom_range(0, NUM_STREAMS - 1);
      if (vif.req_valid && prev_valid && !prev.lookup) return;
      vif.req_valid <= 1'b0;
      if (!traffic_on || $urandom_range(0, 99) >= lookup_pct) return;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        int i = (start + k) % NUM_STREAMS;
        if (!streams[i].waiting && !streams[i].in_flight) begin
          elk_xl_req_t r;
          r.ctx = CTX_W'($urandom);
          r.seq_id = seqs[streams[i].seq].id;
          r.bt_base = seqs[streams[i].seq].base;
          r.block = BLOCK_W'(streams[i].block);
          vif.req_valid <= 1'b1;
          vif.req <= r;
          vif.last_block <= BLOCK_W'(seqs[streams[i].seq].blocks - 1);
          streams[i].in_flight = 1;
          lookup_order.push_back(i);
          return;
        end
      end
    endfunction

    // Beats of different walks may interleave, with gaps.
    function void drive_r();
      int pick = -1;
      int start;
      vif.rvalid <= 1'b0;
      vif.rlast  <= 1'b0;
      if (reads.size() == 0 || $urandom_range(0, 4) == 0) return;
      start = $urandom_range(0, reads.size() - 1);
      for (int k = 0; k < reads.size(); k++) begin
        int j = (start + k) % reads.size();
        if (reads[j].ready <= cycle) begin
          pick = j;
          break;
        end
      end
      if (pick < 0) return;
      begin
        mem_read_t r = reads[pick];
        logic [BT_LINE_BYTES*8-1:0] line = mem.read_line(r.addr);
        vif.rvalid <= 1'b1;
        vif.rid <= AXI_ID_W'(WALK_ID_BASE + r.walk);
        vif.rdata <= line[r.beats*AXI_DATA_W+:AXI_DATA_W];
        vif.rresp <= (int'(r.beats) == r.error_beat) ? 2'b10 : 2'b00;
        vif.rlast <= (r.beats == WALK_BEATS - 1);
        reads[pick].beats++;
        if (reads[pick].beats == WALK_BEATS) reads.delete(pick);
      end
    endfunction

    // Software rewrites part of a table and then invalidates its sequence, in one step.
    function void drive_invalidate();
      vif.inv_valid <= 1'b0;
      if ($urandom_range(0, 999) < inv_per_mille) begin
        int i = $urandom_range(0, NUM_SEQS - 1);
        if ($urandom_range(0, 1) != 0) fill_table(i, 0);
        vif.inv_valid <= 1'b1;
        vif.inv_seq   <= seqs[i].id;
        invalidates++;
      end
    endfunction

    task run_cycles(longint unsigned n);
      repeat (n) begin
        @(posedge vif.clk);
        if (vif.rst_n) on_edge();
        @(negedge vif.clk);
        if (vif.rst_n) begin
          drive();
          check_progress();
        end
      end
    endtask

    function void check_progress();
      for (int i = 0; i < NUM_STREAMS; i++) begin
        if (traffic_on && cycle - streams[i].since > STUCK_CYCLES) begin
          fail($sformatf("stream %0d made no progress for %0d cycles", i, STUCK_CYCLES));
          streams[i].since = cycle;
        end
      end
    endfunction
  endclass

  xl_env env;

  task automatic test_random(longint unsigned cycles, string name);
    int before_errors = errors;
    longint unsigned waited = 0;
    env.traffic_on = 1;
    env.run_cycles(cycles);
    env.traffic_on = 0;
    env.inv_per_mille = 0;
    // A lookup driven in the last cycle of traffic starts its walk two edges later.
    env.run_cycles(2);
    while ((env.reads.size() != 0 || !xif.idle) && waited < 2000) begin
      env.run_cycles(1);
      waited++;
    end
    env.run_cycles(4);
    for (int w = 0; w < NUM_WALKS; w++) begin
      if (env.miss_open[w] != 0) fail($sformatf("miss on walk %0d never followed by done", w));
    end
    if (!xif.idle) fail("translator not idle after the drain");
    if (env.cnt_walks != env.walks_issued) fail("cnt_walk pulses differ from walks issued");
    $display(
        "%s: %0d lookups, %0d hits, %0d faults, %0d misses, %0d walks (%0d killed), %0d invalidates",
        name, env.lookups, env.hits, env.faults, env.misses, env.walks_issued, env.killed_walks,
        env.invalidates);
    $display("%s: %0d misses joined a walk, %0d found no slot, %0d next-line fetches", name,
             env.model.joins, env.model.no_slot, env.model.prefetches);
    $display("%s: %0d fetches refused at the end of a table, %0d fetched lines with errors dropped",
             name, env.model.end_refusals, env.model.spec_errors_dropped);
    if (env.model.end_refusals == 0) fail("no lookup reached the last line of a table");
    $display("%s %s", name, (errors == before_errors) ? "passed" : "failed");
  endtask

  initial begin
    xif.rst_n = 1'b0;
    env = new(xif);
    env.idle_inputs();
    env.build_tables();

    // heavy traffic, few slots free
    env.reset_dut(3);
    test_random(30000, "test 1 random lookups");

    // reset in the middle of walks, then invalidates in quick succession
    env.inv_per_mille = 20;
    env.latency_max = 120;
    env.traffic_on = 1;
    env.run_cycles(500);
    env.reset_dut(2);
    test_random(20000, "test 2 frequent invalidates");

    // light traffic, where next-line fetches have free slots
    env.inv_per_mille = 1;
    env.latency_max = 30;
    env.lookup_pct = 25;
    env.reset_dut(2);
    test_random(20000, "test 3 light traffic");

    if (errors == 0) begin
      $display("PASS tb_xlate");
    end else begin
      $display("FAIL tb_xlate: %0d errors", errors);
      $error("tb_xlate failed");
    end
    $finish;
  end

endmodule
