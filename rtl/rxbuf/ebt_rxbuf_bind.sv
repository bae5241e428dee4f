// ebt_rxbuf_bind: attaches the receive buffer's checkers to every ebt_rxbuf instance, every
//                 ebt_rxbuf_adm instance and every ebt_rxbuf_q instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxbuf ebt_rxbuf_chk #(.Cfg(Cfg)) u_chk (.*);

bind ebt_rxbuf_adm ebt_rxbuf_adm_chk #(.Cfg(Cfg)) u_chk (.*);

bind ebt_rxbuf_q ebt_rxbuf_q_chk #(
  .Cfg(Cfg)
) u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .fin_valid    (fin_valid),
  .fin_ready    (fin_ready),
  .fin_rep      (fin_rep),
  .fin_rep_admit(fin_rep_admit),
  .sel_valid    (u_esel.sel_valid),
  .e_valid      (e_valid),
  .e_go         (e_go),
  .deq_can      (deq_can),
  .enq_can      (enq_can),
  .fdeq_can     (fdeq_can),
  .s0_valid     (op_s0.op != OP_NONE),
  .s0_q         (op_s0.q),
  .s0_enq       (op_s0.op == OP_ENQ),
  .s1_valid     (op_s1.op != OP_NONE),
  .s1_q         (op_s1.q),
  .s1_enq       (op_s1.op == OP_ENQ),
  .s2_valid     (op_s2.op != OP_NONE),
  .s2_q         (op_s2.q),
  .s2_enq       (op_s2.op == OP_ENQ),
  .s2_deq       (s2_deq),
  .nonempty     (nonempty)
);
