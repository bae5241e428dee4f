// ebt_txdma_bind: attaches the txdma checkers to ebt_txdma, ebt_txdma_jobs, ebt_txdma_col,
//                 ebt_txdma_ctx, ebt_txdma_drain, ebt_txdma_fbusy and ebt_txdma_rd instances.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_txdma ebt_txdma_chk u_chk (.*);
bind ebt_txdma_jobs ebt_txdma_jobs_chk #(.Cfg(Cfg)) u_jobs_chk (.*);
bind ebt_txdma_col ebt_txdma_col_chk u_col_chk (.*);
bind ebt_txdma_ctx ebt_txdma_ctx_chk #(.Cfg(Cfg)) u_ctx_chk (.*);
bind ebt_txdma_drain ebt_txdma_drain_chk #(.Cfg(Cfg)) u_drain_chk (.*);
bind ebt_txdma_fbusy ebt_txdma_fbusy_chk #(.Cfg(Cfg)) u_fbusy_chk (.*);
bind ebt_txdma_rd ebt_txdma_rd_chk #(.Cfg(Cfg)) u_rd_chk (.*);
