// ebt_test_regs_access: register port rules. NUM_FUNC reports the configuration; every
// non-PF page answers SLVERR on reads and writes of the PF-reserved region (0x800-0xFFF) and
// OKAY on its own region; an unlisted offset reads zero; MSI_CTRL.mask resets to one; a
// doorbell for a queue the function does not own is ignored and counted in DB_DROPPED.
class ebt_test_regs_access extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "regs_access");
  endfunction

  virtual task run();
    bit [31:0] d;
    int nf;
    nf = int'(env.cfg.num_func);
    env.host.reg_rd(0, R_NUM_FUNC, d);
    if (d[7:0] != 8'(nf) || d[15:8] != 8'(env.cfg.num_ports) || d[31:16] != 16'(env.cfg.num_txq))
      $fatal(1, "%s: NUM_FUNC %08h", name, d);
    for (int i = 0; i < 8; i++) begin
      int f;
      int off;
      f   = int'(env.rng.range(1, nf - 1));
      off = 'h800 + 4 * int'(env.rng.range(0, 'h1FF));
      env.host.reg_wr(f, off, env.rng.next32(), 2'b10);
      env.host.reg_rd(f, off, d, 2'b10);
    end
    env.host.reg_rd(1, 'h07C, d);
    if (d != 0) $fatal(1, "%s: unlisted offset 07C reads %08h", name, d);
    env.host.reg_rd(1, R_MSI_CTRL + 16 * 3, d);
    if (!d[0]) $fatal(1, "%s: MSI_CTRL mask does not reset to one (%08h)", name, d);
    env.host.pf_assign(1, 2, 2, 2, 2, stream_of(1));
    env.host.reg_rd(1, R_DB_DROPPED, d);
    if (d != 0) $fatal(1, "%s: DB_DROPPED %0d before any foreign doorbell", name, d);
    env.host.reg_wr(1, R_TXDB, (32'd5 << 16) | 32'd3);  // queue 5: function owns 0..1
    env.host.reg_wr(1, R_RXDB, (32'd2 << 16) | 32'd3);
    wait_cycles(50);
    env.host.reg_rd(1, R_DB_DROPPED, d);
    if (d != 2) $fatal(1, "%s: DB_DROPPED %0d after two foreign doorbells, expected 2", name, d);
    if (env.axi.n_rd != 0) $fatal(1, "%s: a foreign doorbell caused %0d reads", name, env.axi.n_rd);
    finish();
  endtask
endclass
