-f rtl/pkg/pkg.f
rtl/pkg/ebt_regmap_pkg.sv
-f rtl/common/common.f
-f rtl/fm/fm.f
dv/unit/regs_fm/tb_fm.sv
