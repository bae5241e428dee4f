-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csum/csum.f
-f rtl/txoff/txoff.f
+incdir+dv/unit/txoff
dv/unit/txoff/txoff_ref_pkg.sv
dv/unit/txoff/txoff_pkt_pkg.sv
dv/unit/txoff/txoff_tun_pkg.sv
dv/unit/txoff/tb_txoff.sv
