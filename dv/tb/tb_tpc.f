-f rtl/vx_tpc.f
-f rtl/macros.f
dv/tb/tb_axis_check.sv
dv/tb/tb_hint.sv
dv/tb/tb_tpc.sv
