// TOKEN ROOTS OF DIFFERENT TREE DEPTHS
// The register-file probe gives every KV read of the MAC array, and the register monitor the
// gather that owns its register. A read of the last group of a K token is the pick of the
// token's last group sum, so two such reads of contexts in different formats show how far
// apart the roots of a deep and a shallow tree were started.
class elk_root_probe;
  static virtual elk_tb_vrf_if vrf;
  localparam int SPAN = 8;

  elk_env env;
  int fmt[NUM_CTX];
  bit is_v[longint unsigned];  // gathers by context and instruction number
  longint unsigned cycle;
  longint unsigned recent_cycle[$];  // last-group reads of the last SPAN cycles
  int recent_ctx[$];
  int recent_depth[$];
  longint unsigned roots[NUM_CTX];
  longint unsigned apart[int];  // shallow root's pick minus the deep root's, by cycles

  function new(elk_env env);
    this.env = env;
  endfunction

  static function int depth(int fmt);
    return $clog2(((fmt == KV_BF16) ? 256 : 128) / GROUP_BYTES);
  endfunction

  // Numbers the gathers of a context's words as the model runs them.
  function void note(int c, bit [63:0] word);
    if (word[63:58] == OP_GATHER) is_v[elk_reg_monitor::entry_key(c, env.model.ctx[c].inum)] = word[31];
  endfunction

  task start();
    if (vrf == null) begin
      env.fail("register-file probe not connected");
      return;
    end
    fork
      forever begin
        @(negedge vrf.clk);
        cycle++;
        if (vrf.kv_valid === 1'b1 && vrf.kv_gnt === 1'b1) kv_read(vrf.kv_addr.preg, vrf.kv_addr.group);
      end
    join_none
  endtask

  function void kv_read(int preg, int group);
    elk_gather_rec rec = elk_reg_monitor::current.owner[preg];
    longint unsigned key;
    int offset;
    int groups;
    if (rec == null) return;
    key = elk_reg_monitor::entry_key(rec.ctx, rec.inum);
    if (!is_v.exists(key) || is_v[key]) return;
    for (int r = 0; r < rec.n; r++) if (rec.pdst[r] == preg) offset = r * REG_BYTES + group * GROUP_BYTES;
    groups = 1 << depth(fmt[rec.ctx]);
    if ((offset / GROUP_BYTES) % groups == groups - 1) root(rec.ctx);
  endfunction

  function void root(int c);
    while (recent_cycle.size() != 0 && recent_cycle[0] + SPAN < cycle) begin
      void'(recent_cycle.pop_front());
      void'(recent_ctx.pop_front());
      void'(recent_depth.pop_front());
    end
    foreach (recent_cycle[i]) begin
      int d = int'(cycle - recent_cycle[i]);
      if (recent_ctx[i] == c || recent_depth[i] == depth(fmt[c])) continue;
      if (recent_depth[i] < depth(fmt[c])) d = -d;
      apart[d] = apart.exists(d) ? apart[d] + 1 : 1;
    end
    recent_cycle.push_back(cycle);
    recent_ctx.push_back(c);
    recent_depth.push_back(depth(fmt[c]));
    roots[c]++;
  endfunction

  function longint unsigned count(int d);
    return apart.exists(d) ? apart[d] : 0;
  endfunction

  function string histogram();
    string text = "";
    for (int d = -SPAN; d <= SPAN; d++) text = {text, $sformatf(" %0d:%0d", d, count(d))};
    return text;
  endfunction
endclass

