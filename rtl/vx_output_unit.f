rtl/vx_pkg.sv
rtl/common/vx_sync_fifo.sv
rtl/decoder/vx_read_pipeline.sv
rtl/decoder/vx_output_row_seek.sv
rtl/decoder/vx_output_packer.sv
rtl/decoder/vx_output_unit.sv
