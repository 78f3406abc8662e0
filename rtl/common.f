rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/vx_clock_gate.sv
rtl/common/vx_reset_sync.sv
rtl/common/vx_sync_fifo.sv
rtl/common/vx_axis_slice.sv
