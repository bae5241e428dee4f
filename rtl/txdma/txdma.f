rtl/txdma/ebt_txdma_pkg.sv
rtl/txdma/ebt_txdma_pack.sv
rtl/txdma/ebt_txdma_drain.sv
rtl/txdma/ebt_txdma_rd.sv
rtl/txdma/ebt_txdma_fbusy.sv
rtl/txdma/ebt_txdma_ctx.sv
rtl/txdma/ebt_txdma_cut.sv
rtl/txdma/ebt_txdma_col.sv
rtl/txdma/ebt_txdma_jobs.sv
rtl/txdma/ebt_txdma.sv
rtl/txdma/ebt_txdma_chk.sv
rtl/txdma/ebt_txdma_jobs_chk.sv
rtl/txdma/ebt_txdma_col_chk.sv
rtl/txdma/ebt_txdma_ctx_chk.sv
rtl/txdma/ebt_txdma_drain_chk.sv
rtl/txdma/ebt_txdma_fbusy_chk.sv
rtl/txdma/ebt_txdma_rd_chk.sv
rtl/txdma/ebt_txdma_bind.sv
