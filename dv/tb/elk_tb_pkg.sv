package elk_tb_pkg;

  // Lint waivers for class code. Constructors take arguments named after the members
  // they set, arithmetic mixes int and longint on purpose, members are driven and
  // read through handles the linter does not follow, and small classes share a file.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  import elk_pkg::*;

  `include "elk_tb_num.svh"
  `include "elk_tb_mem.svh"
  `include "elk_tb_claim.svh"
  `include "elk_tb_model.svh"
  `include "elk_tb_regmon.svh"
  `include "elk_tb_axi.svh"
  `include "elk_tb_drivers.svh"
  `include "elk_tb_prog.svh"
  `include "elk_tb_env.svh"
  `include "elk_tb_rand.svh"
  `include "elk_tb_rows.svh"
  `include "elk_tb_cow.svh"

  `include "elk_test_base.svh"
  `include "elk_test_formats.svh"
  `include "elk_test_smoke.svh"
  `include "elk_test_attn.svh"
  `include "elk_test_reset.svh"
  `include "elk_test_traps.svh"
  `include "elk_test_corner.svh"
  `include "elk_test_review_order.svh"
  `include "elk_test_review_flush.svh"
  `include "elk_test_qchannel.svh"
  `include "elk_test_qos_top.svh"
  `include "elk_test_counters.svh"
  `include "elk_test_power_wake.svh"
  `include "elk_test_power_regs.svh"
  `include "elk_test_rand.svh"
  `include "elk_test_plan_cases.svh"
  `include "elk_test_rand_pressure.svh"
  `include "elk_test_streams.svh"
  `include "elk_test_cover_cases.svh"
  `include "elk_test_room.svh"
  `include "elk_test_rows.svh"
  `include "elk_test_release.svh"
  `include "elk_test_qscatter.svh"
  `include "elk_test_mixed.svh"
  `include "elk_test_qload.svh"
  `include "elk_test_two_ring_order.svh"
  `include "elk_test_flush_store_read.svh"
  `include "elk_test_claim.svh"
  `include "elk_test_claim_traps.svh"
  `include "elk_test_claim_power.svh"
  `include "elk_test_tree_mask.svh"
  `include "elk_test_tree_attn.svh"

  function automatic elk_test make_test(string name, elk_env env);
    elk_test_attn attn;
    int formats[$];
    case (name)
      "formats": begin
        elk_test_formats test = new(env);
        return test;
      end
      "smoke": begin
        elk_test_smoke test = new(env);
        return test;
      end
      "attn_bf16_1ctx": begin
        formats = '{KV_BF16};
        attn = new(env, name, formats, 256);
        return attn;
      end
      "attn_4ctx": begin
        formats = (NUM_CTX == 4) ? '{KV_BF16, KV_INT8, KV_FP8, KV_INT8} : '{KV_INT8, KV_FP8};
        attn = new(env, name, formats, 128, 1);
        return attn;
      end
      "attn_perf", "attn_perf250": begin
        for (int c = 0; c < NUM_CTX; c++) formats.push_back(KV_INT8);
        attn = new(env, name, formats, 4096, 1);
        if (name == "attn_perf250") begin
          env.axi.read_latency_min = 250;
          env.axi.read_latency_max = 250;
        end
        return attn;
      end
      "reset": begin
        elk_test_reset test = new(env);
        return test;
      end
      "traps": begin
        elk_test_traps test = new(env);
        return test;
      end
      "corner": begin
        elk_test_corner test = new(env);
        return test;
      end
      "review_order": begin
        elk_test_review_order test = new(env);
        return test;
      end
      "review_flush": begin
        elk_test_review_flush test = new(env);
        return test;
      end
      "qchannel": begin
        elk_test_qchannel test = new(env);
        return test;
      end
      "qos_top": begin
        elk_test_qos_top test = new(env);
        return test;
      end
      "counters": begin
        elk_test_counters test = new(env);
        return test;
      end
      "power_wake": begin
        elk_test_power_wake test = new(env);
        return test;
      end
      "power_regs": begin
        elk_test_power_regs test = new(env);
        return test;
      end
      "rand1", "rand2", "rand3": begin
        elk_test_rand test = new(env, name, name.substr(4, 4).atoi());
        return test;
      end
      "scatter_during_walk": begin
        elk_test_scatter_during_walk test = new(env);
        return test;
      end
      "flush_frees_registers": begin
        elk_test_flush_frees_registers test = new(env);
        return test;
      end
      "commit_and_flush_same_cycle": begin
        elk_test_commit_flush test = new(env);
        return test;
      end
      "rand_pressure": begin
        elk_test_rand_pressure test = new(env);
        return test;
      end
      "qos_table": begin
        elk_test_qos_table test = new(env);
        return test;
      end
      "streams_first_group", "streams_no_wait", "streams_blocked_class", "streams_flush_qk",
          "streams_flush_drain": begin
        elk_test_streams test = new(env, name);
        return test;
      end
      "room_bound", "room_at_cap", "room_bus_error", "room_blocked_class": begin
        elk_test_room test = new(env, name);
        return test;
      end
      "rows_pv", "rows_lane": begin
        elk_test_rows test = new(env, name);
        return test;
      end
      "r22_committed_write_pending", "r23_squash_read_source", "r24_trap_after_committed_alu",
          "r25_qchannel_committed_work", "r27_bus_error_restart": begin
        elk_test_release test = new(env, name);
        return test;
      end
      "qscatter_int8", "qscatter_fp8", "qscatter_flush", "qscatter_sat", "qscatter_ring": begin
        elk_test_qscatter test = new(env, name);
        return test;
      end
      "mixed_formats": begin
        elk_test_mixed_formats test = new(env, name);
        return test;
      end
      "qload_formats": begin
        elk_test_qload_formats test = new(env, name);
        return test;
      end
      "rand_release": begin
        elk_test_rand_release test = new(env, name, 5);
        return test;
      end
      "large_tables": begin
        elk_test_large_tables test = new(env, name, 4);
        return test;
      end
      "two_ring_order": begin
        elk_test_two_ring_order test = new(env);
        return test;
      end
      "flush_store_read": begin
        elk_test_flush_store_read test = new(env);
        return test;
      end
      "claim_fork": begin
        elk_test_claim_fork test = new(env);
        return test;
      end
      "claim_race": begin
        elk_test_claim_race test = new(env);
        return test;
      end
      "claim_traps": begin
        elk_test_claim_traps test = new(env);
        return test;
      end
      "claim_errors": begin
        elk_test_claim_errors test = new(env);
        return test;
      end
      "claim_flush_older": begin
        elk_test_claim_flush_older test = new(env);
        return test;
      end
      "claim_reset": begin
        elk_test_claim_reset test = new(env);
        return test;
      end
      "claim_qchannel": begin
        elk_test_claim_qchannel test = new(env);
        return test;
      end
      "claim_regs": begin
        elk_test_claim_regs test = new(env);
        return test;
      end
      "tree_mask": begin
        elk_test_tree_mask test = new(env);
        return test;
      end
      "tree_attn": begin
        elk_test_tree_attn test = new(env, name);
        return test;
      end
      "rob_full", "store_strict", "flush_every_tag", "fault_mid_gather": begin
        elk_test_cover_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
