rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_regfile_1r1w.sv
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
