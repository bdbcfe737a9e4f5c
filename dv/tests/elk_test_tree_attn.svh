// TREE ATTENTION KERNEL
// The eight query rows hold the queries of up to eight nodes of a draft tree, whose tokens
// follow the prefix in node order. A row sees every prefix token and, of the tree, its own
// node and the node's ancestors. Blocks that hold tree tokens load the mask register into
// the temporary, which is free until the block maximum, and their QKs step mo with the group.
class elk_tree_attn extends elk_attn;
  int prefix;
  int nodes;
  int parent[QHEADS];
  bit rest_visible;  // rows past the last node see the whole tree
  longint unsigned tree_addr;
  bit [7:0] tree_masks[];  // mask register image, byte 0 for token mask_first()

  function new(int c, int fmt, int prefix, int nodes);
    super.new(c, fmt, prefix + nodes);
    this.prefix = prefix;
    this.nodes = nodes;
    tree_addr = region + 'h24_0000;
    parent[0] = -1;
    for (int i = 1; i < nodes; i++) parent[i] = $urandom_range(i - 1);
    rest_visible = $urandom_range(1);
  endfunction

  function int group_tokens();
    return 4 * REG_BYTES / token_bytes();
  endfunction

  function int mask_first();
    return prefix / (4 * group_tokens()) * (4 * group_tokens());
  endfunction

  function bit sees(int row, int node);
    if (row >= nodes) return rest_visible;
    for (int i = row; i >= 0; i = parent[i]) if (i == node) return 1;
    return 0;
  endfunction

  // Prefix tokens are all set, and tokens past the tree all clear.
  function void write_masks(elk_mem mem);
    tree_masks = new[REG_BYTES];
    foreach (tree_masks[b]) begin
      int t = mask_first() + b;
      tree_masks[b] = (t < prefix) ? 8'hff : 8'h00;
      if (t >= prefix && t < ntokens)
        for (int h = 0; h < QHEADS; h++) tree_masks[b][h] = sees(h, t - prefix);
      mem.write_byte(tree_addr + b, tree_masks[b]);
    end
  endfunction

  function bit tree_group(int i);
    return items[i].t0 + items[i].nt > prefix;
  endfunction

  virtual function void scores_start(int b);
    foreach (items[i])
    if (items[i].block == b && !items[i].is_v && tree_group(i)) begin
      emit(enc_load(REG_TEMP, 1, tree_addr));
      return;
    end
  endfunction

  virtual function bit [63:0] qk_word(int i, int g);
    if (!tree_group(i)) return super.qk_word(i, g);
    return enc_qk(REG_SCORES + g, item_base(i), 4, REG_K_SCALES, g * tokens_per_step, 1,
                  items[i].t0 - mask_first(), REG_TEMP);
  endfunction

  virtual function void dump_masks(int fd);
    for (int t = prefix; t < ntokens; t++) $fdisplay(fd, "m %0d %02h", t, tree_masks[t-mask_first()]);
  endfunction
endclass

// Rounds of tree attention on every context, each context in its own format, so that every
// format runs on both builds. One kernel of each round has its prefix end on a block boundary,
// and in the first round its rows past the last node see no token of the tree's blocks.
class elk_test_tree_attn extends elk_test_attn;
  int rounds = (NUM_CTX == 4) ? 2 : 3;
  int masked_qks;
  int blocks_all_clear;

  static int no_formats[$];  // build_round sets the formats of every round

  function new(elk_env env, string name);
    super.new(env, name, no_formats, 0);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  function void build_round(int round);
    int order[3] = '{KV_BF16, KV_INT8, KV_FP8};
    int boundary = $urandom_range(NUM_CTX - 1);
    kernels.delete();
    formats.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      int fmt = order[(c+round)%3];
      int block = 16 * REG_BYTES / ((fmt == KV_BF16) ? 256 : 128);
      int nodes = ($urandom_range(2) == 0) ? $urandom_range(QHEADS - 1, 1) : QHEADS;
      int prefix = $urandom_range(96, 17);
      elk_tree_attn kernel;
      if (c == boundary) prefix = block * ((prefix + block - 1) / block);
      if (c == boundary && round == 0) nodes = $urandom_range(QHEADS - 1, 1);
      kernel = new(c, fmt, prefix, nodes);
      if (c == boundary && round == 0) kernel.rest_visible = 0;
      kernel.build_memory(env.mem);
      kernel.write_masks(env.mem);
      kernel.build_program();
      kernels.push_back(kernel);
      formats.push_back(fmt);
      foreach (kernel.words[i]) masked_qks += kernel.words[i][63:58] == OP_QK && kernel.words[i][16];
      $display("tree_attn: round %0d ctx %0d format %0d, %0d prefix tokens, %0d nodes, rows past them %s",
               round, c, fmt, prefix, nodes, kernel.rest_visible ? "see the tree" : "see the prefix");
      if (c == boundary && !kernel.rest_visible && nodes < QHEADS) blocks_all_clear++;
    end
  endfunction

  function void dump_round(int round);
    foreach (kernels[c]) begin
      string path = $sformatf("%s/%s_r%0d_ctx%0d.txt", env.outdir, name, round, c);
      string model_path = $sformatf("%s/%s_r%0d_ctx%0d_model.txt", env.outdir, name, round, c);
      if (!kernels[c].dump(path, env.mem, env.mem)) env.fail($sformatf("cannot write %s", path));
      if (!kernels[c].dump(model_path, env.mem, env.model.mem))
        env.fail($sformatf("cannot write %s", model_path));
      $display("attention dump: %s (format %0d, %0d tokens, %0d words)", path, kernels[c].fmt,
               kernels[c].ntokens, kernels[c].words.size());
    end
  endfunction

  task run();
    for (int round = 0; round < rounds; round++) begin
      build_round(round);
      check_alu_budget();
      env.start_model();
      if (round == 0) limit_registers();
      issue();
      finish();
      expect_no_trap();
      dump_round(round);
    end
    $display("cover tree_attn: masked QK %0d", masked_qks);
    $display("cover tree_attn: rows without a visible tree token in a block %0d", blocks_all_clear);
    if (masked_qks == 0) env.fail("no masked QK in the kernels");
    if (blocks_all_clear == 0) env.fail("no block in which a row sees no token");
  endtask
endclass
