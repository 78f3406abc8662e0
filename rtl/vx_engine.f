rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_ram_sp.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/vx_clock_gate.sv
rtl/common/vx_reset_sync.sv
rtl/common/vx_sync_fifo.sv
rtl/common/vx_axis_slice.sv
rtl/engine/vx_reliability_sorter.sv
rtl/engine/vx_tp_solver.sv
rtl/engine/vx_tp_decoder.sv
rtl/engine/vx_engine_pkg.sv
rtl/engine/vx_engine_control.sv
rtl/engine/vx_engine_intake.sv
rtl/engine/vx_metric_candidates.sv
rtl/engine/vx_metric_table.sv
rtl/engine/vx_metric_competitors.sv
rtl/engine/vx_metric_extrinsic.sv
rtl/engine/vx_metric_unit.sv
rtl/engine/vx_engine.sv
