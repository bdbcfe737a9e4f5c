class elk_test_qos_top extends elk_test_directed;
  elk_attn kernels[NUM_CTX];
  int classes[NUM_CTX];

  function new(elk_env env);
    super.new(env, "qos_top");
    for (int c = 0; c < NUM_CTX; c++) classes[c] = (c == 3) ? 5 : c + 1;
  endfunction

  // One gather after another over the sequence, then every register exposed.
  function void stream(int c, int count, ref bit [63:0] words[$]);
    int step = 4 * REG_BYTES / 128;
    for (int i = 0; i < count; i++)
    words.push_back(kernels[c].gather(4 * (i % 8), i % 2, (i * step) % kernels[c].ntokens, step));
    for (int r = 0; r < 32; r += 4) expose(words, r, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
  endfunction

  task setup_contexts();
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
    end
    for (int c = 0; c < NUM_CTX; c++) prepare(kernels[c], classes[c]);
    finish();
  endtask

  task write_weight(int k, int weight);
    env.apb.write(APB_QOS_BASE + QOS_WEIGHT + 4 * k, weight);
  endtask

  // Data bursts granted to each class between two cycles, in beats.
  function void beats_between(longint unsigned from, longint unsigned upto,
                              ref longint unsigned beats[NUM_CLASSES]);
    foreach (beats[k]) beats[k] = 0;
    foreach (log.reads[i])
    if (log.reads[i].id < NUM_TAGS && log.reads[i].cycle >= from && log.reads[i].cycle < upto)
      beats[log.reads[i].qos] += log.reads[i].beats;
  endfunction

  // Cycle of the last data AR of a class from a cycle on.
  function longint unsigned last_grant(int k, longint unsigned from);
    longint unsigned found = 0;
    foreach (log.reads[i])
    if (log.reads[i].id < NUM_TAGS && log.reads[i].qos == k && log.reads[i].cycle >= from)
      found = log.reads[i].cycle;
    return found;
  endfunction

  // Every class backlogged with its own weight. The shares are reported, not checked.
  task weighted_shares();
    int weights[NUM_CTX];
    longint unsigned start;
    longint unsigned window_end = 0;
    longint unsigned beats[NUM_CLASSES];
    longint unsigned total = 0;
    int weight_sum = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      weights[c] = 1 << (2 * c);
      weight_sum += weights[c];
      write_weight(classes[c], weights[c]);
    end
    start = log.cycle;
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      stream(c, 96, words);
      env.issue_all(c, words);
    end
    finish();
    expect_no_trap();

    // The window closes when the first class has sent its last burst.
    for (int c = 0; c < NUM_CTX; c++) begin
      longint unsigned last = last_grant(classes[c], start);
      if (window_end == 0 || last < window_end) window_end = last;
    end
    beats_between(start, window_end, beats);
    for (int c = 0; c < NUM_CTX; c++) total += beats[classes[c]];
    for (int c = 0; c < NUM_CTX; c++)
      $display(
          "info: qos_top weighted: class %0d weight %0d share %0.3f of %0d beats (weight share %0.3f), cycles %0d to %0d",
          classes[c],
          weights[c],
          (total == 0) ? 0.0 : real'(beats[classes[c]]) / real'(total),
          total,
          real'(weights[c]) / real'(weight_sum),
          start,
          window_end
      );
    for (int c = 0; c < NUM_CTX; c++) write_weight(classes[c], 1);
  endtask

  // A class blocked for 3,000 cycles is granted nothing meanwhile and does not
  // catch up afterwards.
  task blocked_class();
    int blocked = classes[1];
    int window = 64;
    int mine = 0;
    int seen = 0;
    longint unsigned blocked_from;
    longint unsigned restored;
    longint unsigned first = 0;
    real limit = (NUM_CTX > 2) ? 0.5 : 0.75;
    block_class(blocked);
    blocked_from = log.cycle;
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      stream(c, (c == 1) ? 64 : 64 + 400 / (NUM_CTX - 1), words);
      env.issue_all(c, words);
    end
    env.wait_cycles(3000);
    set_quota(blocked, NUM_TAGS);
    restored = log.cycle;
    finish();
    expect_no_trap();
    check_no_reads("blocked_class", blocked_from, restored, blocked);

    foreach (log.reads[i]) begin
      if (log.reads[i].id >= NUM_TAGS || log.reads[i].cycle < restored) continue;
      if (first == 0 && log.reads[i].qos == blocked) first = log.reads[i].cycle;
      if (first == 0 || seen >= window) continue;
      seen++;
      mine += (log.reads[i].qos == blocked);
    end
    $display(
        "info: qos_top blocked: class %0d first granted %0d cycles after its quota returned, %0d of the next %0d data bursts",
        blocked, first - restored, mine, seen);
    if (first == 0) env.fail("blocked_class: the class was never granted after it returned");
    else if (real'(mine) > limit * real'(seen))
      env.fail($sformatf(
               "blocked_class: class %0d took %0d of %0d bursts after its return, above %0.2f",
               blocked,
               mine,
               seen,
               limit
               ));
  endtask

  // Tags and beats in flight per class never pass QOS_QUOTA and QOS_CREDIT.
  task quota_and_credit();
    int quota = 3;
    int credit = 8;
    foreach (log.peak_tags[k]) begin
      log.peak_tags[k]  = log.class_tags[k];
      log.peak_beats[k] = log.class_beats[k];
    end
    set_quota(classes[0], quota);
    env.apb.write(APB_QOS_BASE + QOS_CREDIT + 4 * classes[1], credit);
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      stream(c, 48, words);
      env.issue_all(c, words);
    end
    finish();
    expect_no_trap();
    $display(
        "info: qos_top limits: class %0d peak tags %0d (quota %0d), class %0d peak beats %0d (credit %0d)",
        classes[0], log.peak_tags[classes[0]], quota, classes[1], log.peak_beats[classes[1]],
        credit);
    if (log.peak_tags[classes[0]] > quota)
      env.fail(
          $sformatf(
          "class %0d held %0d tags with QOS_QUOTA %0d", classes[0], log.peak_tags[classes[0]], quota
          ));
    if (log.peak_beats[classes[1]] > credit)
      env.fail($sformatf(
               "class %0d had %0d beats in flight with QOS_CREDIT %0d",
               classes[1],
               log.peak_beats[classes[1]],
               credit
               ));
    set_quota(classes[0], NUM_TAGS);
    env.apb.write(APB_QOS_BASE + QOS_CREDIT + 4 * classes[1], 4 * NUM_TAGS);
  endtask

  task run();
    start_log();
    env.start_model();
    setup_contexts();
    weighted_shares();
    blocked_class();
    quota_and_credit();
  endtask
endclass
