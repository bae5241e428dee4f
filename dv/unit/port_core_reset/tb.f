-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/port/port.f
dv/unit/port/ebt_port_tb_pkg.sv
dv/unit/port/ebt_port_tb.sv
