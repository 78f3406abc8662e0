rtl/vx_pkg.sv
rtl/engine/vx_reliability_sorter.sv
rtl/engine/vx_tp_solver.sv
rtl/engine/vx_tp_decoder.sv
