-f rtl/pkg/pkg.f
rtl/pkg/ebt_regmap_pkg.sv
-f rtl/common/common.f
-f rtl/txsched/txsched.f
dv/unit/txsched/tb_txsched.sv
