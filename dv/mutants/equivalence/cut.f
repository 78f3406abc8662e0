--blackboxed-module vx_convergence_reports
--blackboxed-module vx_convergence_syndrome
--blackboxed-module vx_convergence_cube
--blackboxed-module vx_convergence_maps
--blackboxed-module vx_convergence_cube_verdict
--blackboxed-module vx_convergence_enable_counter
