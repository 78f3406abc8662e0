rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/vx_clock_gate.sv
rtl/common/vx_reset_sync.sv
rtl/common/vx_sync_fifo.sv
rtl/common/vx_axis_slice.sv
rtl/engine/vx_reliability_sorter.sv
rtl/engine/vx_tp_solver.sv
rtl/engine/vx_tp_decoder.sv
rtl/engine/vx_engine_pkg.sv
rtl/engine/vx_engine_control.sv
rtl/engine/vx_engine_intake.sv
rtl/engine/vx_metric_candidates.sv
rtl/engine/vx_metric_table.sv
rtl/engine/vx_metric_competitors.sv
rtl/engine/vx_metric_extrinsic.sv
rtl/engine/vx_metric_unit.sv
rtl/engine/vx_engine.sv
rtl/array/vx_array_port_regs.sv
rtl/array/vx_array_row_base.sv
rtl/array/vx_array_half_group.sv
rtl/array/vx_array_region_start.sv
rtl/array/vx_array_region_banks.sv
rtl/array/vx_array_region_map.sv
rtl/array/vx_array_region_ahead.sv
rtl/array/vx_array_beat_map.sv
rtl/array/vx_array_gather.sv
rtl/array/vx_array_scatter.sv
rtl/array/vx_array_bank_group.sv
rtl/array/vx_array_return_pass.sv
rtl/array/vx_array_stores.sv
rtl/array/vx_array_lane_select.sv
rtl/array/vx_array_region_check.sv
rtl/array/vx_array_beat_check.sv
rtl/array/vx_soft_array.sv
rtl/decoder/vx_formatter_rmw_file.sv
rtl/decoder/vx_formatter_syndromes.sv
rtl/decoder/vx_formatter_line_count.sv
rtl/decoder/vx_formatter_erasures.sv
rtl/decoder/vx_formatter_depth_syndromes.sv
rtl/decoder/vx_formatter_peel.sv
rtl/decoder/vx_formatter_checks.sv
rtl/decoder/vx_formatter_hint_intake.sv
rtl/decoder/vx_formatter_hint_masks.sv
rtl/decoder/vx_formatter_row_pick.sv
rtl/decoder/vx_formatter_position.sv
rtl/decoder/vx_input_formatter.sv
rtl/decoder/vx_read_pipeline.sv
rtl/decoder/vx_output_packer.sv
rtl/decoder/vx_output_row_seek.sv
rtl/decoder/vx_output_unit.sv
rtl/decoder/vx_return_unit.sv
rtl/decoder/vx_scheduler_slot_counter.sv
rtl/decoder/vx_scheduler_ring.sv
rtl/decoder/vx_scheduler_regions.sv
rtl/decoder/vx_iteration_scheduler.sv
rtl/decoder/vx_convergence_popcount.sv
rtl/decoder/vx_convergence_syndrome.sv
rtl/decoder/vx_convergence_enable_counter.sv
rtl/decoder/vx_convergence_reports.sv
rtl/decoder/vx_convergence_maps.sv
rtl/decoder/vx_convergence_cube_terms.sv
rtl/decoder/vx_convergence_cube_store.sv
rtl/decoder/vx_convergence_cube_pass.sv
rtl/decoder/vx_convergence_cube_verdict.sv
rtl/decoder/vx_convergence_cube.sv
rtl/decoder/vx_convergence_ctrl.sv
rtl/encoder/vx_encoder_divider.sv
rtl/encoder/vx_encoder_parity_tail.sv
rtl/encoder/vx_encoder_input.sv
rtl/encoder/vx_encoder_row.sv
rtl/encoder/vx_encoder_column.sv
rtl/encoder/vx_encoder_output.sv
rtl/encoder/vx_encoder_buffer.sv
rtl/encoder/vx_product_encoder.sv
rtl/regs/vx_job_queue.sv
rtl/regs/vx_apb_desc_checks.sv
rtl/regs/vx_apb_regs.sv
rtl/vx_tpc.sv
