virtual class elk_test;
  elk_env env;
  string  name;

  function new(elk_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  pure virtual task run();

  // Ring 1 of a context collects the registers a test exposes.
  longint unsigned dump_base[NUM_CTX];
  int dump_size = 1 << 20;

  function void dump_ring(int c, ref bit [63:0] words[$]);
    dump_base[c] = ctx_region(c) + 'h80_0000;
    words.push_back(enc_cfg_rbase(1, dump_base[c]));
    words.push_back(enc_cfg_rsize(1, dump_size, 0));
  endfunction

  // Scatters every register of a group to ring 1, then sets vl back.
  static function void expose(ref bit [63:0] words[$], input int base, input int n, input int fmt,
                              input int vl_after);
    words.push_back(enc_cfg_vl(REG_BYTES / 4, fmt));
    for (int r = 0; r < n; r++) words.push_back(enc_scatter(base + r, 1, 2));
    words.push_back(enc_cfg_vl(vl_after, fmt));
  endfunction

  function void fill_f32(longint unsigned addr, int count, real magnitude);
    for (int e = 0; e < count; e++) env.mem.write_word(addr + 4 * e, random_f32_special(magnitude));
  endfunction

  function void fill_bytes(longint unsigned addr, int count);
    for (int b = 0; b < count; b++) env.mem.write_byte(addr + b, 8'($urandom));
  endfunction

  // A program meant to run clean must not trap in the model either.
  function void expect_no_trap();
    for (int c = 0; c < NUM_CTX; c++)
    if (env.model.ctx[c].trap.valid)
      env.fail($sformatf(
               "%s: ctx %0d trapped in the model (%s)", name, c, env.model.ctx[c].trap.show()));
  endfunction

  // The QSCATTER special cases are pairs of BF16 codes, one a line, followed by a note.
  function void read_quant_cases(ref bf16_t sources[$], ref bf16_t multipliers[$]);
    string path = "dv/tests/cases/quant_special.txt";
    string line;
    int source;
    int multiplier;
    int cases;
    void'($value$plusargs("quant_cases=%s", path));
    cases = $fopen(path, "r");
    if (cases == 0) begin
      env.fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fgets(line, cases) > 0) begin
      if ($sscanf(line, "%h %h", source, multiplier) != 2) continue;
      sources.push_back(16'(source));
      multipliers.push_back(16'(multiplier));
    end
    $fclose(cases);
    $display("%s: %0d special QSCATTER cases from %s", name, sources.size(), path);
    if (sources.size() == 0) env.fail($sformatf("no cases in %s", path));
  endfunction

  task finish();
    env.wait_idle();
    env.check_all();
  endtask
endclass
