rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
rtl/common/vx_sync_fifo.sv
rtl/encoder/vx_encoder_divider.sv
rtl/encoder/vx_encoder_parity_tail.sv
rtl/encoder/vx_encoder_input.sv
rtl/encoder/vx_encoder_row.sv
rtl/encoder/vx_encoder_column.sv
rtl/encoder/vx_encoder_output.sv
rtl/encoder/vx_encoder_buffer.sv
rtl/encoder/vx_product_encoder.sv
