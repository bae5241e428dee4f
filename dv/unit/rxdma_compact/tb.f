-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/rxbuf/rxbuf.f
-f rtl/rxdma/rxdma.f
dv/unit/rxdma/rxd_tb_pkg.sv
dv/unit/rxdma/tb_rxdma.sv
