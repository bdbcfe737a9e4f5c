class elk_test_smoke extends elk_test;
  function new(elk_env env);
    super.new(env, "smoke");
  endfunction

  task expect_read(bit [15:0] addr, bit [31:0] want, bit want_error = 0);
    bit [31:0] data;
    bit slverr;
    env.apb.transfer(0, addr, 0, data, slverr);
    if (data != want || slverr != want_error)
      env.fail($sformatf(
               "APB read 0x%04h: %08h PSLVERR %0d, expected %08h PSLVERR %0d",
               addr,
               data,
               slverr,
               want,
               want_error
               ));
  endtask

  // Reset values and the access rules of the register block.
  task registers();
    bit [31:0] data;
    bit slverr;
    bit [7:0] pregs = (NUM_CTX == 4) ? 8'd16 : 8'd8;
    expect_read(APB_ID, {24'h454c4b, 4'(NUM_CTX), 4'((NUM_CTX == 4) ? 0 : 1)});
    expect_read(APB_CTRL, 0);
    expect_read(APB_IRQ_STATUS, 0);
    expect_read(APB_IRQ_ENABLE, (1 << NUM_CTX) - 1);
    expect_read(APB_RESUME, 0);
    expect_read(APB_RET_IDLE, 1024);
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_read(APB_CAPS + 4 * c, {8'd8, pregs, 8'd12, 8'd48});
      expect_read(APB_TRAP + 16 * c, 0);
    end
    expect_read(16'h0300, 0, 1);
    env.apb.transfer(1, 16'h0300, 32'hffff_ffff, data, slverr);
    if (!slverr) env.fail("APB write to an unlisted address gave no PSLVERR");
    env.apb.transfer(1, APB_ID, 32'h0, data, slverr);
    if (slverr) env.fail("APB write to ID gave PSLVERR");
    expect_read(APB_ID, {24'h454c4b, 4'(NUM_CTX), 4'((NUM_CTX == 4) ? 0 : 1)});
  endtask

  // Retention is requested after RET_IDLE idle cycles, and qactive_o is low meanwhile.
  task retention();
    env.wait_cycles(1024 + 16);
    if (env.vif.ret_req !== '1 || env.vif.qactive !== 1'b0)
      env.fail($sformatf(
               "after 1,040 idle cycles ret_req_o %b qactive_o %b", env.vif.ret_req, env.vif.qactive
               ));
  endtask

  task run();
    longint unsigned region = ctx_region(0);
    longint unsigned data = region + 'h40_0000;
    longint unsigned ring_base = region + 'h50_0000;
    bit [63:0] words[$];
    elk_op_e alu_ops[] = '{
        OP_VADD,
        OP_VMUL,
        OP_VMAX,
        OP_VADDR,
        OP_VMULR,
        OP_VMAXR,
        OP_VADDI,
        OP_VMULI,
        OP_VMAXI,
        OP_EXP2,
        OP_RECIP,
        OP_CEIL,
        OP_VMOV,
        OP_RMAX,
        OP_RSUM,
        OP_CVTFB,
        OP_CVTBF
    };
    int pass_count;

    registers();

    // LOAD AND SCATTER OF KNOWN MEMORY
    for (int b = 0; b < 4 * REG_BYTES; b++) env.mem.write_byte(data + b, 8'(b * 7 + 3));
    env.start_model();
    words.push_back(enc_cfg_vl(REG_BYTES, KV_BF16));
    words.push_back(enc_cfg_rbase(2, ring_base));
    words.push_back(enc_cfg_rsize(2, 8 * REG_BYTES, 64));
    words.push_back(enc_load(0, 4, data));
    for (int r = 0; r < 4; r++) words.push_back(enc_scatter(r, 2, 0));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    words.delete();

    // ALU OPS
    pass_count = $urandom_range(3, 2);
    data = region + 'h60_0000;
    for (int pass = 0; pass < pass_count; pass++) begin
      foreach (alu_ops[i]) begin
        longint unsigned a_addr = data;
        longint unsigned b_addr = data + 4 * REG_BYTES;
        real magnitude = (alu_ops[i] == OP_EXP2) ? 200.0 : 100.0;
        fill_f32(a_addr, REG_BYTES, magnitude);
        fill_f32(b_addr, REG_BYTES, (alu_ops[i] == OP_EXP2) ? 4.0 : 100.0);
        if (alu_ops[i] == OP_CVTBF)
          for (int e = 0; e < 2 * REG_BYTES; e++) begin
            f32_t value = random_f32_special(100.0);
            env.mem.write_byte(a_addr + 2 * e, value[23:16]);
            env.mem.write_byte(a_addr + 2 * e + 1, value[31:24]);
          end
        data += 8 * REG_BYTES;
      end
    end
    env.start_model();
    dump_ring(0, words);
    data = region + 'h60_0000;
    for (int pass = 0; pass < pass_count; pass++) begin
      foreach (alu_ops[i]) begin
        int n = $urandom_range(4, 1);
        int vl = $urandom_range(n * REG_BYTES / 4, 1);
        f32_t imm = (alu_ops[i] == OP_EXP2) ? real_to_f32(
            random_real(-2.0, 2.0)
        ) : random_f32_special(
            100.0
        );
        words.push_back(enc_cfg_vl(vl, KV_BF16));
        words.push_back(enc_load(0, 4, data));
        words.push_back(enc_load(4, 4, data + 4 * REG_BYTES));
        words.push_back(encode(alu_ops[i], .vd(8), .vs1(0), .vs2(4), .n(n), .fields(36'(imm))));
        expose(words, 8, n, KV_BF16, vl);
        data += 8 * REG_BYTES;
      end
    end
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    words.delete();

    // MAC OPS
    for (int fmt = 0; fmt < 3; fmt++) begin
      longint unsigned base = region + 'h100_0000 + fmt * 'h10_0000;
      for (int e = 0; e < HEAD_DIM * QHEADS; e++) begin
        bf16_t value = ($urandom_range(200) == 0) ? 16'h7f80 : random_bf16(4.0);
        env.mem.write_byte(base + 2 * e, value[7:0]);
        env.mem.write_byte(base + 2 * e + 1, value[15:8]);
      end
      for (int p = 0; p < 2; p++) begin
        longint unsigned kv = base + 'h1000 + p * 'h1000;
        for (int b = 0; b < 4 * REG_BYTES; b += 2) begin
          bf16_t value = random_bf16(3.0);
          if (fmt != KV_BF16) value = {8'($urandom), 8'($urandom)};
          else if ($urandom_range(300) == 0) value = 16'h0001;
          env.mem.write_byte(kv + b, value[7:0]);
          env.mem.write_byte(kv + b + 1, value[15:8]);
        end
      end
      for (int e = 0; e < REG_BYTES / 2; e++) begin
        bf16_t scale = random_bf16(0.05);
        bf16_t prob = f32_to_bf16(real_to_f32(random_real(0.0, 1.0)));
        env.mem.write_byte(base + 'h3000 + 2 * e, scale[7:0]);
        env.mem.write_byte(base + 'h3000 + 2 * e + 1, scale[15:8]);
        env.mem.write_byte(base + 'h3400 + 2 * e, prob[7:0]);
        env.mem.write_byte(base + 'h3400 + 2 * e + 1, prob[15:8]);
      end
      for (int e = 0; e < REG_BYTES / 4; e++)
      env.mem.write_word(base + 'h3800 + 4 * e, real_to_f32(random_real(-6.0, 6.0)));
    end
    env.start_model();
    dump_ring(0, words);
    for (int fmt = 0; fmt < 3; fmt++) begin
      longint unsigned base = region + 'h100_0000 + fmt * 'h10_0000;
      int tokens = (fmt == KV_BF16) ? 4 * REG_BYTES / 256 : 4 * REG_BYTES / 128;
      int so = $urandom_range(REG_BYTES / 2 - tokens);
      int po = $urandom_range(REG_BYTES / 16 - tokens);
      words.push_back(enc_cfg_vl(8, fmt));
      for (int s = 0; s < 2048 / (4 * REG_BYTES); s++) begin
        words.push_back(enc_load(24, 4, base + s * 4 * REG_BYTES));
        words.push_back(encode(OP_QLOAD, .vs1(24), .n(4), .fields(36'(4 * s))));
      end
      words.push_back(encode(OP_ACCCLR));
      words.push_back(enc_load(0, 4, base + 'h1000));
      words.push_back(enc_load(4, 4, base + 'h2000));
      words.push_back(enc_load(20, 1, base + 'h3000));
      words.push_back(enc_load(16, 1, base + 'h3400));
      words.push_back(enc_load(14, 1, base + 'h3800));
      words.push_back(encode(OP_QK, .vd(8), .vs1(0), .n(4), .vs3(20), .fields(36'(so))));
      expose(words, 8, 1, fmt, 8);
      words.push_back(
          encode(OP_PV, .vs1(4), .n(4), .vs2(16), .vs3(20), .fields((36'(po) << 8) | 36'(so))));
      words.push_back(encode(OP_RESCALE, .vs2(14)));
      words.push_back(encode(OP_PV, .vs1(0), .n(4), .vs2(16), .vs3(20), .fields(36'(so))));
      for (int g = 0; g < 4096 / (4 * REG_BYTES); g++) begin
        words.push_back(encode(OP_ACCRD, .vd(24), .n(4), .fields(36'(4 * g))));
        expose(words, 24, 4, fmt, 8);
      end
    end
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();
    retention();
  endtask
endclass
