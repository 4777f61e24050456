pkg/arn_pkg.sv
common/arn_fifo.sv
common/arn_skid.sv
common/arn_pass_slice.sv
common/arn_rr_arb.sv
common/arn_reset_sync.sv
common/arn_ram_sp.sv
common/arn_ram_1r1w.sv
common/arn_sys_mux.sv
common/arn_pass_gen.sv
units/arn_csr_grow.sv
units/arn_csr_need.sv
units/arn_csr_epoch.sv
units/arn_csr_bus.sv
units/arn_csr.sv
units/arn_cmd_wrr.sv
units/arn_cmd_heads.sv
units/arn_cmd_fetch.sv
units/arn_cmd_ctx.sv
units/arn_cmd_ring.sv
units/arn_cmd_out.sv
units/arn_cmd_job.sv
units/arn_cmd_park.sv
units/arn_cmd_size.sv
units/arn_cmd_ctl.sv
units/arn_cmd.sv
units/arn_bt_slot.sv
units/arn_bt_remap_wr.sv
units/arn_bt_remap.sv
units/arn_bt_sweep.sv
units/arn_bt_local.sv
units/arn_bt_reach.sv
units/arn_bt_cache_fill.sv
units/arn_bt_cache_wr.sv
units/arn_bt_cache_data.sv
units/arn_bt_cache.sv
units/arn_bt_walk_layout.sv
units/arn_bt_walk_track.sv
units/arn_bt_walk_tally.sv
units/arn_bt_walk.sv
units/arn_bt_outcome.sv
units/arn_bt_check.sv
units/arn_bt_emit.sv
units/arn_bt_seg.sv
units/arn_bt_pass.sv
units/arn_bt_issue.sv
units/arn_bt.sv
units/arn_alloc_stack.sv
units/arn_alloc_move.sv
units/arn_alloc_pool.sv
units/arn_alloc_count.sv
units/arn_alloc.sv
units/arn_hz.sv
units/arn_app_recip.sv
units/arn_app_cvt.sv
units/arn_app_rd.sv
units/arn_app_copy.sv
units/arn_app_wr.sv
units/arn_app_seg_rd.sv
units/arn_app_seg_wr.sv
units/arn_app_seg.sv
units/arn_app_rd_share.sv
units/arn_app.sv
units/arn_fch_freelist.sv
units/arn_fch_store.sv
units/arn_fch_port.sv
units/arn_fch_ready.sv
units/arn_fch.sv
units/arn_fp_round.sv
units/arn_fp_csa.sv
units/arn_fp_mul.sv
units/arn_qk_fp8.sv
units/arn_qk_dot.sv
units/arn_qk_query.sv
units/arn_qk.sv
units/arn_smx_exp2_rom.sv
units/arn_smx_exp2.sv
units/arn_smx_head.sv
units/arn_smx_mask.sv
units/arn_smx.sv
units/arn_pv_in.sv
units/arn_pv_dec.sv
units/arn_pv_acc.sv
units/arn_pv.sv
units/arn_mrg_sum.sv
units/arn_mrg_recip.sv
units/arn_mrg_cvt.sv
units/arn_mrg_wr.sv
units/arn_mrg_rec.sv
units/arn_mrg_fac.sv
units/arn_mrg.sv
top/arn_sys.sv
top/arn_top.sv
