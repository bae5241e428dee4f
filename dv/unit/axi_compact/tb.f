-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/axi/axi.f
dv/unit/axi/tb_axi.sv
-f dv/formal/formal_axi.f
