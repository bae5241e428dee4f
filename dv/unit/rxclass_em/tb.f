-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/rxem/rxem.f
dv/unit/rxclass_em/tb_rxclass_em.sv
