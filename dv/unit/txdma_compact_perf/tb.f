-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/txdma/txdma.f
dv/unit/txdma/ebt_txdma_tb_rng_pkg.sv
dv/unit/txdma/ebt_txdma_tb_pkg.sv
dv/unit/txdma/ebt_txdma_tb.sv
