class elk_gather_rec;
  int ctx;
  int rob;
  int unsigned inum;
  int n;
  int pdst[MAX_GROUP_REGS];
  bit committed;
  bit squashed;
  bit excused[MAX_GROUP_REGS][GROUPS_PER_REG];  // a bus error left the group undefined
  bit checked[MAX_GROUP_REGS];
  elk_result_rec expected;
  int writes[MAX_GROUP_REGS][GROUPS_PER_REG];
  bit [GROUP_W-1:0] data[MAX_GROUP_REGS][GROUPS_PER_REG];
  longint unsigned cycle[MAX_GROUP_REGS][GROUPS_PER_REG];

  function string show();
    return $sformatf("ctx %0d inum %0d rob %0d", ctx, inum, rob);
  endfunction
endclass

typedef struct {
  int port;
  int preg;
  int group;
  bit [GROUP_W-1:0] data;
} elk_vrf_write_ev;

class elk_reg_monitor;
  static elk_reg_monitor current;

  elk_model_results results;
  longint unsigned cycle;
  int errors;
  int max_reports = 20;
  bit enabled = 1;

  // STATISTICS
  longint unsigned commits_checked;
  longint unsigned groups_checked;
  longint unsigned drain_writes;
  longint unsigned gathers_checked;
  longint unsigned commit_flush_cycles;  // a gather commits in its context's flush cycle
  longint unsigned released;  // registers whose mapping was replaced by a commit
  longint unsigned released_at_entry[longint unsigned];  // by context and instruction number

  // SHADOW OF THE REGISTER FILE
  bit [GROUP_W-1:0] shadow[NUM_PREGS][GROUPS_PER_REG];
  bit known[NUM_PREGS][GROUPS_PER_REG];
  elk_gather_rec owner[NUM_PREGS];
  elk_gather_rec live[NUM_CTX][NUM_ROB];

  // EVENTS OF THE CURRENT CYCLE, filled by the taps
  elk_vrf_write_ev writes_now[$];
  elk_uop_t entries_now[$];
  elk_cmt_t commits_now[$];
  int flushes_now[$];
  elk_trap_rec_t bus_traps_now[$];
  elk_burst_t bursts[longint unsigned];  // latest burst granted at each address
  bit reset_seen;

  function new();
    clear();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("regmon: cycle %0d: %s", cycle, text);
  endfunction

  function void clear();
    foreach (known[p, g]) known[p][g] = 0;
    foreach (owner[p]) owner[p] = null;
    foreach (live[c, r]) live[c][r] = null;
    writes_now.delete();
    entries_now.delete();
    commits_now.delete();
    flushes_now.delete();
    bus_traps_now.delete();
    bursts.delete();
  endfunction

  static function bit is_drained(elk_op_e op);
    return op inside {OP_GATHER, OP_SGATHER, OP_LOAD};
  endfunction

  // TAPS
  function void tap_write(int port, int preg, int group, bit [GROUP_W-1:0] data);
    elk_vrf_write_ev ev;
    ev.port = port;
    ev.preg = preg;
    ev.group = group;
    ev.data = data;
    writes_now.push_back(ev);
  endfunction

  function void tap_entry(elk_uop_t uop);
    entries_now.push_back(uop);
  endfunction

  function void tap_commit(elk_cmt_t cmt);
    commits_now.push_back(cmt);
  endfunction

  function void tap_flush(int c);
    flushes_now.push_back(c);
  endfunction

  function void tap_trap(int c, elk_trap_rec_t rec);
    if (rec.cause == TRAP_BUS) bus_traps_now.push_back(rec);
  endfunction

  function void tap_grant(elk_burst_t burst);
    bursts[burst.addr] = burst;
  endfunction

  function void tap_reset();
    reset_seen = 1;
  endfunction

  // PER CYCLE
  // Writes land before the commits of the same cycle are checked, a flush follows the
  // commit of its cycle, and entries of the cycle are taken after the flush.
  function void step();
    cycle++;
    if (reset_seen) begin
      reset_seen = 0;
      clear();
      return;
    end
    foreach (writes_now[i]) apply_write(writes_now[i]);
    foreach (commits_now[i])
    if (is_drained(commits_now[i].op) && commits_now[i].ctx inside {flushes_now})
      commit_flush_cycles++;
    foreach (commits_now[i]) check_commit(commits_now[i]);
    foreach (commits_now[i]) if (commits_now[i].dst.valid) released += commits_now[i].dst.n;
    foreach (flushes_now[i]) apply_flush(flushes_now[i]);
    foreach (bus_traps_now[i]) excuse(bus_traps_now[i]);
    foreach (entries_now[i]) take_entry(entries_now[i]);
    writes_now.delete();
    commits_now.delete();
    flushes_now.delete();
    bus_traps_now.delete();
    entries_now.delete();
  endfunction

  function void apply_write(elk_vrf_write_ev ev);
    shadow[ev.preg][ev.group] = ev.data;
    known[ev.preg][ev.group] = 1;
    if (ev.port == 0) drain_write(ev);
  endfunction

  // DRAIN MONITOR
  function void drain_write(elk_vrf_write_ev ev);
    elk_gather_rec rec = owner[ev.preg];
    int r = -1;
    drain_writes++;
    if (rec == null) begin
      fail($sformatf("drain wrote p%0d group %0d, which no gather owns", ev.preg, ev.group));
      return;
    end
    if (rec.squashed) begin
      fail($sformatf("drain wrote p%0d group %0d of squashed gather %s", ev.preg, ev.group,
                     rec.show()));
      return;
    end
    for (int i = 0; i < rec.n; i++) if (rec.pdst[i] == ev.preg) r = i;
    rec.writes[r][ev.group]++;
    rec.data[r][ev.group] = ev.data;
    rec.cycle[r][ev.group] = cycle;
    if (rec.writes[r][ev.group] > 1)
      fail($sformatf("drain wrote group %0d of register %0d of gather %s %0d times", ev.group, r,
                     rec.show(), rec.writes[r][ev.group]));
  endfunction

  // Every group of a register of a committed gather written once, with the model's data.
  // Each register is checked when its physical register is renamed again, or at the end.
  function void check_gather(elk_gather_rec rec, int r);
    if (rec.checked[r] || !rec.committed) return;
    rec.checked[r] = 1;
    if (r == 0) gathers_checked++;
    for (int g = 0; g < GROUPS_PER_REG; g++) begin
      bit [GROUP_W-1:0] want = rec.expected.group(r, g);
      if (rec.excused[r][g]) continue;
      if (rec.writes[r][g] != 1) begin
        fail($sformatf("gather %s: group %0d of v%0d (p%0d) written %0d times", rec.show(), g,
                       rec.expected.vd + r, rec.pdst[r], rec.writes[r][g]));
      end else if (rec.data[r][g] != want) begin
        fail($sformatf(
             "gather %s: drain write of v%0d (p%0d) group %0d at cycle %0d differs from the model%s",
             rec.show(), rec.expected.vd + r, rec.pdst[r], g, rec.cycle[r][g],
             diff_bytes(rec.data[r][g], want)));
      end
    end
  endfunction

  function void check_owner(int p);
    elk_gather_rec rec = owner[p];
    if (rec == null) return;
    for (int r = 0; r < rec.n; r++) if (rec.pdst[r] == p) check_gather(rec, r);
  endfunction

  // The bus error names its burst's address. The groups of the latest burst granted at that
  // address are undefined, and need not be written.
  function void excuse(elk_trap_rec_t trap);
    elk_burst_t burst;
    elk_gather_rec rec;
    if (!bursts.exists(trap.info)) return;
    burst = bursts[trap.info];
    rec = owner[burst.preg];
    if (rec == null) return;
    for (int r = 0; r < rec.n; r++)
    if (rec.pdst[r] == burst.preg)
      for (int b = 0; b <= burst.beats_m1; b++)
      if (burst.group + b < GROUPS_PER_REG) rec.excused[r][burst.group+b] = 1;
  endfunction

  // ENTRIES, COMMITS AND FLUSHES
  static function longint unsigned entry_key(int c, int unsigned inum);
    return (longint'(c) << 32) | inum;
  endfunction

  function void take_entry(elk_uop_t uop);
    elk_gather_rec rec;
    released_at_entry[entry_key(uop.dec.ctx, uop.dec.inum)] = released;
    if (!uop.dec.dst.valid) return;
    if (is_drained(uop.dec.op)) begin
      rec = new();
      rec.ctx = uop.dec.ctx;
      rec.rob = uop.rob;
      rec.inum = uop.dec.inum;
      rec.n = uop.dec.dst.n;
      live[rec.ctx][rec.rob] = rec;
    end
    for (int r = 0; r < uop.dec.dst.n; r++) begin
      int p = uop.pdst[r];
      check_owner(p);
      owner[p] = rec;
      if (rec != null) rec.pdst[r] = p;
    end
  endfunction

  function void check_commit(elk_cmt_t cmt);
    elk_result_rec want;
    if (!cmt.dst.valid) return;
    want = (results == null) ? null : results.take(cmt.ctx, cmt.inum);
    if (want == null) begin
      fail($sformatf("ctx %0d inum %0d %s committed with no model result", cmt.ctx, cmt.inum,
                     cmt.op.name()));
      return;
    end
    if (want.vd != cmt.dst.base)
      fail($sformatf("ctx %0d inum %0d %s commits v%0d, the model wrote v%0d", cmt.ctx, cmt.inum,
                     cmt.op.name(), cmt.dst.base, want.vd));
    if (is_drained(cmt.op)) begin
      elk_gather_rec rec = live[cmt.ctx][cmt.rob];
      if (rec == null || rec.inum != cmt.inum) begin
        fail($sformatf("ctx %0d inum %0d %s committed without entering the reorder buffer",
                       cmt.ctx, cmt.inum, cmt.op.name()));
        return;
      end
      rec.committed = 1;
      rec.expected = want;
      live[cmt.ctx][cmt.rob] = null;
      return;
    end

    commits_checked++;
    for (int r = 0; r < cmt.dst.n; r++) begin
      int p = cmt.pdst[r];
      for (int g = 0; g < GROUPS_PER_REG; g++) begin
        bit [GROUP_W-1:0] expected = want.group(r, g);
        groups_checked++;
        if (!known[p][g]) begin
          fail($sformatf("ctx %0d inum %0d %s commits v%0d (p%0d) group %0d, never written",
                         cmt.ctx, cmt.inum, cmt.op.name(), cmt.dst.base + r, p, g));
        end else if (shadow[p][g] != expected) begin
          fail($sformatf("ctx %0d inum %0d %s commits v%0d (p%0d) group %0d unlike the model%s",
                         cmt.ctx, cmt.inum, cmt.op.name(), cmt.dst.base + r, p, g,
                         diff_bytes(shadow[p][g], expected)));
        end
      end
    end
  endfunction

  function void apply_flush(int c);
    for (int r = 0; r < NUM_ROB; r++) begin
      if (live[c][r] != null) live[c][r].squashed = 1;
      live[c][r] = null;
    end
  endfunction

  static function string diff_bytes(bit [GROUP_W-1:0] seen, bit [GROUP_W-1:0] want);
    for (int b = 0; b < GROUP_BYTES; b++)
    if (seen[8*b+:8] != want[8*b+:8])
      return $sformatf(" (first at byte %0d: seen %02h, expected %02h)", b, seen[8*b+:8],
                       want[8*b+:8]);
    return "";
  endfunction

  // END OF TEST
  // Committed gathers still owning their registers are checked at the end.
  function void finish();
    foreach (owner[p]) check_owner(p);
    $display("regmon: %0d commits (%0d groups) and %0d gathers checked, %0d drain writes, %0d errors",
             commits_checked, groups_checked, gathers_checked, drain_writes, errors);
  endfunction

  task run(virtual elk_tb_if vif);
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask
endclass
