rtl/regs/ebt_regs_pkg.sv
rtl/regs/ebt_regs.sv
rtl/regs/ebt_regs_chk.sv
rtl/regs/ebt_regs_bind.sv
