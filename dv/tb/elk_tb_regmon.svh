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
  int ctx;  // writer's context, MAC and ALU ports only
  int preg;
  int group;
  bit [GROUP_W-1:0] data;
} elk_vrf_write_ev;

// One allocation of a physical register, from the dispatch that renames it to its release.
class elk_preg_alloc;
  int preg;
  int ctx;
  int unsigned inum;
  elk_op_e op;
  longint unsigned cycle;
  bit drained;
  bit at_reset;  // the mapping of an architectural register out of reset
  bit mapped;  // in the committed map
  bit committed;
  bit squashed;  // discarded before its mapping was committed
  bit discarded;  // discarded by a bus error after its mapping was committed
  bit released;  // the mapping that replaced this one is committed
  int writes[GROUPS_PER_REG];
  bit [GROUP_W-1:0] data[GROUPS_PER_REG];

  function string show();
    if (at_reset) return $sformatf("ctx %0d from reset", ctx);
    return $sformatf("ctx %0d inum %0d %s", ctx, inum, op.name());
  endfunction

  function int groups_written();
    int count = 0;
    foreach (writes[g]) count += (writes[g] != 0);
    return count;
  endfunction
endclass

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
  longint unsigned commit_events;
  longint unsigned map_commits;  // of instructions that write registers
  longint unsigned kept_mapped;  // registers of discarded instructions left in the committed map
  longint unsigned lane_falls;  // lane-group enables down after a last commit, from the lane monitor
  longint unsigned released_at_entry[longint unsigned];  // by context and instruction number

  // SHADOW OF THE REGISTER FILE
  bit [GROUP_W-1:0] shadow[NUM_PREGS][GROUPS_PER_REG];
  bit known[NUM_PREGS][GROUPS_PER_REG];
  elk_gather_rec owner[NUM_PREGS];
  elk_gather_rec live[NUM_CTX][NUM_ROB];

  // SHARING MONITOR
  // Every physical register has one holder, set by the dispatch that renames it. The
  // committed map moves at map commit events, or at commit events with release_at_commit
  // set, as in a design without early release.
  bit release_at_commit = 0;
  elk_preg_alloc holder[NUM_PREGS];
  elk_preg_alloc uncommitted[longint unsigned][$];  // by context and instruction number
  bit holders_set;
  longint unsigned allocations[NUM_CTX];
  longint unsigned mapped_writes;

  // EVENTS OF THE CURRENT CYCLE, filled by the taps
  elk_vrf_write_ev writes_now[$];
  elk_uop_t entries_now[$];
  elk_cmt_t maps_now[$];
  elk_cmt_t commits_now[$];
  int flushes_now[$];
  elk_trap_rec_t bus_traps_now[$];
  elk_burst_t bursts[longint unsigned];  // latest burst granted at each address
  bit reset_seen;

  function new();
    void'($value$plusargs("release_at_commit=%d", release_at_commit));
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
    maps_now.delete();
    commits_now.delete();
    flushes_now.delete();
    bus_traps_now.delete();
    bursts.delete();
    uncommitted.delete();
    foreach (holder[p]) holder[p] = null;
    holders_set = 0;
  endfunction

  // The holders of the reset mapping are made in the monitor's own thread. A new object draws
  // its seed from the thread that makes it, and made in the constructor they would move the
  // seeds of every thread the environment starts later, and so the stimulus of every test.
  function void set_reset_holders();
    for (int c = 0; c < NUM_CTX; c++)
    for (int r = 0; r < NUM_AREGS; r++) begin
      elk_preg_alloc alloc = new();
      alloc.preg = NUM_AREGS * c + r;
      alloc.ctx = c;
      alloc.at_reset = 1;
      alloc.committed = 1;
      foreach (alloc.writes[g]) alloc.writes[g] = 1;
      holder[alloc.preg] = alloc;
    end
    holders_set = 1;
  endfunction

  static function bit is_drained(elk_op_e op);
    return op inside {OP_GATHER, OP_SGATHER, OP_LOAD};
  endfunction

  // TAPS
  function void tap_write(int port, int ctx, int preg, int group, bit [GROUP_W-1:0] data);
    elk_vrf_write_ev ev;
    ev.port = port;
    ev.ctx = ctx;
    ev.preg = preg;
    ev.group = group;
    ev.data = data;
    writes_now.push_back(ev);
  endfunction

  function void tap_entry(elk_uop_t uop);
    entries_now.push_back(uop);
  endfunction

  function void tap_map(elk_cmt_t map);
    maps_now.push_back(map);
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
  // Writes land before the commits of the same cycle are checked, a map commit goes before
  // the commit of its cycle, a flush follows both, and entries are taken after the flush.
  function void step();
    cycle++;
    if (reset_seen) begin
      reset_seen = 0;
      clear();
      return;
    end
    if (!holders_set) set_reset_holders();
    foreach (writes_now[i]) apply_write(writes_now[i]);
    if (!release_at_commit) foreach (maps_now[i]) commit_mapping(maps_now[i]);
    foreach (commits_now[i])
    if (is_drained(commits_now[i].op) && commits_now[i].ctx inside {flushes_now})
      commit_flush_cycles++;
    commit_events += commits_now.size();
    foreach (commits_now[i]) check_commit(commits_now[i]);
    foreach (commits_now[i]) if (commits_now[i].dst.valid) released += commits_now[i].dst.n;
    foreach (commits_now[i]) retire(commits_now[i]);
    foreach (flushes_now[i]) apply_flush(flushes_now[i]);
    foreach (flushes_now[i]) squash(flushes_now[i]);
    foreach (bus_traps_now[i]) excuse(bus_traps_now[i]);
    foreach (entries_now[i]) take_entry(entries_now[i]);
    foreach (entries_now[i]) allocate(entries_now[i]);
    writes_now.delete();
    maps_now.delete();
    commits_now.delete();
    flushes_now.delete();
    bus_traps_now.delete();
    entries_now.delete();
  endfunction

  function void apply_write(elk_vrf_write_ev ev);
    shadow[ev.preg][ev.group] = ev.data;
    known[ev.preg][ev.group] = 1;
    if (ev.port == 0) drain_write(ev);
    else mapped_write(ev);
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
    check_mask_source(uop);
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

  // A QK names its mask register as a source exactly when mk is set, so that a QK without
  // mask never waits on vs2 and never holds it from release.
  longint unsigned masked_entries;

  function void check_mask_source(elk_uop_t uop);
    bit masked = uop.dec.word[16];
    if (uop.dec.op != OP_QK) return;
    masked_entries += masked;
    if (uop.dec.src_b.valid != masked || (masked && uop.dec.src_b.n != 1))
      fail($sformatf("ctx %0d inum %0d QK with mk %0d enters with a second source of valid %0d, %0d registers",
                     uop.dec.ctx, uop.dec.inum, masked, uop.dec.src_b.valid, uop.dec.src_b.n));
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
      elk_preg_alloc alloc = own_alloc(cmt, p);
      // A register released before its producer's commit event may hold a new owner's data
      // by then, so the producer's own writes are compared instead.
      bit moved = alloc != null && holder[p] != alloc;
      for (int g = 0; g < GROUPS_PER_REG; g++) begin
        bit [GROUP_W-1:0] expected = want.group(r, g);
        bit written = moved ? alloc.writes[g] != 0 : known[p][g];
        bit [GROUP_W-1:0] seen = moved ? alloc.data[g] : shadow[p][g];
        groups_checked++;
        if (!written) begin
          fail($sformatf("ctx %0d inum %0d %s commits v%0d (p%0d) group %0d, never written",
                         cmt.ctx, cmt.inum, cmt.op.name(), cmt.dst.base + r, p, g));
        end else if (seen != expected) begin
          fail($sformatf("ctx %0d inum %0d %s commits v%0d (p%0d) group %0d unlike the model%s",
                         cmt.ctx, cmt.inum, cmt.op.name(), cmt.dst.base + r, p, g,
                         diff_bytes(seen, expected)));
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

  // SHARING MONITOR
  // A MAC or ALU write must land on a register its own context holds for an arithmetic
  // result, once per group of that allocation.
  function void mapped_write(elk_vrf_write_ev ev);
    elk_preg_alloc alloc = holder[ev.preg];
    string unit = (ev.port == 1) ? "MAC" : "ALU";
    mapped_writes++;
    if (alloc == null) begin
      fail($sformatf("%s write of ctx %0d to free register p%0d group %0d", unit, ev.ctx, ev.preg,
                     ev.group));
      return;
    end
    if (alloc.ctx != ev.ctx) begin
      fail($sformatf("%s write of ctx %0d to p%0d group %0d, which %s holds since cycle %0d",
                     unit, ev.ctx, ev.preg, ev.group, alloc.show(), alloc.cycle));
    end else if (alloc.drained || alloc.at_reset) begin
      fail($sformatf("%s write of ctx %0d to p%0d group %0d, which %s holds", unit, ev.ctx, ev.preg,
                     ev.group, alloc.show()));
    end else if (alloc.squashed || alloc.discarded) begin
      fail($sformatf("%s write to p%0d group %0d of discarded %s", unit, ev.preg, ev.group,
                     alloc.show()));
    end
    alloc.writes[ev.group]++;
    alloc.data[ev.group] = ev.data;
    if (alloc.writes[ev.group] > 1)
      fail($sformatf("%s write to p%0d group %0d of %s, written %0d times", unit, ev.preg,
                     ev.group, alloc.show(), alloc.writes[ev.group]));
  endfunction

  // A register can be given to a new instruction once its holder was discarded before its
  // mapping was committed, or once a committed mapping has replaced it and its holder has
  // committed and written every group, or was discarded.
  function void allocate(elk_uop_t uop);
    int c = uop.dec.ctx;
    longint unsigned key = entry_key(c, uop.dec.inum);
    elk_preg_alloc taken[$];
    if (!uop.dec.dst.valid) return;
    for (int r = 0; r < uop.dec.dst.n; r++) begin
      int p = uop.pdst[r];
      int q = uop.pold[r];
      elk_preg_alloc prev = holder[p];
      elk_preg_alloc alloc = new();
      if (holder[q] == null || holder[q].ctx != c || holder[q].squashed || holder[q].released)
        fail($sformatf("ctx %0d inum %0d %s replaces v%0d at p%0d, which %s", c, uop.dec.inum,
                       uop.dec.op.name(), uop.dec.dst.base + r, q, describe(q)));
      if (prev != null && !prev.squashed) begin
        if (!prev.released)
          fail($sformatf("p%0d given to ctx %0d inum %0d %s while %s still maps it%s", p, c,
                         uop.dec.inum, uop.dec.op.name(), prev.show(),
                         prev.discarded ? " in the committed map" : ""));
        else if (!prev.discarded && !prev.committed)
          fail($sformatf("p%0d given to ctx %0d inum %0d %s while %s is uncommitted", p, c,
                         uop.dec.inum, uop.dec.op.name(), prev.show()));
        else if (!prev.discarded && !prev.drained && prev.groups_written() < GROUPS_PER_REG)
          fail($sformatf("p%0d given to ctx %0d inum %0d %s before %s wrote it (%0d of %0d groups)",
                         p, c, uop.dec.inum, uop.dec.op.name(), prev.show(),
                         prev.groups_written(), GROUPS_PER_REG));
      end
      alloc.preg = p;
      alloc.ctx = c;
      alloc.inum = uop.dec.inum;
      alloc.op = uop.dec.op;
      alloc.cycle = cycle;
      alloc.drained = is_drained(uop.dec.op);
      holder[p] = alloc;
      taken.push_back(alloc);
      allocations[c]++;
    end
    uncommitted[key] = taken;
  endfunction

  function string describe(int p);
    elk_preg_alloc alloc = holder[p];
    if (alloc == null) return "is free";
    if (alloc.squashed) return $sformatf("was freed with squashed %s", alloc.show());
    if (alloc.released) return $sformatf("%s held until a committed mapping replaced it",
                                         alloc.show());
    return $sformatf("%s holds", alloc.show());
  endfunction

  // The holder record of a committing instruction's register.
  function elk_preg_alloc own_alloc(elk_cmt_t cmt, int p);
    longint unsigned key = entry_key(cmt.ctx, cmt.inum);
    elk_preg_alloc taken[$];
    if (uncommitted.exists(key)) taken = uncommitted[key];
    foreach (taken[i]) if (taken[i].preg == p) return taken[i];
    return null;
  endfunction

  // The mapping enters the committed map of its context and releases the mappings in pold,
  // which that context must still hold.
  function void commit_mapping(elk_cmt_t map);
    longint unsigned key = entry_key(map.ctx, map.inum);
    elk_preg_alloc taken[$];
    if (!map.dst.valid) return;
    if (!uncommitted.exists(key)) begin
      fail($sformatf("ctx %0d inum %0d %s commits its mapping, but no uncommitted dispatch has it",
                     map.ctx, map.inum, map.op.name()));
      return;
    end
    map_commits++;
    taken = uncommitted[key];
    foreach (taken[i]) begin
      if (taken[i].mapped) fail($sformatf("%s commits its mapping twice", taken[i].show()));
      taken[i].mapped = 1;
    end
    for (int r = 0; r < map.dst.n; r++) begin
      int q = map.pold[r];
      if (holder[q] != null && holder[q].ctx == map.ctx && !holder[q].squashed &&
          !holder[q].released)
        holder[q].released = 1;
      else
        fail($sformatf("ctx %0d inum %0d %s commits a mapping over p%0d, which %s", map.ctx,
                       map.inum, map.op.name(), q, describe(q)));
    end
  endfunction

  // The commit needs its mapping committed, in the same cycle at the latest.
  function void retire(elk_cmt_t cmt);
    longint unsigned key = entry_key(cmt.ctx, cmt.inum);
    elk_preg_alloc taken[$];
    if (!cmt.dst.valid) return;
    if (release_at_commit) commit_mapping(cmt);
    if (!uncommitted.exists(key)) begin
      fail($sformatf("ctx %0d inum %0d %s commits, but no uncommitted dispatch has it", cmt.ctx,
                     cmt.inum, cmt.op.name()));
      return;
    end
    taken = uncommitted[key];
    uncommitted.delete(key);
    if (!taken[0].mapped)
      fail($sformatf("%s commits before its mapping", taken[0].show()));
    foreach (taken[i]) taken[i].committed = 1;
  endfunction

  // A flush discards every uncommitted instruction of the context. A register whose mapping
  // was not committed is free at once. A bus error can also discard instructions whose
  // mappings were committed, and their registers stay in the committed map with undefined
  // contents until a later committed mapping replaces them.
  function void squash(int c);
    longint unsigned keys[$];
    foreach (uncommitted[key]) if ((key >> 32) == c) keys.push_back(key);
    foreach (keys[k]) begin
      elk_preg_alloc taken[$] = uncommitted[keys[k]];
      foreach (taken[i]) begin
        if (taken[i].mapped) begin
          taken[i].discarded = 1;
          kept_mapped++;
        end else begin
          taken[i].squashed = 1;
        end
      end
      uncommitted.delete(keys[k]);
    end
  endfunction

  // END OF TEST
  // Committed gathers still owning their registers are checked at the end.
  function void finish();
    longint unsigned total = 0;
    foreach (owner[p]) check_owner(p);
    foreach (allocations[c]) total += allocations[c];
    $display("regmon: %0d commits (%0d groups) and %0d gathers checked, %0d drain writes, %0d errors",
             commits_checked, groups_checked, gathers_checked, drain_writes, errors);
    $display("regmon: %0d registers renamed and %0d MAC and ALU writes checked for sharing",
             total, mapped_writes);
    $display("regmon: %0d mappings committed, %0d registers of discarded instructions kept mapped",
             map_commits, kept_mapped);
    if (masked_entries != 0) $display("regmon: %0d masked QK entries checked", masked_entries);
  endfunction

  task run(virtual elk_tb_if vif);
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask
endclass
