interface qos_if (
    input logic clk
);
  import elk_pkg::*;

  logic                                              rst_n;
  logic                                              bq_valid;
  elk_burst_t                                        bq;
  logic                                              bq_ready;
  logic                                              walk_valid;
  elk_walk_req_t                                     walk;
  logic                                              walk_ready;
  logic                                              cr_valid;
  elk_claim_rd_t                                     cr;
  logic                                              cr_ready;
  logic                                              cmt_valid;
  elk_cmt_t                                          cmt;
  logic                                              flush_valid;
  logic          [      CTX_W-1:0]                   flush_ctx;
  logic                                              tag_avail;
  logic          [      TAG_W-1:0]                   tag_free_id;
  logic                                              grant_valid;
  elk_grant_t                                        grant;
  logic                                              slot_ret_valid;
  logic          [    CLASS_W-1:0]                   slot_ret_class;
  logic                                              beat_ret_valid;
  logic          [    CLASS_W-1:0]                   beat_ret_class;
  logic                                              arvalid;
  logic                                              arready;
  logic          [   AXI_ID_W-1:0]                   arid;
  logic          [     ADDR_W-1:0]                   araddr;
  logic          [            7:0]                   arlen;
  logic          [            2:0]                   arsize;
  logic          [            1:0]                   arburst;
  logic                                              arlock;
  logic          [            3:0]                   arcache;
  logic          [            2:0]                   arprot;
  logic          [            3:0]                   arqos;
  elk_reg_req_t                                      reg_req;
  logic          [           31:0]                   reg_rdata;
  logic                                              hold;
  logic          [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free;
  logic                                              idle;
endinterface

module tb_qos;
  import elk_pkg::*;

  localparam int unsigned QUEUE_DEPTH = CLASS_Q_DEPTH;
  localparam int unsigned ROOM = MAX_GATHER_BURSTS;
  localparam int unsigned AR_DEPTH = 3;
  localparam int unsigned VTAG_BITS = 26;
  localparam longint unsigned VTAG_MASK = (64'd1 << VTAG_BITS) - 1;
  localparam int unsigned TABLE_ENTRIES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [ADDR_W-1:0] WALK_ADDR_MARK = ADDR_W'(1) << (ADDR_W - 1);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  qos_if qif (.clk(clk));

  elk_qos dut (
      .clk_i           (clk),
      .rst_ni          (qif.rst_n),
      .bq_valid_i      (qif.bq_valid),
      .bq_i            (qif.bq),
      .bq_ready_o      (qif.bq_ready),
      .walk_valid_i    (qif.walk_valid),
      .walk_i          (qif.walk),
      .walk_ready_o    (qif.walk_ready),
      .cr_valid_i      (qif.cr_valid),
      .cr_i            (qif.cr),
      .cr_ready_o      (qif.cr_ready),
      .cmt_valid_i     (qif.cmt_valid),
      .cmt_i           (qif.cmt),
      .flush_valid_i   (qif.flush_valid),
      .flush_ctx_i     (qif.flush_ctx),
      .tag_avail_i     (qif.tag_avail),
      .tag_free_id_i   (qif.tag_free_id),
      .grant_valid_o   (qif.grant_valid),
      .grant_o         (qif.grant),
      .slot_ret_valid_i(qif.slot_ret_valid),
      .slot_ret_class_i(qif.slot_ret_class),
      .beat_ret_valid_i(qif.beat_ret_valid),
      .beat_ret_class_i(qif.beat_ret_class),
      .arvalid_o       (qif.arvalid),
      .arready_i       (qif.arready),
      .arid_o          (qif.arid),
      .araddr_o        (qif.araddr),
      .arlen_o         (qif.arlen),
      .arsize_o        (qif.arsize),
      .arburst_o       (qif.arburst),
      .arlock_o        (qif.arlock),
      .arcache_o       (qif.arcache),
      .arprot_o        (qif.arprot),
      .arqos_o         (qif.arqos),
      .reg_req_i       (qif.reg_req),
      .reg_rdata_o     (qif.reg_rdata),
      .hold_i          (qif.hold),
      .class_free_o    (qif.class_free),
      .idle_o          (qif.idle)
  );

  // ERROR COUNT AND WATCHDOG
  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_qos: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  // ONE CYCLE AS SEEN AT THE CLOCK EDGE
  typedef struct {
    logic bq_fire;
    elk_burst_t bq;
    logic walk_fire;
    elk_walk_req_t walk;
    logic walk_valid;
    logic walk_ready;
    logic cr_fire;
    elk_claim_rd_t cr;
    logic cr_ready;
    logic claim_wait;  // a claim read waits in the scheduler's register
    logic cmt_valid;
    elk_cmt_t cmt;
    logic flush_valid;
    logic [CTX_W-1:0] flush_ctx;
    logic tag_avail;
    logic [TAG_W-1:0] tag_free_id;
    logic grant_valid;
    elk_grant_t grant;
    logic slot_ret_valid;
    logic [CLASS_W-1:0] slot_ret_class;
    logic beat_ret_valid;
    logic [CLASS_W-1:0] beat_ret_class;
    logic arvalid;
    logic arready;
    logic [AXI_ID_W-1:0] arid;
    logic [ADDR_W-1:0] araddr;
    logic [7:0] arlen;
    logic [3:0] arqos;
    elk_reg_req_t reg_req;
    logic [31:0] reg_rdata;
    logic hold;
    logic [NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free;
    logic idle;
    int unsigned ar_count;  // AR buffer entries at the start of the cycle
    bit first;  // first cycle out of reset
  } sample_t;

  // MODEL QUEUE ENTRY
  typedef struct {
    elk_burst_t burst;
    bit         live;
    bit         committed;
  } model_entry_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [3:0]          qos;
  } ar_expect_t;

  // REFERENCE MODEL
  // Written from the scheduler's rules: per-class FIFO queues with flush removal at the head,
  // slot and fabric credits, credit-aware WFQ with restamp from the virtual time, and the
  // two-level table checked at transaction level elsewhere.
  class qos_model;
    int unsigned weight[NUM_CLASSES];
    longint unsigned stride[NUM_CLASSES];
    int unsigned quota[NUM_CLASSES];
    int unsigned credit[NUM_CLASSES];
    int unsigned hp_limit;
    bit mode;
    int unsigned tbl_class[2][TABLE_ENTRIES];
    int unsigned tbl_weight[2][TABLE_ENTRIES];
    model_entry_t queue[NUM_CLASSES][$];
    int unsigned used[NUM_CLASSES];
    int unsigned flight[NUM_CLASSES];
    longint unsigned start[NUM_CLASSES];
    bit stale[NUM_CLASSES];
    longint unsigned vtime;
    longint unsigned vtime0;  // virtual time of the classes of weight 0
    bit rd_pending;
    logic [31:0] rd_expect;
    string msgs[$];
    int unsigned table_wait;
    bit elig_prev[NUM_CLASSES];
    // pick in flight and what it charged
    bit pick_valid;
    bit pick_unsure;  // the scheduler may have been busy with a table pick
    int pick_class;
    longint unsigned saved_start;
    longint unsigned saved_vtime;
    longint unsigned saved_vtime0;
    bit mode_prev;

    function new();
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        weight[c] = 1;
        stride[c] = stride_of(1);
        quota[c]  = NUM_TAGS;
        credit[c] = NUM_TAGS * BURST_BEATS;
        queue[c].delete();
        used[c]   = 0;
        flight[c] = 0;
        start[c]  = 0;
        stale[c]  = 1;
      end
      for (int l = 0; l < 2; l++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          tbl_class[l][e]  = 0;
          tbl_weight[l][e] = 0;
        end
      end
      hp_limit = 0;
      mode = 0;
      vtime = 0;
      vtime0 = 0;
      rd_pending = 0;
      msgs.delete();
      table_wait  = 0;
      pick_valid  = 0;
      pick_unsure = 0;
      pick_class  = 0;
      mode_prev   = 0;
      foreach (elig_prev[c]) elig_prev[c] = 0;
    endfunction

    function bit pick_pending();
      return pick_valid && !pick_unsure;
    endfunction

    static function longint unsigned stride_of(int unsigned w);
      return (w == 0) ? 64'd65536 : (64'd65536 / w);
    endfunction

    function int unsigned count(int c);
      return queue[c].size();
    endfunction

    function bit cmt_hits(sample_t s, elk_burst_t b);
      return s.cmt_valid && (s.cmt.op == OP_GATHER || s.cmt.op == OP_LOAD) &&
             s.cmt.ctx == b.ctx && s.cmt.rob == b.rob;
    endfunction

    function bit killed_now(sample_t s, model_entry_t e);
      return s.flush_valid && e.burst.ctx == s.flush_ctx && !(e.committed || cmt_hits(s, e.burst));
    endfunction

    // Eligibility is judged on the state at the start of the cycle, before this cycle's flush.
    function bit credit_ok(int c);
      return (used[c] < quota[c]) && (flight[c] + queue[c][0].burst.beats_m1 + 1 <= credit[c]);
    endfunction

    // The class of a pick waiting for its grant is judged on the burst behind its head, with the
    // waiting burst counted.
    function bit waiting(int c);
      return pick_pending() && pick_class == c;
    endfunction

    function int cand_index(int c);
      return waiting(c) ? 1 : 0;
    endfunction

    function void eligible(output bit elig[NUM_CLASSES]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (waiting(c)) begin
          elig[c] = queue[c].size() > 1 && queue[c][1].live && (used[c] + 1 < quota[c]) &&
                    (flight[c] + queue[c][0].burst.beats_m1 + queue[c][1].burst.beats_m1 + 2 <=
                     credit[c]);
        end else begin
          elig[c] = queue[c].size() != 0 && queue[c][0].live && credit_ok(c);
        end
      end
    endfunction

    function int unsigned tags_used();
      int unsigned n = 0;
      for (int c = 0; c < NUM_CLASSES; c++) n += used[c];
      return n;
    endfunction

    // Classes of weight 0 contend only when no class with a weight is eligible.
    function void contenders(bit elig[NUM_CLASSES], output bit contend[NUM_CLASSES]);
      bit weighted = 0;
      for (int c = 0; c < NUM_CLASSES; c++) if (elig[c] && weight[c] != 0) weighted = 1;
      for (int c = 0; c < NUM_CLASSES; c++) contend[c] = elig[c] && (weight[c] != 0 || !weighted);
    endfunction

    // The grant check of a pick against this cycle's inputs and counters.
    function bit grant_passes(sample_t s, int c);
      if (queue[c].size() == 0 || !queue[c][0].live || killed_now(s, queue[c][0])) return 0;
      return credit_ok(c) && s.tag_avail && !s.hold && s.ar_count < AR_DEPTH && !s.walk_valid &&
             !s.claim_wait;
    endfunction

    function longint unsigned finish(int c);
      longint unsigned base = !stale[c] ? start[c] : (weight[c] != 0) ? vtime : vtime0;
      return (base + stride[c] * (queue[c][cand_index(c)].burst.beats_m1 + 1)) & VTAG_MASK;
    endfunction

    // a is served before b: finish tags compared modulo 2^26, ties to the lower class
    function bit served_first(int a, int b);
      longint unsigned diff = (finish(a) - finish(b)) & VTAG_MASK;
      if (diff == 0) return a < b;
      return diff[VTAG_BITS-1];
    endfunction

    function int wfq_pick(bit elig[NUM_CLASSES]);
      int best = -1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (elig[c] && (best < 0 || served_first(c, best))) best = c;
      end
      return best;
    endfunction

    function logic [31:0] read_value(logic [REG_ADDR_W-1:0] addr);
      int idx = addr[4:2];
      int entry = addr[7:2];
      case (addr[11:8])
        4'h0: begin
          case (addr[7:5])
            3'd0: return 32'(weight[idx]);
            3'd1: return 32'(quota[idx]);
            3'd2: return 32'(credit[idx]);
            3'd3: begin
              if (idx == 0) return 32'(hp_limit);
              if (idx == 1) return 32'(mode);
              return 0;
            end
            default: return 0;
          endcase
        end
        4'h1: return {16'h0, 8'(tbl_weight[1][entry]), 5'h0, 3'(tbl_class[1][entry])};
        4'h2: return {16'h0, 8'(tbl_weight[0][entry]), 5'h0, 3'(tbl_class[0][entry])};
        default: return 0;
      endcase
    endfunction

    function void write_reg(logic [REG_ADDR_W-1:0] addr, logic [31:0] data);
      int idx = addr[4:2];
      int entry = addr[7:2];
      case (addr[11:8])
        4'h0: begin
          case (addr[7:5])
            3'd0: begin
              weight[idx] = data[7:0];
              stride[idx] = stride_of(data[7:0]);
            end
            3'd1: quota[idx] = data[7:0];
            3'd2: credit[idx] = data[15:0];
            3'd3: begin
              if (idx == 0) hp_limit = data[7:0];
              if (idx == 1) mode = data[0];
            end
            default: ;
          endcase
        end
        4'h1: begin
          tbl_class[1][entry]  = data[2:0];
          tbl_weight[1][entry] = data[15:8];
        end
        4'h2: begin
          tbl_class[0][entry]  = data[2:0];
          tbl_weight[0][entry] = data[15:8];
        end
        default: ;
      endcase
    endfunction

    // One clock edge: check the DUT's decision, then move the model on.
    function bit in_table(int c);
      for (int l = 0; l < 2; l++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (tbl_class[l][e] == c && tbl_weight[l][e] != 0) return 1;
        end
      end
      return 0;
    endfunction

    function void step(sample_t s);
      bit elig[NUM_CLASSES];
      bit contend[NUM_CLASSES];
      int pick;
      bit can_pick;
      bit busy;
      bit cancel;
      int gcls;
      bit drain[NUM_CLASSES];
      longint unsigned pfinish;
      bit table_ready;
      longint unsigned start_now[NUM_CLASSES];
      bit stale_now[NUM_CLASSES];
      longint unsigned vtime_now;
      longint unsigned vtime0_now;
      int retier;

      eligible(elig);
      contenders(elig, contend);

      // register read data
      if (rd_pending && s.reg_rdata !== rd_expect) begin
        msgs.push_back($sformatf("register read data %h, expected %h", s.reg_rdata, rd_expect));
      end

      // grant stage
      gcls   = s.grant.burst.cls;
      cancel = 0;
      busy   = pick_valid;
      if (pick_valid) begin
        bit expect_grant = grant_passes(s, pick_class);
        if (s.grant_valid && (!expect_grant || gcls != pick_class)) begin
          msgs.push_back($sformatf(
                         "grant to class %0d, expected %s of class %0d",
                         gcls,
                         expect_grant ? "grant" : "cancel",
                         pick_class
                         ));
        end else if (!s.grant_valid && expect_grant && !pick_unsure) begin
          msgs.push_back($sformatf("pick of class %0d not granted", pick_class));
        end
        cancel = !s.grant_valid;
        // A cancelled pick leaves its burst at the head, and its class is judged on it again.
        if (cancel && !pick_unsure) begin
          elig[pick_class] = queue[pick_class].size() != 0 && queue[pick_class][0].live &&
                             credit_ok(pick_class);
        end
      end else if (s.grant_valid) begin
        // A table pick, or one made while the model could not see the scheduler's state.
        if (!(mode || mode_prev) || !elig_prev[gcls] || !grant_passes(s, gcls)) begin
          msgs.push_back($sformatf("grant to class %0d without a pick", gcls));
        end
        busy = 1;
      end
      if (s.grant_valid && queue[gcls].size() != 0) begin
        if (s.grant.burst.addr !== queue[gcls][0].burst.addr ||
            s.grant.burst.ctx !== queue[gcls][0].burst.ctx ||
            s.grant.burst.rob !== queue[gcls][0].burst.rob ||
            s.grant.burst.beats_m1 !== queue[gcls][0].burst.beats_m1 ||
            s.grant.burst.preg !== queue[gcls][0].burst.preg ||
            s.grant.burst.group !== queue[gcls][0].burst.group) begin
          msgs.push_back($sformatf(
                         "class %0d granted addr %h, head is %h",
                         gcls,
                         s.grant.burst.addr,
                         queue[gcls][0].burst.addr
                         ));
        end else if (s.grant.burst.committed !== (queue[gcls][0].committed || cmt_hits(
                s, queue[gcls][0].burst
            ))) begin
          msgs.push_back($sformatf(
                         "class %0d burst %h committed bit wrong", gcls, s.grant.burst.addr));
        end
      end else if (s.grant_valid) begin
        msgs.push_back($sformatf("grant to class %0d with an empty queue", gcls));
      end

      // WFQ tags as they stand after a cancelled pick gives its charge back
      for (int c = 0; c < NUM_CLASSES; c++) begin
        start_now[c] = start[c];
        stale_now[c] = stale[c];
      end
      vtime_now  = vtime;
      vtime0_now = vtime0;
      if (cancel) begin
        start_now[pick_class] = saved_start;
        stale_now[pick_class] = 0;
        vtime_now = saved_vtime;
        vtime0_now = saved_vtime0;
      end
      // A weight written to or from 0 moves the class to the other virtual time.
      retier = -1;
      if (s.reg_req.valid && s.reg_req.write && s.reg_req.addr[11:5] == QOS_WEIGHT[11:5] &&
          ((s.reg_req.wdata[7:0] == 0) != (weight[s.reg_req.addr[4:2]] == 0))) begin
        retier = s.reg_req.addr[4:2];
      end

      // pick stage
      // A pick can follow a pick that is granted in the same cycle, given a second free tag and
      // a second free AR entry.
      can_pick = !s.first && !cancel && !s.hold && s.tag_avail &&
                 (busy ? (tags_used() + 1 < NUM_TAGS && s.ar_count + 1 < AR_DEPTH) :
                         s.ar_count < AR_DEPTH);
      pick = -1;
      if (!mode) begin
        pick = can_pick ? wfq_pick(contend) : -1;
        table_wait = 0;
      end else begin
        // The table is work-conserving within a few cycles of search.
        table_ready = 0;
        for (int c = 0; c < NUM_CLASSES; c++) if (elig[c] && in_table(c)) table_ready = 1;
        if (!s.hold && s.tag_avail && s.ar_count < AR_DEPTH && !s.walk_valid && !s.claim_wait &&
            table_ready && !s.grant_valid) begin
          table_wait++;
        end else begin
          table_wait = 0;
        end
        if (table_wait > 10) msgs.push_back("table mode idle with an eligible class");
      end

      // WFQ state
      pfinish = (pick >= 0) ? finish(pick) : 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (mode) begin
          stale[c] = 1;
        end else if (c == retier) begin
          start[c] = start_now[c];
          stale[c] = 1;
        end else if (c == pick) begin
          start[c] = pfinish;
          stale[c] = 0;
        end else if (!elig[c]) begin
          start[c] = start_now[c];
          stale[c] = 1;
        end else if (stale_now[c]) begin
          start[c] = (weight[c] != 0) ? vtime_now : vtime0_now;
          stale[c] = 0;
        end else begin
          start[c] = start_now[c];
          stale[c] = 0;
        end
      end
      if (pick >= 0) begin
        saved_start = !stale_now[pick] ? start_now[pick] :
                      (weight[pick] != 0) ? vtime_now : vtime0_now;
        saved_vtime = vtime_now;
        saved_vtime0 = vtime0_now;
      end
      vtime = (pick >= 0 && weight[pick] != 0) ? pfinish : vtime_now;
      vtime0 = (pick >= 0 && weight[pick] == 0) ? pfinish : vtime0_now;
      // Right after table mode the scheduler may still hold a table pick, and then it makes
      // none in this cycle. The model picks anyway and drops its pick if no grant follows.
      pick_unsure = (pick >= 0) && mode_prev && !mode && !busy;
      pick_valid = (pick >= 0);
      pick_class = pick;
      mode_prev = mode;
      for (int c = 0; c < NUM_CLASSES; c++) elig_prev[c] = elig[c];

      // credits
      if (s.grant_valid) begin
        used[gcls]++;
        flight[gcls] += s.grant.burst.beats_m1 + 1;
      end
      if (s.slot_ret_valid) begin
        if (used[s.slot_ret_class] == 0) begin
          msgs.push_back("slot return with no tag in use");
        end else begin
          used[s.slot_ret_class]--;
        end
      end
      if (s.beat_ret_valid) begin
        if (flight[s.beat_ret_class] == 0) begin
          msgs.push_back("beat return with no beat in flight");
        end else begin
          flight[s.beat_ret_class]--;
        end
      end

      // queues: removed heads drain one a cycle, then flush, commit and enqueue
      for (int c = 0; c < NUM_CLASSES; c++) begin
        drain[c] = queue[c].size() != 0 && !queue[c][0].live;
      end
      if (s.grant_valid && queue[gcls].size() != 0) void'(queue[gcls].pop_front());
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (drain[c]) void'(queue[c].pop_front());
        for (int i = 0; i < queue[c].size(); i++) begin
          if (queue[c][i].live) begin
            if (killed_now(s, queue[c][i])) begin
              queue[c][i].live = 0;
            end else if (cmt_hits(s, queue[c][i].burst)) begin
              queue[c][i].committed = 1;
            end
          end
        end
      end
      if (s.bq_fire) begin
        model_entry_t e;
        e.burst = s.bq;
        e.committed = s.bq.committed || cmt_hits(s, s.bq);
        e.live = 1;
        if (!(s.flush_valid && s.bq.ctx == s.flush_ctx && !e.committed)) begin
          queue[s.bq.cls].push_back(e);
        end
      end

      // registers
      rd_pending = s.reg_req.valid && !s.reg_req.write;
      if (rd_pending) rd_expect = read_value(s.reg_req.addr);
      if (s.reg_req.valid && s.reg_req.write) write_reg(s.reg_req.addr, s.reg_req.wdata);
    endfunction
  endclass

  // TWO-LEVEL TABLE ORDER, TRANSACTION LEVEL
  // Every class is taken as always eligible, so the sequence of granted classes follows from
  // the tables and the limit alone.
  class table_order_model;
    int unsigned cls     [2] [TABLE_ENTRIES];
    int unsigned wgt     [2] [TABLE_ENTRIES];
    int unsigned limit;
    int          index   [2];
    int          remain  [2];
    bit          loaded  [2];
    longint      hp_sent;

    function new(qos_model m);
      for (int l = 0; l < 2; l++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          cls[l][e] = m.tbl_class[l][e];
          wgt[l][e] = m.tbl_weight[l][e];
        end
        index[l]  = TABLE_ENTRIES - 1;
        remain[l] = 0;
        loaded[l] = 0;
      end
      limit   = m.hp_limit;
      hp_sent = 0;
    endfunction

    function bit has_entry(int l);
      for (int e = 0; e < TABLE_ENTRIES; e++) if (wgt[l][e] != 0) return 1;
      return 0;
    endfunction

    function int next(int burst_bytes);
      int l;
      bit allowed = (limit == 255) || (hp_sent < longint'(limit) * 4096);
      l = (has_entry(1) && (allowed || !has_entry(0))) ? 1 : 0;
      if (!loaded[l] || remain[l] <= 0) begin
        for (int k = 1; k <= TABLE_ENTRIES; k++) begin
          int e = (index[l] + k) % TABLE_ENTRIES;
          if (wgt[l][e] != 0) begin
            index[l]  = e;
            remain[l] = wgt[l][e] * 64;
            loaded[l] = 1;
            break;
          end
        end
      end
      remain[l] -= burst_bytes;
      if (l == 1) hp_sent += burst_bytes;
      else hp_sent = 0;
      return cls[l][index[l]];
    endfunction
  endclass

  // CONSTRAINED-RANDOM GATHER
  class gather_item;
    rand bit          [  CTX_W-1:0] ctx;
    rand bit          [CLASS_W-1:0] cls;
    rand int unsigned               bursts;
    bit               [  ROB_W-1:0] rob;
    int unsigned                    beats_m1  [$];
    int unsigned                    sent;
    bit                             complete;
    bit                             committed;

    constraint c_bursts {
      bursts dist {
        [1 : 2] :/ 40,
        [3 : 6] :/ 40,
        [7 : 8] :/ 20
      };
    }

    function void post_randomize();
      beats_m1.delete();
      for (int i = 0; i < bursts; i++) begin
        beats_m1.push_back(($urandom_range(0, 3) == 0) ? $urandom_range(0, 2) : 3);
      end
      sent = 0;
      complete = 0;
      committed = 0;
    endfunction
  endclass

  // MEMORY AND READ-TAG MODEL
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int unsigned         cls;
    int unsigned         beats;
    longint unsigned     ready;
    bit                  walk;
  } mem_burst_t;

  typedef struct {
    longint unsigned  when;
    int unsigned      cls;
    logic [TAG_W-1:0] tag;
  } slot_ret_t;

  class qos_env;
    virtual qos_if vif;
    qos_model model;

    // knobs
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned arready_pct;
    int unsigned tag_pct;
    int unsigned drain_delay;
    int block_class;
    longint unsigned block_from;
    longint unsigned block_until;
    bit use_room;
    bit alternate_ready;
    bit arready_off;
    bit hold_on;

    // tags and memory
    logic [TAG_W-1:0] tag_pool[$];
    int unsigned tag_class[NUM_TAGS];
    mem_burst_t mem[$];
    int r_current;
    int unsigned r_left;
    slot_ret_t slot_rets[$];
    ar_expect_t ar_expect[$];

    // claim reads offered, and the one the scheduler holds
    elk_claim_rd_t claim_offers[$];
    bit claim_wait;
    ar_expect_t claim_entry;
    longint unsigned claims_taken;
    longint unsigned claims_beside_walk;
    longint unsigned claims_over_pick;

    // bursts offered by simple sources, per class
    elk_burst_t pending[NUM_CLASSES][$];
    int offer_class;
    longint unsigned serial;

    // random gathers
    gather_item gathers[$];
    gather_item active;
    bit [NUM_ROB-1:0] rob_busy;
    bit gathers_on;
    int unsigned flush_pct;
    int unsigned cmt_pct;
    int unsigned walk_pct;
    int unsigned ignore_room_pct;

    // register accesses waiting for the bus
    elk_reg_req_t reg_ops[$];

    // accounting
    int burst_state[longint unsigned];  // 0 queued, 1 granted, 2 removed
    longint unsigned granted_beats[NUM_CLASSES];
    longint unsigned granted_count[NUM_CLASSES];
    int grant_log[$];
    bit log_grants;
    longint unsigned enqueued;
    longint unsigned removed;
    longint unsigned granted;
    longint unsigned grant_idle_run;
    longint unsigned hold_grants;
    int unsigned tags_held[NUM_CLASSES];
    int unsigned beats_owed[NUM_CLASSES];
    sample_t prev;
    bit prev_valid;
    bit after_reset;

    function new(virtual qos_if v);
      vif   = v;
      model = new();
      defaults();
    endfunction

    function void defaults();
      latency_min = 100;
      latency_max = 100;
      arready_pct = 100;
      tag_pct = 100;
      drain_delay = 2;
      block_class = -1;
      use_room = 1;
      alternate_ready = 0;
      arready_off = 0;
      hold_on = 0;
      gathers_on = 0;
      flush_pct = 0;
      cmt_pct = 0;
      walk_pct = 0;
      ignore_room_pct = 0;
      log_grants = 0;
    endfunction

    function void clear();
      model.reset();
      tag_pool.delete();
      for (int t = 0; t < NUM_TAGS; t++) tag_pool.push_back(TAG_W'(t));
      mem.delete();
      r_current = -1;
      r_left = 0;
      slot_rets.delete();
      ar_expect.delete();
      claim_offers.delete();
      claim_wait = 0;
      claims_taken = 0;
      claims_beside_walk = 0;
      claims_over_pick = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pending[c].delete();
        granted_beats[c] = 0;
        granted_count[c] = 0;
      end
      offer_class = -1;
      gathers.delete();
      active   = null;
      rob_busy = '0;
      reg_ops.delete();
      burst_state.delete();
      grant_log.delete();
      enqueued = 0;
      removed = 0;
      granted = 0;
      grant_idle_run = 0;
      hold_grants = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        tags_held[c]  = 0;
        beats_owed[c] = 0;
      end
      prev_valid  = 0;
      after_reset = 1;
    endfunction

    // RESET
    task reset_dut(int unsigned cycles);
      vif.rst_n <= 1'b0;
      idle_inputs();
      repeat (cycles) @(posedge vif.clk);
      clear();
      @(negedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    function void idle_inputs();
      vif.bq_valid <= 1'b0;
      vif.bq <= '0;
      vif.walk_valid <= 1'b0;
      vif.walk <= '0;
      vif.cr_valid <= 1'b0;
      vif.cr <= '0;
      vif.cmt_valid <= 1'b0;
      vif.cmt <= '0;
      vif.flush_valid <= 1'b0;
      vif.flush_ctx <= '0;
      vif.tag_avail <= 1'b0;
      vif.tag_free_id <= '0;
      vif.slot_ret_valid <= 1'b0;
      vif.slot_ret_class <= '0;
      vif.beat_ret_valid <= 1'b0;
      vif.beat_ret_class <= '0;
      vif.arready <= 1'b0;
      vif.hold <= 1'b0;
      vif.reg_req <= '0;
    endfunction

    function void write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data);
      elk_reg_req_t r;
      r.valid = 1'b1;
      r.write = 1'b1;
      r.addr  = addr;
      r.wdata = data;
      reg_ops.push_back(r);
    endfunction

    function void read(logic [REG_ADDR_W-1:0] addr);
      elk_reg_req_t r;
      r.valid = 1'b1;
      r.write = 1'b0;
      r.addr  = addr;
      r.wdata = '0;
      reg_ops.push_back(r);
    endfunction

    function elk_burst_t new_burst(int cls, int beats_m1, bit [CTX_W-1:0] ctx, bit [ROB_W-1:0] rob);
      elk_burst_t b;
      serial++;
      b = '0;
      b.ctx = ctx;
      b.rob = rob;
      b.cls = CLASS_W'(cls);
      b.addr = ADDR_W'(serial << 8);
      b.beats_m1 = BEAT_W'(beats_m1);
      b.preg = PREG_W'($urandom_range(0, NUM_PREGS - 1));
      b.group = GRP_W'($urandom_range(0, 3));
      return b;
    endfunction

    function sample_t capture();
      sample_t s;
      s.bq_fire = vif.bq_valid && vif.bq_ready;
      s.bq = vif.bq;
      s.walk_valid = vif.walk_valid;
      s.walk_ready = vif.walk_ready;
      s.walk_fire = vif.walk_valid && vif.walk_ready;
      s.walk = vif.walk;
      s.cr_fire = vif.cr_valid && vif.cr_ready;
      s.cr = vif.cr;
      s.cr_ready = vif.cr_ready;
      s.claim_wait = claim_wait;
      s.cmt_valid = vif.cmt_valid;
      s.cmt = vif.cmt;
      s.flush_valid = vif.flush_valid;
      s.flush_ctx = vif.flush_ctx;
      s.tag_avail = vif.tag_avail;
      s.tag_free_id = vif.tag_free_id;
      s.grant_valid = vif.grant_valid;
      s.grant = vif.grant;
      s.slot_ret_valid = vif.slot_ret_valid;
      s.slot_ret_class = vif.slot_ret_class;
      s.beat_ret_valid = vif.beat_ret_valid;
      s.beat_ret_class = vif.beat_ret_class;
      s.arvalid = vif.arvalid;
      s.arready = vif.arready;
      s.arid = vif.arid;
      s.araddr = vif.araddr;
      s.arlen = vif.arlen;
      s.arqos = vif.arqos;
      s.reg_req = vif.reg_req;
      s.reg_rdata = vif.reg_rdata;
      s.hold = vif.hold;
      s.class_free = vif.class_free;
      s.idle = vif.idle;
      s.ar_count = ar_expect.size();
      s.first = after_reset;
      return s;
    endfunction

    // CLOCK EDGE: CHECK AND UPDATE
    function void on_edge();
      sample_t s = capture();
      bit any_room_mismatch;
      bit all_empty;

      // Nothing is accepted in the first cycle out of reset.
      if (after_reset) begin
        if (s.bq_fire || s.walk_ready || s.grant_valid || s.class_free != '0) begin
          fail("transfer accepted in the first cycle after reset");
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          s.class_free[c] = CLASS_FREE_W'(QUEUE_DEPTH - model.count(c));
        end
        s.walk_ready = (s.ar_count < AR_DEPTH);
        s.cr_ready   = 1'b1;
        after_reset  = 0;
      end

      // outputs that follow the model's state
      any_room_mismatch = 0;
      all_empty = 1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (s.class_free[c] !== CLASS_FREE_W'(QUEUE_DEPTH - model.count(c))) any_room_mismatch = 1;
        if (model.count(c) != 0) all_empty = 0;
      end
      if (any_room_mismatch) fail("class_free differs from the queue occupancy");
      if (s.idle !== (all_empty && s.ar_count == 0 && !model.pick_pending() && !s.claim_wait)) begin
        fail("idle_o wrong");
      end
      if (s.cr_ready !== !s.claim_wait) fail("cr_ready differs from the claim register");
      if (s.walk_ready !== (s.ar_count < AR_DEPTH)) fail("walk_ready differs from AR room");
      if (s.arvalid !== (s.ar_count != 0)) fail("arvalid differs from the AR buffer");
      if (s.bq_fire && model.count(s.bq.cls) >= QUEUE_DEPTH) fail("enqueue into a full queue");

      // AR channel
      if (prev_valid && prev.arvalid && !prev.arready &&
          (!s.arvalid || s.arid !== prev.arid || s.araddr !== prev.araddr ||
           s.arlen !== prev.arlen || s.arqos !== prev.arqos)) begin
        fail("AR changed while stalled");
      end
      if (s.arvalid && s.arready) begin
        if (ar_expect.size() == 0) begin
          fail("AR with nothing granted");
        end else begin
          ar_expect_t e = ar_expect.pop_front();
          if (s.arid !== e.id || s.araddr !== e.addr || s.arlen !== e.len || s.arqos !== e.qos) begin
            fail($sformatf(
                 "AR id %0d addr %h len %0d qos %h, expected id %0d addr %h len %0d qos %h",
                 s.arid,
                 s.araddr,
                 s.arlen,
                 s.arqos,
                 e.id,
                 e.addr,
                 e.len,
                 e.qos
                 ));
          end
          accept_ar(s);
        end
      end

      // grant bookkeeping before the model pops the burst
      if (s.grant_valid) begin
        ar_expect_t e;
        longint unsigned key = s.grant.burst.addr;
        if (!s.tag_avail || s.grant.tag !== s.tag_free_id) fail("granted tag was not offered");
        if (tag_pool.size() == 0 || tag_pool[0] !== s.grant.tag) fail("granted tag not free");
        else void'(tag_pool.pop_front());
        tag_class[s.grant.tag] = s.grant.burst.cls;
        if (!burst_state.exists(key) || burst_state[key] != 0) begin
          fail($sformatf("burst %h granted but not queued", key));
        end else begin
          burst_state[key] = 1;
        end
        if (tags_held[s.grant.burst.cls] + 1 > model.quota[s.grant.burst.cls]) begin
          fail($sformatf(
               "class %0d granted past its quota of %0d",
               s.grant.burst.cls,
               model.quota[s.grant.burst.cls]
               ));
        end
        if (beats_owed[s.grant.burst.cls] + s.grant.burst.beats_m1 + 1 >
            model.credit[s.grant.burst.cls]) begin
          fail($sformatf(
               "class %0d granted past its credit of %0d beats",
               s.grant.burst.cls,
               model.credit[s.grant.burst.cls]
               ));
        end
        tags_held[s.grant.burst.cls]++;
        beats_owed[s.grant.burst.cls] += s.grant.burst.beats_m1 + 1;
        if (s.hold) hold_grants++;
        granted++;
        granted_beats[s.grant.burst.cls] += s.grant.burst.beats_m1 + 1;
        granted_count[s.grant.burst.cls]++;
        if (log_grants) grant_log.push_back(s.grant.burst.cls);
        e.id   = AXI_ID_W'(s.grant.tag);
        e.addr = s.grant.burst.addr;
        e.len  = 8'(s.grant.burst.beats_m1);
        e.qos  = {1'b0, s.grant.burst.cls};
        ar_expect.push_back(e);
      end
      if (s.walk_fire) begin
        ar_expect_t e;
        if (s.grant_valid) fail("walk and grant in one cycle");
        e.id   = AXI_ID_W'(WALK_ID_BASE + s.walk.walk);
        e.addr = s.walk.addr;
        e.len  = 8'(WALK_BEATS - 1);
        e.qos  = 4'hf;
        ar_expect.push_back(e);
      end

      // Walks go to AR ahead of a waiting claim read, and the claim read ahead of a grant.
      if (s.claim_wait && s.walk_valid && s.ar_count < AR_DEPTH) claims_beside_walk++;
      if (s.claim_wait && !s.walk_valid && s.ar_count < AR_DEPTH) begin
        if (s.grant_valid) fail("claim read and grant in one cycle");
        if (model.pick_pending()) claims_over_pick++;
        ar_expect.push_back(claim_entry);
        claims_taken++;
        claim_wait = 0;
      end
      if (s.cr_fire) begin
        claim_entry.id   = AXI_ID_W'(CLAIM_ID_BASE) + AXI_ID_W'(s.cr.slot);
        claim_entry.addr = s.cr.addr;
        claim_entry.len  = 8'(WALK_BEATS - 1);
        claim_entry.qos  = 4'hf;
        claim_wait = 1;
      end
      if (s.slot_ret_valid && tags_held[s.slot_ret_class] != 0) tags_held[s.slot_ret_class]--;
      if (s.beat_ret_valid && beats_owed[s.beat_ret_class] != 0) beats_owed[s.beat_ret_class]--;

      // removals seen by the model
      account_removals(s);
      model.step(s);
      while (model.msgs.size() != 0) fail(model.msgs.pop_front());
      if (s.bq_fire) begin
        longint unsigned key = s.bq.addr;
        enqueued++;
        if (s.flush_valid && s.bq.ctx == s.flush_ctx && !model.cmt_hits(
                s, s.bq
            ) && !s.bq.committed) begin
          burst_state[key] = 2;
          removed++;
        end else begin
          burst_state[key] = 0;
        end
        if (offer_class >= 0) begin
          void'(pending[offer_class].pop_front());
          offer_class = -1;
        end
        if (active != null && s.bq.ctx == active.ctx && s.bq.rob == active.rob) begin
          active.sent++;
          if (active.sent == active.bursts) begin
            active.complete = 1;
            active = null;
          end
        end
      end
      if (s.grant_valid) begin
        if (!model.mode) grant_idle_run = 0;
      end
      on_edge_gathers(s);
      prev = s;
      prev_valid = 1;
    endfunction

    function void account_removals(sample_t s);
      if (!s.flush_valid) return;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < model.queue[c].size(); i++) begin
          if (model.queue[c][i].live && model.killed_now(
                  s, model.queue[c][i]
              ) && !(s.grant_valid && i == 0 && s.grant.burst.cls == c)) begin
            longint unsigned key = model.queue[c][i].burst.addr;
            if (model.queue[c][i].committed) fail("removal of a committed burst");
            burst_state[key] = 2;
            removed++;
          end
        end
      end
    endfunction

    function void accept_ar(sample_t s);
      mem_burst_t m;
      m.id = s.arid;
      m.walk = (s.arid >= AXI_ID_W'(WALK_ID_BASE));
      m.beats = s.arlen + 1;
      m.cls = m.walk ? 0 : tag_class[s.arid];
      m.ready = cycle + $urandom_range(latency_min, latency_max);
      if (!m.walk && block_class == int'(m.cls) && cycle >= block_from && cycle < block_until) begin
        m.ready = block_until + latency_min;
      end
      mem.push_back(m);
    endfunction

    // gathers: commits, flushes and the end of a squashed gather
    function void on_edge_gathers(sample_t s);
      if (s.cmt_valid && (s.cmt.op == OP_GATHER || s.cmt.op == OP_LOAD)) begin
        foreach (gathers[i]) begin
          if (gathers[i].ctx == s.cmt.ctx && gathers[i].rob == s.cmt.rob) begin
            gathers[i].committed = 1;
          end
        end
      end
      if (s.flush_valid) begin
        for (int i = gathers.size() - 1; i >= 0; i--) begin
          if (gathers[i].ctx == s.flush_ctx && !gathers[i].committed) begin
            if (active == gathers[i]) active = null;
            rob_busy[gathers[i].rob] = 0;
            gathers.delete(i);
          end
        end
      end
      for (int i = gathers.size() - 1; i >= 0; i--) begin
        if (gathers[i].committed) begin
          rob_busy[gathers[i].rob] = 0;
          gathers.delete(i);
        end
      end
    endfunction

    // CLOCK LOW: DRIVE THE NEXT CYCLE
    function void drive();
      drive_regs();
      drive_bq();
      drive_tags();
      drive_memory();
      drive_gather_control();
      drive_walk();
      drive_claim();
      vif.hold <= hold_on;
      if (arready_off) vif.arready <= 1'b0;
      else if (alternate_ready) vif.arready <= (cycle % 2 == 0);
      else vif.arready <= ($urandom_range(0, 99) < arready_pct);
    endfunction

    function void drive_regs();
      if (reg_ops.size() != 0) vif.reg_req <= reg_ops.pop_front();
      else vif.reg_req <= '0;
    endfunction

    function void drive_bq();
      // an offer stays until taken, unless its context was just flushed
      if (vif.bq_valid && !(prev_valid && prev.bq_fire)) begin
        if (!(gathers_on && prev_valid && prev.flush_valid && vif.bq.ctx == prev.flush_ctx)) begin
          return;
        end
      end
      vif.bq_valid <= 1'b0;
      offer_class = -1;
      if (gathers_on || active != null) begin
        if (active == null) start_gather();
        if (active != null) begin
          vif.bq_valid <= 1'b1;
          vif.bq <= new_burst(active.cls, active.beats_m1[active.sent], active.ctx, active.rob);
        end
        return;
      end
      begin
        int start = $urandom_range(0, NUM_CLASSES - 1);
        int best = -1;
        int best_count = QUEUE_DEPTH;
        for (int k = 0; k < NUM_CLASSES; k++) begin
          int c = (start + k) % NUM_CLASSES;
          if (pending[c].size() == 0) continue;
          if (use_room ? vif.class_free[c] < ROOM : model.count(c) >= QUEUE_DEPTH) continue;
          if (model.count(c) < best_count) begin
            best = c;
            best_count = model.count(c);
          end
        end
        if (best >= 0) begin
          offer_class = best;
          vif.bq_valid <= 1'b1;
          vif.bq <= pending[best][0];
        end
      end
    endfunction

    function void start_gather();
      gather_item g = new();
      int rob = -1;
      int first = $urandom_range(0, NUM_ROB - 1);
      for (int k = 0; k < NUM_ROB; k++) begin
        if (!rob_busy[(first+k)%NUM_ROB]) begin
          rob = (first + k) % NUM_ROB;
          break;
        end
      end
      if (rob < 0) return;
      if (!g.randomize()) begin
        fail("gather randomization failed");
        return;
      end
      if (vif.class_free[g.cls] < ROOM && $urandom_range(0, 99) >= ignore_room_pct) return;
      g.rob = ROB_W'(rob);
      rob_busy[rob] = 1;
      gathers.push_back(g);
      active = g;
    endfunction

    function void drive_tags();
      bit offer = tag_pool.size() != 0 && ($urandom_range(0, 99) < tag_pct);
      vif.tag_avail   <= offer;
      vif.tag_free_id <= tag_pool.size() != 0 ? tag_pool[0] : TAG_W'($urandom);
      // slot returns give the tag back to the pool
      if (slot_rets.size() != 0 && slot_rets[0].when <= cycle) begin
        slot_ret_t r = slot_rets.pop_front();
        vif.slot_ret_valid <= 1'b1;
        vif.slot_ret_class <= CLASS_W'(r.cls);
        tag_pool.push_back(r.tag);
      end else begin
        vif.slot_ret_valid <= 1'b0;
      end
    endfunction

    // One R beat a cycle. A burst runs to its last beat once started; the oldest ready burst
    // goes first.
    function void drive_memory();
      vif.beat_ret_valid <= 1'b0;
      if (r_current < 0) begin
        foreach (mem[i]) begin
          if (mem[i].ready <= cycle) begin
            r_current = i;
            r_left = mem[i].beats;
            break;
          end
        end
      end
      if (r_current >= 0) begin
        mem_burst_t m = mem[r_current];
        if (!m.walk) begin
          vif.beat_ret_valid <= 1'b1;
          vif.beat_ret_class <= CLASS_W'(m.cls);
        end
        r_left--;
        if (r_left == 0) begin
          slot_ret_t r;
          if (!m.walk) begin
            r.when = cycle + drain_delay;
            r.cls  = m.cls;
            r.tag  = TAG_W'(m.id);
            slot_rets.push_back(r);
          end
          mem.delete(r_current);
          r_current = -1;
        end
      end
    endfunction

    function void drive_gather_control();
      vif.cmt_valid   <= 1'b0;
      vif.flush_valid <= 1'b0;
      if (!gathers_on && gathers.size() == 0) return;
      if ($urandom_range(0, 999) < cmt_pct) begin
        bit [CTX_W-1:0] ctx = CTX_W'($urandom_range(0, NUM_CTX - 1));
        foreach (gathers[i]) begin
          if (gathers[i].ctx == ctx && !gathers[i].committed) begin
            if (gathers[i].complete) begin
              elk_cmt_t c = '0;
              c.ctx = ctx;
              c.rob = gathers[i].rob;
              c.op  = ($urandom_range(0, 1) != 0) ? OP_GATHER : OP_LOAD;
              vif.cmt_valid <= 1'b1;
              vif.cmt <= c;
            end
            break;
          end
        end
      end
      if ($urandom_range(0, 999) < flush_pct) begin
        vif.flush_valid <= 1'b1;
        vif.flush_ctx   <= CTX_W'($urandom_range(0, NUM_CTX - 1));
      end
    endfunction

    function void drive_walk();
      if (vif.walk_valid && !(prev_valid && prev.walk_fire)) return;
      vif.walk_valid <= 1'b0;
      if ($urandom_range(0, 999) < walk_pct) begin
        elk_walk_req_t w;
        w.walk = WALK_W'($urandom_range(0, NUM_WALKS - 1));
        w.addr = WALK_ADDR_MARK | ADDR_W'({$urandom, 6'b0});
        vif.walk_valid <= 1'b1;
        vif.walk <= w;
      end
    endfunction

    function void drive_claim();
      if (vif.cr_valid && !(prev_valid && prev.cr_fire)) return;
      vif.cr_valid <= 1'b0;
      if (claim_offers.size() != 0) begin
        vif.cr_valid <= 1'b1;
        vif.cr <= claim_offers.pop_front();
      end
    endfunction

    task run_cycles(longint unsigned n);
      repeat (n) begin
        @(posedge vif.clk);
        if (vif.rst_n) on_edge();
        @(negedge vif.clk);
        if (vif.rst_n) drive();
      end
    endtask

    function bit drained();
      if (mem.size() != 0 || slot_rets.size() != 0 || ar_expect.size() != 0) return 0;
      if (vif.bq_valid || vif.walk_valid || active != null) return 0;
      if (vif.cr_valid || claim_wait || claim_offers.size() != 0) return 0;
      for (int c = 0; c < NUM_CLASSES; c++) if (model.count(c) != 0) return 0;
      return tag_pool.size() == NUM_TAGS;
    endfunction

    function void check_accounting(string name);
      longint unsigned open = 0;
      foreach (burst_state[k]) if (burst_state[k] == 0) open++;
      if (open != 0) fail($sformatf("%s: %0d bursts neither granted nor removed", name, open));
      if (granted + removed != enqueued) begin
        fail($sformatf(
             "%s: %0d enqueued, %0d granted, %0d removed", name, enqueued, granted, removed));
      end
    endfunction
  endclass

  qos_env env;

  // TEST 1: SINGLE-SWITCH CASE OF THE MINIMUM-BANDWIDTH SCHEDULER
  // Weights are the reserved fractions times 128, which keeps their ratios exact: 0.5 is 64.
  // Offered loads are halved to fractions of one beat a cycle.
  task automatic test_single_switch();
    int unsigned weight[NUM_CLASSES] = '{16, 24, 40, 40, 32, 40, 64, 1};
    real reserved[NUM_CLASSES] = '{0.125, 0.1875, 0.3125, 0.3125, 0.25, 0.3125, 0.5, 0.0};
    real offered[NUM_CLASSES] = '{0.15, 0.15, 0.25, 0.15625, 0.15, 0.15625, 0.1, 0.0};
    real expected[NUM_CLASSES] = '{0.0875, 0.13125, 0.21875, 0.15625, 0.15, 0.15625, 0.1, 0.0};
    real credit_acc[NUM_CLASSES];
    longint unsigned base_beats[NUM_CLASSES];
    longint unsigned warmup = 4000;
    longint unsigned window = 60000;
    real measured;
    real total = 0.0;
    int before_errors = errors;

    // The latency leaves the read tags enough to keep R busy in either build.
    env.defaults();
    env.latency_min = (NUM_TAGS >= 64) ? 100 : 40;
    env.latency_max = env.latency_min;
    env.reset_dut(4);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.write(QOS_WEIGHT + REG_ADDR_W'(4 * c), weight[c]);
      credit_acc[c] = 0.0;
    end
    for (longint unsigned t = 0; t < warmup + window; t++) begin
      if (t == warmup) begin
        for (int c = 0; c < NUM_CLASSES; c++) base_beats[c] = env.granted_beats[c];
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        credit_acc[c] += offered[c];
        if (credit_acc[c] >= real'(BURST_BEATS)) begin
          credit_acc[c] -= real'(BURST_BEATS);
          if (env.pending[c].size() < 64) begin
            env.pending[c].push_back(env.new_burst(c, BURST_BEATS - 1, '0, '0));
          end
        end
      end
      env.run_cycles(1);
    end
    $display("test 1: single-switch case, weights = reserved x 128, %0d-cycle window, latency %0d",
             window, env.latency_min);
    $display("  class  weight  reserved  offered  expected  measured");
    for (int c = NUM_CLASSES - 2; c >= 0; c--) begin
      measured = real'(env.granted_beats[c] - base_beats[c]) / real'(window);
      total += measured;
      $display("  %5d  %6d  %8.4f  %7.4f  %8.4f  %8.4f", c, weight[c], reserved[c] / 2.0,
               offered[c], expected[c], measured);
      if (measured < expected[c] - 0.02 || measured > expected[c] + 0.02) begin
        fail($sformatf("class %0d share %.4f, expected %.4f within 0.02", c, measured, expected[c]
             ));
      end
    end
    $display("  total  %.4f beats a cycle", total);
    $display("test 1 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 1B: BYTE METERING
  // Two classes of equal weight, one sending single beats and one whole registers, share the
  // port equally in beats.
  task automatic test_byte_metering();
    longint unsigned base[2];
    longint unsigned window = 20000;
    real share[2];
    int before_errors = errors;

    env.defaults();
    env.latency_min = 40;
    env.latency_max = 40;
    env.reset_dut(3);
    for (longint unsigned t = 0; t < 2000 + window; t++) begin
      if (t == 2000) begin
        base[0] = env.granted_beats[0];
        base[1] = env.granted_beats[1];
      end
      if (env.pending[0].size() < 32) env.pending[0].push_back(env.new_burst(0, 0, '0, '0));
      if (env.pending[1].size() < 32) env.pending[1].push_back(env.new_burst(1, 3, '0, '0));
      env.run_cycles(1);
    end
    for (int c = 0; c < 2; c++) share[c] = real'(env.granted_beats[c] - base[c]) / real'(window);
    $display("test 1b: byte metering, 1-beat class %.4f, 4-beat class %.4f beats a cycle",
             share[0], share[1]);
    if (share[0] - share[1] > 0.02 || share[1] - share[0] > 0.02) begin
      fail("classes of equal weight got unequal beats");
    end
    $display("test 1b %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 2: MEMORYLESSNESS
  // Class B runs out of slot credit while its reads are held by the memory for 5,000 cycles.
  // Single-beat bursts and an AR channel ready every other cycle make the scheduler the only
  // limit, so B would take every grant on its return if it had saved up service.
  task automatic test_memoryless();
    localparam int A = 2;
    localparam int B = 5;
    longint unsigned start;
    longint unsigned block_from;
    longint unsigned block_until;
    longint unsigned b_grants_at_block = 0;
    longint unsigned a_beats_at_block = 0;
    int first_b = -1;
    int b_after = 0;
    int before_errors = errors;

    env.defaults();
    env.latency_min = (NUM_TAGS >= 64) ? 20 : 6;
    env.latency_max = env.latency_min;
    env.alternate_ready = 1;
    env.reset_dut(5);
    start = cycle;
    block_from = start + 2000;
    block_until = start + 7000;
    env.block_class = B;
    env.block_from = block_from;
    env.block_until = block_until;
    // Weight 255 keeps the tag distance built up over the block far below the wrap, so a
    // scheduler without the restamp would visibly favour B afterwards.
    env.write(QOS_WEIGHT + REG_ADDR_W'(4 * A), 255);
    env.write(QOS_WEIGHT + REG_ADDR_W'(4 * B), 255);
    env.write(QOS_QUOTA + REG_ADDR_W'(4 * B), NUM_TAGS / 2);
    env.log_grants = 0;
    while (cycle < block_until + 3000) begin
      if (env.pending[A].size() < 32) env.pending[A].push_back(env.new_burst(A, 0, '0, '0));
      if (env.pending[B].size() < 32) env.pending[B].push_back(env.new_burst(B, 0, '0, '0));
      if (cycle == block_from + 400) begin
        b_grants_at_block = env.granted_count[B];
        a_beats_at_block  = env.granted_beats[A];
      end
      if (cycle == block_until) begin
        if (env.granted_count[B] != b_grants_at_block) begin
          fail("class blocked on slot credit was granted");
        end
        if (env.granted_beats[A] - a_beats_at_block < (block_until - block_from - 400) * 45 / 100)
        begin
          fail("the other class did not take the port while one was blocked");
        end
        env.grant_log.delete();
        env.log_grants = 1;
      end
      env.run_cycles(1);
    end
    foreach (env.grant_log[i]) begin
      if (first_b < 0 && env.grant_log[i] == B) first_b = i;
      if (first_b >= 0 && i < first_b + 40 && env.grant_log[i] == B) b_after++;
    end
    $display(
        "test 2: blocked for %0d cycles, then %0d of the next 40 grants to the returning class",
        block_until - block_from, b_after);
    if (first_b < 0 || b_after > 21 || b_after < 16) begin
      fail($sformatf("returning class got %0d of 40 grants, expected 16 to 21", b_after));
    end
    $display("test 2 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 3A: RANDOM TRAFFIC WITH BACKPRESSURE, CREDIT CHANGES, FLUSHES AND MODE CHANGES
  task automatic test_random(int unsigned cycles);
    int before_errors = errors;
    longint unsigned waited = 0;

    env.defaults();
    env.latency_min = 20;
    env.latency_max = 300;
    env.arready_pct = 60;
    env.tag_pct = 85;
    env.gathers_on = 1;
    env.flush_pct = 8;
    env.cmt_pct = 300;
    env.walk_pct = 10;
    env.ignore_room_pct = 10;
    env.reset_dut(2);
    for (int l = 0; l < 2; l++) begin
      for (int e = 0; e < 8; e++) begin
        env.write((l != 0 ? QOS_HIGH_TBL : QOS_LOW_TBL) + REG_ADDR_W'(4 * e), {
                  16'h0, 8'($urandom_range(0, 12)), 5'h0, 3'(e)});
      end
    end
    for (longint unsigned t = 0; t < cycles; t++) begin
      if (t % 997 == 0) begin
        int c = $urandom_range(0, NUM_CLASSES - 1);
        env.write(QOS_WEIGHT + REG_ADDR_W'(4 * c), $urandom_range(0, 255));
        env.read(QOS_WEIGHT + REG_ADDR_W'(4 * c));
      end
      if (t % 1499 == 0) begin
        int c = $urandom_range(0, NUM_CLASSES - 1);
        env.write(QOS_QUOTA + REG_ADDR_W'(4 * c), $urandom_range(1, NUM_TAGS));
        env.write(QOS_CREDIT + REG_ADDR_W'(4 * c), $urandom_range(4, NUM_TAGS * BURST_BEATS));
        env.read(QOS_CREDIT + REG_ADDR_W'(4 * c));
      end
      if (t % 3001 == 1500) begin
        env.write(QOS_MODE, (t / 3001) % 2 == 0);
        env.write(QOS_HP_LIMIT, $urandom_range(0, 3) == 0 ? 255 : $urandom_range(0, 2));
        env.read(QOS_MODE);
        env.read(QOS_HIGH_TBL + REG_ADDR_W'(4 * $urandom_range(0, 63)));
      end
      env.run_cycles(1);
    end

    // drain with every class served again
    env.gathers_on = 0;
    env.walk_pct = 0;
    env.flush_pct = 0;
    env.cmt_pct = 1000;
    env.write(QOS_MODE, 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.write(QOS_QUOTA + REG_ADDR_W'(4 * c), NUM_TAGS);
      env.write(QOS_CREDIT + REG_ADDR_W'(4 * c), NUM_TAGS * BURST_BEATS);
    end
    while (!env.drained() && waited < 20000) begin
      env.run_cycles(1);
      waited++;
    end
    env.run_cycles(4);
    if (!env.drained()) fail("random test did not drain");
    if (!qif.idle) fail("idle_o low after the drain");
    env.check_accounting("random");
    $display("test 3a: %0d bursts enqueued, %0d granted, %0d removed by flushes", env.enqueued,
             env.granted, env.removed);
    $display("test 3a %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 3B: TWO-LEVEL TABLE ORDER
  task automatic test_table_order(int unsigned configs);
    int before_errors = errors;
    int mismatches = 0;

    env.defaults();
    env.latency_min = 10;
    env.latency_max = 10;
    env.alternate_ready = 1;
    env.use_room = 0;
    env.reset_dut(3);
    // Quotas and credits above what the tags allow keep every class eligible.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.write(QOS_QUOTA + REG_ADDR_W'(4 * c), 255);
      env.write(QOS_CREDIT + REG_ADDR_W'(4 * c), 16'hffff);
    end
    for (int k = 0; k < configs; k++) begin
      table_order_model order;
      int entries_high = $urandom_range(1, 5);
      int entries_low = $urandom_range(1, 5);
      int checked = 64;

      // hold grants while the tables are loaded and every queue fills
      env.tag_pct = 0;
      env.write(QOS_MODE, 0);
      for (int e = 0; e < 8; e++) begin
        env.write(QOS_HIGH_TBL + REG_ADDR_W'(4 * e), (e < entries_high) ? {16'h0, 8'($urandom_range(
                  0, 3) == 0 ? 0 : $urandom_range(1, 10)), 5'h0, 3'($urandom_range(0, 3))} : 32'h0);
        env.write(QOS_LOW_TBL + REG_ADDR_W'(4 * e), (e < entries_low) ? {16'h0, 8'($urandom_range(
                  1, 10)), 5'h0, 3'($urandom_range(4, 7))} : 32'h0);
      end
      env.write(QOS_HP_LIMIT, $urandom_range(0, 2) == 0 ? 255 : $urandom_range(0, 1));
      for (int t = 0; t < 200; t++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (env.pending[c].size() < 4) env.pending[c].push_back(env.new_burst(c, 3, '0, '0));
        end
        env.run_cycles(1);
      end
      env.write(QOS_MODE, 1);
      env.run_cycles(4);
      order = new(env.model);
      env.grant_log.delete();
      env.log_grants = 1;
      env.tag_pct = 100;
      while (env.grant_log.size() < checked) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (env.pending[c].size() < 4) env.pending[c].push_back(env.new_burst(c, 3, '0, '0));
        end
        env.run_cycles(1);
      end
      env.log_grants = 0;
      if ($test$plusargs("trace")) begin
        string line = "";
        for (int e = 0; e < 8; e++) begin
          line = {
            line,
            $sformatf(
                " H%0d:c%0d/w%0d L%0d:c%0d/w%0d",
                e,
                order.cls[1][e],
                order.wgt[1][e],
                e,
                order.cls[0][e],
                order.wgt[0][e]
            )
          };
        end
        $display("config %0d limit %0d:%s", k, order.limit, line);
        line = "";
        foreach (env.grant_log[i]) line = {line, $sformatf("%0d", env.grant_log[i])};
        $display("  dut   %s", line);
      end
      for (int i = 0; i < checked; i++) begin
        int expect_class = order.next(BURST_BYTES);
        if (env.grant_log[i] != expect_class && mismatches++ < 5) begin
          fail($sformatf(
               "table config %0d grant %0d: class %0d, expected %0d",
               k,
               i,
               env.grant_log[i],
               expect_class
               ));
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (env.model.count(c) == 0) fail("a class ran empty during the table order check");
      end
    end
    $display("test 3b: %0d table configurations, 64 grants each", configs);
    $display("test 3b %s", (errors == before_errors) ? "passed" : "failed");
  endtask


  // TEST 5: QUOTA OF ONE TAG AND CREDIT OF ONE BURST
  // Short memory latency and random tag offers keep picks close behind grants of the same class,
  // and the testbench's own counters catch a second grant past the limit.
  task automatic test_tight_limits();
    int before_errors = errors;

    env.defaults();
    env.latency_min = 2;
    env.latency_max = 12;
    env.drain_delay = 0;
    env.tag_pct = 70;
    env.arready_pct = 80;
    env.walk_pct = 20;
    env.reset_dut(3);
    for (int c = 0; c < 4; c++) begin
      env.write(QOS_QUOTA + REG_ADDR_W'(4 * c), 1);
      env.write(QOS_CREDIT + REG_ADDR_W'(4 * c),
                (c < 2) ? 16'(NUM_TAGS * BURST_BEATS) : 16'(BURST_BEATS));
    end
    env.write(QOS_QUOTA + REG_ADDR_W'(4 * 4), NUM_TAGS);
    env.write(QOS_CREDIT + REG_ADDR_W'(4 * 4), BURST_BEATS);
    for (int t = 0; t < 6000; t++) begin
      for (int c = 0; c < 5; c++) begin
        if (env.pending[c].size() < 8) begin
          env.pending[c].push_back(env.new_burst(
                                   c, $urandom_range(0, 1) ? BURST_BEATS - 1 : 0, '0, '0));
        end
      end
      env.run_cycles(1);
    end
    for (int c = 0; c < 5; c++) begin
      if (env.granted_count[c] < 100) begin
        fail($sformatf("class %0d with a tight limit got only %0d grants", c, env.granted_count[c]
             ));
      end
    end
    $display("test 5: quota 1 or credit of one burst, grants %0d %0d %0d %0d %0d",
             env.granted_count[0], env.granted_count[1], env.granted_count[2],
             env.granted_count[3], env.granted_count[4]);
    $display("test 5 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 6: WEIGHT 0
  // Classes 1 and 6 have weight 0 and class 3 weight 4. While class 3 is eligible the others get
  // nothing. Once class 3 is held to one burst in flight they take the gaps, equally in beats.
  task automatic test_zero_weight();
    localparam int Weighted = 3;
    longint unsigned base[NUM_CLASSES];
    longint unsigned window = 8000;
    real share_low[2];
    int before_errors = errors;

    env.defaults();
    env.latency_min = (NUM_TAGS >= 64) ? 40 : 10;
    env.latency_max = env.latency_min;
    env.reset_dut(3);
    env.write(QOS_WEIGHT + REG_ADDR_W'(4 * 1), 0);
    env.write(QOS_WEIGHT + REG_ADDR_W'(4 * 6), 0);
    env.write(QOS_WEIGHT + REG_ADDR_W'(4 * Weighted), 4);
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) env.write(QOS_CREDIT + REG_ADDR_W'(4 * Weighted), BURST_BEATS);
      for (longint unsigned t = 0; t < 1000 + window; t++) begin
        if (t == 1000) for (int c = 0; c < NUM_CLASSES; c++) base[c] = env.granted_beats[c];
        foreach (base[c]) begin
          if ((c == 1 || c == 6 || c == Weighted) && env.pending[c].size() < 16) begin
            env.pending[c].push_back(env.new_burst(c, BURST_BEATS - 1, '0, '0));
          end
        end
        env.run_cycles(1);
      end
      if (phase == 0) begin
        if (env.granted_beats[1] != base[1] || env.granted_beats[6] != base[6]) begin
          fail("a class of weight 0 was granted while a weighted class was eligible");
        end
        if (env.granted_beats[Weighted] - base[Weighted] < window * 9 / 10) begin
          fail("the weighted class did not take the port");
        end
      end else begin
        share_low[0] = real'(env.granted_beats[1] - base[1]) / real'(window);
        share_low[1] = real'(env.granted_beats[6] - base[6]) / real'(window);
        if (share_low[0] < 0.05 || share_low[0] - share_low[1] > 0.02 ||
            share_low[1] - share_low[0] > 0.02) begin
          fail($sformatf(
               "weight-0 classes got %.4f and %.4f beats a cycle", share_low[0], share_low[1]));
        end
      end
    end
    $display(
        "test 6: weight 0, classes 1 and 6 at %.4f and %.4f beats a cycle beside a limited class",
        share_low[0], share_low[1]);
    $display("test 6 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 7: HIGH-PRIORITY LIMIT 0
  // The high table lists class 2 and the low table class 5. With a limit of 0 class 2 is served
  // only while class 5 has nothing eligible.
  task automatic test_hp_limit_zero();
    longint unsigned base2;
    int before_errors = errors;

    env.defaults();
    env.latency_min = 20;
    env.latency_max = 20;
    env.reset_dut(3);
    env.write(QOS_HIGH_TBL, {16'h0, 8'd8, 5'h0, 3'd2});
    env.write(QOS_LOW_TBL, {16'h0, 8'd8, 5'h0, 3'd5});
    env.write(QOS_HP_LIMIT, 0);
    env.write(QOS_MODE, 1);
    for (int t = 0; t < 3000; t++) begin
      if (env.pending[2].size() < 8)
        env.pending[2].push_back(env.new_burst(2, BURST_BEATS - 1, '0, '0));
      if (t < 2000 && env.pending[5].size() < 8) begin
        env.pending[5].push_back(env.new_burst(5, BURST_BEATS - 1, '0, '0));
      end
      if (t == 100) base2 = env.granted_count[2];
      if (t == 1900 && env.granted_count[2] != base2) begin
        fail($sformatf(
             "high table granted %0d times at limit 0 beside an eligible low class",
             env.granted_count[2] - base2
             ));
      end
      env.run_cycles(1);
    end
    if (env.granted_count[2] - base2 < 100)
      fail("high table not served once the low table was idle");
    $display("test 7: limit 0, %0d low grants, %0d high grants after the low class stopped",
             env.granted_count[5], env.granted_count[2] - base2);
    $display("test 7 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 8: ARREADY LOW WITH THE AR BUFFER FULL, THEN HOLD
  task automatic test_ar_full_and_hold();
    longint unsigned grants_before;
    int before_errors = errors;

    env.defaults();
    env.latency_min = 20;
    env.latency_max = 20;
    env.walk_pct = 30;
    env.reset_dut(3);
    for (int t = 0; t < 2400; t++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (env.pending[c].size() < 4) env.pending[c].push_back(env.new_burst(c, 3, '0, '0));
      end
      if (t == 200) env.arready_off = 1;
      if (t == 260) begin
        grants_before = env.granted;
        if (!qif.arvalid || env.ar_expect.size() != AR_DEPTH || qif.walk_ready) begin
          fail("AR buffer not full, or a walk taken, after 60 cycles of ARREADY low");
        end
      end
      if (t == 400) begin
        if (env.granted != grants_before) fail("grant with the AR buffer full");
        env.arready_off = 0;
      end
      if (t == 1000) env.hold_on = 1;
      if (t == 1003) grants_before = env.granted;
      if (t == 1500) begin
        if (env.granted != grants_before || env.hold_grants != 0) fail("grant while held");
        env.hold_on = 0;
      end
      if (t >= 1700 && t < 2200) env.hold_on = ($urandom_range(0, 3) == 0);
      if (t == 2200) env.hold_on = 0;
      env.run_cycles(1);
    end
    if (env.granted - grants_before < 200) fail("grants did not resume after the hold");
    if (env.hold_grants != 0) fail("grant while held");
    $display("test 8: ARREADY low with the AR buffer full, and hold, %0d grants in all",
             env.granted);
    $display("test 8 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // TEST 9: CLAIM READS BESIDE WALKS AND GRANTS
  // Claim reads come every few cycles on four slots while walks and bursts of five classes
  // compete for AR. A walk offered with a claim read waiting goes first, a waiting claim read
  // cancels the pick behind it, and every claim read reaches AR exactly once.
  task automatic test_claim_reads();
    int before_errors = errors;
    longint unsigned offered = 0;

    env.defaults();
    env.latency_min = 10;
    env.latency_max = 40;
    env.walk_pct = 150;
    env.arready_pct = 70;
    env.reset_dut(3);
    for (int t = 0; t < 6000; t++) begin
      for (int c = 0; c < 5; c++) begin
        if (env.pending[c].size() < 6) env.pending[c].push_back(env.new_burst(c, 3, '0, '0));
      end
      if (t < 5000 && env.claim_offers.size() == 0 && $urandom_range(0, 5) == 0) begin
        elk_claim_rd_t rd;
        rd.slot = CLAIM_SLOT_W'(offered % CLAIM_SLOTS);
        rd.addr = ADDR_W'(40'h7000000000) | ADDR_W'({offered, 6'b0});
        env.claim_offers.push_back(rd);
        offered++;
      end
      env.run_cycles(1);
    end
    env.walk_pct = 0;
    for (int n = 0; n < 4000 && !env.drained(); n++) env.run_cycles(1);
    if (!env.drained()) fail("claim test did not drain");
    env.check_accounting("test 9");
    if (env.claims_taken != offered) begin
      fail($sformatf("%0d claim reads offered, %0d sent to AR", offered, env.claims_taken));
    end
    if (env.claims_beside_walk == 0) fail("no walk offered beside a waiting claim read");
    if (env.claims_over_pick == 0) fail("no claim read taken ahead of a pick");
    $display("test 9: %0d claim reads, %0d beside a walk, %0d ahead of a pick", env.claims_taken,
             env.claims_beside_walk, env.claims_over_pick);
    $display("test 9 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  // FIRST CYCLE AFTER RESET
  task automatic test_first_cycle();
    int before_errors = errors;
    env.defaults();
    env.use_room = 0;
    qif.rst_n <= 1'b0;
    env.idle_inputs();
    repeat (3) @(posedge clk);
    env.clear();
    env.pending[3].push_back(env.new_burst(3, 3, '0, '0));
    @(negedge clk);
    qif.rst_n <= 1'b1;
    env.drive();
    @(posedge clk);
    if (!qif.bq_valid) fail("burst not offered in the first cycle after reset");
    env.on_edge();
    @(negedge clk);
    env.drive();
    env.run_cycles(400);
    if (env.granted_count[3] != 1) fail("burst offered at reset release not granted once");
    $display("test 4 %s", (errors == before_errors) ? "passed" : "failed");
  endtask

  initial begin
    qif.rst_n = 1'b0;
    env = new(qif);
    env.idle_inputs();

    test_first_cycle();
    test_single_switch();
    test_byte_metering();
    test_memoryless();
    test_table_order(6);
    test_random(30000);
    test_tight_limits();
    test_zero_weight();
    test_hp_limit_zero();
    test_ar_full_and_hold();
    test_claim_reads();

    if (errors == 0) begin
      $display("PASS tb_qos");
    end else begin
      $display("FAIL tb_qos: %0d errors", errors);
      $error("tb_qos failed");
    end
    $finish;
  end

endmodule
