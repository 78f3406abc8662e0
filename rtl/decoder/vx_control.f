rtl/vx_pkg.sv
rtl/decoder/vx_scheduler_slot_counter.sv
rtl/decoder/vx_scheduler_ring.sv
rtl/decoder/vx_scheduler_regions.sv
rtl/decoder/vx_iteration_scheduler.sv
rtl/decoder/vx_convergence_popcount.sv
rtl/decoder/vx_convergence_syndrome.sv
rtl/decoder/vx_convergence_enable_counter.sv
rtl/decoder/vx_convergence_ctrl.sv
