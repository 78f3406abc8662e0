rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/macros/vx_fakeregfile_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/decoder/vx_scheduler_slot_counter.sv
rtl/decoder/vx_scheduler_ring.sv
rtl/decoder/vx_scheduler_regions.sv
rtl/decoder/vx_iteration_scheduler.sv
rtl/decoder/vx_convergence_popcount.sv
rtl/decoder/vx_convergence_syndrome.sv
rtl/decoder/vx_convergence_enable_counter.sv
rtl/decoder/vx_convergence_reports.sv
rtl/decoder/vx_convergence_maps.sv
rtl/decoder/vx_convergence_cube_terms.sv
rtl/decoder/vx_convergence_cube_store.sv
rtl/decoder/vx_convergence_cube_pass.sv
rtl/decoder/vx_convergence_cube_verdict.sv
rtl/decoder/vx_convergence_cube.sv
rtl/decoder/vx_convergence_ctrl.sv
dv/formal/control/vx_formal_reset.sv
dv/formal/control/vx_control_ring_formal.sv
dv/formal/control/vx_control_success_formal.sv
dv/formal/control/vx_control_completion_formal.sv
dv/formal/control/vx_control_enable_formal.sv
dv/formal/control/vx_control_success_3d_formal.sv
dv/formal/control/tb_control_formal.sv
