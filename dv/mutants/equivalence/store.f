vx_pkg.sv
vx_macro_pkg.sv
vx_fakeregfile_model.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
vx_regfile_1r1w.sv
