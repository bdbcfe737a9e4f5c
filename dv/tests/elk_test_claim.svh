// COPY-ON-WRITE SHARED PREFIX PAGES
virtual class elk_test_claim extends elk_test_directed;
  elk_claim_kit kit;
  elk_claim_sw sw;
  longint unsigned dump_wptr[NUM_CTX];

  function new(elk_env env, string name);
    super.new(env, name);
    kit = new(env, name);
  endfunction

  // Query, constants and mask of every context, before the model takes its copy.
  function void write_inputs();
    for (int c = 0; c < NUM_CTX; c++) begin
      elk_attn kernel = new(c, KV_BF16, 16);
      kernel.write_inputs(env.mem);
    end
  endfunction

  // A group scattered to ring 3, which runs on through a dump area of the context.
  function void dump(int c, int base, int n, int fmt, ref bit [63:0] words[$]);
    longint unsigned area = ctx_region(c) + 'h80_0000;
    words.push_back(enc_cfg_rbase(3, area));
    words.push_back(enc_cfg_rsize(3, dump_size, dump_wptr[c]));
    words.push_back(enc_cfg_vl(REG_BYTES / 4, fmt));
    for (int r = 0; r < n; r++) words.push_back(enc_scatter(base + r, 3, 2));
    dump_wptr[c] = (dump_wptr[c] + n * REG_BYTES) % dump_size;
  endfunction

  // Configuration of the sequence on context c, with the length of the kernel.
  function void configure(elk_attn kernel, ref bit [63:0] words[$]);
    seq_setup(kernel, kernel.c, words);
  endfunction

  // The last tokens of a block, up to a group's capacity, ending at token last.
  function bit [63:0] tail_gather(elk_attn kernel, int last, int vd = 0);
    int capacity = 4 * REG_BYTES / kernel.token_bytes();
    int t0 = (last - capacity + 1 > 16 * (last / 16)) ? last - capacity + 1 : 16 * (last / 16);
    return kernel.gather(vd, 0, t0, last - t0 + 1);
  endfunction

  // Every context idle, checked against the model, and the tables against the counts.
  task settle(string label, bit exact = 1);
    finish();
    expect_no_trap();
    sw.check_tables(label, exact);
  endtask
endclass