// MIXED KV FORMATS
// Attention on every context at once, in different KV formats, over several rounds. R is held
// until the design has sent every read it can, and the held bursts of all contexts are then
// made ready together, those of INT8 and FP8 contexts by the round's offset later, and sent
// with no gaps in random beat order. Each kernel gathers one KV group ahead of its reader, so
// its QK waits for the data, and the MAC array takes the K groups of every context as they
// land. The last groups of deep and shallow tokens are then picked a few cycles apart.
class elk_test_mixed_formats extends elk_test_directed;
  localparam int HOLD_MAX = 400;  // cycles R is held at most
  localparam int HOLD_QUIET = 24;  // cycles with no new burst held that end a hold
  localparam int ONE_LEVEL = 2;  // cycles of one level of the tree
  elk_root_probe probe;
  int tokens = 128;  // of an INT8 or FP8 kernel, and half as many in BF16
  int rounds = 8;
  int offset[NUM_CTX];
  bit pulsing;
  longint unsigned releases;

  function new(elk_env env, string name);
    super.new(env, name);
    probe = new(env);
    void'($value$plusargs("tokens=%d", tokens));
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  static function string format_name(int fmt);
    return (fmt == KV_BF16) ? "BF16" : (fmt == KV_FP8) ? "FP8" : "INT8";
  endfunction

  // Formats of a round, with a deep tree and a shallow one in every round
  function void round_formats(int round, ref int formats[$]);
    if (NUM_CTX == 4) begin
      case (round % 4)
        0: formats = '{KV_BF16, KV_INT8, KV_FP8, KV_BF16};
        1: formats = '{KV_INT8, KV_BF16, KV_BF16, KV_FP8};
        2: formats = '{KV_FP8, KV_BF16, KV_INT8, KV_INT8};
        default: formats = '{KV_BF16, KV_FP8, KV_BF16, KV_INT8};
      endcase
    end else begin
      case (round % 4)
        0: formats = '{KV_BF16, KV_INT8};
        1: formats = '{KV_BF16, KV_FP8};
        2: formats = '{KV_INT8, KV_BF16};
        default: formats = '{KV_FP8, KV_BF16};
      endcase
    end
  endfunction

  // HOLD AND RELEASE
  localparam longint unsigned LATER = 64'd1 << 40;  // ready cycle of a burst not yet released

  function int held_bursts();
    int count = 0;
    foreach (env.axi.reads[i]) if (env.axi.reads[i].id < NUM_TAGS && env.axi.reads[i].sent == 0) count++;
    return count;
  endfunction

  static function int burst_ctx(elk_axi_burst burst);
    int c = int'(burst.addr >> 32) - 1;
    return (c >= 0 && c < NUM_CTX) ? c : 0;
  endfunction

  // Each context has one released burst at a time, its oldest, so that its groups land in
  // order while the slave mixes the beats of the contexts.
  task release_held();
    elk_axi_burst waiting[NUM_CTX][$];
    elk_axi_burst current[NUM_CTX];
    bit first[NUM_CTX];
    bit left;
    foreach (env.axi.reads[i]) begin
      elk_axi_burst burst = env.axi.reads[i];
      if (burst.id >= NUM_TAGS || burst.sent != 0) continue;
      burst.ready_cycle = LATER;
      waiting[burst_ctx(burst)].push_back(burst);
    end
    foreach (waiting[c]) begin
      waiting[c].sort() with (item.accept_cycle);
      first[c] = 1;
    end
    env.axi.r_hold = 0;
    releases++;
    do begin
      left = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (current[c] != null && current[c].sent == current[c].beats) current[c] = null;
        if (current[c] == null && waiting[c].size() != 0) begin
          current[c] = waiting[c].pop_front();
          current[c].ready_cycle = env.axi.cycle + (first[c] ? offset[c] : 0);
          first[c] = 0;
        end
        left |= current[c] != null;
      end
      if (left) @(posedge env.vif.clk);
    end while (left);
  endtask

  task pulse();
    while (pulsing) begin
      int waited = 0;
      int quiet = 0;
      int last = -1;
      env.axi.r_hold = 1;
      while (pulsing && waited < HOLD_MAX && quiet < HOLD_QUIET) begin
        int count;
        @(posedge env.vif.clk);
        waited++;
        count = held_bursts();
        quiet = (count == last && count != 0) ? quiet + 1 : 0;
        last = count;
      end
      release_held();
    end
    env.axi.r_hold = 0;
  endtask

  // ROUNDS
  function void issue_words(int c, bit [63:0] words[$]);
    foreach (words[i]) begin
      probe.note(c, words[i]);
      void'(env.issue(c, words[i]));
    end
  endfunction

  // Tokens that the QK words of a program score, the zero ones of a partial group included.
  static function int qk_tokens(elk_attn kernel);
    int count = 0;
    foreach (kernel.words[i]) if (kernel.words[i][63:58] == OP_QK) count += kernel.tokens_per_step;
    return count;
  endfunction

  task run_round(int round, int shift);
    int formats[$];
    elk_test_attn attn;
    longint unsigned roots_before[NUM_CTX] = probe.roots;
    longint unsigned target_before = probe.count(ONE_LEVEL);
    string names = "";
    round_formats(round, formats);
    attn = new(env, $sformatf("%s_r%0d", name, round), formats, tokens);
    foreach (formats[c]) begin
      elk_attn kernel = new(c, formats[c], (formats[c] == KV_BF16) ? tokens / 2 : tokens);
      kernel.prefetch = 1;
      kernel.build_memory(env.mem);
      kernel.build_program();
      attn.kernels.push_back(kernel);
      probe.fmt[c] = formats[c];
      offset[c] = (formats[c] == KV_BF16) ? 0 : shift;
    end
    env.start_model();
    attn.limit_registers();
    pulsing = 1;
    fork
      pulse();
      begin
        foreach (attn.kernels[c]) issue_words(c, attn.kernels[c].words);
        env.wait_idle();
        pulsing = 0;
      end
    join
    env.wait_idle();
    env.check_all();
    expect_no_trap();
    attn.dump();
    foreach (formats[c]) names = {names, " ", format_name(formats[c])};
    $display("%s: round %0d,%s, INT8 and FP8 released %0d cycles late, %0d pairs one level apart",
             name, round, names, shift, probe.count(ONE_LEVEL) - target_before);
    foreach (attn.kernels[c])
    if (probe.roots[c] - roots_before[c] != qk_tokens(attn.kernels[c]))
      env.fail($sformatf("%s: round %0d, ctx %0d, the probe saw %0d last K groups for %0d QK tokens",
                         name, round, c, probe.roots[c] - roots_before[c], qk_tokens(attn.kernels[c])));
  endtask

  task run();
    int shifts[] = '{0, 1, 2, 3, 4, 6};
    start_log();
    probe.start();
    env.axi.r_gap_pct = 0;
    env.axi.r_oldest_first = 0;
    for (int round = 0; round < rounds; round++) run_round(round, shifts[round % shifts.size()]);
    $display("%s: %0d releases of R", name, releases);
    for (int c = 0; c < NUM_CTX; c++) $display("%s: ctx %0d, %0d K tokens scored", name, c, probe.roots[c]);
    $display("%s: shallow root picked N cycles after the deep one, N:pairs%s", name, probe.histogram());
    if (probe.count(ONE_LEVEL) == 0)
      env.fail($sformatf("%s: no shallow root was picked %0d cycles after a deep one", name, ONE_LEVEL));
  endtask
endclass
