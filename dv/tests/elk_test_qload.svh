// QUERY SLICES UNDER MIXED FORMATS
// The query image is BF16 whatever the format of each QLOAD, so QK must score the image as
// it stands after slices were loaded and reloaded under formats of other element sizes.

// A QK whose scores are checked, with what the query image held when it ran
class elk_qk_record;
  string label;
  int c;
  int fmt;
  longint unsigned kv_addr;
  int so;
  int images[];  // image whose bytes each slice held
  longint unsigned ring_addr;  // where the scores were scattered
endclass

class elk_test_qload_formats extends elk_test;
  localparam int SLICES = 2048 / REG_BYTES;
  localparam int IMAGES = 3;  // query images of each context
  localparam int KV_GROUPS = 2;  // of each format and context

  // REGISTER PLAN
  localparam int REG_QUERY = 0;  // four
  localparam int REG_V = 4;  // four
  localparam int REG_K = 8;  // four
  localparam int REG_SCALES = 16;
  localparam int REG_PROBS = 17;
  localparam int REG_SCORES = 20;
  localparam int REG_ACC = 24;  // four

  int rounds = 6;
  int fmt_now[NUM_CTX];
  int held[NUM_CTX][SLICES];
  int slice_fmt[NUM_CTX][SLICES];  // format of the last QLOAD of each slice
  int ring_offset[NUM_CTX];
  elk_qk_record records[$];
  int checked;  // records already compared

  function new(elk_env env, string name);
    super.new(env, name);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // MEMORY
  static function longint unsigned image_addr(int c, int image);
    return ctx_region(c) + 'h100_0000 + image * 'h1000;
  endfunction

  static function longint unsigned kv_addr(int c, int fmt, int group);
    return ctx_region(c) + 'h110_0000 + fmt * 'h4000 + group * 'h1000;
  endfunction

  static function longint unsigned scales_addr(int c);
    return ctx_region(c) + 'h120_0000;
  endfunction

  static function longint unsigned probs_addr(int c);
    return ctx_region(c) + 'h120_1000;
  endfunction

  static function longint unsigned fill_addr(int c);
    return ctx_region(c) + 'h130_0000;
  endfunction

  static function int token_bytes(int fmt);
    return (fmt == KV_BF16) ? 256 : 128;
  endfunction

  // Registers of a KV group of four tokens, or of as many as four registers hold
  static function int kv_regs(int fmt);
    int regs = 4 * token_bytes(fmt) / REG_BYTES;
    return (regs > 4) ? 4 : regs;
  endfunction

  static function int kv_tokens(int fmt);
    return kv_regs(fmt) * REG_BYTES / token_bytes(fmt);
  endfunction

  function void write_bf16(longint unsigned addr, bf16_t value);
    env.mem.write_byte(addr, value[7:0]);
    env.mem.write_byte(addr + 1, value[15:8]);
  endfunction

  function void build_memory();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int image = 0; image < IMAGES; image++)
      for (int e = 0; e < HEAD_DIM * QHEADS; e++)
      write_bf16(image_addr(c, image) + 2 * e, random_bf16(2.0));

      for (int fmt = KV_BF16; fmt <= KV_INT8; fmt++)
      for (int g = 0; g < KV_GROUPS; g++)
      for (int b = 0; b < 4 * REG_BYTES; b += 2) begin
        longint unsigned addr = kv_addr(c, fmt, g) + b;
        case (fmt)
          KV_BF16: write_bf16(addr, random_bf16(2.0));
          KV_FP8: write_bf16(addr, {random_e4m3(), random_e4m3()});
          default: write_bf16(addr, 16'($urandom));
        endcase
      end

      for (int e = 0; e < REG_BYTES / 2; e++) begin
        write_bf16(scales_addr(c) + 2 * e, random_bf16(0.05));
        write_bf16(probs_addr(c) + 2 * e, f32_to_bf16(real_to_f32(random_real(0.0, 1.0))));
      end
      fill_bytes(fill_addr(c), 4 * REG_BYTES);
    end
  endfunction

  // PROGRAM PIECES
  // Every register is loaded first, because register contents are undefined after reset.
  function void setup(int c, ref bit [63:0] words[$]);
    dump_ring(c, words);
    ring_offset[c] = 0;
    fmt_now[c] = KV_BF16;
    words.push_back(enc_cfg_vl(64, KV_BF16));
    for (int r = 0; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, fill_addr(c)));
    words.push_back(enc_load(REG_SCALES, 1, scales_addr(c)));
    words.push_back(enc_load(REG_PROBS, 1, probs_addr(c)));
  endfunction

  function void set_format(int c, int fmt, ref bit [63:0] words[$]);
    if (fmt == fmt_now[c]) return;
    words.push_back(enc_cfg_vl(64, fmt));
    fmt_now[c] = fmt;
  endfunction

  function void qload(int c, int slice, int n, int fmt, int image, ref bit [63:0] words[$]);
    set_format(c, fmt, words);
    words.push_back(enc_load(REG_QUERY, n, image_addr(c, image) + slice * REG_BYTES));
    words.push_back(encode(OP_QLOAD, .vs1(REG_QUERY), .n(n), .fields(36'(slice))));
    for (int s = slice; s < slice + n; s++) begin
      held[c][s] = image;
      slice_fmt[c][s] = fmt;
    end
  endfunction

  function void qk(int c, int group, int so, string label, ref bit [63:0] words[$]);
    int fmt = fmt_now[c];
    int n = kv_regs(fmt);
    elk_qk_record rec = new();
    rec.label = label;
    rec.c = c;
    rec.fmt = fmt;
    rec.kv_addr = kv_addr(c, fmt, group);
    rec.so = so;
    rec.images = new[SLICES];
    foreach (rec.images[s]) rec.images[s] = held[c][s];
    rec.ring_addr = dump_base[c] + ring_offset[c];
    records.push_back(rec);

    words.push_back(enc_load(REG_K, n, rec.kv_addr));
    words.push_back(encode(OP_QK, .vd(REG_SCORES), .vs1(REG_K), .n(n), .vs3(REG_SCALES),
                           .fields(36'(so))));
    expose(words, REG_SCORES, 1, fmt, 64);
    ring_offset[c] += REG_BYTES;
  endfunction

  // The accumulators go to the ring and are checked with the rest of memory.
  function void pv(int c, ref bit [63:0] words[$]);
    int fmt = fmt_now[c];
    int n = kv_regs(fmt);
    int tokens = kv_tokens(fmt);
    int so = $urandom_range(REG_BYTES / 2 - tokens);
    int po = $urandom_range(REG_BYTES / 16 - tokens);
    words.push_back(encode(OP_ACCCLR));
    words.push_back(enc_load(REG_V, n, kv_addr(c, fmt, $urandom_range(KV_GROUPS - 1))));
    words.push_back(encode(OP_PV, .vs1(REG_V), .n(n), .vs2(REG_PROBS), .vs3(REG_SCALES),
                           .fields((36'(po) << 8) | 36'(so))));
    for (int s = 0; s < 4096 / REG_BYTES; s += 4) begin
      words.push_back(encode(OP_ACCRD, .vd(REG_ACC), .n(4), .fields(36'(s))));
      expose(words, REG_ACC, 4, fmt, 64);
    end
    ring_offset[c] += 4096;
  endfunction

  // DIRECTED CASES
  // The whole image under one format, then slice 3 again with the same bytes under another.
  function void directed_case(int image, int first, int second, ref bit [63:0] words[$]);
    string label = $sformatf("ctx 0, image in %s, slice 3 again in %s",
                             elk_test_mixed_formats::format_name(first),
                             elk_test_mixed_formats::format_name(second));
    for (int s = 0; s < SLICES; s += 4) qload(0, s, 4, first, image, words);
    qload(0, 3, 1, second, image, words);
    qk(0, 0, 0, label, words);
  endfunction

  // RANDOM SLICE LOADS
  // The first round covers the image in chunks of one to four slices in random order.
  function void cover_image(int c, ref bit [63:0] words[$]);
    int starts[$];
    int sizes[$];
    int order[$];
    for (int s = 0; s < SLICES; s += sizes[$]) begin
      int n = $urandom_range(4, 1);
      starts.push_back(s);
      sizes.push_back((s + n > SLICES) ? SLICES - s : n);
      order.push_back(order.size());
    end
    order.shuffle();
    foreach (order[i])
    qload(c, starts[order[i]], sizes[order[i]], $urandom_range(KV_INT8), $urandom_range(IMAGES - 1),
          words);
  endfunction

  // One letter a slice: B, F or I for its last QLOAD's format
  function string slice_letters(int c);
    string text = "";
    for (int s = 0; s < SLICES; s++)
    text = {text, (slice_fmt[c][s] == KV_BF16) ? "B" : (slice_fmt[c][s] == KV_FP8) ? "F" : "I"};
    return text;
  endfunction

  function void random_round(int c, int round, ref bit [63:0] words[$]);
    int reloads = $urandom_range(5, 1);
    int fmt;
    if (round == 0) cover_image(c, words);
    repeat (reloads) begin
      int n = $urandom_range(4, 1);
      int slice = $urandom_range(SLICES - n);
      int image = $urandom_range(IMAGES - 1);
      if ($urandom_range(1)) begin  // the bytes the slice holds
        n = 1;
        image = held[c][slice];
      end
      qload(c, slice, n, $urandom_range(KV_INT8), image, words);
    end

    // The recorded format must survive a change of fmt without a QLOAD.
    fmt = fmt_now[c];
    if ($urandom_range(2) == 0) begin
      set_format(c, (fmt + $urandom_range(2, 1)) % 3, words);
      set_format(c, fmt, words);
    end

    qk(c, $urandom_range(KV_GROUPS - 1), $urandom_range(REG_BYTES / 2 - kv_tokens(fmt)),
       $sformatf("ctx %0d round %0d, slices %s, QK in %s", c, round, slice_letters(c),
                 elk_test_mixed_formats::format_name(fmt)), words);
    if (round == rounds - 1 || $urandom_range(1)) pv(c, words);
  endfunction

  // CHECKS
  // Scores of the image built from the loaded bytes alone, to hold the model to the rule
  // that a QLOAD's format does not change the image.
  function void image_scores(elk_qk_record rec, ref f32_t scores[$]);
    elk_model image_model = new(env.mem);
    bit [7:0] kgroup[];
    bit [7:0] scales[];
    image_model.ctx[0].fmt = rec.fmt;
    for (int s = 0; s < SLICES; s++)
    for (int b = 0; b < REG_BYTES; b++)
    image_model.ctx[0].query[s*REG_BYTES+b] = env.mem.read_byte(image_addr(rec.c, rec.images[s]) +
                                                              s * REG_BYTES + b);
    env.mem.read_bytes(rec.kv_addr, kv_regs(rec.fmt) * REG_BYTES, kgroup);
    env.mem.read_bytes(scales_addr(rec.c), REG_BYTES, scales);
    scores.delete();
    for (int j = 0; j < kv_tokens(rec.fmt); j++)
    for (int h = 0; h < QHEADS; h++)
    scores.push_back(image_model.qk_score(0, kgroup, scales, j, h, rec.so));
  endfunction

  // Reports the first wrong score of each QK, and how many were wrong.
  function void check_scores();
    for (; checked < records.size(); checked++) begin
      elk_qk_record rec = records[checked];
      f32_t want[$];
      int model_wrong = 0;
      int design_wrong = 0;
      string first = "";
      image_scores(rec, want);
      foreach (want[e]) begin
        f32_t expected = env.model.mem.read_word(rec.ring_addr + 4 * e);
        f32_t seen = env.mem.read_word(rec.ring_addr + 4 * e);
        if (expected != want[e]) model_wrong++;
        if (seen != expected) begin
          if (design_wrong == 0)
            first = $sformatf("token %0d head %0d expected %08h seen %08h", e / 8, e % 8, expected,
                              seen);
          design_wrong++;
        end
      end
      if (model_wrong != 0)
        env.fail($sformatf("%s: %s: %0d of %0d model scores differ from the image", name,
                           rec.label, model_wrong, want.size()));
      if (design_wrong != 0)
        env.fail($sformatf("%s: %s: %0d of %0d scores wrong, first %s", name, rec.label,
                           design_wrong, want.size(), first));
    end
    $display("%s: %0d QK checked", name, checked);
  endfunction

  task run();
    bit [63:0] words[$];
    int pairs[3][2] = '{'{KV_BF16, KV_FP8}, '{KV_FP8, KV_BF16}, '{KV_BF16, KV_INT8}};
    build_memory();
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      setup(c, words);
      env.issue_all(c, words);
      words.delete();
    end

    // DIRECTED CASES
    foreach (pairs[i]) directed_case(i, pairs[i][0], pairs[i][1], words);
    env.issue_all(0, words);
    words.delete();
    finish();
    check_scores();

    // RANDOM ROUNDS ON EVERY CONTEXT
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int round = 0; round < rounds; round++) random_round(c, round, words);
      env.issue_all(c, words);
      words.delete();
    end
    finish();
    check_scores();
    expect_no_trap();
  endtask
endclass
