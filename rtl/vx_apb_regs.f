rtl/vx_pkg.sv
rtl/regs/vx_apb_regs.sv
