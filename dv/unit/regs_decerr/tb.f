-f rtl/pkg/pkg.f
rtl/pkg/ebt_regmap_pkg.sv
-f rtl/common/common.f
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv
