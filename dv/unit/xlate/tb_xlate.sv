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
  logic                           claim_inv_valid;
  logic          [  SEQ_ID_W-1:0] claim_inv_seq;
  logic                           claim_inv_ready;
  logic                           flush_valid;
  logic          [     CTX_W-1:0] flush_ctx;
  logic                           cnt_walk;
  logic                           idle;
endinterface

module tb_xlate;
  import elk_pkg::*;

  localparam int unsigned LINE_ENTRIES = 8;
  localparam int unsigned NUM_SEQS = 16;
  localparam int unsigned NUM_RANDOM_SEQS = 6;
  localparam int unsigned NUM_STREAMS = 8;  // random gathers, two pin records each at most
  localparam int unsigned NUM_GATHERS = 10;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STUCK_CYCLES = 4000;
  localparam int unsigned AGE_STEP = 16;
  localparam int unsigned AGE_MAX = 7;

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
      .claim_inv_valid_i(xif.claim_inv_valid),
      .claim_inv_seq_i  (xif.claim_inv_seq),
      .claim_inv_ready_o(xif.claim_inv_ready),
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

  typedef struct {
    bit          fault;
    logic [27:0] frame;
    logic [15:0] k_scale;
    logic [15:0] v_scale;
  } entry_t;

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

  class sequence_desc;
    logic        [SEQ_ID_W-1:0] id;
    logic        [  ADDR_W-7:0] base;  // 64-byte units
    int unsigned                blocks;
  endclass

  // REPLACEMENT MODEL
  // The cache contents as the specification's replacement rule gives them, updated one lookup
  // or one walk at a time. The directed tests keep lookups and installs apart, so that order is
  // the order of the design.
  class cache_model;
    bit              valid   [XLATE_ENTRIES];
    bit              fresh   [XLATE_ENTRIES];
    int unsigned     age     [XLATE_ENTRIES];
    int unsigned     seq     [XLATE_ENTRIES];
    int unsigned     block   [XLATE_ENTRIES];
    bit              pin     [XLATE_ENTRIES];
    longint unsigned lookups;

    function void reset();
      foreach (valid[e]) begin
        valid[e] = 0;
        pin[e]   = 0;
      end
      lookups = 0;
    endfunction

    function int find(int unsigned s, int unsigned b);
      foreach (valid[e]) if (valid[e] && seq[e] == s && block[e] == b) return e;
      return -1;
    endfunction

    function bit lookup(int unsigned s, int unsigned b);
      int hit = find(s, b);
      lookups++;
      foreach (valid[e]) begin
        if (e == hit) begin
          age[e]   = 0;
          fresh[e] = 0;
        end else if (lookups % AGE_STEP == 0 && age[e] < AGE_MAX) begin
          age[e]++;
        end
      end
      return hit >= 0;
    endfunction

    // Entry that an install of a new tag takes.
    function int victim(bit batch[XLATE_ENTRIES]);
      int best = -1;
      int best_rank = -1;
      foreach (valid[e]) if (!valid[e]) return e;
      foreach (valid[e]) begin
        int rank;
        if (pin[e] || batch[e]) continue;
        rank = (fresh[e] ? 0 : 8) + int'(age[e]);
        if (rank > best_rank) begin
          best = e;
          best_rank = rank;
        end
      end
      return best;
    endfunction

    function void install(int unsigned s, int unsigned line, bit mask[LINE_ENTRIES]);
      bit batch[XLATE_ENTRIES];
      foreach (batch[e]) batch[e] = 0;
      for (int k = 0; k < LINE_ENTRIES; k++) begin
        int e;
        if (!mask[k]) continue;
        e = find(s, line * 8 + k);
        if (e < 0) e = victim(batch);
        if (e < 0) begin
          $display("ERROR: model found no victim");
          return;
        end
        valid[e] = 1;
        fresh[e] = 1;
        age[e]   = 0;
        seq[e]   = s;
        block[e] = line * 8 + k;
        batch[e] = 1;
      end
    endfunction

    function void invalidate(int unsigned s);
      foreach (valid[e]) if (seq[e] == s) valid[e] = 0;
    endfunction
  endclass

  // GATHERS
  // A gather looks up one or two consecutive blocks in consecutive cycles, as the gather unit
  // does, stops at its first response that is not a hit, and after a miss retries every block
  // once walk_done names the walk.
  typedef struct {
    int unsigned     seq;
    int unsigned     block;
    int unsigned     nblocks;
    int unsigned     ctx;
    int unsigned     sent;
    int unsigned     answered;
    bit              stopped;
    bit              waiting;
    int unsigned     walk;
    int unsigned     miss_at;
    bit              must_hit[2];   // the next retry may not miss this block
    bit              first_hit[2];
    bit              retry;
    longint unsigned inv_epoch;     // invalidates of the sequence when the gather parked
    longint unsigned started;
    longint unsigned done_at;
    longint unsigned since;
    bit              active;
  } gather_t;

  typedef struct {
    int unsigned     walk;
    longint unsigned addr;
    longint unsigned ready;
    int unsigned     beats;
    int              error_beat;
  } mem_read_t;

  typedef struct {
    int     gather;
    int     index;
    entry_t expected;
    bit     dropped;
  } lookup_t;

  class xl_env;
    virtual xl_if vif;
    bt_memory mem;
    cache_model model;
    sequence_desc seqs[NUM_SEQS];
    gather_t gathers[NUM_GATHERS];
    mem_read_t reads[$];
    lookup_t open_lookups[$];
    longint unsigned inv_count[NUM_SEQS];
    longint unsigned last_inv[NUM_SEQS];
    longint unsigned walk_line[NUM_WALKS];
    bit walk_issued[NUM_WALKS];
    int unsigned miss_open[NUM_WALKS];
    bit done_seen[NUM_WALKS];
    longint unsigned walks_issued;
    longint unsigned cnt_walks;
    longint unsigned lookups;
    longint unsigned hits;
    longint unsigned faults;
    longint unsigned misses;
    longint unsigned retries_checked;
    longint unsigned invalidates;
    longint unsigned flushes;
    bit after_reset;
    bit trace = $test$plusargs("trace");
    bit traffic_on;
    bit hold_r;
    int unsigned lookup_pct;
    int unsigned walk_ready_pct;
    int unsigned inv_per_mille;
    int unsigned latency_max;
    int run_owner;  // gather whose second block goes next cycle
    int pending_flush;
    int fault_flush;
    int forced_inv;
    int run_owner_of_last;
    int last_block_override;
    int install_seq;  // line the model installs when the directed walk is done
    int unsigned install_line;
    int unsigned install_wanted;

    function new(virtual xl_if v);
      vif = v;
      mem = new();
      model = new();
      lookup_pct = 80;
      walk_ready_pct = 70;
      inv_per_mille = 3;
      latency_max = 40;
      traffic_on = 0;
      hold_r = 0;
      forced_inv = -1;
      last_block_override = -1;
      install_seq = -1;
    endfunction

    function void model_install(int s, int unsigned line, int unsigned wanted);
      bit mask[LINE_ENTRIES];
      longint unsigned base = longint'(seqs[s].base) << 6;
      for (int k = 0; k < LINE_ENTRIES; k++) begin
        elk_bt_entry_t raw = mem.read_entry(base + 64 * line + 8 * k);
        mask[k] = (raw.valid && (line * 8 + k < seqs[s].blocks)) || (k == int'(wanted));
      end
      model.install(s, line, mask);
    endfunction

    function void make_table(int i, int unsigned blocks, int unsigned valid_pct,
                             int unsigned error_pct);
      sequence_desc d = new();
      longint unsigned base;
      d.id = SEQ_ID_W'(13 * i + 5);
      d.base = (ADDR_W - 6)'(longint'(i + 1) << 14) + (ADDR_W - 6)'($urandom_range(0, 255));
      d.blocks = blocks;
      seqs[i] = d;
      base = longint'(d.base) << 6;
      for (int b = 0; b < ((blocks + 7) / 8) * 8; b++) begin
        bit valid = (b < blocks) && ($urandom_range(0, 99) < valid_pct);
        mem.word[base+8*b] = bt_memory::make_entry(valid);
      end
      for (int l = 0; l < (blocks + 7) / 8; l++) begin
        mem.error_line[base+64*l] = ($urandom_range(0, 99) < error_pct);
      end
    endfunction

    function void rewrite_table(int i);
      longint unsigned base = longint'(seqs[i].base) << 6;
      for (int b = 0; b < seqs[i].blocks; b++) begin
        if ($urandom_range(0, 2) == 0) begin
          mem.word[base+8*b] = bt_memory::make_entry($urandom_range(0, 99) >= 8);
        end
      end
    endfunction

    function void clear();
      reads.delete();
      open_lookups.delete();
      model.reset();
      foreach (gathers[g]) gathers[g].active = 0;
      for (int w = 0; w < NUM_WALKS; w++) begin
        miss_open[w]   = 0;
        walk_issued[w] = 0;
        done_seen[w]   = 0;
      end
      after_reset = 1;
      walks_issued = 0;
      cnt_walks = 0;
      lookups = 0;
      hits = 0;
      faults = 0;
      misses = 0;
      retries_checked = 0;
      invalidates = 0;
      flushes = 0;
      run_owner = -1;
      pending_flush = -1;
      fault_flush = -1;
    endfunction

    function void idle_inputs();
      vif.req_valid <= 1'b0;
      vif.req <= '0;
      vif.last_block <= '0;
      vif.walk_ready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
      vif.inv_valid <= 1'b0;
      vif.inv_seq <= '0;
      vif.claim_inv_valid <= 1'b0;
      vif.claim_inv_seq <= '0;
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
    endtask

    function entry_t truth(int unsigned s, int unsigned block);
      entry_t t;
      longint unsigned base = longint'(seqs[s].base) << 6;
      elk_bt_entry_t raw = mem.read_entry(base + 8 * block);
      longint unsigned line_addr = base + 64 * (block / 8);
      t.fault   = !raw.valid || (mem.error_line.exists(line_addr) && mem.error_line[line_addr]);
      t.frame   = raw.frame;
      t.k_scale = raw.k_scale;
      t.v_scale = raw.v_scale;
      return t;
    endfunction

    function bit inside_table(longint unsigned addr);
      for (int i = 0; i < NUM_SEQS; i++) begin
        longint unsigned base;
        if (seqs[i] == null) continue;
        base = longint'(seqs[i].base) << 6;
        if (addr >= base && addr < base + 64 * ((seqs[i].blocks + 7) / 8)) return 1;
      end
      return 0;
    endfunction

    function longint unsigned line_addr(int unsigned s, int unsigned block);
      return (longint'(seqs[s].base) << 6) + 64 * (block / 8);
    endfunction

    // CLOCK EDGE
    function void on_edge();
      bit lookup = vif.req_valid && vif.req_ready;
      if (after_reset) begin
        if (vif.req_ready !== 1'b0 || vif.rready !== 1'b0) fail("ready high in the first cycle");
        after_reset = 0;
      end else if (vif.req_ready !== 1'b1 || vif.rready !== 1'b1) begin
        fail("ready low out of reset");
      end
      if (vif.walk_valid && vif.walk_ready) begin
        mem_read_t r;
        r.walk = vif.walk.walk;
        r.addr = vif.walk.addr;
        r.ready = cycle + $urandom_range(2, latency_max);
        r.beats = 0;
        r.error_beat = (mem.error_line.exists(r.addr) && mem.error_line[r.addr]) ?
            $urandom_range(0, WALK_BEATS - 1) : -1;
        reads.push_back(r);
        walks_issued++;
        walk_issued[r.walk] = 1;
        walk_line[r.walk]   = r.addr;
        if ((r.addr & 63) != 0) fail("walk address not line aligned");
        if (!inside_table(r.addr)) fail($sformatf("walk at %h reads past a block table", r.addr));
      end
      if (vif.cnt_walk) cnt_walks++;
      if (vif.rsp_valid) check_response();
      if (vif.walk_done_valid) begin
        int w = vif.walk_done;
        if (vif.rsp_valid && vif.rsp.status == XL_MISS && vif.rsp.walk == w) begin
          fail("walk_done in the cycle of a miss naming the same walk");
        end
        miss_open[w] = 0;
        done_seen[w] = 1;
        if (install_seq >= 0) begin
          model_install(install_seq, install_line, install_wanted);
          install_seq = -1;
        end
        foreach (gathers[g]) begin
          if (gathers[g].active && gathers[g].waiting && gathers[g].walk == w) begin
            set_must_hit(g);
            gathers[g].done_at = cycle;
            gathers[g].waiting = 0;
            gathers[g].retry = 1;
            gathers[g].sent = 0;
            gathers[g].answered = 0;
            gathers[g].stopped = 0;
          end
        end
        walk_issued[w] = 0;
      end
      if (vif.inv_valid || (vif.claim_inv_valid && vif.claim_inv_ready)) begin
        for (int i = 0; i < NUM_SEQS; i++) begin
          if (seqs[i] != null &&
              seqs[i].id == (vif.inv_valid ? vif.inv_seq : vif.claim_inv_seq)) begin
            inv_count[i]++;
            last_inv[i] = cycle;
          end
        end
      end
      if (vif.flush_valid) begin
        foreach (open_lookups[k]) begin
          if (gathers[open_lookups[k].gather].ctx == vif.flush_ctx) open_lookups[k].dropped = 1;
        end
        foreach (gathers[g]) begin
          if (gathers[g].ctx == vif.flush_ctx) gathers[g].active = 0;
        end
      end
      if (lookup) begin
        lookup_t l;
        int g = run_owner_of_last;
        l.gather = g;
        l.index = gathers[g].sent - 1;
        l.expected = truth(gathers[g].seq, gathers[g].block + l.index);
        l.dropped = 0;
        open_lookups.push_back(l);
      end
      if (trace) begin
        $display("T%0d lk=%0b seq=%0d blk=%0d | rsp=%0b %s w%0d | done=%0b %0d | inv=%0b %0d",
                 cycle, lookup, vif.req.seq_id, vif.req.block, vif.rsp_valid, vif.rsp.status.name(),
                 vif.rsp.walk, vif.walk_done_valid, vif.walk_done, vif.inv_valid, vif.inv_seq);
      end
    endfunction

    function void check_response();
      lookup_t l;
      int g;
      bit checked;
      if (open_lookups.size() == 0) begin
        fail("response with no lookup");
        return;
      end
      l = open_lookups.pop_front();
      g = l.gather;
      lookups++;
      if (vif.rsp.status == XL_HIT) hits++;
      else if (vif.rsp.status == XL_FAULT) faults++;
      else if (vif.rsp.status == XL_MISS) begin
        misses++;
        miss_open[vif.rsp.walk]++;
      end else fail("unknown response status");
      if (vif.rsp.status != XL_MISS) begin
        if (l.expected.fault != (vif.rsp.status == XL_FAULT)) begin
          fail($sformatf(
               "seq %0d block %0d: status %s, memory says fault %0b",
               seqs[gathers[g].seq].id,
               gathers[g].block + l.index,
               vif.rsp.status.name(),
               l.expected.fault
               ));
        end else if (!l.expected.fault && (vif.rsp.frame !== l.expected.frame ||
                                           vif.rsp.k_scale !== l.expected.k_scale ||
                                           vif.rsp.v_scale !== l.expected.v_scale)) begin
          fail($sformatf(
               "seq %0d block %0d: frame %h, memory %h",
               seqs[gathers[g].seq].id,
               gathers[g].block + l.index,
               vif.rsp.frame,
               l.expected.frame
               ));
        end
      end
      if (l.dropped || !gathers[g].active) return;
      gathers[g].answered++;
      checked = gathers[g].retry && l.index < 2 && gathers[g].must_hit[l.index % 2] &&
          inv_count[gathers[g].seq] == gathers[g].inv_epoch &&
          (last_inv[gathers[g].seq] == 0 || last_inv[gathers[g].seq] + 1000 < gathers[g].started);
      if (checked) begin
        retries_checked++;
        if (vif.rsp.status == XL_MISS) begin
          fail($sformatf(
               "seq %0d block %0d evicted before its parked gather looked it up again",
               seqs[gathers[g].seq].id,
               gathers[g].block + l.index
               ));
        end
      end
      if (gathers[g].stopped) begin
        if (l.index < 2) gathers[g].first_hit[l.index] = (vif.rsp.status != XL_MISS);
      end else begin
        if (l.index < 2) gathers[g].first_hit[l.index] = (vif.rsp.status != XL_MISS);
        if (vif.rsp.status == XL_MISS) begin
          gathers[g].stopped = 1;
          gathers[g].waiting = 1;
          gathers[g].walk = vif.rsp.walk;
          gathers[g].miss_at = l.index;
          gathers[g].inv_epoch = inv_count[gathers[g].seq];
        end else if (vif.rsp.status == XL_FAULT) begin
          gathers[g].stopped = 1;
          if (traffic_on) fault_flush = int'(gathers[g].ctx);
        end
      end
      if (gathers[g].answered == gathers[g].nblocks) finish_gather(g);
    endfunction

    // Which blocks the retry must find, by the pin rule: every block up to the one that missed,
    // and a later block that hit, provided the miss joined or started a walk of its own line.
    function void set_must_hit(int g);
      bit own_line = walk_issued[gathers[g].walk] && (walk_line[gathers[g].walk] == line_addr(
          gathers[g].seq, gathers[g].block + gathers[g].miss_at
      ));
      for (int i = 0; i < 2; i++) begin
        gathers[g].must_hit[i] = (i < int'(gathers[g].nblocks)) &&
            ((i < int'(gathers[g].miss_at)) || (i == int'(gathers[g].miss_at) && own_line) ||
             (i > int'(gathers[g].miss_at) && gathers[g].first_hit[i]));
      end
    endfunction

    function void finish_gather(int g);
      if (gathers[g].waiting) begin
        gathers[g].since = cycle;
        return;
      end
      if (gathers[g].stopped || gathers[g].answered == gathers[g].nblocks) begin
        gathers[g].active = 0;
        gathers[g].since  = cycle;
      end
    endfunction

    function void start_gather(int g);
      int unsigned s = $urandom_range(0, NUM_RANDOM_SEQS - 1);
      gathers[g].seq = s;
      gathers[g].block = $urandom_range(0, seqs[s].blocks - 1);
      gathers[g].nblocks = (gathers[g].block + 1 < seqs[s].blocks && $urandom_range(0, 1)) ? 2 : 1;
      gathers[g].ctx = g % NUM_CTX;
      gathers[g].sent = 0;
      gathers[g].answered = 0;
      gathers[g].stopped = 0;
      gathers[g].waiting = 0;
      gathers[g].retry = 0;
      gathers[g].must_hit[0] = 0;
      gathers[g].must_hit[1] = 0;
      gathers[g].since = cycle;
      gathers[g].started = cycle;
      gathers[g].active = 1;
    endfunction

    // CLOCK LOW
    function void drive();
      drive_lookup();
      drive_r();
      vif.walk_ready <= ($urandom_range(0, 99) < walk_ready_pct);
      drive_invalidate();
      drive_flush();
    endfunction

    function void send(int g);
      elk_xl_req_t r;
      r.ctx = CTX_W'(gathers[g].ctx);
      r.seq_id = seqs[gathers[g].seq].id;
      r.bt_base = seqs[gathers[g].seq].base;
      r.block = BLOCK_W'(gathers[g].block + gathers[g].sent);
      r.gather = XL_GATHER_W'(g);
      r.first = (gathers[g].sent == 0);
      vif.req_valid <= 1'b1;
      vif.req <= r;
      vif.last_block <= (last_block_override >= 0) ? BLOCK_W'(last_block_override) :
                                                     BLOCK_W'(seqs[gathers[g].seq].blocks - 1);
      gathers[g].sent++;
      run_owner_of_last = g;
      run_owner = (gathers[g].sent < gathers[g].nblocks) ? g : -1;
    endfunction

    function void drive_lookup();
      int start = $urandom_range(0, NUM_STREAMS - 1);
      vif.req_valid <= 1'b0;
      if (run_owner >= 0) begin
        if (gathers[run_owner].active) begin
          send(run_owner);
          return;
        end
        run_owner = -1;
      end
      if (!traffic_on || $urandom_range(0, 99) >= lookup_pct || vif.req_valid) return;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        int g = (start + k) % NUM_STREAMS;
        if (!gathers[g].active && !(pending_flush >= 0 && g % NUM_CTX == pending_flush)) begin
          start_gather(g);
        end
        if (gathers[g].active && !gathers[g].waiting && gathers[g].sent == 0 &&
            !(pending_flush >= 0 && gathers[g].ctx == pending_flush)) begin
          send(g);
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
      if (hold_r || reads.size() == 0 || $urandom_range(0, 4) == 0) return;
      start = $urandom_range(0, reads.size() - 1);
      for (int k = 0; k < reads.size(); k++) begin
        int j = (start + k) % reads.size();
        if (reads[j].ready <= cycle) begin
          pick = j;
          break;
        end
      end
      if (pick >= 0) send_beat(pick);
    endfunction

    function void send_beat(int pick);
      mem_read_t r = reads[pick];
      logic [BT_LINE_BYTES*8-1:0] line = mem.read_line(r.addr);
      vif.rvalid <= 1'b1;
      vif.rid <= AXI_ID_W'(WALK_ID_BASE + r.walk);
      vif.rdata <= line[r.beats*AXI_DATA_W+:AXI_DATA_W];
      vif.rresp <= (int'(r.beats) == r.error_beat) ? 2'b10 : 2'b00;
      vif.rlast <= (r.beats == WALK_BEATS - 1);
      reads[pick].beats++;
      if (reads[pick].beats == WALK_BEATS) reads.delete(pick);
    endfunction

    // Software rewrites part of a table and then invalidates its sequence, in one step.
    function void drive_invalidate();
      vif.inv_valid <= 1'b0;
      if (forced_inv >= 0) begin
        vif.inv_valid <= 1'b1;
        vif.inv_seq   <= seqs[forced_inv].id;
        invalidates++;
        forced_inv = -1;
      end else if (traffic_on && $urandom_range(0, 999) < inv_per_mille) begin
        int i = $urandom_range(0, NUM_RANDOM_SEQS - 1);
        if ($urandom_range(0, 1) != 0) rewrite_table(i);
        vif.inv_valid <= 1'b1;
        vif.inv_seq   <= seqs[i].id;
        invalidates++;
      end
    endfunction

    // A fault traps its context, which flushes it a few cycles later, and now and then a
    // context is flushed for another reason.
    function void drive_flush();
      vif.flush_valid <= 1'b0;
      if (pending_flush < 0 && fault_flush >= 0) begin
        pending_flush = fault_flush;
        fault_flush   = -1;
      end else if (pending_flush < 0 && traffic_on && $urandom_range(0, 999) < 2) begin
        pending_flush = $urandom_range(0, NUM_CTX - 1);
      end else if (pending_flush >= 0 && run_owner < 0) begin
        vif.flush_valid <= 1'b1;
        vif.flush_ctx   <= CTX_W'(pending_flush);
        flushes++;
        pending_flush = -1;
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
      foreach (gathers[g]) begin
        if (traffic_on && gathers[g].active && cycle - gathers[g].since > STUCK_CYCLES) begin
          fail($sformatf("gather %0d made no progress for %0d cycles", g, STUCK_CYCLES));
          gathers[g].since = cycle;
        end
      end
    endfunction

    // DIRECTED STEPS
    // One gather of one block, run to its end: every retry after a miss, with nothing else
    // driven. Returns the status of the first response.
    task automatic directed_lookup(int g, int unsigned s, int unsigned block,
                                   output elk_xl_status_e first, input bit wait_walk = 1);
      gathers[g].seq = s;
      gathers[g].block = block;
      gathers[g].nblocks = 1;
      gathers[g].ctx = 0;
      gathers[g].sent = 0;
      gathers[g].answered = 0;
      gathers[g].stopped = 0;
      gathers[g].waiting = 0;
      gathers[g].retry = 0;
      gathers[g].must_hit[0] = 0;
      gathers[g].since = cycle;
      gathers[g].active = 1;
      run_owner = g;
      run_cycles(1);
      run_cycles(1);
      first = vif.rsp.status;
      void'(model.lookup(s, block));
      while (wait_walk && gathers[g].active) begin
        run_owner = (gathers[g].retry && gathers[g].sent == 0) ? g : -1;
        if (gathers[g].retry && gathers[g].sent == 0) begin
          run_cycles(2);
          void'(model.lookup(s, block));
        end else begin
          run_cycles(1);
        end
        if (cycle - gathers[g].since > STUCK_CYCLES) begin
          fail("directed lookup stuck");
          break;
        end
      end
    endtask

    task automatic settle();
      int unsigned waited = 0;
      while ((reads.size() != 0 || !vif.idle) && waited < 4000) begin
        run_cycles(1);
        waited++;
      end
      run_cycles(3);
    endtask
  endclass

  xl_env env;

  task automatic lookup_installing(int s, int unsigned block, output elk_xl_status_e status);
    env.install_seq = s;
    env.install_line = block / 8;
    env.install_wanted = block % 8;
    env.directed_lookup(0, s, block, status);
    env.install_seq = -1;
  endtask

  // TEST: 64 DISTINCT ENTRIES, THEN A 65TH
  task automatic test_capacity();
    int errors_before = errors;
    elk_xl_status_e status;
    int victim_seq;
    int victim_block;
    int order[$];
    env.reset_dut(3);
    for (int i = 0; i < 8; i++) env.make_table(i, 8, 100, 0);
    env.make_table(8, 1, 100, 0);
    for (int i = 0; i < 8; i++) begin
      lookup_installing(i, 0, status);
      if (status != XL_MISS) fail("first lookup of a sequence did not miss");
      env.settle();
    end
    for (int n = 0; n < 64; n++) order.push_back(n);
    order.shuffle();
    foreach (order[n]) begin
      env.directed_lookup(0, order[n] / 8, order[n] % 8, status);
      if (status != XL_HIT) fail($sformatf("entry %0d of 64 not cached", order[n]));
    end
    begin
      bit batch[XLATE_ENTRIES];
      int e;
      foreach (batch[k]) batch[k] = 0;
      e = env.model.victim(batch);
      victim_seq = env.model.seq[e];
      victim_block = env.model.block[e];
    end
    lookup_installing(8, 0, status);
    if (status != XL_MISS) fail("65th entry did not miss");
    env.settle();
    foreach (order[n]) begin
      if (order[n] / 8 == victim_seq && order[n] % 8 == victim_block) continue;
      env.directed_lookup(0, order[n] / 8, order[n] % 8, status);
      if (status != XL_HIT)
        fail($sformatf(
             "entry %0d evicted, the model evicts seq %0d block %0d",
             order[n],
             victim_seq,
             victim_block
             ));
    end
    env.directed_lookup(0, victim_seq, victim_block, status);
    if (status != XL_MISS) fail("the model's victim is still cached");
    env.settle();
    $display("test capacity: victim seq %0d block %0d, %0d walks", victim_seq, victim_block,
             env.walks_issued);
    $display("test capacity %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: FOUR WALKS IN FLIGHT WITH GATHERS PARKED ON EACH
  // The cache is full of used entries when four two-line sequences each miss on their second
  // line, from a gather whose first block hit, and more gathers join each walk. Every parked
  // gather must hit on its retry, although the four lines evict 32 entries.
  task automatic test_parked();
    int errors_before = errors;
    elk_xl_status_e status;
    env.reset_dut(3);
    for (int i = 0; i < 4; i++) env.make_table(i, 8, 100, 0);
    for (int i = 4; i < 8; i++) env.make_table(i, 16, 100, 0);
    for (int i = 8; i < 16; i++) env.make_table(i, 8, 100, 0);
    env.last_block_override = 7;
    for (int i = 0; i < 8; i++) begin
      env.directed_lookup(9, i, 0, status);
      env.settle();
      for (int b = 0; b < 8; b++) env.directed_lookup(9, i, b, status);
    end
    env.last_block_override = -1;
    env.hold_r = 1;
    for (int j = 0; j < 4; j++) begin
      int g = 2 * j;
      env.gathers[g].seq = 4 + j;
      env.gathers[g].block = 7;
      env.gathers[g].nblocks = 2;
      env.gathers[g].ctx = j % NUM_CTX;
      env.gathers[g].sent = 0;
      env.gathers[g].answered = 0;
      env.gathers[g].stopped = 0;
      env.gathers[g].waiting = 0;
      env.gathers[g].retry = 0;
      env.gathers[g].since = cycle;
      env.gathers[g].active = 1;
      env.run_owner = g;
      env.run_cycles(3);
      env.gathers[g+1].seq = 4 + j;
      env.gathers[g+1].block = 9 + j;
      env.gathers[g+1].nblocks = 1;
      env.gathers[g+1].ctx = (j + 1) % NUM_CTX;
      env.gathers[g+1].sent = 0;
      env.gathers[g+1].answered = 0;
      env.gathers[g+1].stopped = 0;
      env.gathers[g+1].waiting = 0;
      env.gathers[g+1].retry = 0;
      env.gathers[g+1].since = cycle;
      env.gathers[g+1].active = 1;
      env.run_owner = g + 1;
      env.run_cycles(3);
    end
    env.run_cycles(20);
    if (env.reads.size() != 4) fail($sformatf("%0d walks in flight, not 4", env.reads.size()));
    for (int g = 0; g < 8; g++) begin
      if (!env.gathers[g].waiting) fail($sformatf("gather %0d not parked", g));
    end
    env.hold_r = 0;
    // Retries wait until every walk is done and eight more lines have gone in, so every entry
    // that is not pinned has been evicted when they come.
    for (int n = 0; n < 400 && env.reads.size() != 0; n++) env.run_cycles(1);
    env.run_cycles(40);
    for (int i = 8; i < 16; i++) begin
      env.directed_lookup(9, i, 0, status);
      env.settle();
    end
    foreach (env.gathers[g]) begin
      if (env.gathers[g].retry) begin
        env.run_owner = g;
        env.run_cycles(3);
      end
    end
    env.run_cycles(10);
    foreach (env.gathers[g]) begin
      if (env.gathers[g].active) fail($sformatf("gather %0d did not finish on its retry", g));
    end
    env.settle();
    $display("test parked: %0d retried blocks checked", env.retries_checked);
    if (env.retries_checked < 12) fail("too few retries checked");
    $display("test parked %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: INVALIDATE AS THE WALK RETURNS
  // The table changes while the walk is in flight, and the invalidate comes in the cycle of the
  // last beat, or in one of the install cycles after it.
  task automatic test_inv_at_return();
    int errors_before = errors;
    elk_xl_status_e status;
    env.reset_dut(3);
    env.make_table(0, 8, 100, 0);
    for (int delay = 0; delay < 4; delay++) begin
      env.hold_r = 1;
      env.directed_lookup(1, 0, 2, status, 0);
      if (status != XL_MISS) fail("lookup before the invalidate did not miss");
      while (env.reads.size() == 0) env.run_cycles(1);
      env.rewrite_table(0);
      for (int b = 0; b < 8; b++) begin
        longint unsigned addr = (longint'(env.seqs[0].base) << 6) + 8 * b;
        env.mem.word[addr] = bt_memory::make_entry(1);
      end
      @(negedge xif.clk);
      for (int beat = 0; beat < WALK_BEATS; beat++) begin
        env.send_beat(0);
        if (beat == WALK_BEATS - 1 && delay == 0) begin
          xif.inv_valid <= 1'b1;
          xif.inv_seq   <= env.seqs[0].id;
          env.invalidates++;
        end
        @(posedge xif.clk);
        env.on_edge();
        @(negedge xif.clk);
        xif.rvalid <= 1'b0;
        xif.inv_valid <= 1'b0;
      end
      env.hold_r = 0;
      if (delay > 0) begin
        env.run_cycles(delay - 1);
        env.forced_inv = 0;
      end
      while (env.gathers[1].active && !env.gathers[1].retry) env.run_cycles(1);
      env.run_owner = 1;
      env.run_cycles(2);
      if (xif.rsp.status != XL_MISS)
        fail($sformatf("entry installed by a cancelled walk, delay %0d", delay));
      env.model.invalidate(0);
      while (env.gathers[1].active) begin
        if (env.gathers[1].retry && env.gathers[1].sent == 0) env.run_owner = 1;
        env.run_cycles(1);
      end
      env.settle();
      for (int b = 0; b < 8; b++) begin
        env.directed_lookup(0, 0, b, status);
        if (status != XL_HIT) fail("entry of the second walk missing");
      end
      env.forced_inv = 0;
      env.run_cycles(2);
    end
    $display("test invalidate at return %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: A TABLE LINE THAT MAPS SOME OF ITS ENTRIES
  task automatic test_partial_line();
    int errors_before = errors;
    elk_xl_status_e status;
    longint unsigned base;
    longint unsigned walks;
    env.reset_dut(3);
    env.make_table(0, 8, 100, 0);
    base = longint'(env.seqs[0].base) << 6;
    for (int b = 0; b < 8; b++)
      env.mem.word[base+8*b] = bt_memory::make_entry(b == 0 || b == 3 || b == 5);
    lookup_installing(0, 3, status);
    if (status != XL_MISS) fail("first lookup did not miss");
    env.settle();
    walks = env.walks_issued;
    for (int b = 0; b < 8; b++) begin
      bit cached = env.model.find(0, b) >= 0;
      lookup_installing(0, b, status);
      if (cached && status == XL_MISS) fail($sformatf("block %0d was not installed", b));
      if (!cached && status != XL_MISS) fail($sformatf("block %0d was installed", b));
      if (!cached) begin
        env.settle();
        env.directed_lookup(0, 0, b, status);
        if (status != XL_FAULT) fail($sformatf("unmapped block %0d did not fault", b));
      end
    end
    if (env.walks_issued - walks != 5)
      fail($sformatf("%0d walks for five unmapped blocks", env.walks_issued - walks));
    $display("test partial line %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: APB AND ENGINE INVALIDATES IN ONE CYCLE
  // The APB invalidate of sequence 0 goes in its own cycle and the engine's of sequence 1 waits
  // one cycle. Both sequences must then miss, and sequence 2 still hit on every block.
  task automatic test_inv_both();
    int errors_before = errors;
    elk_xl_status_e status;
    env.reset_dut(3);
    for (int i = 0; i < 3; i++) env.make_table(i, 8, 100, 0);
    for (int i = 0; i < 3; i++) begin
      lookup_installing(i, 0, status);
      env.settle();
      for (int b = 0; b < 8; b++) begin
        env.directed_lookup(0, i, b, status);
        if (status != XL_HIT) fail($sformatf("sequence %0d block %0d not cached", i, b));
      end
    end

    // One cycle without the drivers, so that nothing else writes the invalidate inputs
    @(posedge xif.clk);
    env.on_edge();
    @(negedge xif.clk);
    xif.inv_valid       <= 1'b1;
    xif.inv_seq         <= env.seqs[0].id;
    xif.claim_inv_valid <= 1'b1;
    xif.claim_inv_seq   <= env.seqs[1].id;
    env.invalidates++;
    @(posedge xif.clk);
    if (xif.claim_inv_ready) fail("engine invalidate taken beside an APB invalidate");
    env.on_edge();
    @(negedge xif.clk);
    xif.inv_valid <= 1'b0;
    @(posedge xif.clk);
    if (!xif.claim_inv_ready) fail("engine invalidate not taken in the cycle after the APB one");
    env.on_edge();
    @(negedge xif.clk);
    xif.claim_inv_valid <= 1'b0;
    env.invalidates++;
    env.model.invalidate(0);
    env.model.invalidate(1);
    env.run_cycles(2);

    for (int i = 0; i < 2; i++) begin
      lookup_installing(i, 3, status);
      if (status != XL_MISS) fail($sformatf("sequence %0d still cached after its invalidate", i));
      env.settle();
    end
    for (int i = 0; i < 3; i++) begin
      for (int b = 0; b < 8; b++) begin
        env.directed_lookup(0, i, b, status);
        if (status != XL_HIT) fail($sformatf("sequence %0d block %0d missing at the end", i, b));
      end
    end
    env.settle();
    $display("test invalidates in one cycle %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // PIN STEPS
  // The pin tests send one lookup at a time. A second replacement model leaves out the pin that
  // each case is about and must lose that entry to the fill lines, so that a translator without
  // the pin fails the retry.
  localparam int K_GATHER = 2;
  localparam int V_GATHER = 3;
  localparam int SPLIT_GATHER = 4;
  localparam int CHECK_GATHER = 6;
  localparam int OTHER_GATHER = 7;
  localparam int FILL_GATHER = 8;
  localparam int FILL_FIRST_SEQ = 2;
  localparam int unsigned FILL_LINES_MAX = 40;
  localparam int unsigned RELEASE_LINES_MAX = 16;

  cache_model  bare = new();
  int unsigned fill_next;  // next line of the fill tables

  function automatic void pin_gather(int g, int unsigned s, int unsigned block,
                                     int unsigned nblocks, int unsigned ctx);
    env.gathers[g].seq = s;
    env.gathers[g].block = block;
    env.gathers[g].nblocks = nblocks;
    env.gathers[g].ctx = ctx;
    env.gathers[g].sent = 0;
    env.gathers[g].answered = 0;
    env.gathers[g].stopped = 0;
    env.gathers[g].waiting = 0;
    env.gathers[g].retry = 0;
    env.gathers[g].must_hit[0] = 0;
    env.gathers[g].must_hit[1] = 0;
    env.gathers[g].first_hit[0] = 0;
    env.gathers[g].first_hit[1] = 0;
    env.gathers[g].since = cycle;
    env.gathers[g].started = cycle;
    env.gathers[g].active = 1;
  endfunction

  // Sends the next block of the gather alone on the port and returns its status. The last block
  // given is the end of the line, so that no hit starts a next-line fetch.
  task automatic pin_lookup(int g, output elk_xl_status_e status);
    int unsigned s = env.gathers[g].seq;
    int unsigned block = env.gathers[g].block + env.gathers[g].sent;
    env.last_block_override = (block / LINE_ENTRIES) * LINE_ENTRIES + LINE_ENTRIES - 1;
    env.run_owner = g;
    env.run_cycles(1);
    env.run_owner = -1;
    env.run_cycles(1);
    if (xif.rsp_valid !== 1'b1) fail("no response in the cycle after a lookup");
    status = xif.rsp.status;
    void'(env.model.lookup(s, block));
    void'(bare.lookup(s, block));
    env.run_cycles(1);
    env.last_block_override = -1;
  endtask

  task automatic pin_wait_done(int g);
    int unsigned waited = 0;
    while (env.gathers[g].active && !env.gathers[g].retry && waited < STUCK_CYCLES) begin
      env.run_cycles(1);
      waited++;
    end
    if (!env.gathers[g].retry) fail($sformatf("gather %0d saw no walk_done", g));
  endtask

  function automatic void pin_install(int unsigned s, int unsigned block);
    bit mask[LINE_ENTRIES];
    int unsigned line = block / LINE_ENTRIES;
    longint unsigned base = (longint'(env.seqs[s].base) << 6) + 64 * line;
    for (int k = 0; k < LINE_ENTRIES; k++) begin
      elk_bt_entry_t raw = env.mem.read_entry(base + 8 * k);
      mask[k] = (raw.valid && line * LINE_ENTRIES + k < env.seqs[s].blocks) ||
          (k == int'(block % LINE_ENTRIES));
    end
    env.model.install(s, line, mask);
    bare.install(s, line, mask);
  endfunction

  function automatic void pin_set(cache_model m, int unsigned s, int unsigned block, bit value);
    int e = m.find(s, block);
    if (e >= 0) m.pin[e] = value;
  endfunction

  // One gather of a fill table misses, waits for its walk and hits on its retry.
  task automatic pin_fill(int unsigned ctx);
    elk_xl_status_e status;
    int unsigned s = FILL_FIRST_SEQ + fill_next / LINE_ENTRIES;
    int unsigned block = (fill_next % LINE_ENTRIES) * LINE_ENTRIES;
    longint unsigned walks = env.walks_issued;
    if (s >= NUM_SEQS) begin
      fail("the fill tables are used up");
      return;
    end
    fill_next++;
    pin_gather(FILL_GATHER, s, block, 1, ctx);
    pin_lookup(FILL_GATHER, status);
    if (status != XL_MISS) fail($sformatf("fill line %0d did not miss", fill_next - 1));
    pin_wait_done(FILL_GATHER);
    pin_install(s, block);
    pin_set(env.model, s, block, 1);
    pin_set(bare, s, block, 1);
    pin_lookup(FILL_GATHER, status);
    pin_set(env.model, s, block, 0);
    pin_set(bare, s, block, 0);
    if (status != XL_HIT) fail($sformatf("fill line %0d missed on its retry", fill_next - 1));
    if (env.walks_issued != walks + 1) fail("a fill line took more than one walk");
  endtask

  function automatic bit pin_filled_since(int unsigned start, int e);
    int unsigned s = env.model.seq[e];
    return env.model.valid[e] && s >= FILL_FIRST_SEQ &&
        (s - FILL_FIRST_SEQ) * LINE_ENTRIES + env.model.block[e] / LINE_ENTRIES >= start;
  endfunction

  // At least 64 installs, and more until the model holds lines of this phase in every entry that
  // is not pinned.
  task automatic pin_fill_all(int unsigned ctx, output int unsigned lines);
    int unsigned start = fill_next;
    for (lines = 1; lines <= FILL_LINES_MAX; lines++) begin
      bit old_left = 0;
      pin_fill(ctx);
      if (lines < XLATE_ENTRIES / LINE_ENTRIES) continue;
      foreach (env.model.valid[e]) begin
        if (!env.model.pin[e] && !pin_filled_since(start, e)) old_left = 1;
      end
      if (!old_left) return;
    end
    fail("the fill lines left older entries that are not pinned");
  endtask

  // Hits of context 1 on fill entries that the model holds.
  task automatic pin_other_context(int unsigned count);
    elk_xl_status_e status;
    int unsigned done = 0;
    foreach (env.model.valid[e]) begin
      if (done == count) break;
      if (env.model.valid[e] && env.model.seq[e] >= FILL_FIRST_SEQ) begin
        pin_gather(OTHER_GATHER, env.model.seq[e], env.model.block[e], 1, 1);
        pin_lookup(OTHER_GATHER, status);
        if (status != XL_HIT) fail("lookup of another context missed a cached entry");
        done++;
      end
    end
  endtask

  // After the pins are gone, more fill lines take the entry as the model does, and a lookup of
  // context 0 misses on it.
  task automatic pin_released(int unsigned s, int unsigned block, output int unsigned lines);
    elk_xl_status_e status;
    for (lines = 0; lines < RELEASE_LINES_MAX && env.model.find(s, block) >= 0; lines++)
      pin_fill(1);
    if (env.model.find(s, block) >= 0) fail("the model keeps a released entry");
    pin_gather(CHECK_GATHER, s, block, 1, 0);
    pin_lookup(CHECK_GATHER, status);
    if (status != XL_MISS) begin
      fail($sformatf(
           "seq %0d block %0d still cached after its pin was released", env.seqs[s].id, block));
    end
    while (env.gathers[CHECK_GATHER].active) begin
      pin_wait_done(CHECK_GATHER);
      if (!env.gathers[CHECK_GATHER].retry) break;
      pin_install(s, block);
      pin_lookup(CHECK_GATHER, status);
    end
  endtask

  task automatic pin_setup();
    env.reset_dut(3);
    env.make_table(0, 8, 100, 0);
    env.make_table(1, 16, 100, 0);
    for (int i = FILL_FIRST_SEQ; i < NUM_SEQS; i++) env.make_table(i, 64, 100, 0);
    bare.reset();
    fill_next = 0;
  endtask

  // Retry of both blocks of the split gather, with a round of fill lines between them, then the
  // release of both entries and the report.
  task automatic pin_split_retry(string test, string gather, int errors_before,
                                 int unsigned prefill, int unsigned fill);
    elk_xl_status_e status;
    longint unsigned walks;
    int unsigned refill;
    int unsigned release_first;
    int unsigned release_second;
    walks = env.walks_issued;
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_HIT) fail($sformatf("%s missed block 7 on its retry", gather));

    // block 8 after another round of fill lines
    pin_set(bare, 1, 7, 0);
    pin_set(bare, 1, 8, 0);
    pin_other_context(2);
    pin_fill_all(1, refill);
    if (bare.find(1, 8) >= 0) fail("the fill lines would keep block 8 without its pin");
    walks += refill;
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_HIT) fail($sformatf("%s missed block 8 on its retry", gather));
    env.run_cycles(20);
    if (env.walks_issued != walks) fail($sformatf("%s's retry started a walk", gather));
    if (env.gathers[SPLIT_GATHER].active) fail($sformatf("%s did not finish on its retry", gather));

    pin_set(env.model, 1, 7, 0);
    pin_set(env.model, 1, 8, 0);
    if (errors == errors_before) begin
      pin_released(1, 7, release_first);
      pin_released(1, 8, release_second);
    end
    env.settle();
    $display("%s: %0d, %0d, %0d and %0d fill lines", test, prefill, fill, refill,
             release_first + release_second);
    $display("%s %s", test, (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: A PARKED GATHER KEEPS ITS PIN WHEN ANOTHER GATHER OF ITS CONTEXT HITS
  // The K gather of context 0 misses and stays parked after its walk. The V gather of the same
  // context hits the same block before enough installs to replace every entry that is not pinned.
  task automatic test_pin_other_gather();
    int errors_before = errors;
    elk_xl_status_e status;
    longint unsigned walks;
    int unsigned prefill;
    int unsigned fill;
    int unsigned after;
    pin_setup();
    pin_fill_all(1, prefill);

    pin_gather(K_GATHER, 0, 2, 1, 0);
    pin_lookup(K_GATHER, status);
    if (status != XL_MISS) fail("K gather did not miss");
    pin_wait_done(K_GATHER);
    pin_install(0, 2);
    pin_set(env.model, 0, 2, 1);

    pin_gather(V_GATHER, 0, 2, 1, 0);
    pin_lookup(V_GATHER, status);
    if (status != XL_HIT) fail("V gather did not hit the entry of the parked K gather");

    pin_fill_all(1, fill);
    if (bare.find(0, 2) >= 0) fail("the fill lines would keep the entry without its pin");

    walks = env.walks_issued;
    pin_lookup(K_GATHER, status);
    if (status != XL_HIT) begin
      fail($sformatf(
           "K gather missed on its retry, %0d cycles after its walk_done",
           cycle - env.gathers[K_GATHER].done_at
           ));
    end
    env.run_cycles(20);
    if (env.walks_issued != walks) fail("K gather's retry started a walk");
    if (env.gathers[K_GATHER].active) fail("K gather did not finish on its retry");

    // A missed retry has walked the line again, so the model no longer holds the design's contents.
    pin_set(env.model, 0, 2, 0);
    if (errors == errors_before) pin_released(0, 2, after);
    env.settle();
    $display("test pin other gather: %0d, %0d and %0d fill lines", prefill, fill, after);
    $display("test pin other gather %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: THE TWO BLOCKS OF A GATHER APART
  // Block 7 of a two-block gather hits, lookups of context 1 follow, and block 8 then misses on
  // the next table line. Both entries must survive the fill lines until the retry, whose two
  // blocks have a whole round of fill lines between them.
  task automatic test_pin_split_gather();
    int errors_before = errors;
    elk_xl_status_e status;
    int unsigned prefill;
    int unsigned fill;
    pin_setup();
    pin_fill_all(1, prefill);

    // block 7 hit once, so that the gather's hit starts no next-line fetch
    pin_gather(CHECK_GATHER, 1, 7, 1, 0);
    pin_lookup(CHECK_GATHER, status);
    pin_wait_done(CHECK_GATHER);
    pin_install(1, 7);
    pin_lookup(CHECK_GATHER, status);
    if (status != XL_HIT) fail("block 7 missed on its retry");

    pin_gather(SPLIT_GATHER, 1, 7, 2, 0);
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_HIT) fail("first block of the split gather did not hit");
    pin_set(env.model, 1, 7, 1);
    pin_other_context(3);
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_MISS) fail("second block of the split gather did not miss");
    pin_wait_done(SPLIT_GATHER);
    pin_install(1, 8);
    pin_set(env.model, 1, 8, 1);
    pin_set(bare, 1, 8, 1);

    pin_fill_all(1, fill);
    if (bare.find(1, 7) >= 0) fail("the fill lines would keep block 7 without its pin");
    pin_split_retry("test pin split gather", "split gather", errors_before, prefill, fill);
  endtask

  // TEST: THE FIRST BLOCK OF A GATHER MISSES AND THE NEXT HITS LATER
  // Block 7 of a two-block gather misses and its walk is held while lookups of context 1 go
  // between, then block 8 hits on the line cached before. The record pins block 8 as the block
  // after the miss, and keeps both pins through the retry of block 7, because only a lookup of
  // block 8 releases them.
  task automatic test_pin_miss_first();
    int errors_before = errors;
    elk_xl_status_e status;
    int unsigned prefill;
    int unsigned fill;
    pin_setup();
    pin_fill_all(1, prefill);

    // line of block 8 cached and hit once
    pin_gather(CHECK_GATHER, 1, 8, 1, 0);
    pin_lookup(CHECK_GATHER, status);
    pin_wait_done(CHECK_GATHER);
    pin_install(1, 8);
    pin_lookup(CHECK_GATHER, status);
    if (status != XL_HIT) fail("block 8 missed on its retry");

    env.hold_r = 1;
    pin_gather(SPLIT_GATHER, 1, 7, 2, 0);
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_MISS) fail("first block of the gather did not miss");
    pin_other_context(3);
    pin_lookup(SPLIT_GATHER, status);
    if (status != XL_HIT) fail("second block of the gather did not hit");
    if (env.gathers[SPLIT_GATHER].retry) fail("walk_done came before the second block");
    pin_set(env.model, 1, 8, 1);
    env.hold_r = 0;
    pin_wait_done(SPLIT_GATHER);
    pin_install(1, 7);
    pin_set(env.model, 1, 7, 1);
    pin_set(bare, 1, 7, 1);

    pin_fill_all(1, fill);
    if (bare.find(1, 8) >= 0) fail("the fill lines would keep block 8 without its pin");

    // A translator that released the record at block 7 would lose both entries in the next round
    // of fill lines, so the second model is copied from the model here.
    bare = new env.model;
    pin_split_retry("test pin miss first", "the gather", errors_before, prefill, fill);
  endtask

  // TEST: A FLUSH RELEASES THE PIN OF A PARKED GATHER
  task automatic test_pin_flush();
    int errors_before = errors;
    elk_xl_status_e status;
    int unsigned prefill;
    int unsigned after;
    pin_setup();
    pin_fill_all(1, prefill);

    pin_gather(K_GATHER, 0, 2, 1, 0);
    pin_lookup(K_GATHER, status);
    if (status != XL_MISS) fail("K gather did not miss");
    pin_wait_done(K_GATHER);
    pin_install(0, 2);

    env.pending_flush = 0;
    while (env.pending_flush >= 0) env.run_cycles(1);
    env.run_cycles(2);
    if (env.gathers[K_GATHER].active) fail("flush left the K gather active");
    pin_released(0, 2, after);
    env.settle();
    $display("test pin flush: %0d and %0d fill lines", prefill, after);
    $display("test pin flush %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // TEST: RANDOM GATHERS
  task automatic test_random(longint unsigned cycles, string name);
    int errors_before = errors;
    env.traffic_on = 1;
    env.run_cycles(cycles);
    env.traffic_on = 0;
    env.run_owner  = -1;
    env.run_cycles(4);
    env.settle();
    foreach (env.gathers[g]) begin
      if (env.gathers[g].active && env.gathers[g].retry && env.gathers[g].sent == 0) begin
        env.run_owner = g;
        env.run_cycles(3);
      end
    end
    env.settle();
    for (int w = 0; w < NUM_WALKS; w++) begin
      if (env.miss_open[w] != 0) fail($sformatf("miss on walk %0d never followed by done", w));
    end
    if (!xif.idle) fail("translator not idle after the drain");
    if (env.cnt_walks != env.walks_issued) fail("cnt_walk pulses differ from walks issued");
    $display("%s: %0d lookups, %0d hits, %0d faults, %0d misses, %0d walks, %0d invalidates", name,
             env.lookups, env.hits, env.faults, env.misses, env.walks_issued, env.invalidates);
    $display("%s: %0d flushes, %0d retried blocks checked against the pin rule", name, env.flushes,
             env.retries_checked);
    if (env.retries_checked == 0) fail("no retry was checked");
    $display("%s %s", name, (errors == errors_before) ? "passed" : "failed");
  endtask

  initial begin
    xif.rst_n = 1'b0;
    env = new(xif);
    env.idle_inputs();

    test_capacity();
    test_parked();
    test_inv_at_return();
    test_partial_line();
    test_inv_both();
    test_pin_other_gather();
    test_pin_split_gather();
    test_pin_miss_first();
    test_pin_flush();

    for (int i = 0; i < NUM_RANDOM_SEQS; i++) begin
      env.make_table(i, (i == 0) ? 1 : $urandom_range(2, 120), 92, 6);
    end

    // heavy traffic, few slots free
    env.reset_dut(3);
    test_random(30000, "test random heavy");

    // reset in the middle of walks, then invalidates in quick succession
    env.inv_per_mille = 20;
    env.latency_max = 120;
    env.traffic_on = 1;
    env.run_cycles(500);
    env.reset_dut(2);
    test_random(20000, "test random invalidates");

    // light traffic, where next-line fetches have free slots
    env.inv_per_mille = 1;
    env.latency_max = 30;
    env.lookup_pct = 25;
    env.reset_dut(2);
    test_random(20000, "test random light");

    if (errors == 0) begin
      $display("PASS tb_xlate");
    end else begin
      $display("FAIL tb_xlate: %0d errors", errors);
      $error("tb_xlate failed");
    end
    $finish;
  end

endmodule
