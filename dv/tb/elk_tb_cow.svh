// SHARED PREFIX PAGES AS SOFTWARE KEEPS THEM
class elk_cow_seq;
  bit [7:0] seq_id;
  int fmt;
  int tokens;
  int kv_head;
  int head_shift;
  int k_off;
  int v_off;
  longint unsigned bt_base;
  bit [63:0] entries[$];

  function int frame(int b);
    elk_bt_entry_t entry = entries[b];
    return entry.frame;
  endfunction

  function int token_bytes();
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  function string show();
    string text = $sformatf("sequence %0d, %0d tokens, frames", seq_id, tokens);
    foreach (entries[b]) text = {text, $sformatf(" %0d", frame(b))};
    return text;
  endfunction
endclass

// Count table, free ring and block tables of one page size, written on both sides.
class elk_claim_sw;
  elk_env env;
  int page_shift;
  longint unsigned count_base;
  longint unsigned free_base;
  longint unsigned table_next;
  int unsigned free_size;
  int unsigned head;
  int unsigned tail;
  int counts[int];  // by frame, as software has them
  int ring[$];  // frames in the ring, the head's first
  int spare[$];  // frames with count 0 kept out of the ring
  int frame_next;
  elk_cow_seq seqs[$];

  function new(elk_env env, longint unsigned area, int page_shift, int free_size);
    this.env = env;
    this.page_shift = page_shift;
    this.free_size = free_size;
    count_base = area;
    free_base = area + 'h10_0000;
    table_next = area + 'h20_0000;
    frame_next = int'((area + 'h1_0000_0000) >> page_shift);
  endfunction

  // MEMORY ON BOTH SIDES
  function void poke_byte(longint unsigned addr, bit [7:0] value);
    env.mem.write_byte(addr & ADDR_MASK, value);
    if (env.model != null) env.model.mem.write_byte(addr & ADDR_MASK, value);
  endfunction

  function void poke_dword(longint unsigned addr, bit [63:0] value);
    for (int b = 0; b < 8; b++) poke_byte(addr + b, value[8*b+:8]);
  endfunction

  function longint unsigned count_addr(int frame);
    return (count_base + 2 * longint'(frame)) & ADDR_MASK;
  endfunction

  function longint unsigned frame_addr(int frame);
    return (longint'(frame) << page_shift) & ADDR_MASK;
  endfunction

  function int count_in_memory(int frame);
    return {env.mem.read_byte(count_addr(frame) + 1), env.mem.read_byte(count_addr(frame))};
  endfunction

  function void set_count(int frame, int value);
    counts[frame] = value;
    poke_byte(count_addr(frame), value[7:0]);
    poke_byte(count_addr(frame) + 1, value[15:8]);
  endfunction

  function void write_entry(elk_cow_seq s, int b);
    poke_dword(s.bt_base + 8 * b, s.entries[b]);
  endfunction

  // Whole frame of data in the sequence's format, so a copy is checked byte for byte.
  function void fill_frame(int frame, int fmt);
    longint unsigned base = frame_addr(frame);
    for (int b = 0; b < (1 << page_shift); b += 2) begin
      bit [15:0] value;
      case (fmt)
        KV_BF16: value = random_bf16(2.0);
        KV_FP8:  value = {random_e4m3(), random_e4m3()};
        default: value = {8'($urandom_range(254) - 127), 8'($urandom_range(254) - 127)};
      endcase
      poke_byte(base + b, value[7:0]);
      poke_byte(base + b + 1, value[15:8]);
    end
  endfunction

  // A frame never used before, skip numbers past the last one handed out.
  function int take_fresh(int skip = 0);
    int frame = frame_next + skip;
    frame_next = frame + 1;
    counts[frame] = 0;
    return frame;
  endfunction

  function int take_frame();
    int frame;
    if (spare.size() == 0) return take_fresh();
    frame = spare.pop_front();
    counts[frame] = 0;
    return frame;
  endfunction

  // REGISTERS
  // An empty ring from word start on.
  task program_registers(int unsigned start = 0);
    head = start;
    tail = start;
    ring.delete();
    hold();
    restore_registers();
    release_hold();
  endtask

  // The registers from software's records, as after a reset.
  task restore_registers();
    env.claim_write(ADDR_COUNT_BASE_LO, count_base[31:0]);
    env.claim_write(ADDR_COUNT_BASE_HI, 32'(count_base[39:32]));
    env.claim_write(ADDR_FREE_BASE_LO, free_base[31:0]);
    env.claim_write(ADDR_FREE_BASE_HI, 32'(free_base[39:32]));
    env.claim_write(ADDR_FREE_SIZE, free_size);
    env.claim_write(ADDR_FREE_HEAD, head);
    env.claim_write(ADDR_FREE_TAIL, tail);
  endtask

  // Claims held off, and none running, before software edits counts and tables.
  task hold();
    bit [31:0] ctrl;
    int polls = 0;
    env.claim_write(ADDR_CLAIM_CTRL, 1);
    do begin
      env.apb.read(ADDR_CLAIM_CTRL, ctrl);
      polls++;
    end while (ctrl[1] && polls < 5000);
    if (ctrl != 32'h1) env.fail($sformatf("CLAIM_CTRL reads %08h after setting hold", ctrl));
  endtask

  task release_hold();
    env.claim_write(ADDR_CLAIM_CTRL, 0);
  endtask

  // FREE RING
  // The word is in memory before FREE_TAIL moves past it. Bits 31:28 are noise the engine ignores.
  task append(int frame);
    longint unsigned addr = (free_base + 4 * tail) & ADDR_MASK;
    bit [31:0] word = {4'($urandom), 28'(frame)};
    for (int b = 0; b < 4; b++) poke_byte(addr + b, word[8*b+:8]);
    tail = (tail + 1 == free_size) ? 0 : tail + 1;
    ring.push_back(frame);
    env.claim_write(ADDR_FREE_TAIL, tail);
  endtask

  task top_up(int most = 1 << 30);
    while (ring.size() < free_size - 1 && ring.size() < most) append(take_frame());
  endtask

  function void took(int frame);
    if (ring.size() == 0 || ring[0] != frame)
      env.fail($sformatf("claim took frame %0d, the ring's head holds %0d", frame, (ring.size() == 0) ?
                         -1 : ring[0]));
    else void'(ring.pop_front());
    head = (head + 1 == free_size) ? 0 : head + 1;
  endfunction

  // The ring as far as the design has taken it, for after a claim was cut short.
  task sync_head();
    bit [31:0] value;
    env.apb.read(ADDR_FREE_HEAD, value);
    while (head != value && ring.size() != 0) begin
      void'(ring.pop_front());
      head = (head + 1 == free_size) ? 0 : head + 1;
    end
    if (head != value) env.fail($sformatf("FREE_HEAD %0d, software expects %0d", value, head));
  endtask

  // SEQUENCES
  function bit [63:0] make_entry(int frame, int fmt);
    elk_bt_entry_t entry;
    entry.frame = frame;
    entry.valid = 1;
    entry.reserved = 3'($urandom);
    entry.k_scale = (fmt == KV_INT8) ? f32_to_bf16(real_to_f32(random_real(0.005, 0.02))) : 16'h3f80;
    entry.v_scale = (fmt == KV_INT8) ? f32_to_bf16(real_to_f32(random_real(0.005, 0.02))) : 16'h3f80;
    return entry;
  endfunction

  // A sequence of its own frames, each with count 1. K and V share the page where the page holds
  // only one of them.
  function elk_cow_seq new_sequence(int fmt, int tokens);
    elk_cow_seq s = new();
    s.seq_id = elk_attn::next_seq_id++;
    s.fmt = fmt;
    s.tokens = tokens;
    s.bt_base = table_next;
    table_next += 'h1000;
    s.head_shift = (fmt == KV_BF16) ? 12 : 11;
    s.kv_head = (fmt == KV_BF16) ? 0 : $urandom_range(1);
    s.k_off = 0;
    s.v_off = (page_shift > 12) ? 1 : 0;
    if (page_shift > 12) begin
      s.head_shift = 13;
      s.kv_head = 0;
    end
    for (int b = 0; b < (tokens + 15) / 16 || b == 0; b++) extend(s);
    poke_dword(s.bt_base + 8 * s.entries.size(), '0);
    seqs.push_back(s);
    return s;
  endfunction

  // A new block on a fresh frame, for a token that starts a page.
  function void extend(elk_cow_seq s);
    int frame = take_frame();
    fill_frame(frame, s.fmt);
    set_count(frame, 1);
    s.entries.push_back(make_entry(frame, s.fmt));
    write_entry(s, s.entries.size() - 1);
    poke_dword(s.bt_base + 8 * s.entries.size(), '0);
  endfunction

  function elk_cow_seq fork_sequence(elk_cow_seq parent);
    elk_cow_seq child = new();
    child.seq_id = elk_attn::next_seq_id++;
    child.fmt = parent.fmt;
    child.tokens = parent.tokens;
    child.kv_head = parent.kv_head;
    child.head_shift = parent.head_shift;
    child.k_off = parent.k_off;
    child.v_off = parent.v_off;
    child.bt_base = table_next;
    table_next += 'h1000;
    child.entries = parent.entries;
    foreach (child.entries[b]) begin
      write_entry(child, b);
      set_count(child.frame(b), counts[child.frame(b)] + 1);
    end
    poke_dword(child.bt_base + 8 * child.entries.size(), '0);
    seqs.push_back(child);
    return child;
  endfunction

  // Frames whose count falls to 0 go to freed.
  function void free_sequence(elk_cow_seq s, ref int freed[$]);
    foreach (s.entries[b]) begin
      int frame = s.frame(b);
      set_count(frame, counts[frame] - 1);
      if (counts[frame] == 0) freed.push_back(frame);
      poke_dword(s.bt_base + 8 * b, '0);
    end
    foreach (seqs[i])
    if (seqs[i] == s) begin
      seqs.delete(i);
      break;
    end
  endfunction

  // Records after a committed CLAIM of block b, from its CLAIM_RESULT.
  function void claimed(elk_cow_seq s, int b, bit [31:0] result);
    elk_bt_entry_t entry = s.entries[b];
    if (!result[30]) return;
    counts[entry.frame]--;
    counts[result[27:0]] = 1;
    took(result[27:0]);
    entry.frame = result[27:0];
    s.entries[b] = entry;
  endfunction

  // Tables and counts as the design's memory holds them, after a claim was cut short.
  function void resync();
    foreach (seqs[i])
    foreach (seqs[i].entries[b]) seqs[i].entries[b] = env.mem.read_dword(seqs[i].bt_base + 8 * b);
    foreach (counts[frame]) counts[frame] = count_in_memory(frame);
  endfunction

  // The count table against the tables in the design's memory. A count below the frame's
  // mappings fails, so no frame is ever mapped twice with count 1. With exact set, every count
  // and entry must also equal software's records, which leak nothing in a clean run.
  function void check_tables(string label, bit exact);
    int mapped[int];
    int errors = 0;
    foreach (seqs[i])
    foreach (seqs[i].entries[b]) begin
      elk_bt_entry_t entry = env.mem.read_dword(seqs[i].bt_base + 8 * b);
      if (!entry.valid) begin
        env.fail($sformatf("%s: sequence %0d block %0d invalid in memory", label,
                           seqs[i].seq_id, b));
        continue;
      end
      if (exact && entry != seqs[i].entries[b])
        env.fail($sformatf("%s: sequence %0d block %0d entry %016h, software wrote %016h", label,
                           seqs[i].seq_id, b, entry, seqs[i].entries[b]));
      mapped[entry.frame] = mapped.exists(entry.frame) ? mapped[entry.frame] + 1 : 1;
    end
    foreach (mapped[frame]) begin
      int count = count_in_memory(frame);
      if (count < mapped[frame]) begin
        errors++;
        env.fail($sformatf("%s: frame %0d mapped by %0d tables has count %0d", label, frame,
                           mapped[frame], count));
      end
    end
    foreach (ring[i]) begin
      if (mapped.exists(ring[i]))
        env.fail($sformatf("%s: frame %0d in the free ring is mapped", label, ring[i]));
      if (count_in_memory(ring[i]) != 0)
        env.fail($sformatf("%s: frame %0d in the free ring has count %0d", label, ring[i],
                           count_in_memory(ring[i])));
    end
    if (exact)
      foreach (counts[frame])
      if (count_in_memory(frame) != counts[frame])
        env.fail($sformatf("%s: frame %0d count %0d, software's record %0d", label, frame,
                           count_in_memory(frame), counts[frame]));
    $display("%s: %0d frames mapped, %0d in the free ring, counts %s", label, mapped.size(),
             ring.size(), exact ? "exact" : "no lower than the mappings");
  endfunction

  // KERNEL AND APPEND
  // Attention over the sequence on context c. Each slot of a context has its own output ring.
  function elk_attn kernel_for(elk_cow_seq s, int c, int slot);
    elk_attn kernel = new(c, s.fmt, s.tokens);
    kernel.seq_id = s.seq_id;
    kernel.page_shift = page_shift;
    kernel.k_off = s.k_off;
    kernel.v_off = s.v_off;
    kernel.kv_head = s.kv_head;
    kernel.head_shift = s.head_shift;
    kernel.bt_base = s.bt_base;
    kernel.frames = new[s.entries.size()];
    foreach (kernel.frames[b]) kernel.frames[b] = s.frame(b);
    kernel.out_base = kernel.region + 'h30_0000 + 'h4000 * slot;
    kernel.out_size = 4096 + 64 * $urandom_range(64);
    kernel.out_wptr = 4 * $urandom_range(kernel.out_size / 4 - 1);
    return kernel;
  endfunction

  // The next token of the sequence through rings 1 and 2, laid over its page slots, by SCATTER
  // of raw bytes or by QSCATTER from BF16.
  function void append_words(elk_cow_seq s, elk_attn kernel, int slot, ref bit [63:0] words[$]);
    int t = s.tokens;
    int tb = s.token_bytes();
    longint unsigned staging = kernel.region + 'h60_0000 + 'h1000 * slot;
    for (int kv = 0; kv < ((s.k_off == s.v_off) ? 1 : 2); kv++) begin
      longint unsigned token = kernel.token_addr(t, kv);
      bit quantize = s.fmt != KV_BF16 && $urandom_range(1);
      int bytes = quantize ? 256 : tb;
      int regs = (bytes + REG_BYTES - 1) / REG_BYTES;
      words.push_back(enc_cfg_rbase(1 + kv, token - (t % 16) * tb));
      words.push_back(enc_cfg_rsize(1 + kv, 16 * tb, (t % 16) * tb));
      for (int b = 0; b < bytes; b += 2) begin
        bit [15:0] value;
        if (quantize || s.fmt == KV_BF16) value = random_bf16(quantize ? 0.5 : 2.0);
        else if (s.fmt == KV_FP8) value = {random_e4m3(), random_e4m3()};
        else value = {8'($urandom_range(254) - 127), 8'($urandom_range(254) - 127)};
        poke_byte(staging + 512 * kv + b, value[7:0]);
        poke_byte(staging + 512 * kv + b + 1, value[15:8]);
      end
      words.push_back(enc_load(0, regs, staging + 512 * kv));
      if (quantize) begin
        elk_bt_entry_t entry = s.entries[t/16];
        bf16_t scale = kv ? entry.v_scale : entry.k_scale;
        bf16_t qm = (s.fmt == KV_INT8) ?
            f32_to_bf16(real_to_f32(1.0 / f32_to_real(bf16_to_f32(scale)))) : 16'h3f80;
        words.push_back(enc_cfg_vl(REG_BYTES / 2, s.fmt));
        for (int r = 0; r < regs; r++) words.push_back(enc_qscatter(r, 1 + kv, s.fmt, qm));
      end else begin
        words.push_back(enc_cfg_vl(((tb < REG_BYTES) ? tb : REG_BYTES) / 4, s.fmt));
        for (int r = 0; r < regs; r++) words.push_back(enc_scatter(r, 1 + kv, 2));
      end
    end
  endfunction
endclass

// CLAIM CHECKS SHARED BY THE TESTS
class elk_claim_kit;
  elk_env env;
  string name;
  longint unsigned accepted_at[NUM_CTX];  // cycle the last CLAIM word of the context was taken

  function new(elk_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  task watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n && env.vif.cmd_valid && env.vif.cmd_ready[env.vif.cmd_ctx] &&
            env.vif.cmd_word[63:58] == OP_CLAIM)
          accepted_at[env.vif.cmd_ctx] = env.axi.cycle;
      end
    join_none
  endtask

  // Context c of the design: CLAIM_RESULT in 63:0 and the trap record.
  task read_state(int c, output bit [63:0] result, output bit [31:0] trap[4]);
    env.apb.read(ADDR_CLAIM_RESULT + 8 * c, result[31:0]);
    env.apb.read(ADDR_CLAIM_RESULT + 8 * c + 4, result[63:32]);
    for (int i = 0; i < 4; i++) env.apb.read(APB_TRAP + 16 * c + 4 * i, trap[i]);
  endtask

  function bit model_agrees(int c, bit [63:0] result, bit [31:0] trap[4]);
    elk_trap_rec want = env.model.ctx[c].trap;
    if (env.model.claim_result[c] != result || trap[0][31] != want.valid) return 0;
    if (!want.valid) return 1;
    return trap[0][2:0] == want.cause && trap[1] == want.inum &&
        {trap[3][7:0], trap[2]} == want.info;
  endfunction

  // Every permutation of n by its number.
  static function void permutation(int n, int number, ref int order[$]);
    int pool[$];
    order.delete();
    for (int i = 0; i < n; i++) pool.push_back(i);
    for (int i = n; i > 0; i--) begin
      int fact = 1;
      for (int k = 2; k < i; k++) fact *= k;
      order.push_back(pool[number/fact]);
      pool.delete(number / fact);
      number %= fact;
    end
  endfunction

  // One CLAIM for each context named, sent to the design only. Once every context is idle the
  // claims run in the model in the order that gives the design's results and trap records, and
  // recs gets them in that order. The design's order is free, so this is the check that its
  // outcome is one of the allowed ones.
  task wave(int ctxs[$], bit [63:0] words[$], ref elk_claim_rec recs[$], input bit check = 1);
    int log_first = env.axi.claim_log.size();
    bit [63:0] result[NUM_CTX];
    bit [31:0] trap[NUM_CTX][4];
    int factorial = 1;
    int order[$];
    bit found = 0;
    elk_model_mark saved;
    foreach (ctxs[i]) env.cmd.push(ctxs[i], words[i]);
    env.wait_idle();
    foreach (ctxs[i]) read_state(ctxs[i], result[ctxs[i]], trap[ctxs[i]]);

    for (int k = 2; k <= ctxs.size(); k++) factorial *= k;
    env.model.mark(saved);
    for (int p = 0; p < factorial && !found; p++) begin
      permutation(ctxs.size(), p, order);
      foreach (order[i]) void'(env.model_issue(ctxs[order[i]], words[order[i]]));
      found = 1;
      foreach (ctxs[i]) found &= model_agrees(ctxs[i], result[ctxs[i]], trap[ctxs[i]]);
      if (!found) env.model.rewind(saved);
    end
    if (!found) begin
      foreach (ctxs[i])
      env.fail($sformatf(
               "%s: no order of the claims gives ctx %0d CLAIM_RESULT %016h and record %08h %0d %08h",
               name, ctxs[i], result[ctxs[i]], trap[ctxs[i]][0], trap[ctxs[i]][1],
               trap[ctxs[i]][2]));
      permutation(ctxs.size(), 0, order);
      foreach (order[i]) void'(env.model_issue(ctxs[order[i]], words[order[i]]));
    end
    recs.delete();
    for (int i = saved.claims; i < env.model.claims.size(); i++) begin
      recs.push_back(env.model.claims[i]);
      elk_claim_cover::note(env.model.claims[i]);
      $display("%s: claim %0d of the wave, %s", name, i - saved.claims, env.model.claims[i].show());
    end
    note_race(recs);
    if (check) check_accesses(recs, log_first);
  endtask

  // Two claims of one frame whose words were taken within 16 cycles of each other.
  function void note_race(elk_claim_rec recs[$]);
    foreach (recs[i])
    foreach (recs[j]) begin
      longint unsigned a = accepted_at[recs[i].ctx];
      longint unsigned b = accepted_at[recs[j].ctx];
      if (i < j && recs[i].cause == TRAP_NONE && recs[j].cause == TRAP_NONE &&
          recs[i].frame == recs[j].frame && recs[i].ctx != recs[j].ctx &&
          ((a > b) ? a - b : b - a) <= 16)
        elk_claim_cover::hit("race");
    end
  endfunction

  // The claim transfers on AXI from log_first on against the claims in recs, in order: every
  // line and strobe, one claim at a time, the entry, count and ring reads one after another on
  // slot 0, each copy line written after it was read, and the update writes after every copy
  // write and each after the previous one's B.
  function void check_accesses(elk_claim_rec recs[$], int log_first);
    elk_claim_access reads[$];
    elk_claim_access writes[$];
    int r = 0;
    int w = 0;
    longint unsigned previous_end = 0;
    for (int i = log_first; i < env.axi.claim_log.size(); i++)
    if (env.axi.claim_log[i].write) writes.push_back(env.axi.claim_log[i]);
    else reads.push_back(env.axi.claim_log[i]);

    foreach (recs[k]) begin
      elk_claim_rec rec = recs[k];
      longint unsigned lines[$];
      longint unsigned write_lines[$];
      bit [63:0] strobes[$];
      elk_claim_access mine[$];
      longint unsigned copies_done = 0;
      int first_read = r;
      rec.expected_reads(lines);
      rec.expected_writes(write_lines, strobes);
      foreach (lines[i]) begin
        elk_claim_access seen;
        if (r >= reads.size()) begin
          env.fail($sformatf("%s: claim %s: read %0d of line 0x%010h never seen", name, rec.show(),
                             i, lines[i]));
          break;
        end
        seen = reads[r];
        r++;
        mine.push_back(seen);
        if (seen.addr != lines[i])
          env.fail($sformatf("%s: claim %s: read %0d of line 0x%010h, expected 0x%010h", name,
                             rec.show(), i, seen.addr, lines[i]));
        if (i < 3 && seen.id != CLAIM_ID_BASE)
          env.fail($sformatf("%s: claim %s: read %0d on ARID %0d, not slot 0", name, rec.show(),
                             i, seen.id));
        if (i > 0 && i <= 3 && seen.cycle <= reads[r-2].done_cycle)
          env.fail($sformatf("%s: claim %s: read %0d at cycle %0d before read %0d returned at %0d",
                             name, rec.show(), i, seen.cycle, i - 1, reads[r-2].done_cycle));
        if (i == 0 && seen.cycle <= previous_end)
          env.fail($sformatf("%s: claim %s started at cycle %0d, before the last one ended at %0d",
                             name, rec.show(), seen.cycle, previous_end));
      end
      foreach (write_lines[i]) begin
        elk_claim_access seen;
        if (w >= writes.size()) begin
          env.fail($sformatf("%s: claim %s: write %0d of line 0x%010h never seen", name,
                             rec.show(), i, write_lines[i]));
          break;
        end
        seen = writes[w];
        w++;
        mine.push_back(seen);
        if (seen.addr != write_lines[i] || seen.strobe != strobes[i])
          env.fail($sformatf(
                   "%s: claim %s: write %0d of line 0x%010h strobe %016h, expected 0x%010h strobe %016h",
                   name, rec.show(), i, seen.addr, seen.strobe, write_lines[i], strobes[i]));
        if (i < rec.lines) begin
          if (first_read + 3 + i < r && seen.cycle <= reads[first_read+3+i].done_cycle)
            env.fail($sformatf("%s: claim %s: copy line %0d written at cycle %0d before its read returned",
                               name, rec.show(), i, seen.cycle));
          if (seen.done_cycle > copies_done) copies_done = seen.done_cycle;
        end else if (i == rec.lines) begin
          if (seen.cycle <= copies_done)
            env.fail($sformatf("%s: claim %s: count of the new frame written at cycle %0d, a copy write had its B at %0d",
                               name, rec.show(), seen.cycle, copies_done));
        end else if (seen.cycle <= writes[w-2].done_cycle) begin
          env.fail($sformatf("%s: claim %s: update write %0d at cycle %0d before the B of the one before at %0d",
                             name, rec.show(), i - rec.lines, seen.cycle, writes[w-2].done_cycle));
        end
      end
      foreach (mine[i]) begin
        if (mine[i].done_cycle == 0)
          env.fail($sformatf("%s: claim %s: %s never completed", name, rec.show(), mine[i].show()));
        if (mine[i].done_cycle > previous_end) previous_end = mine[i].done_cycle;
      end
    end
    for (; r < reads.size(); r++)
    env.fail($sformatf("%s: claim read no claim asked for: %s", name, reads[r].show()));
    for (; w < writes.size(); w++)
    env.fail($sformatf("%s: claim write no claim asked for: %s", name, writes[w].show()));
  endfunction

  // Claims the model ran from model_first on, each on its own, against the log from log_first.
  function void check_since(int model_first, int log_first);
    elk_claim_rec recs[$];
    for (int i = model_first; i < env.model.claims.size(); i++) begin
      recs.push_back(env.model.claims[i]);
      elk_claim_cover::note(env.model.claims[i]);
    end
    check_accesses(recs, log_first);
  endfunction

  // After a claim cut short in its copy the bytes of the target are undefined, so the model
  // takes the design's lines. Returns the lines that hold the copy.
  function int settle_copy(elk_claim_rec rec);
    int copied = 0;
    int other = 0;
    for (int i = 0; i < rec.lines; i++) begin
      longint unsigned to = ((rec.target >> 6) + i) & (ADDR_MASK >> 6);
      longint unsigned from = ((rec.source >> 6) + i) & (ADDR_MASK >> 6);
      bit [511:0] seen = env.mem.lines.exists(to) ? env.mem.lines[to] : '0;
      bit [511:0] source = env.model.mem.lines.exists(from) ? env.model.mem.lines[from] : '0;
      if (seen == source) copied++;
      else if (seen != rec.target_before[i]) other++;
      env.model.mem.lines[to] = seen;
    end
    if (other != 0)
      $display("%s: %0d lines of frame %0d hold neither their old bytes nor the copy", name,
               other, rec.new_frame);
    return copied;
  endfunction

  function void require(string points[$]);
    string missed[$];
    elk_claim_cover::report(name);
    if (elk_claim_cover::missing(points, missed) != 0)
      env.fail($sformatf("%s: cover points not reached: %p", name, missed));
  endfunction
endclass
