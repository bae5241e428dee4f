-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/rxbuf/rxbuf.f
-f rtl/rxdma/rxdma.f
dv/unit/rxbuf/rxb_tb_pkg.sv
dv/unit/rxbuf/tb_rxbuf.sv
