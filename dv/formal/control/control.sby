[tasks]
ring
success
completion

[options]
ring: mode bmc
ring: depth 32
success: mode bmc
success: depth 32
completion: mode bmc
completion: depth 180

[engines]
abc bmc3

[script]
ring: read_slang -DSYNTHESIS --top vx_control_ring_formal vx_pkg.sv vx_scheduler_slot_counter.sv vx_iteration_scheduler.sv vx_control_ring_formal.sv
success: read_slang -DSYNTHESIS --top vx_control_success_formal vx_pkg.sv vx_convergence_popcount.sv vx_convergence_syndrome.sv vx_convergence_enable_counter.sv vx_convergence_ctrl.sv vx_control_success_formal.sv
completion: read_slang -DSYNTHESIS --top vx_control_completion_formal vx_pkg.sv vx_scheduler_slot_counter.sv vx_iteration_scheduler.sv vx_control_completion_formal.sv
ring: prep -top vx_control_ring_formal
success: prep -top vx_control_success_formal
completion: prep -top vx_control_completion_formal

[files]
../../../rtl/vx_pkg.sv
../../../rtl/decoder/vx_scheduler_slot_counter.sv
../../../rtl/decoder/vx_iteration_scheduler.sv
../../../rtl/decoder/vx_convergence_popcount.sv
../../../rtl/decoder/vx_convergence_syndrome.sv
../../../rtl/decoder/vx_convergence_enable_counter.sv
../../../rtl/decoder/vx_convergence_ctrl.sv
vx_control_ring_formal.sv
vx_control_success_formal.sv
vx_control_completion_formal.sv
