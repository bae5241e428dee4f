rtl/pkg/ebt_cfg_pkg.sv
rtl/pkg/ebt_pkg.sv
rtl/pkg/ebt_regmap_pkg.sv
