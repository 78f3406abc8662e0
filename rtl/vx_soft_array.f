rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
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
