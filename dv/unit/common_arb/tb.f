-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common_arb/tb_common_arb.sv
-f dv/formal/formal.f
