// One step of a MAC instruction, as the array is expected to take it.
class elk_row_step;
  int ctx;
  int unsigned inum;
  elk_op_e op;
  bit kv;  // reads a group on the KV port
  int preg;
  int group;
  int row;  // accumulator row, or -1
  int fmt;
  longint unsigned dispatched;
endclass

// Readout registers of one ACCRD, and the groups it has still to write.
class elk_row_readout;
  int pdst[MAX_GROUP_REGS];
  int n;
  int left;
endclass

// ACCUMULATOR ROW MONITOR
// Rebuilds the order of the MAC array's steps from the KV read port of the register file and
// the array's busy event, and counts the distance at which each context comes back to an
// accumulator row. Steps without a KV read carry no context. Readout steps leave the array in
// order on the MAC write port, which names their context, so a cycle is attributed only after
// DELAY more cycles. A lane-state step is given to the only context whose next step it can be.
// When two contexts could have taken a step, it is left open and the contexts' row times are
// forgotten until their next KV step.
class elk_row_monitor;
  static elk_row_monitor current;
  static virtual elk_tb_vrf_if vrf;
  static logic busy;  // the array's busy event, set by its tap

  localparam int ROWS = 128 / GROUP_BYTES;
  localparam int MAX_DISTANCE = 24;
  localparam int DELAY = 48;  // step to its readout write, at most
  localparam int HISTORY = 64;

  int busy_lag = 1;  // cycles from a step at the issue register to its busy event
  longint unsigned cycle;
  int errors;

  // DISPATCHED STEPS
  elk_uop_t dispatched_now[$];
  int flushed_now[$];
  int write_ctx_now[$];  // MAC writes of this cycle
  int write_preg_now[$];
  elk_row_readout readouts[NUM_CTX][$];
  int readout_order[$];  // context of each readout step, in pipeline order
  elk_row_step pending[NUM_CTX][$];
  longint unsigned mac_dispatched[NUM_CTX];
  int acc_fmt[NUM_CTX];

  // PROBE HISTORY, indexed by cycle modulo HISTORY
  bit kv_seen[HISTORY];
  elk_vrf_addr_t kv_addr[HISTORY];
  bit busy_seen[HISTORY];
  longint unsigned lag_hits[4];
  longint unsigned kv_steps;

  // LAST WRITE OF EACH ROW
  bit row_known[NUM_CTX][ROWS];
  longint unsigned row_cycle[NUM_CTX][ROWS];
  elk_op_e row_op[NUM_CTX][ROWS];
  int unsigned row_inum[NUM_CTX][ROWS];

  // PREVIOUS STEP
  bit last_valid;
  longint unsigned last_cycle;
  int last_ctx;
  elk_op_e last_op;

  // RESULTS
  longint unsigned steps[NUM_CTX];
  longint unsigned open_steps;  // lane-state or readout steps not yet given a context
  longint unsigned open_total;
  longint unsigned forgotten;  // rows whose last write fell in an open step
  longint unsigned hits[string];
  longint unsigned active_hist[NUM_CTX + 1];
  longint unsigned recent_cycle[NUM_CTX];
  bit recent_valid[NUM_CTX];
  longint unsigned trail_cycle[$];  // the last steps, for the contexts between two revisits
  int trail_ctx[$];

  function new();
    foreach (acc_fmt[c]) acc_fmt[c] = KV_BF16;
    void'($value$plusargs("busy_lag=%d", busy_lag));
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $error("rows: cycle %0d: %s", cycle, text);
  endfunction

  // TAPS
  function void tap_dispatch(elk_uop_t uop);
    if (uop.dec.op inside {OP_QLOAD, OP_QK, OP_PV, OP_RESCALE, OP_ACCRD, OP_ACCCLR} &&
        uop.dec.trap == TRAP_NONE)
      dispatched_now.push_back(uop);
  endfunction

  function void tap_mac_write(int c, int preg);
    write_ctx_now.push_back(c);
    write_preg_now.push_back(preg);
  endfunction

  function void tap_flush(int c);
    flushed_now.push_back(c);
  endfunction

  // STEP LISTS
  static function int token_bytes(int fmt);
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  // Row of the element group at byte offset off of a V group in format fmt.
  static function int pv_row(int fmt, int off);
    int g = (off % token_bytes(fmt)) / GROUP_BYTES;
    return (fmt == KV_BF16) ? g % ROWS : g;
  endfunction

  // Row that holds dimension d in the layout of format fmt.
  static function int dim_row(int fmt, int d);
    return (fmt == KV_BF16) ? (d / (GROUP_BYTES / 2)) % ROWS : d / GROUP_BYTES;
  endfunction

  function elk_row_step new_step(elk_uop_t uop, bit kv, int preg, int group, int row);
    elk_row_step step = new();
    step.ctx = uop.dec.ctx;
    step.inum = uop.dec.inum;
    step.op = uop.dec.op;
    step.kv = kv;
    step.preg = preg;
    step.group = group;
    step.row = row;
    step.fmt = uop.dec.cfg.fmt;
    step.dispatched = cycle;
    return step;
  endfunction

  function void expand(elk_uop_t uop);
    int c = uop.dec.ctx;
    int n = int'(uop.dec.word[37:36]) + 1;
    int fmt = uop.dec.cfg.fmt;
    mac_dispatched[c]++;
    case (uop.dec.op)
      OP_QLOAD, OP_QK, OP_PV:
      for (int r = 0; r < n; r++)
      for (int g = 0; g < GROUPS_PER_REG; g++) begin
        int row = (uop.dec.op == OP_PV) ? pv_row(fmt, (4 * r + g) * GROUP_BYTES) : -1;
        pending[c].push_back(new_step(uop, 1, uop.psrc_a[r], g, row));
        // A query group is read once for each lane layout.
        if (uop.dec.op == OP_QLOAD) pending[c].push_back(new_step(uop, 1, uop.psrc_a[r], g, row));
      end
      OP_RESCALE, OP_ACCCLR: begin
        for (int row = 0; row < ROWS; row++) pending[c].push_back(new_step(uop, 0, 0, 0, row));
        if (uop.dec.op == OP_ACCCLR) acc_fmt[c] = fmt;
      end
      OP_ACCRD: begin
        elk_row_readout readout = new();
        readout.n = n;
        readout.left = 4 * n;
        for (int r = 0; r < n; r++) readout.pdst[r] = uop.pdst[r];
        readouts[c].push_back(readout);
      end
      default: ;
    endcase
    if (uop.dec.op == OP_ACCRD)
      for (int k = 0; k < 4 * n; k++) begin
        int element = (int'(uop.dec.word[5:0]) * REG_BYTES + k * GROUP_BYTES) / 4;
        pending[c].push_back(new_step(uop, 0, 0, 0, dim_row(acc_fmt[c], element % HEAD_DIM)));
      end
  endfunction

  // A MAC write to a register of the context's oldest unfinished ACCRD is a readout.
  function void mac_write(int c, int preg);
    elk_row_readout readout;
    if (readouts[c].size() == 0) return;
    readout = readouts[c][0];
    for (int r = 0; r < readout.n; r++)
    if (readout.pdst[r] == preg) begin
      readout_order.push_back(c);
      if (--readout.left == 0) void'(readouts[c].pop_front());
      return;
    end
  endfunction

  function void drop_readout(int c);
    foreach (readout_order[i])
    if (readout_order[i] == c) begin
      readout_order.delete(i);
      return;
    end
  endfunction

  // COVER
  function void hit(string key);
    if (hits.exists(key)) hits[key]++;
    else hits[key] = 1;
  endfunction

  function longint unsigned count(string key);
    return hits.exists(key) ? hits[key] : 0;
  endfunction

  static function string op_tag(elk_op_e op);
    case (op)
      OP_PV: return "pv";
      OP_QK: return "qk";
      OP_QLOAD: return "qload";
      OP_RESCALE: return "rescale";
      OP_ACCCLR: return "accclr";
      OP_ACCRD: return "accrd";
      default: return "other";
    endcase
  endfunction

  static function string distance_key(string pair, longint unsigned d);
    if (d > MAX_DISTANCE) return $sformatf("%s d>%0d", pair, MAX_DISTANCE);
    return $sformatf("%s d%0d", pair, d);
  endfunction

  // A step that reads or writes row r of its context, at cycle t of the issue register.
  function void take(elk_row_step step, longint unsigned t);
    int c = step.ctx;
    steps[c]++;
    if (last_valid && last_cycle + 1 == t && last_ctx != c) begin
      if (last_op == OP_QK && step.op == OP_PV) hit("qk then pv of another context");
      if (last_op == OP_PV && step.op == OP_QK) hit("pv then qk of another context");
      if (last_op == OP_PV && step.op == OP_PV) hit("pv then pv of another context");
    end
    last_valid = 1;
    last_cycle = t;
    last_ctx = c;
    last_op = step.op;
    if (step.op == OP_PV) begin
      elk_kv_fmt_e fmt = elk_kv_fmt_e'(step.fmt);
      hit($sformatf("pv steps in %s", fmt.name().substr(3, fmt.name().len() - 1)));
    end

    // Contexts with a step in the last 16 cycles
    recent_valid[c] = 1;
    recent_cycle[c] = t;
    begin
      int active = 0;
      foreach (recent_valid[k]) if (recent_valid[k] && t - recent_cycle[k] < 16) active++;
      active_hist[active]++;
    end

    trail_cycle.push_back(t);
    trail_ctx.push_back(c);
    if (trail_cycle.size() > 2 * MAX_DISTANCE) begin
      void'(trail_cycle.pop_front());
      void'(trail_ctx.pop_front());
    end

    if (step.row < 0) return;
    for (int k = 0; k < NUM_CTX; k++)
    if (k != c && row_known[k][step.row] && t - row_cycle[k][step.row] <= 4)
      hit(distance_key("same row of another context", t - row_cycle[k][step.row]));
    if (row_known[c][step.row]) begin
      longint unsigned d = t - row_cycle[c][step.row];
      string pair = $sformatf("%s>%s", op_tag(row_op[c][step.row]), op_tag(step.op));
      // Every writer sweeps the rows in order, so no context writes a row in consecutive steps.
      if ((step.op == OP_ACCRD) ? d == 0 : d < 2)
        fail($sformatf("ctx %0d inum %0d %s takes row %0d %0d steps after %s inum %0d", c,
                       step.inum, op_tag(step.op), step.row, d, op_tag(row_op[c][step.row]),
                       row_inum[c][step.row]));
      hit(distance_key(pair, d));
      if (step.op == OP_PV && row_op[c][step.row] == OP_PV && d <= MAX_DISTANCE)
        hit($sformatf("pv>pv with %0d other contexts between", others_between(c, t - d, t)));
      if (step.op == OP_PV && row_op[c][step.row] == OP_PV && row_inum[c][step.row] != step.inum)
        hit(distance_key("pv>next pv", d));
    end
    if (step.op inside {OP_PV, OP_RESCALE, OP_ACCCLR}) begin
      row_known[c][step.row] = 1;
      row_cycle[c][step.row] = t;
      row_op[c][step.row] = step.op;
      row_inum[c][step.row] = step.inum;
    end
  endfunction

  function int others_between(int c, longint unsigned from, longint unsigned to);
    bit seen[NUM_CTX];
    int count = 0;
    foreach (trail_cycle[i])
    if (trail_cycle[i] > from && trail_cycle[i] < to && trail_ctx[i] != c && !seen[trail_ctx[i]]) begin
      seen[trail_ctx[i]] = 1;
      count++;
    end
    return count;
  endfunction

  // Steps of ctx c that ran in open cycles, up to its next KV step.
  function void settle(int c);
    while (pending[c].size() != 0 && !pending[c][0].kv) begin
      elk_row_step step = pending[c].pop_front();
      if (open_steps == 0) begin
        fail($sformatf("ctx %0d inum %0d %s step skipped with no open step left", c, step.inum,
                       op_tag(step.op)));
      end else begin
        open_steps--;
      end
      steps[c]++;
      if (step.op == OP_ACCRD) drop_readout(c);
      if (step.row >= 0 && step.op != OP_ACCRD) begin
        row_known[c][step.row] = 0;
        forgotten++;
      end
    end
  endfunction

  // A freed register can belong to another context a few cycles later, and the lists already
  // hold instructions dispatched after cycle t, so only steps dispatched before it may match.
  function void kv_step(elk_vrf_addr_t addr, longint unsigned t);
    int found = -1;
    longint unsigned found_at;
    for (int c = 0; c < NUM_CTX; c++) begin
      int first = 0;
      while (first < pending[c].size() && !pending[c][first].kv) first++;
      if (first < pending[c].size() && pending[c][first].preg == addr.preg &&
          pending[c][first].group == addr.group && pending[c][first].dispatched + 2 <= t &&
          (found < 0 || pending[c][first].dispatched < found_at)) begin
        found = c;
        found_at = pending[c][first].dispatched;
      end
    end
    if (found >= 0) begin
      settle(found);
      take(pending[found].pop_front(), t);
      return;
    end
    fail($sformatf("KV read of p%0d group %0d at cycle %0d matches no context's next step",
                   addr.preg, addr.group, t));
    if (errors == 1) show_next();
  endfunction

  function void show_next();
    for (int c = 0; c < NUM_CTX; c++)
    for (int i = 0; i < pending[c].size() && i < 4; i++)
    $display("rows: ctx %0d next %0d: %s inum %0d %s p%0d group %0d row %0d", c, i,
             op_tag(pending[c][i].op), pending[c][i].inum, pending[c][i].kv ? "KV" : "lane",
             pending[c][i].preg, pending[c][i].group, pending[c][i].row);
  endfunction

  // The next readout in pipeline order, or any context whose next step is a readout when
  // the write has not been seen.
  function void lane_step(longint unsigned t);
    int candidates[$];
    for (int c = 0; c < NUM_CTX; c++)
    if (pending[c].size() != 0 && !pending[c][0].kv && pending[c][0].dispatched + 2 <= t) begin
      if (pending[c][0].op != OP_ACCRD || readout_order.size() == 0 || readout_order[0] == c)
        candidates.push_back(c);
    end
    if (candidates.size() == 1) begin
      if (pending[candidates[0]][0].op == OP_ACCRD) drop_readout(candidates[0]);
      take(pending[candidates[0]].pop_front(), t);
    end else if (candidates.size() == 0) begin
      fail($sformatf("a step without a KV read at cycle %0d, and no context has one next", t));
      if (errors == 1) show_next();
    end else begin
      open_steps++;
      open_total++;
      foreach (candidates[i]) begin
        elk_row_step step = pending[candidates[i]][0];
        if (step.row >= 0) row_known[candidates[i]][step.row] = 0;
      end
    end
  endfunction

  // PER CYCLE
  task run();
    fork
      forever begin
        @(negedge vrf.clk);
        sample();
      end
    join_none
  endtask

  function void sample();
    int now = cycle % HISTORY;
    foreach (flushed_now[i]) begin
      pending[flushed_now[i]].delete();
      fail($sformatf("ctx %0d flushed, which the row tests never expect", flushed_now[i]));
    end
    flushed_now.delete();
    foreach (dispatched_now[i]) expand(dispatched_now[i]);
    dispatched_now.delete();
    foreach (write_ctx_now[i]) mac_write(write_ctx_now[i], write_preg_now[i]);
    write_ctx_now.delete();
    write_preg_now.delete();

    kv_seen[now] = vrf.kv_valid === 1'b1 && vrf.kv_gnt === 1'b1;
    kv_addr[now] = vrf.kv_addr;
    busy_seen[now] = busy === 1'b1;

    // Busy events of the steps of the last cycles
    for (int lag = 0; lag < 4; lag++)
    if (cycle >= lag && kv_seen[(cycle-lag)%HISTORY] && busy_seen[now]) lag_hits[lag]++;

    if (cycle >= DELAY + busy_lag) begin
      longint unsigned t = cycle - DELAY - busy_lag;
      int then = t % HISTORY;
      bit step_busy = busy_seen[(t+busy_lag)%HISTORY];
      if (kv_seen[then]) begin
        kv_steps++;
        if (!step_busy) fail($sformatf("KV read at cycle %0d without its busy event", t));
        kv_step(kv_addr[then], t);
      end else if (step_busy) begin
        lane_step(t);
      end
    end
    cycle++;
  endfunction

  // END OF RUN
  // Every dispatched step must have been seen, and open steps must match the leftovers.
  function void finish();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pending[c].size() != 0 && pending[c][0].kv)
        fail($sformatf("ctx %0d: %0d steps never seen, first %s inum %0d", c, pending[c].size(),
                       op_tag(pending[c][0].op), pending[c][0].inum));
      settle(c);
      if (pending[c].size() != 0)
        fail($sformatf("ctx %0d: %0d steps never seen", c, pending[c].size()));
    end
    if (open_steps != 0) fail($sformatf("%0d steps without a KV read left over", open_steps));
  endfunction

  function void report();
    $display("rows: busy lag %0d, KV steps %0d, KV steps with busy at lag 0..3: %0d %0d %0d %0d",
             busy_lag, kv_steps, lag_hits[0], lag_hits[1], lag_hits[2], lag_hits[3]);
    foreach (steps[c]) $display("rows: ctx %0d took %0d steps", c, steps[c]);
    $display("rows: %0d steps without a KV read shared by two contexts, %0d row times dropped",
             open_total, forgotten);
    for (int k = 1; k <= NUM_CTX; k++)
    $display("rows: steps with %0d contexts stepping in the last 16 cycles: %0d", k,
             active_hist[k]);
    foreach (hits[key]) $display("cover rows: %s %0d", key, hits[key]);
  endfunction
endclass
