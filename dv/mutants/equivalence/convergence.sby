[options]
mode prove
timeout 1500

[engines]
abc &get -n; &scorr; &put; scleanup; pdr

[script]
read_slang -DSYNTHESIS --top vx_convergence_ctrl -f unit.f -f cut.f gold/vx_convergence_ctrl.sv
hierarchy -top vx_convergence_ctrl
select -assert-count 6 vx_convergence_ctrl/t:vx_convergence_*
expose -evert vx_convergence_ctrl/t:vx_convergence_*
select -assert-none vx_convergence_ctrl/t:vx_*
hierarchy -top vx_convergence_ctrl
prep -top vx_convergence_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_convergence_ctrl gold
design -save gold

design -reset
read_slang -DSYNTHESIS --top vx_convergence_ctrl -f unit.f -f cut.f gate/vx_convergence_ctrl.sv
hierarchy -top vx_convergence_ctrl
select -assert-count 6 vx_convergence_ctrl/t:vx_convergence_*
expose -evert vx_convergence_ctrl/t:vx_convergence_*
select -assert-none vx_convergence_ctrl/t:vx_*
hierarchy -top vx_convergence_ctrl
prep -top vx_convergence_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_convergence_ctrl gate

design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
unit.f
cut.f
../../../rtl/vx_pkg.sv
../../../rtl/common/vx_macro_pkg.sv
../../../rtl/common/vx_regfile_1r1w.sv
../../../rtl/common/macros/vx_fakeregfile_model.sv
../../../rtl/common/macros/fakeregfile_32x46.sv
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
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
gold/vx_convergence_ctrl.sv ../../../build/gold/rtl/decoder/vx_convergence_ctrl.sv
gate/vx_convergence_ctrl.sv ../../../rtl/decoder/vx_convergence_ctrl.sv
