-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csum/csum.f
-f rtl/rxparse/rxparse.f
dv/unit/rxparse/rxparse_model_pkg.sv
dv/unit/rxparse/tb_rxparse.sv
