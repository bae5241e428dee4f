// ebt_rxb_use: the receive buffer's use registers as a test reads them: RXB_USED of a function
// (PF page through FSEL: [15:0] cells charged to its quota bucket, [31:16] to its pool
// bucket) and RXB_POOL_USED (pool-bucket cells of all functions), compared with the values
// a model expects, exactly or within bounds. A mismatch is recorded and printed, and the test
// fails at its end through report(), so the run still makes every other check.
class ebt_rxb_use;
  localparam int R_RXB_USED = 'h950;
  localparam int R_RXB_POOL_USED = 'h954;

  ebt_env env;
  string  name;
  int     n_checked = 0;
  int     n_bad     = 0;
  string  first_bad = "";

  function new(ebt_env e, string n);
    env  = e;
    name = n;
  endfunction

  task read_fn(int f, output int q, output int p);
    bit [31:0] v;
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_rd(0, R_RXB_USED, v);
    q = int'(v[15:0]);
    p = int'(v[31:16]);
  endtask

  task read_pool(output int v);
    bit [31:0] d;
    env.host.reg_rd(0, R_RXB_POOL_USED, d);
    v = int'(d[15:0]);
  endtask

  function void bad(string s);
    n_bad++;
    if (first_bad == "") first_bad = s;
    $display("%s: RXB USE MISMATCH %s", name, s);
  endfunction

  // A value read against [lo, hi] (lo == hi: exact).
  function void in_range(string what, int got, int lo, int hi);
    n_checked++;
    if (got < lo || got > hi) begin
      if (lo == hi) bad($sformatf("%s reads %0d, expected %0d", what, got, lo));
      else bad($sformatf("%s reads %0d, expected %0d to %0d", what, got, lo, hi));
    end
  endfunction

  // RXB_USED of function f against exact quota and pool cells.
  task expect_fn(string when, int f, int q_exp, int p_exp);
    int q;
    int p;
    read_fn(f, q, p);
    in_range($sformatf("RXB_USED quota cells of function %0d %s", f, when), q, q_exp, q_exp);
    in_range($sformatf("RXB_USED pool cells of function %0d %s", f, when), p, p_exp, p_exp);
  endtask

  task expect_pool(string when, int v_exp);
    int v;
    read_pool(v);
    in_range($sformatf("RXB_POOL_USED %s", when), v, v_exp, v_exp);
  endtask

  // Every listed function's RXB_USED and RXB_POOL_USED against the admission model, where
  // the buffer is idle (every frame decided and trimmed, nothing being read).
  task expect_model(string when, ebt_rxb_model m, int funcs[$]);
    foreach (funcs[i])
      expect_fn(when, funcs[i], m.get(m.used_q, funcs[i]), m.get(m.used_p, funcs[i]));
    expect_pool(when, m.pool_used);
  endtask

  // Fail the test if any value differed.
  function void report();
    $display("%s: %0d RXB_USED / RXB_POOL_USED values checked, %0d wrong", name, n_checked, n_bad);
    if (n_bad != 0) $fatal(1, "%s: %0d RXB use values wrong, first: %s", name, n_bad, first_bad);
  endfunction
endclass
