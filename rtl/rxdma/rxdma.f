rtl/rxdma/ebt_rxdma_sel.sv
rtl/rxdma/ebt_rxdma_w.sv
rtl/rxdma/ebt_rxdma_resv.sv
rtl/rxdma/ebt_rxdma_wr_iss.sv
rtl/rxdma/ebt_rxdma_wr_ret.sv
rtl/rxdma/ebt_rxdma_wr.sv
rtl/rxdma/ebt_rxdma.sv
rtl/rxdma/ebt_rxdma_chk.sv
rtl/rxdma/ebt_rxdma_epoch_chk.sv
rtl/rxdma/ebt_rxdma_drain_chk.sv
rtl/rxdma/ebt_rxdma_credit_chk.sv
rtl/rxdma/ebt_rxdma_resv_chk.sv
rtl/rxdma/ebt_rxdma_bind.sv
