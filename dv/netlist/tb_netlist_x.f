rtl/vx_pkg.sv
dv/netlist/vx_tpc.sv
dv/netlist/tb_netlist_x.sv