// FORKS, CLAIMS, APPENDS AND ATTENTION
// Each round forks a parent into two to four sequences that share its frames, the last one
// partly filled. Every sequence claims its tail block, appends a token through a ring laid over
// the frame that CLAIM_RESULT names, and runs attention over all of its tokens. The next round
// keeps one sequence as its parent, or starts a new one, and frees the rest, so frames return
// to a ring of six words that wraps every few rounds.
class elk_test_claim_fork extends elk_test_claim;
  int rounds = 6;

  function new(elk_env env);
    super.new(env, "claim_fork");
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  task free_all(ref elk_cow_seq live[$], input elk_cow_seq keep, ref int freed[$]);
    elk_cow_seq kept[$];
    foreach (live[i]) begin
      if (live[i] == keep) begin
        kept.push_back(keep);
        continue;
      end
      sw.free_sequence(live[i], freed);
      env.apb.write(APB_XLATE_INV, live[i].seq_id);
    end
    live = kept;
  endtask

  task round(int number, ref elk_cow_seq live[$]);
    elk_cow_seq group[$];
    elk_cow_seq parent;
    int freed[$];
    int k = $urandom_range(4, 2);
    bit [63:0] words[NUM_CTX][$];
    string label = $sformatf("%s: round %0d", name, number);

    // FORK
    sw.hold();
    if (live.size() == 0 || $urandom_range(3) == 0 || live[0].tokens > 56) begin
      free_all(live, null, freed);
      parent = sw.new_sequence($urandom_range(2), 16 * $urandom_range(2) + $urandom_range(15, 1));
    end else begin
      parent = live[$urandom_range(live.size() - 1)];
      free_all(live, parent, freed);
    end
    if (parent.tokens % 16 == 0) sw.extend(parent);
    group.push_back(parent);
    for (int i = 1; i < k; i++) group.push_back(sw.fork_sequence(parent));
    sw.release_hold();
    foreach (group[i]) env.apb.write(APB_XLATE_INV, group[i].seq_id);
    foreach (freed[i])
    if (sw.ring.size() < sw.free_size - 1) sw.append(freed[i]);
    else sw.spare.push_back(freed[i]);
    sw.top_up();
    group.shuffle();
    $display("%s: %0d sequences fork %s, format %0d, ring of %0d frames from word %0d", label, k,
             parent.show(), parent.fmt, sw.ring.size(), sw.head);

    // CLAIMS
    // Each context warms the translator with its tail block first, so a missing invalidate
    // would leave the gathers below on the old frame.
    for (int first = 0; first < group.size(); first += NUM_CTX) begin
      int ctxs[$];
      bit [63:0] claims[$];
      elk_claim_rec recs[$];
      for (int i = first; i < group.size() && i < first + NUM_CTX; i++) begin
        bit [63:0] pre[$];
        elk_cow_seq s = group[i];
        elk_attn kernel = sw.kernel_for(s, i - first, 0);
        kernel.ntokens = s.tokens + 1;
        configure(kernel, pre);
        if (s.tokens % 16 != 0) pre.push_back(tail_gather(kernel, s.tokens - 1));
        env.issue_all(i - first, pre);
        ctxs.push_back(i - first);
        claims.push_back(enc_claim(s.tokens));
      end
      kit.wave(ctxs, claims, recs);
      foreach (recs[i]) begin
        elk_cow_seq s = group[first+recs[i].ctx];
        sw.claimed(s, s.tokens / 16, env.model.claim_result[recs[i].ctx]);
      end
    end

    // APPENDS AND ATTENTION
    foreach (group[i]) begin
      elk_cow_seq s = group[i];
      int c = i % NUM_CTX;
      elk_attn kernel = sw.kernel_for(s, c, i / NUM_CTX);
      sw.append_words(s, kernel, i / NUM_CTX, words[c]);
      s.tokens++;
      kernel.ntokens = s.tokens;
      kernel.build_program();
      foreach (kernel.words[w]) words[c].push_back(kernel.words[w]);
    end
    for (int c = 0; c < NUM_CTX; c++) env.issue_all(c, words[c]);
    settle(label);
    live = group;
  endtask

  task run();
    elk_cow_seq live[$];
    start_log();
    kit.watch();
    sw = new(env, 'h8_0000_0000, 12, 6);
    write_inputs();
    env.start_model();
    sw.program_registers(3);
    sw.top_up();
    for (int r = 0; r < rounds; r++) round(r, live);
    kit.require('{"copy", "keep", "ring_wrap"});
  endtask
endclass

// CLAIMS OF ONE FRAME FROM SEVERAL CONTEXTS AT ONCE
// The contexts send their CLAIM words together with nothing older to wait for, so the claims
// meet at the engine within a few cycles. Either order is allowed, and the wave check finds the
// order whose outcome the design shows.
class elk_test_claim_race extends elk_test_claim;
  elk_claim_sw small_pages;
  elk_claim_sw large_pages;

  function new(elk_env env);
    super.new(env, "claim_race");
  endfunction

  // Sequences mapping one frame at the given count, with the contexts that run each. Contexts
  // after the sequences name the first sequence again.
  task race(string label, int sequences, int contexts, int count);
    elk_cow_seq group[$];
    elk_cow_seq of_ctx[NUM_CTX];
    elk_attn kernels[NUM_CTX];
    int ctxs[$];
    bit [63:0] claims[$];
    elk_claim_rec recs[$];
    int freed[$];
    int b;
    int fmt = $urandom_range(2);

    sw.hold();
    group.push_back(sw.new_sequence(fmt, 16 + $urandom_range(14, 1)));
    for (int i = 1; i < sequences; i++) group.push_back(sw.fork_sequence(group[0]));
    b = group[0].tokens / 16;
    if (count != sequences) sw.set_count(group[0].frame(b), count);
    sw.release_hold();
    foreach (group[i]) env.apb.write(APB_XLATE_INV, group[i].seq_id);
    sw.top_up();
    $display("%s: %s, count %0d, %0d contexts", label, group[0].show(), count, contexts);

    for (int c = 0; c < contexts; c++) begin
      bit [63:0] pre[$];
      of_ctx[c] = group[(c < sequences) ? c : 0];
      kernels[c] = sw.kernel_for(of_ctx[c], c, 0);
      kernels[c].ntokens = of_ctx[c].tokens + 1;
      configure(kernels[c], pre);
      env.issue_all(c, pre);
      ctxs.push_back(c);
      claims.push_back(enc_claim(of_ctx[c].tokens - $urandom_range(of_ctx[c].tokens % 16)));
    end
    kit.wave(ctxs, claims, recs);
    // In the engine's order, so that frames leave the ring as software expects
    foreach (recs[i]) begin
      $display("%s: ctx %0d sent its claim %0d cycles after ctx %0d", label, recs[i].ctx,
               longint'(kit.accepted_at[recs[i].ctx]) - longint'(kit.accepted_at[recs[0].ctx]),
               recs[0].ctx);
      sw.claimed(of_ctx[recs[i].ctx], b, env.model.claim_result[recs[i].ctx][31:0]);
    end

    // Each sequence appends a token into the frame it now maps, then every context reads its
    // block back.
    foreach (group[i]) begin
      bit [63:0] words[$];
      elk_attn kernel = sw.kernel_for(group[i], i, 0);
      sw.append_words(group[i], kernel, 0, words);
      words.push_back(encode(OP_FENCE));
      env.issue_all(i, words);
    end
    finish();
    foreach (group[i]) group[i].tokens++;
    for (int c = 0; c < contexts; c++) begin
      bit [63:0] words[$];
      elk_attn kernel = sw.kernel_for(of_ctx[c], c, 0);
      configure(kernel, words);
      words.push_back(tail_gather(kernel, of_ctx[c].tokens - 1, 4));
      dump(c, 4, 4, of_ctx[c].fmt, words);
      if (kernel.k_off != kernel.v_off) begin
        words.push_back(kernel.gather(8, 1, of_ctx[c].tokens - 1, 1));
        dump(c, 8, 4, of_ctx[c].fmt, words);
      end
      env.issue_all(c, words);
    end
    settle(label, 1);

    sw.hold();
    foreach (group[i]) sw.free_sequence(group[i], freed);
    sw.release_hold();
    foreach (group[i]) env.apb.write(APB_XLATE_INV, group[i].seq_id);
    foreach (freed[i]) sw.spare.push_back(freed[i]);
  endtask

  task use_pool(elk_claim_sw pool);
    sw = pool;
    sw.program_registers($urandom_range(sw.free_size - 1));
  endtask

  task run();
    start_log();
    kit.watch();
    small_pages = new(env, 'h8_0000_0000, 12, 5);
    large_pages = new(env, 'ha_0000_0000, 14, 6);
    write_inputs();
    env.start_model();

    use_pool(small_pages);
    for (int round = 0; round < 2; round++) begin
      race($sformatf("count 2, round %0d", round), 2, 2, 2);
      race($sformatf("count 1, one sequence on two contexts, round %0d", round), 1, 2, 1);
      race($sformatf("count 65535, round %0d", round), NUM_CTX, NUM_CTX, 65535);
      if (NUM_CTX == 4) race($sformatf("count 3, a fourth context on the first sequence, round %0d",
                                       round), 3, 4, 3);
    end

    // A page of 16 KiB, with a frame past the top of the address space first in the ring. The
    // frame's address is taken modulo 2^40, so it aliases a free place low in memory.
    use_pool(large_pages);
    sw.append(32'h0800_0000 | int'(64'hc_0000_0000 >> 14));
    race("16 KiB pages, count 2", 2, 2, 2);
    race("16 KiB pages, count 65535", NUM_CTX, NUM_CTX, 65535);
    kit.require('{"copy", "keep", "race", "count_65535", "large_page", "address_wrap"});
  endtask
endclass
