rtl/rxem/ebt_rxem_pkg.sv
rtl/rxem/ebt_rxem_table.sv
rtl/rxem/ebt_rxem_regs.sv
rtl/rxem/ebt_rxem.sv
rtl/rxem/ebt_rxem_chk.sv
rtl/rxem/ebt_rxem_table_chk.sv
rtl/rxem/ebt_rxem_regs_chk.sv
rtl/rxem/ebt_rxem_bind.sv
rtl/rxem/ebt_rxem_table_bind.sv
rtl/rxem/ebt_rxem_regs_bind.sv
