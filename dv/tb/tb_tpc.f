-f rtl/vx_tpc.f
-f rtl/macros.f
+incdir+dv/tb
dv/tb/tb_axis_check.sv
dv/tb/tb_hint.sv
dv/tb/tb_tpc.sv
dv/tb/tb_process_time.cpp
