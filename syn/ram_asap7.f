rtl/common/asap7/ebt_asap7_ram_pkg.sv
rtl/common/asap7/ebt_ram_1rw.sv
rtl/common/asap7/ebt_ram_1r1w.sv
rtl/common/asap7/ebt_ram_1r1w_2c.sv
