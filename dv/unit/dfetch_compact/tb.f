-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/dfetch/dfetch.f
dv/unit/dfetch/tb_dfetch.sv
