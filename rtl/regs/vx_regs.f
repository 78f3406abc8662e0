rtl/vx_pkg.sv
rtl/common/vx_sync_fifo.sv
rtl/regs/vx_job_queue.sv
rtl/regs/vx_apb_desc_checks.sv
rtl/regs/vx_apb_regs.sv
