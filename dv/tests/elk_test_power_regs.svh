class elk_test_power_regs extends elk_test_directed;
  function new(elk_env env);
    super.new(env, "power_regs");
  endfunction

  function bit [31:0] caps(int rob, int iq, int preg, int store);
    return {8'(store), 8'(preg), 8'(iq), 8'(rob)};
  endfunction

  task expect_caps(int c, bit [31:0] written, bit [31:0] want);
    bit [31:0] value;
    env.apb.write(APB_CAPS + 4 * c, written);
    env.apb.read(APB_CAPS + 4 * c, value);
    if (value != want)
      env.fail($sformatf("CAPS[%0d] reads %08h after writing %08h, expected %08h", c, value,
                         written, want));
  endtask

  // Every field is clamped to its range, 4 up to the size of its pool.
  task caps_ranges();
    int preg_pool = NUM_PREGS - 32 * NUM_CTX;
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_caps(c, 32'h0000_0000, caps(4, 4, 4, 4));
      expect_caps(c, 32'h0301_0203, caps(4, 4, 4, 4));
      expect_caps(c, 32'hffff_ffff, caps(64, 16, preg_pool, 16));
      expect_caps(c, caps(65, 17, preg_pool + 1, 17), caps(64, 16, preg_pool, 16));
      expect_caps(c, caps(37, 9, preg_pool - 1, 5), caps(37, 9, preg_pool - 1, 5));
    end
  endtask

  // A context held at the lowest caps still runs a program to the end, which a cap below four
  // entries would not.
  task lowest_caps_run();
    bit [63:0] words[$];
    longint unsigned data = ctx_region(0) + 'ha0_0000;
    fill_f32(data, 2 * REG_BYTES / 4, 10.0);
    env.start_model();
    expect_caps(0, 32'h0101_0101, caps(4, 4, 4, 4));
    dump_ring(0, words);
    words.push_back(enc_load(8, 2, data));
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_BF16));
    for (int i = 0; i < 12; i++)
      words.push_back(encode(OP_VADD, .vd(12 + i % 4), .vs1(8), .vs2(9), .n(1)));
    for (int r = 12; r < 16; r++) words.push_back(enc_scatter(r, 1, 2));
    env.issue_all(0, words);
    finish();
    expect_caps(0, caps(48, 12, (NUM_PREGS - 32 * NUM_CTX) / 2, 8),
                caps(48, 12, (NUM_PREGS - 32 * NUM_CTX) / 2, 8));
  endtask

  // A GATHER whose head << head_shift is not a multiple of the element group traps as an
  // illegal instruction at decode. These words bypass the model, which the check does not need.
  task head_offset_trap(int c, int head_shift, int first_inum);
    bit [63:0] geom = encode(OP_CFG_GEOM, .fields(36'(12) | (36'(head_shift) << 8)));
    bit [63:0] gather = encode(OP_GATHER, .vd(0), .n(4),
                               .fields((36'(1) << 27) | (36'(1) << 16) | 36'(0)));
    bit [31:0] status;
    bit [31:0] word0;
    bit [31:0] inum;
    int waited = 0;
    int want_cause = (((1 << head_shift) % GROUP_BYTES) != 0) ? 1 : 3;
    env.cmd.push(c, geom);
    env.cmd.push(c, gather);
    do begin
      env.wait_cycles(8);
      env.apb.read(APB_IRQ_STATUS, status);
      waited += 8;
    end while (!status[c] && waited < 2000);
    env.apb.read(APB_TRAP + 16 * c, word0);
    env.apb.read(APB_TRAP + 16 * c + 4, inum);
    $display("head offset %0d bytes: trap word %08h, instruction %0d", 1 << head_shift, word0,
             inum);
    if (!word0[31] || word0[2:0] != 3'(want_cause) || inum != 32'(first_inum + 1))
      env.fail($sformatf("head offset %0d: trap %08h at %0d, expected cause %0d at %0d",
                         1 << head_shift, word0, inum, want_cause, first_inum + 1));
    env.apb.write(APB_RESUME, 1 << c);
  endtask

  task run();
    start_log();
    caps_ranges();
    lowest_caps_run();
    // Offset 8 is illegal in both builds, offset 16 only where the group is 64 bytes. A legal
    // offset reaches the bounds check, since the sequence is empty.
    head_offset_trap(NUM_CTX - 1, 3, 0);
    head_offset_trap(NUM_CTX - 1, 4, 1);
    head_offset_trap(NUM_CTX - 1, 6, 2);
  endtask
endclass
