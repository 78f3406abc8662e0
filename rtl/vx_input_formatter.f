rtl/vx_pkg.sv
rtl/decoder/vx_formatter_checks.sv
rtl/decoder/vx_input_formatter.sv
