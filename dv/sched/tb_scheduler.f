rtl/vx_pkg.sv
rtl/decoder/vx_scheduler_slot_counter.sv
rtl/decoder/vx_scheduler_ring.sv
rtl/decoder/vx_scheduler_regions.sv
rtl/decoder/vx_iteration_scheduler.sv
dv/sched/tb_scheduler.sv
