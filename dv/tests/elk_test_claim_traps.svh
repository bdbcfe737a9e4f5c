// ONE CONTEXT CLAIMING A SHARED SEQUENCE
// Context 0 runs a sequence whose frames another sequence also maps, so every block starts
// with count 2. Its claims run alone, so the model takes them in program order.
virtual class elk_test_claim_one extends elk_test_claim;
  elk_cow_seq seq;
  elk_cow_seq other;
  elk_attn kernel;
  int fmt = KV_FP8;

  function new(elk_env env, string name);
    super.new(env, name);
  endfunction

  task new_pair(int tokens);
    sw.hold();
    seq = sw.new_sequence(fmt, tokens);
    other = sw.fork_sequence(seq);
    sw.release_hold();
    env.apb.write(APB_XLATE_INV, seq.seq_id);
    env.apb.write(APB_XLATE_INV, other.seq_id);
    kernel = sw.kernel_for(seq, 0, 0);
    kernel.ntokens = seq.tokens + 1;
  endtask

  // Configuration, and the tail block gathered so the translator holds the old entry.
  task prelude();
    bit [63:0] words[$];
    configure(kernel, words);
    words.push_back(tail_gather(kernel, seq.tokens - 1));
    env.issue_all(0, words);
    finish();
  endtask

  // Software's records after the claim of block b with the context's CLAIM_RESULT.
  function void claimed(int b);
    sw.claimed(seq, b, env.model.claim_result[0][31:0]);
  endfunction

  // The next token into the claimed block through its CLAIM_RESULT frame, then the tail read
  // back and dumped. A translator still holding the old entry would read the old frame.
  task append_and_read();
    bit [63:0] words[$];
    kernel = sw.kernel_for(seq, 0, 0);
    sw.append_words(seq, kernel, 0, words);
    seq.tokens++;
    kernel.ntokens = seq.tokens;
    configure(kernel, words);
    words.push_back(tail_gather(kernel, seq.tokens - 1, 4));
    dump(0, 4, 4, fmt, words);
    env.issue_all(0, words);
    finish();
  endtask

  task start();
    start_log();
    kit.watch();
    sw = new(env, 'h8_0000_0000, 12, 4);
    write_inputs();
    env.start_model();
    sw.program_registers($urandom_range(3));
  endtask
endclass

// PRECISE TRAPS
// Each CLAIM that traps is followed by a PV on a group already in its registers, which must not
// touch the accumulators. They are dumped after RESUME, then the words run again from the record.
class elk_test_claim_traps extends elk_test_claim_one;
  longint unsigned probs;

  function new(elk_env env);
    super.new(env, "claim_traps");
  endfunction

  function bit [63:0] pv();
    return encode(OP_PV, .vs1(0), .n(4), .vs2(16), .vs3(17));
  endfunction

  function void dump_accumulators(ref bit [63:0] words[$]);
    words.push_back(encode(OP_ACCRD, .vd(20), .n(4)));
    dump(0, 20, 4, KV_BF16, words);
    words.push_back(enc_cfg_vl(8, fmt));
  endfunction

  // CLAIM, PV and FENCE, trapping at the CLAIM with the given cause. repair runs between RESUME
  // and the restart, which sends restart_claim in place of the CLAIM.
  task trap_case(string label, bit [63:0] claim, int cause, int info, bit [63:0] restart_claim);
    bit [63:0] words[$];
    int model_first = env.model.claims.size();
    int log_first = env.axi.claim_log.size();
    int unsigned record;
    words.push_back(claim);
    words.push_back(pv());
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    record = env.model.ctx[0].inum;
    finish();
    if (!env.model.ctx[0].trap.valid || env.model.ctx[0].trap.cause != cause ||
        env.model.ctx[0].trap.info != info)
      env.fail($sformatf("%s: %s: the model's record is %s, not cause %0d information %0d", name,
                         label, env.model.ctx[0].trap.show(), cause, info));
    $display("%s: %s, record %s", name, label, env.model.ctx[0].trap.show());
    env.resume(0);
    words.delete();
    dump_accumulators(words);
    env.issue_all(0, words);
    finish();
    repair(label);
    words.delete();
    words.push_back(restart_claim);
    words.push_back(pv());
    words.push_back(encode(OP_FENCE));
    dump_accumulators(words);
    env.issue_all(0, words);
    finish();
    kit.check_since(model_first, log_first);
    claimed(restart_claim[15:0] >> 4);
  endtask

  virtual task repair(string label);
    case (label)
      "invalid entry": begin
        elk_bt_entry_t entry = seq.entries[1];
        entry.valid = 1;
        sw.hold();
        seq.entries[1] = entry;
        sw.write_entry(seq, 1);
        sw.release_hold();
        env.apb.write(APB_XLATE_INV, seq.seq_id);
      end
      "empty free ring": sw.append(sw.take_frame());
      "count 0": begin
        sw.hold();
        sw.set_count(seq.frame(2), 1);
        sw.release_hold();
      end
      default: ;
    endcase
  endtask

  task run();
    bit [63:0] words[$];
    elk_bt_entry_t entry;
    start();
    new_pair(32 + $urandom_range(15, 1));
    probs = ctx_region(0) + 'h70_0000;
    for (int e = 0; e < REG_BYTES / 2; e++) begin
      bf16_t value = random_bf16(1.0);
      sw.poke_byte(probs + 2 * e, value[7:0]);
      sw.poke_byte(probs + 2 * e + 1, value[15:8]);
    end
    sw.top_up();

    // V group and probabilities in place, one PV already in the accumulators
    configure(kernel, words);
    words.push_back(enc_cfg_vl(8, fmt));
    words.push_back(encode(OP_ACCCLR));
    words.push_back(enc_load(16, 2, probs));
    words.push_back(kernel.gather(0, 1, 0, 4 * REG_BYTES / 128));
    words.push_back(pv());
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();

    // INVALID ENTRY
    sw.hold();
    entry = seq.entries[1];
    entry.valid = 0;
    seq.entries[1] = entry;
    sw.write_entry(seq, 1);
    sw.release_hold();
    trap_case("invalid entry", enc_claim(16 + $urandom_range(15)), TRAP_BT_FAULT, 1,
              enc_claim(16 + $urandom_range(15)));

    // BOUNDS
    // The token one past the length, then the last token of the sequence.
    trap_case("bounds", enc_claim(seq.tokens + 1), TRAP_BOUNDS, seq.tokens + 1,
              enc_claim(seq.tokens));

    // EMPTY FREE RING
    sw.hold();
    env.claim_write(ADDR_FREE_HEAD, sw.tail);
    foreach (sw.ring[i]) sw.spare.push_back(sw.ring[i]);
    sw.ring.delete();
    sw.head = sw.tail;
    sw.release_hold();
    trap_case("empty free ring", enc_claim($urandom_range(15)), TRAP_NO_FRAME, 0,
              enc_claim($urandom_range(15)));

    // COUNT 0
    // Block 2 is private by now, with count 1.
    sw.hold();
    sw.set_count(seq.frame(2), 0);
    sw.release_hold();
    trap_case("count 0", enc_claim(32), TRAP_COUNT, 2, enc_claim(33));

    append_and_read();
    sw.check_tables(name, 1);
    kit.require('{"trap_bt_fault", "trap_bounds", "trap_no_frame", "trap_count", "copy", "keep"});
  endtask
endclass

// AXI ERRORS ON EACH ACCESS OF A CLAIM
// An error on the entry read is a block-table fault. Every other one is the imprecise bus
// error, and memory then holds what the claim had written up to the failing access. After
// RESUME the claim runs again from the record, and the count table must never fall below the
// mappings, although a frame may leak and a count may stay one high.
class elk_test_claim_errors extends elk_test_claim_one;
  function new(elk_env env);
    super.new(env, "claim_errors");
  endfunction

  task error_case(string kind, int line = 0);
    bit [63:0] words[$];
    elk_claim_rec rec;
    elk_claim_stage_e stage = STAGE_NONE;
    int b;
    int f;
    int g;
    bit is_write = kind == "copy_write" || kind == "count_new" || kind == "entry_write" ||
        kind == "count_old";
    longint unsigned target;
    int model_first;
    int log_first;
    int unsigned claim_inum;
    int updates = 0;
    int errors_before;
    string label = $sformatf("%s: %s", name, kind);

    new_pair(16 * $urandom_range(2) + $urandom_range(15, 1));
    prelude();
    // The count of the new frame must lie on a line of its own for the error on the old
    // frame's count, or the first update write would take it.
    if (kind == "count_old") begin
      sw.hold();
      env.claim_write(ADDR_FREE_HEAD, sw.tail);
      foreach (sw.ring[i]) sw.spare.push_back(sw.ring[i]);
      sw.ring.delete();
      sw.head = sw.tail;
      sw.release_hold();
      sw.append(sw.take_fresh(64));
    end
    sw.top_up();
    b = seq.tokens / 16;
    f = seq.frame(b);
    g = sw.ring[0];
    case (kind)
      "entry": target = seq.bt_base + 8 * b;
      "count", "count_old": target = sw.count_addr(f);
      "free": target = sw.free_base + 4 * sw.head;
      "copy_read": target = sw.frame_addr(f) + 64 * line;
      "copy_write": target = sw.frame_addr(g) + 64 * line;
      "count_new": target = sw.count_addr(g);
      "entry_write": target = seq.bt_base + 8 * b;
      default: env.fail($sformatf("no error case %s", kind));
    endcase
    target = elk_claim_rec::line_of(target);
    case (kind)
      "count_new": stage = STAGE_COUNT_NEW;
      "entry_write": stage = STAGE_ENTRY;
      "count_old": stage = STAGE_ALL;
      default: stage = STAGE_NONE;
    endcase
    if (is_write) env.axi.add_write_error(target, target + 64, 1, 1);
    else env.axi.add_read_error(target, target + 64, 1, 1);
    errors_before = is_write ? env.axi.error_writes.size() : env.axi.error_reads.size();

    model_first = env.model.claims.size();
    log_first = env.axi.claim_log.size();
    claim_inum = env.model.ctx[0].inum;
    if (kind == "entry") env.model.bt_fault_lines.push_back(target);
    words.push_back(enc_claim(seq.tokens - $urandom_range(seq.tokens % 16)));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    env.model.bt_fault_lines.delete();
    rec = env.model.claims[model_first];
    env.wait_idle();

    if ((is_write ? env.axi.error_writes.size() : env.axi.error_reads.size()) == errors_before) begin
      env.fail($sformatf("%s: no claim access met the error at line 0x%010h", label, target));
      return;
    end
    for (int i = log_first; i < env.axi.claim_log.size(); i++)
    if (env.axi.claim_log[i].write && env.axi.claim_log[i].strobe != '1) updates++;
    if (updates != int'(stage))
      env.fail($sformatf("%s: %0d update writes after the error, expected %0d", label, updates,
                         int'(stage)));
    if (kind != "entry") begin
      env.model.bus_error(0, claim_inum, target);
      env.model.claim_partial(rec, stage);
      if (stage == STAGE_NONE)
        $display("%s: %0d of %0d lines copied when the claim stopped", label,
                 kit.settle_copy(rec), rec.lines);
    end
    env.check_all();
    $display("%s: record %s", label, env.model.ctx[0].trap.show());
    elk_claim_cover::hit({"error_", kind});
    sw.sync_head();
    sw.resync();
    sw.check_tables(label, 0);

    // RESTART FROM THE RECORD
    model_first = env.model.claims.size();
    log_first = env.axi.claim_log.size();
    env.resume(0);
    words[0] = enc_claim(seq.tokens);
    env.issue_all(0, words);
    finish();
    kit.check_since(model_first, log_first);
    claimed(b);
    append_and_read();
    sw.check_tables(label, 0);
    $display("%s: restarted, %s", label, env.model.claims[model_first].show());
  endtask

  task run();
    int lines = (1 << 12) / 64;
    start();
    error_case("entry");
    error_case("count");
    error_case("free");
    error_case("copy_read", 0);
    error_case("copy_read", $urandom_range(lines - 2, 1));
    error_case("copy_read", lines - 1);
    error_case("copy_write", 0);
    error_case("copy_write", $urandom_range(lines - 2, 1));
    error_case("copy_write", lines - 1);
    error_case("count_new");
    error_case("entry_write");
    error_case("count_old");
    kit.require('{"error_entry", "error_count", "error_free", "error_copy_read",
                  "error_copy_write", "error_count_new", "error_entry_write", "error_count_old"});
  endtask
endclass

// FLUSH OF THE CLAIMING CONTEXT BY AN OLDER ACCESS
// A SCATTER whose line gets an error on B, or a GATHER whose read does, just ahead of a CLAIM of
// a shared block. The CLAIM starts once the older access has its response, and the error
// reaches commit a few cycles later, so the flush can meet the claim as it starts. The claim
// must then stop, write nothing and never complete, and run whole after RESUME.
class elk_test_claim_flush_older extends elk_test_claim_one;
  int rounds = 16;

  function new(elk_env env);
    super.new(env, "claim_flush_older");
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  task flush_case(int round);
    bit [63:0] words[$];
    bit by_store = round % 2 == 0;
    longint unsigned scratch = ctx_region(0) + 'h90_0000 + 'h1000 * round;
    int model_first;
    int log_first;
    int unsigned oldest;
    int unsigned claim_inum;
    int claim_reads = 0;
    bit [31:0] inum;
    string label = $sformatf("%s: round %0d, %s", name, round, by_store ? "store" : "gather");
    elk_claim_rec rec;

    new_pair(16 + $urandom_range(15, 1));
    prelude();
    sw.top_up();
    env.axi.write_latency_min = 2 + 4 * round;
    env.axi.write_latency_max = 2 + 4 * round;
    env.axi.ar_stall_pct = $urandom_range(30);

    words.push_back(enc_cfg_vl(REG_BYTES / 4, fmt));
    if (by_store) begin
      words.push_back(enc_load(8, 1, kernel.q_addr));
      words.push_back(enc_cfg_rbase(2, scratch));
      words.push_back(enc_cfg_rsize(2, 4096, 0));
      words.push_back(enc_scatter(8, 2, 2));
      env.axi.add_write_error(scratch, scratch + 4096);
    end else begin
      longint unsigned token = kernel.token_addr(seq.tokens - 1, 0);
      words.push_back(kernel.gather(12, 0, seq.tokens - 1, 1));
      env.axi.add_read_error(token, token + 128);
    end
    log_first = env.axi.claim_log.size();
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    claim_inum = env.model.ctx[0].inum - 2;
    oldest = claim_inum;
    rec = env.model.claims[$];
    env.wait_idle();

    // The claim is the oldest uncommitted instruction, or the gather if it had not committed.
    env.apb.read(APB_TRAP + 4, inum);
    if (!by_store && inum == oldest - 1) oldest--;
    if (by_store && env.axi.error_writes.size() != 0)
      env.model.bus_error(0, oldest, env.axi.error_writes[$]);
    else if (!by_store && env.axi.error_reads.size() != 0)
      env.model.bus_error(0, oldest, env.axi.error_reads[$]);
    else env.fail($sformatf("%s: the error was not injected", label));
    env.model.claim_partial(rec, STAGE_NONE);
    env.axi.write_errors.delete();
    env.axi.read_errors.delete();

    for (int i = log_first; i < env.axi.claim_log.size(); i++) begin
      elk_claim_access access = env.axi.claim_log[i];
      if (access.write || access.addr != elk_claim_rec::line_of(rec.entry_addr))
        env.fail($sformatf("%s: the flushed claim went on to %s", label, access.show()));
      else claim_reads++;
    end
    if (claim_reads != 0) elk_claim_cover::hit("flush_during_claim");
    $display("%s: write latency %0d, %0d claim reads before the flush, record %s", label,
             env.axi.write_latency_min, claim_reads, env.model.ctx[0].trap.show());
    env.check_all();

    // RESTART FROM THE RECORD
    env.resume(0);
    words.delete();
    model_first = env.model.claims.size();
    log_first = env.axi.claim_log.size();
    if (oldest != claim_inum) words.push_back(kernel.gather(12, 0, seq.tokens - 1, 1));
    words.push_back(enc_claim(seq.tokens));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    kit.check_since(model_first, log_first);
    claimed(seq.tokens / 16);
    sw.check_tables(label, 1);
  endtask

  task run();
    start();
    for (int round = 0; round < rounds; round++) flush_case(round);
    env.axi.write_latency_min = 10;
    env.axi.write_latency_max = 60;
    append_and_read();
    $display("%s: %0d of %0d flushes met a claim that had sent its entry read", name,
             elk_claim_cover::count("flush_during_claim"), rounds);
    kit.require('{"copy"});
  endtask
endclass
