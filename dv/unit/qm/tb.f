-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/qm/qm.f
+incdir+dv/unit/qm
dv/unit/qm/tb_qm.sv
