[options]
mode prove
timeout 4500

[engines]
abc &get -n; &scorr; &put; scleanup; pdr

[script]
read_slang -DSYNTHESIS --top vx_convergence_ctrl vx_pkg.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv gold/vx_convergence_ctrl.sv
prep -flatten -top vx_convergence_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_convergence_ctrl gold
design -save gold

design -reset
read_slang -DSYNTHESIS --top vx_convergence_ctrl vx_pkg.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv gate/vx_convergence_ctrl.sv
prep -flatten -top vx_convergence_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_convergence_ctrl gate

design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
../../../rtl/vx_pkg.sv
../../../rtl/decoder/vx_convergence_popcount.sv
../../../rtl/decoder/vx_convergence_syndrome.sv
../../../rtl/decoder/vx_convergence_enable_counter.sv
gold/vx_convergence_ctrl.sv ../../../build/gold/rtl/decoder/vx_convergence_ctrl.sv
gate/vx_convergence_ctrl.sv ../../../rtl/decoder/vx_convergence_ctrl.sv
