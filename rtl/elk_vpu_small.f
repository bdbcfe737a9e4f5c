+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/elk_mem_pkg.sv
rtl/frontend/elk_frontend_pkg.sv
rtl/gather/elk_gather_pkg.sv
rtl/issue/elk_issue_pkg.sv
rtl/mac/elk_mac_pkg.sv
rtl/scatter/elk_scatter_pkg.sv
rtl/valu/elk_valu_pkg.sv
rtl/valu/elk_valu_tables_pkg.sv
rtl/wrap/elk_clock_gate.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/wrap/elk_ram_1rw.sv
rtl/wrap/elk_reset_sync.sv
rtl/wrap/elk_sync.sv
rtl/frontend/elk_apb_regs.sv
rtl/frontend/elk_cfg_state.sv
rtl/frontend/elk_decoder.sv
rtl/frontend/elk_frontend.sv
rtl/frontend/elk_frontend_fifo.sv
rtl/frontend/elk_perf_counters.sv
rtl/rename/elk_preg_free_list.sv
rtl/rename/elk_rename_readers.sv
rtl/rename/elk_rename.sv
rtl/commit/elk_commit.sv
rtl/issue/elk_issue.sv
rtl/issue/elk_issue_queue.sv
rtl/xlate/elk_xlate.sv
rtl/gather/elk_gather.sv
rtl/gather/elk_gather_agen.sv
rtl/gather/elk_gather_pool.sv
rtl/gather/elk_gather_preg.sv
rtl/gather/elk_gather_tags.sv
rtl/gather/elk_gather_xlt.sv
rtl/qos/elk_qos.sv
rtl/qos/elk_qos_queue.sv
rtl/qos/elk_qos_stride_rom.sv
rtl/qos/elk_qos_table.sv
rtl/scatter/elk_scatter.sv
rtl/scatter/elk_scatter_axi.sv
rtl/scatter/elk_scatter_lines.sv
rtl/scatter/elk_scatter_merge.sv
rtl/scatter/elk_scatter_order.sv
rtl/scatter/elk_scatter_claim.sv
rtl/scatter/elk_scatter_quant.sv
rtl/scatter/elk_scatter_pack.sv
rtl/scatter/elk_scatter_store.sv
rtl/vrf/elk_vrf.sv
rtl/mac/elk_mac.sv
rtl/mac/elk_mac_aux.sv
rtl/mac/elk_mac_ctrl.sv
rtl/mac/elk_mac_lane.sv
rtl/mac/elk_mac_out.sv
rtl/mac/elk_mac_reduce.sv
rtl/mac/elk_mac_score.sv
rtl/mac/elk_mac_unpack.sv
rtl/valu/elk_valu.sv
rtl/valu/elk_valu_beat.sv
rtl/valu/elk_valu_conv.sv
rtl/valu/elk_valu_fadd.sv
rtl/valu/elk_valu_fmax.sv
rtl/valu/elk_valu_fmul.sv
rtl/valu/elk_valu_func.sv
rtl/valu/elk_valu_lane.sv
rtl/valu/elk_valu_out.sv
rtl/valu/elk_valu_pick.sv
rtl/valu/elk_valu_reduce.sv
rtl/valu/elk_valu_slot.sv
rtl/power/elk_power.sv
rtl/elk_vpu.sv
