-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_cmd_fetch.sv
rtl/front/dm_cmd_parse.sv
rtl/front/dm_cmd_pass.sv
rtl/front/dm_cmd.sv
rtl/front/dm_pa_pkg.sv
rtl/front/dm_pa_delay.sv
rtl/front/dm_pa_snap.sv
rtl/front/dm_pa_triple.sv
rtl/front/dm_pa_xform.sv
rtl/front/dm_pa_assemble.sv
rtl/front/dm_setup_delay.sv
rtl/front/dm_setup_sop.sv
rtl/front/dm_setup_cross.sv
rtl/front/dm_pa_classify.sv
rtl/front/dm_pa.sv
rtl/front/dm_setup_imul.sv
rtl/front/dm_setup_edges.sv
rtl/front/dm_setup_det.sv
rtl/front/dm_setup_plane.sv
rtl/front/dm_setup_add.sv
rtl/front/dm_setup_tofloat.sv
rtl/front/dm_setup_hbeat.sv
rtl/front/dm_setup_homog.sv
rtl/front/dm_setup.sv
rtl/front/dm_binner_prep.sv
rtl/front/dm_binner.sv
rtl/front/dm_lw_pkg.sv
rtl/front/dm_lw_issue.sv
rtl/front/dm_lw_table.sv
rtl/front/dm_lw_hits.sv
rtl/front/dm_lw_combine.sv
rtl/front/dm_lw_records.sv
rtl/front/dm_lw_dump.sv
rtl/front/dm_lw_out.sv
rtl/front/dm_list_writer.sv
rtl/back/dm_tile_sched_walk.sv
rtl/back/dm_tile_sched.sv
rtl/back/dm_tile_fetch_pkg.sv
rtl/back/dm_tile_fetch_list.sv
rtl/back/dm_tile_fetch_slots.sv
rtl/back/dm_tile_fetch_state.sv
rtl/back/dm_tile_fetch_out.sv
rtl/back/dm_tile_fetch_rec.sv
rtl/back/dm_tile_fetch.sv
rtl/back/dm_raster_pkg.sv
rtl/back/dm_raster_walk.sv
rtl/back/dm_raster_cover.sv
rtl/back/dm_raster_group.sv
rtl/back/dm_raster.sv
rtl/back/dm_depth_sum.sv
rtl/back/dm_depth_eval.sv
rtl/back/dm_depth_test.sv
rtl/back/dm_depth_hiz.sv
rtl/back/dm_depth.sv
rtl/back/dm_interp_edge.sv
rtl/back/dm_interp_depth.sv
rtl/back/dm_interp.sv
rtl/back/dm_scoreboard_freelist.sv
rtl/back/dm_scoreboard_order.sv
rtl/back/dm_scoreboard.sv
rtl/back/dm_tile_buffer_bank.sv
rtl/back/dm_tile_buffer.sv
rtl/back/dm_blend_unorm.sv
rtl/back/dm_blend_half.sv
rtl/back/dm_blend.sv
rtl/back/dm_resolve_pkg.sv
rtl/back/dm_resolve_lines.sv
rtl/back/dm_resolve_half.sv
rtl/back/dm_resolve_load.sv
rtl/back/dm_resolve_order.sv
rtl/back/dm_resolve_store.sv
rtl/back/dm_resolve_stream.sv
rtl/back/dm_resolve_read.sv
rtl/back/dm_resolve.sv
rtl/mem/dm_ms_slots.sv
rtl/mem/dm_ms_sched.sv
rtl/mem/dm_ms_route.sv
rtl/mem/dm_mem_switch.sv
rtl/mem/dm_regs.sv
rtl/dm_tbr.sv
