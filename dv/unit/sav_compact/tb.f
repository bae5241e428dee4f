-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/txoff/ebt_txoff_sav.sv
rtl/txoff/ebt_txoff_sav_chk.sv
rtl/txoff/ebt_txoff_sav_bind.sv
dv/unit/sav/tb_sav.sv
