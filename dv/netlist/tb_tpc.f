rtl/vx_pkg.sv
dv/netlist/vx_tpc.sv
+incdir+dv/tb
dv/tb/tb_axis_check.sv
dv/tb/tb_hint.sv
dv/tb/tb_tpc.sv
