[tasks]
ring
success
completion
completion_run
enable
success_3d
cube_rows_32_32_32
cube_columns_32_32_32
cube_depth_32_32_32
cube_rows_40_48_32
cube_columns_40_48_32
cube_depth_40_48_32
cube_columns_48_32_40

[options]
ring: mode prove
success: mode prove
success: depth 6
completion: mode bmc
completion: depth 90
completion_run: mode bmc
completion_run: depth 140
enable: mode prove
enable: depth 5
success_3d: mode prove
success_3d: depth 4
cube_rows_32_32_32: mode prove
cube_rows_32_32_32: depth 3
cube_columns_32_32_32: mode prove
cube_columns_32_32_32: depth 3
cube_depth_32_32_32: mode prove
cube_depth_32_32_32: depth 3
cube_rows_40_48_32: mode prove
cube_rows_40_48_32: depth 3
cube_columns_40_48_32: mode prove
cube_columns_40_48_32: depth 3
cube_depth_40_48_32: mode prove
cube_depth_40_48_32: depth 3
cube_columns_48_32_40: mode prove
cube_columns_48_32_40: depth 3

[engines]
ring: abc pdr
success: smtbmc bitwuzla
completion: abc &get -n; &scorr; &put; scleanup; bmc3
completion_run: abc &get -n; &scorr; &put; scleanup; bmc3
enable: smtbmc yices
success_3d: smtbmc bitwuzla
cube_rows_32_32_32: smtbmc bitwuzla
cube_columns_32_32_32: smtbmc bitwuzla
cube_depth_32_32_32: smtbmc bitwuzla
cube_rows_40_48_32: smtbmc bitwuzla
cube_columns_40_48_32: smtbmc bitwuzla
cube_depth_40_48_32: smtbmc bitwuzla
cube_columns_48_32_40: smtbmc bitwuzla

[script]
ring: read_slang -DSYNTHESIS --top vx_control_ring_formal vx_pkg.sv vx_scheduler_slot_counter.sv vx_scheduler_ring.sv vx_scheduler_regions.sv vx_iteration_scheduler.sv vx_formal_reset.sv vx_control_ring_formal.sv
success: read_slang -DSYNTHESIS --top vx_control_success_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv vx_convergence_reports.sv vx_convergence_maps.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube_verdict.sv vx_convergence_cube.sv vx_convergence_ctrl.sv vx_formal_reset.sv vx_control_success_formal.sv
completion: read_slang -DSYNTHESIS -G ROW_ONLY=0 --top vx_control_completion_formal vx_pkg.sv vx_scheduler_slot_counter.sv vx_scheduler_ring.sv vx_scheduler_regions.sv vx_iteration_scheduler.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv vx_convergence_reports.sv vx_convergence_maps.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube_verdict.sv vx_convergence_cube.sv vx_convergence_ctrl.sv vx_formal_reset.sv vx_control_completion_formal.sv
completion_run: read_slang -DSYNTHESIS -G EARLY_TERM=0 -G RETURN=0 -G ROW_ONLY=0 --top vx_control_completion_formal vx_pkg.sv vx_scheduler_slot_counter.sv vx_scheduler_ring.sv vx_scheduler_regions.sv vx_iteration_scheduler.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv vx_convergence_reports.sv vx_convergence_maps.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube_verdict.sv vx_convergence_cube.sv vx_convergence_ctrl.sv vx_formal_reset.sv vx_control_completion_formal.sv
enable: read_slang -DSYNTHESIS --top vx_control_enable_formal vx_pkg.sv vx_convergence_enable_counter.sv vx_formal_reset.sv vx_control_enable_formal.sv
success_3d: read_slang -DSYNTHESIS --top vx_control_success_3d_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv vx_convergence_reports.sv vx_convergence_maps.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube_verdict.sv vx_convergence_cube.sv vx_convergence_ctrl.sv vx_formal_reset.sv vx_control_success_3d_formal.sv
cube_rows_32_32_32: read_slang -DSYNTHESIS -G LINE=0 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_columns_32_32_32: read_slang -DSYNTHESIS -G LINE=1 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_depth_32_32_32: read_slang -DSYNTHESIS -G LINE=2 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_rows_40_48_32: read_slang -DSYNTHESIS -G LINE=0 -G ROW_SHORT=3 -G COL_SHORT=2 -G DEPTH_SHORT=4 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_columns_40_48_32: read_slang -DSYNTHESIS -G LINE=1 -G ROW_SHORT=3 -G COL_SHORT=2 -G DEPTH_SHORT=4 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_depth_40_48_32: read_slang -DSYNTHESIS -G LINE=2 -G ROW_SHORT=3 -G COL_SHORT=2 -G DEPTH_SHORT=4 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
cube_columns_48_32_40: read_slang -DSYNTHESIS -G LINE=1 -G ROW_SHORT=2 -G COL_SHORT=4 -G DEPTH_SHORT=3 --top vx_control_cube_lines_formal vx_pkg.sv vx_macro_pkg.sv vx_regfile_1r1w.sv vx_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv vx_convergence_cube_terms.sv vx_convergence_cube_store.sv vx_convergence_cube_pass.sv vx_convergence_cube.sv vx_formal_reset.sv vx_control_cube_lines_formal.sv
ring: prep -top vx_control_ring_formal
success: prep -top vx_control_success_formal
completion: prep -top vx_control_completion_formal
completion_run: prep -top vx_control_completion_formal
enable: prep -top vx_control_enable_formal
success_3d: cutpoint vx_convergence_cube
success_3d: prep -top vx_control_success_3d_formal
cube_rows_32_32_32: prep -top vx_control_cube_lines_formal
cube_columns_32_32_32: prep -top vx_control_cube_lines_formal
cube_depth_32_32_32: prep -top vx_control_cube_lines_formal
cube_rows_40_48_32: prep -top vx_control_cube_lines_formal
cube_columns_40_48_32: prep -top vx_control_cube_lines_formal
cube_depth_40_48_32: prep -top vx_control_cube_lines_formal
cube_columns_48_32_40: prep -top vx_control_cube_lines_formal

[files]
../../../rtl/vx_pkg.sv
../../../rtl/common/vx_macro_pkg.sv
../../../rtl/common/vx_regfile_1r1w.sv
../../../rtl/common/macros/vx_fakeregfile_model.sv
../../../rtl/common/macros/fakeregfile_32x46.sv
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
../../../rtl/decoder/vx_scheduler_slot_counter.sv
../../../rtl/decoder/vx_scheduler_ring.sv
../../../rtl/decoder/vx_scheduler_regions.sv
../../../rtl/decoder/vx_iteration_scheduler.sv
../../../rtl/decoder/vx_convergence_popcount.sv
../../../rtl/decoder/vx_convergence_syndrome.sv
../../../rtl/decoder/vx_convergence_enable_counter.sv
../../../rtl/decoder/vx_convergence_reports.sv
../../../rtl/decoder/vx_convergence_maps.sv
../../../rtl/decoder/vx_convergence_cube_terms.sv
../../../rtl/decoder/vx_convergence_cube_store.sv
../../../rtl/decoder/vx_convergence_cube_pass.sv
../../../rtl/decoder/vx_convergence_cube_verdict.sv
../../../rtl/decoder/vx_convergence_cube.sv
../../../rtl/decoder/vx_convergence_ctrl.sv
vx_formal_reset.sv
vx_control_ring_formal.sv
vx_control_success_formal.sv
vx_control_completion_formal.sv
vx_control_enable_formal.sv
vx_control_success_3d_formal.sv
vx_control_cube_lines_formal.sv
