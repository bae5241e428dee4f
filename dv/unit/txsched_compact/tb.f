-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/txsched/txsched.f
+incdir+dv/unit/txsched
dv/unit/txsched/tb_txsched.sv
