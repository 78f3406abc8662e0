[options]
mode prove
timeout 600
depth 8

[engines]
abc &get -n; &scorr; &put; scleanup; scorr -F 2; pdr
smtbmc

[script]
read_slang -DSYNTHESIS --top vx_cube_store_pair -G WORD_WIDTH=8 -f store.f gold/vx_convergence_cube_store.sv vx_cube_store_legal.sv
hierarchy -top vx_cube_store_pair
prep -top vx_cube_store_pair
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_cube_store_pair gold
design -save gold

design -reset
read_slang -DSYNTHESIS --top vx_cube_store_pair -G WORD_WIDTH=8 -f store.f gate/vx_convergence_cube_store.sv vx_cube_store_legal.sv
hierarchy -top vx_cube_store_pair
prep -top vx_cube_store_pair
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
setundef -zero -init
rename vx_cube_store_pair gate

design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
store.f
vx_cube_store_legal.sv
../../../rtl/vx_pkg.sv
../../../rtl/common/vx_macro_pkg.sv
../../../rtl/common/vx_regfile_1r1w.sv
../../../rtl/common/macros/vx_fakeregfile_model.sv
../../../rtl/common/macros/fakeregfile_32x46.sv
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/macros/fakeregfile_128x64.sv
gold/vx_convergence_cube_store.sv ../../../build/gold/rtl/decoder/vx_convergence_cube_store.sv
gate/vx_convergence_cube_store.sv ../../../rtl/decoder/vx_convergence_cube_store.sv
