-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/rxbuf/ebt_rxbuf_pkg.sv
-f rtl/stats/stats.f
dv/unit/stats/tb_stats.sv
