class elk_test_formats extends elk_test;
  int quant_formats[2] = '{KV_INT8, KV_FP8};

  function new(elk_env env);
    super.new(env, "formats");
  endfunction

  function int open_file(string file);
    string path = $sformatf("%s/%s", env.outdir, file);
    int fd = $fopen(path, "w");
    if (fd == 0) env.fail($sformatf("cannot write %s", path));
    else $display("formats: writing %s", path);
    return fd;
  endfunction

  task run();
    int fd;

    // KV elements
    fd = open_file("fmt_kv.txt");
    for (int code = 0; code < 256; code++)
      $fdisplay(fd, "%02h %04h %04h", code, e4m3_to_bf16(8'(code)), int8_to_bf16(8'(code)));
    $fclose(fd);

    // CVTBF on every BF16 code
    fd = open_file("fmt_cvtbf.txt");
    for (int code = 0; code < 65536; code++)
      $fdisplay(fd, "%04h %08h", code, bf16_to_f32(16'(code)));
    $fclose(fd);

    // CVTFB on every exponent with edge and random mantissas
    fd = open_file("fmt_cvtfb.txt");
    for (int e = 0; e < 256; e++) begin
      bit [22:0] mantissas[$] = '{
          23'h0,
          23'h7fffff,
          23'h008000,
          23'h018000,
          23'h007fff,
          23'h008001,
          23'h7f8000,
          23'h7f7fff,
          23'h7fc000,
          23'h000001
      };
      for (int i = 0; i < 40; i++) mantissas.push_back(23'($urandom));
      foreach (mantissas[i])
      for (int s = 0; s < 2; s++) begin
        f32_t value = {1'(s), 8'(e), mantissas[i]};
        $fdisplay(fd, "%08h %04h", value, f32_to_bf16(value));
      end
    end
    $fclose(fd);

    // exp2 and reciprocal, for an accuracy check against float64
    fd = open_file("fmt_func.txt");
    for (int i = 0; i < 20000; i++) begin
      f32_t y = real_to_f32(random_real(-130.0, 130.0));
      f32_t x = {1'($urandom), 8'($urandom_range(253, 1)), 23'($urandom)};
      case (i % 8)
        0: y = {1'($urandom), 8'($urandom_range(126, 1)), 23'($urandom)};  // below 1
        1: y = real_to_f32(real'($urandom_range(254)) - 127.0);  // whole numbers
        2: y = {1'($urandom), 8'($urandom_range(133, 126)), 23'($urandom)};  // near the ends
        default: ;
      endcase
      $fdisplay(fd, "exp2 %08h %08h", y, f32_exp2(y));
      $fdisplay(fd, "recip %08h %08h", x, f32_recip(x));
    end
    $fclose(fd);

    // FP32 arithmetic and QK group sums, for an exact recomputation
    fd = open_file("fmt_arith.txt");
    for (int i = 0; i < 20000; i++) begin
      f32_t a = random_operand();
      f32_t b = random_operand();
      if (i % 4 == 0) b = {~a[31], a[30:23], 23'($urandom)};  // cancellation
      if (i % 4 == 1) b = {a[31], 8'(a[30:23] - $urandom_range(30)), 23'($urandom)};
      $fdisplay(fd, "add %08h %08h %08h", a, b, f32_add(a, b));
      $fdisplay(fd, "mul %08h %08h %08h", a, b, f32_mul(a, b));
      $fdisplay(fd, "max %08h %08h %08h", a, b, f32_max(a, b));
      $fdisplay(fd, "ceil %08h %08h", a, f32_ceil(a));
    end
    for (int i = 0; i < 4000; i++) begin
      int count = (i % 2) ? 64 : 32;
      bf16_t q[] = new[count];
      bf16_t k[] = new[count];
      string line = $sformatf("qk %0d", count);
      foreach (q[e]) begin
        q[e] = random_bf16(4.0);
        k[e] = (i % 2) ? int8_to_bf16(8'($urandom)) : random_bf16(4.0);
        if ($urandom_range(15) == 0) k[e] = {1'($urandom), 8'($urandom_range(40, 1)), 7'($urandom)};
        if (i % 200 == 0 && e == 3) k[e] = 16'h7f80;
        line = {line, $sformatf(" %04h %04h", q[e], k[e])};
      end
      $fdisplay(fd, "%s %08h", line, qk_group_sum(q, k));
    end
    $fclose(fd);

    // EXP2B and the row reductions, run as instructions by the model
    fd = open_file("fmt_rows.txt");
    row_instructions(fd);
    $fclose(fd);

    // QSCATTER conversion on the special cases and on random pairs
    fd = open_file("fmt_quant.txt");
    quant_cases(fd);
    for (int i = 0; i < 20000; i++) quant_line(fd, random_source(i), random_multiplier(i));
    $fclose(fd);
  endtask

  function void quant_line(int fd, bf16_t source, bf16_t multiplier);
    bit saturated;
    bit [7:0] code;
    foreach (quant_formats[f]) begin
      code = quantize(source, multiplier, quant_formats[f], saturated);
      $fdisplay(fd, "%0d %04h %04h %02h %0d", quant_formats[f], source, multiplier, code, saturated);
    end
  endfunction

  function void quant_cases(int fd);
    bf16_t sources[$];
    bf16_t multipliers[$];
    read_quant_cases(sources, multipliers);
    foreach (sources[i]) quant_line(fd, sources[i], multipliers[i]);
  endfunction

  // Sources cover the INT8 range after a multiplier near 64 and the E4M3 range after one near 1.
  static function bf16_t random_source(int i);
    case (i % 5)
      0: return 16'($urandom);
      1: return {1'($urandom), 8'($urandom_range(140, 110)), 7'($urandom)};
      2: return random_bf16(2.0);
      default: return random_bf16(500.0);
    endcase
  endfunction

  static function bf16_t random_multiplier(int i);
    case (i % 5)
      0: return ($urandom_range(3) == 0) ? 16'($urandom) : 16'h3f80;
      1: return {1'($urandom), 8'($urandom_range(130, 120)), 7'($urandom)};
      2: return f32_to_bf16(real_to_f32(random_real(32.0, 128.0)));
      default: return ($urandom_range(1) == 0) ? 16'h3f80 : random_bf16(4.0);
    endcase
  endfunction

  // One line per instruction: operation, n, vl, vd, immediate, trap cause, the row register,
  // the source group and the written group, as bytes in hex.
  function void row_instructions(int fd);
    elk_op_e ops[4] = '{OP_EXP2B, OP_RSUMB, OP_RMAX, OP_RSUM};
    elk_model model = new(env.mem.copy());
    $fdisplay(fd, "register %0d", REG_BYTES);
    for (int i = 0; i < 2000; i++) begin
      elk_op_e op = ops[i % 4];
      int n = $urandom_range(4, 1);
      int limit = (op == OP_RSUMB) ? n * REG_BYTES / 2 : n * REG_BYTES / 4;
      int vl = (i % 16 < 2) ? limit : $urandom_range(limit, 1);
      int vd = ($urandom_range(15) == 0) ? 32 - $urandom_range(2, 1) : 8;
      f32_t imm = (i % 3 == 0) ? 32'h3e02_93ee : random_f32_special(4.0);
      bit [7:0] source[];
      bit [7:0] row[];
      bit [7:0] result[];
      int cause;
      string line;
      if (i < 8) vl = limit + 1;
      void'(model.execute(0, enc_cfg_vl(vl, KV_BF16)));
      for (int r = 0; r < 5; r++)
      for (int b = 0; b < REG_BYTES; b++) model.ctx[0].vreg[r][b] = 8'($urandom);
      for (int e = 0; e < n * REG_BYTES / 4; e++)
      elk_model::put_f32(model.ctx[0].vreg[e * 4 / REG_BYTES], e % (REG_BYTES / 4), row_value());
      if (op == OP_RSUMB)
        for (int e = 0; e < n * REG_BYTES / 2; e++)
        elk_model::put_bf16(model.ctx[0].vreg[e * 2 / REG_BYTES], e % (REG_BYTES / 2),
                            probability(i % 8 == 1));
      for (int e = 0; e < 8; e++)
      elk_model::put_f32(model.ctx[0].vreg[4], e, (i % 3 == 0) ? real_to_f32(
                         -real'($urandom_range(40))) : random_f32_special(8.0));
      model.read_group(0, 0, n, source);
      row = model.ctx[0].vreg[4];
      for (int r = vd; r < 32; r++)
      for (int b = 0; b < REG_BYTES; b++) model.ctx[0].vreg[r][b] = 8'hee;
      cause = model.execute(0, encode(op, .vd(vd), .vs1(0), .vs2(4), .n(n), .fields(36'(imm))));
      if (cause > 0) model.resume(0);
      model.read_group(0, vd, 32 - vd > 4 ? 4 : 32 - vd, result);
      line = $sformatf("%s %0d %0d %0d %08h %0d ", op.name(), n, vl, vd, imm, (cause > 0) ? cause : 0);
      line = {line, hex_bytes(row), " ", hex_bytes(source), " ", hex_bytes(result)};
      $fdisplay(fd, "%s", line);
    end
  endfunction

  static function string hex_bytes(bit [7:0] data[]);
    string text = "";
    foreach (data[b]) text = {text, $sformatf("%02h", data[b])};
    return text;
  endfunction

  // Scores spread over the exp2 range, with a few special values.
  static function f32_t row_value();
    if ($urandom_range(9) == 0) return random_f32_special(100.0);
    return real_to_f32(random_real(-60.0, 60.0));
  endfunction

  static function bf16_t probability(bit special);
    case (special ? $urandom_range(19) : 19)
      0: return 16'h0000;
      1: return {1'b0, 8'h00, 7'($urandom)};  // subnormal
      2: return 16'h7fa1;  // NaN
      3: return 16'h7f80;
      default: return f32_to_bf16(real_to_f32(random_real(0.0, 1.0)));
    endcase
  endfunction

  function f32_t random_operand();
    case ($urandom_range(
        9
    ))
      0: return random_f32_special(100.0);
      1: return {1'($urandom), 8'($urandom_range(4, 0)), 23'($urandom)};
      2: return {1'($urandom), 8'($urandom_range(255, 250)), 23'($urandom)};
      3: return real_to_f32(random_real(-8.0, 8.0));
      default: return {1'($urandom), 8'($urandom_range(254, 1)), 23'($urandom)};
    endcase
  endfunction
endclass
