rtl/vx_pkg.sv
rtl/common/vx_macro_pkg.sv
rtl/common/vx_regfile_1r1w.sv
rtl/common/macros/vx_fakeregfile_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/decoder/vx_convergence_cube_terms.sv
rtl/decoder/vx_convergence_cube_store.sv
rtl/decoder/vx_convergence_cube_pass.sv
rtl/decoder/vx_convergence_cube.sv
dv/formal/control/vx_formal_reset.sv
dv/formal/control/vx_control_cube_lines_formal.sv
dv/formal/control/tb_control_cube.sv
