rtl/vx_pkg.sv
rtl/common/vx_sync_fifo.sv
rtl/decoder/vx_read_pipeline.sv
rtl/decoder/vx_return_unit.sv
