rtl/vx_pkg.sv
rtl/decoder/vx_scheduler_slot_counter.sv
rtl/decoder/vx_scheduler_ring.sv
rtl/decoder/vx_scheduler_regions.sv
rtl/decoder/vx_iteration_scheduler.sv
rtl/decoder/vx_convergence_popcount.sv
rtl/decoder/vx_convergence_syndrome.sv
rtl/decoder/vx_convergence_enable_counter.sv
rtl/decoder/vx_convergence_ctrl.sv
dv/formal/control/vx_control_ring_formal.sv
dv/formal/control/vx_control_success_formal.sv
dv/formal/control/vx_control_completion_formal.sv
dv/formal/control/vx_control_enable_formal.sv
dv/formal/control/tb_control_formal.sv
