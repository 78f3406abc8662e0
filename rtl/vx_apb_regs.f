rtl/vx_pkg.sv
rtl/regs/vx_apb_desc_checks.sv
rtl/regs/vx_apb_regs.sv
