-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/rxem/rxem.f
-f rtl/rxclass/rxclass.f
dv/unit/rxclass/rxclass_model_pkg.sv
dv/unit/rxclass/tb_rxclass.sv
