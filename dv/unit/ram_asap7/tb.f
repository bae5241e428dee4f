-f syn/ram_asap7.f
-f syn/ram_asap7_models.f
dv/unit/ram_asap7/tb_ram_1rw_chk.sv
dv/unit/ram_asap7/tb_ram_1r1w_chk.sv
dv/unit/ram_asap7/tb_ram_1r1w_2c_chk.sv
dv/unit/ram_asap7/tb_ram_asap7.sv
