// ebt_rxdma_bind: attaches the receive DMA writer's checker to every ebt_rxdma instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxdma ebt_rxdma_chk #(.Cfg(Cfg)) u_chk (.*);
