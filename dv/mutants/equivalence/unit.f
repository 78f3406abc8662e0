vx_pkg.sv
vx_macro_pkg.sv
vx_regfile_1r1w.sv
vx_fakeregfile_model.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
vx_convergence_popcount.sv
vx_convergence_syndrome.sv
vx_convergence_enable_counter.sv
vx_convergence_reports.sv
vx_convergence_maps.sv
vx_convergence_cube_terms.sv
vx_convergence_cube_store.sv
vx_convergence_cube_pass.sv
vx_convergence_cube_verdict.sv
vx_convergence_cube.sv
