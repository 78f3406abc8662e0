rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/vx_sync_fifo.sv
rtl/decoder/vx_formatter_rmw_file.sv
rtl/decoder/vx_formatter_syndromes.sv
rtl/decoder/vx_formatter_depth_syndromes.sv
rtl/decoder/vx_formatter_line_count.sv
rtl/decoder/vx_formatter_erasures.sv
rtl/decoder/vx_formatter_peel.sv
rtl/decoder/vx_formatter_checks.sv
rtl/decoder/vx_formatter_hint_intake.sv
rtl/decoder/vx_formatter_hint_masks.sv
rtl/decoder/vx_formatter_row_pick.sv
rtl/decoder/vx_formatter_position.sv
rtl/decoder/vx_input_formatter.sv
rtl/decoder/vx_read_pipeline.sv
rtl/decoder/vx_output_row_seek.sv
rtl/decoder/vx_output_packer.sv
rtl/decoder/vx_output_unit.sv
rtl/decoder/vx_return_unit.sv
