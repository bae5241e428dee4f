// ebt_test_mbox_reset: reset values of the mailboxes (register map: a field without a stated
// reset value resets to 0; integration page, "Core reset alone": every register returns to its
// reset value; "Register port after a reset": accesses wait and are answered within the bound).
// The run starts from a random state of every flop and RAM. After the power-up reset, on the
// first and the last function, MBOX_OUT[0..15] and MBOX_IN[0..15] of the function's page and,
// with FSEL at the function, MBOX_PF_OUT[0..15] and MBOX_PF_IN[0..15] must read 0, and
// MBOX_CTRL and MBOX_PF_CTRL 0. Every writable word (MBOX_OUT, MBOX_PF_OUT) is then written
// with a nonzero value, read back through both views (MBOX_PF_IN shows MBOX_OUT, MBOX_IN shows
// MBOX_PF_OUT) and both directions sent; a core reset alone follows (core_rst_n low for 2 to
// 40 cycles, every port_rst_n high) and the same words and controls must read 0 again. After
// each release RSS_KEY[0] of the last function, then FN_STATUS of page 0 are read; each must
// be answered within the bound from the release, the key word read 0. After the core reset
// the first read's ARVALID rises at the (first_lag + 1)-th falling edge after the one at which
// core_rst_n rose (+first_lag, default 1: it is first sampled at the third rising edge, after
// the reset synchronizer's release). The test fails at the end with the count of words and
// answers that disagree.
class ebt_test_mbox_reset extends ebt_test_base;
  localparam int MBOX_CTRL = 'h05C;
  localparam int MBOX_OUT = 'h080;
  localparam int MBOX_IN = 'h0C0;
  localparam int MBOX_PF_CTRL = 'h854;
  localparam int MBOX_PF_OUT = 'h980;
  localparam int MBOX_PF_IN = 'h9C0;
  // Integration page, "Register port after a reset": every access answered within this many
  // core cycles of the release (Dual, Compact).
  localparam int BOUND_DUAL = 4192;
  localparam int BOUND_COMPACT = 160;

  int n_bad = 0;
  int n_read = 0;
  string first_bad = "";

  function new(ebt_env e);
    super.new(e, "mbox_reset");
  endfunction

  function void bad(string s);
    n_bad++;
    if (first_bad == "") first_bad = s;
    if (n_bad <= 8) $display("%s: FAIL: %s", name, s);
  endfunction

  // The value written into word w of direction d (0 MBOX_OUT, 1 MBOX_PF_OUT) of function f.
  function bit [31:0] pattern(int f, int d, int w);
    return 32'hA500_0001 | (32'(f) << 16) | (32'(d) << 12) | (32'(w) << 4);
  endfunction

  // The first accesses after a release, presented at once: RSS_KEY[0] of the last function
  // (its reset value 0), then FN_STATUS of page 0; each answered within the bound.
  task first_access(longint unsigned rel, string when);
    bit [31:0] d;
    longint unsigned bound;
    longint unsigned took;
    int last;
    last  = int'(env.cfg.num_func) - 1;
    bound = (env.cfg.cfg_sel == 1) ? BOUND_COMPACT : BOUND_DUAL;
    env.host.reg_rd(last, R_RSS_KEY, d);
    took = g_cycle - rel;
    $display("%s: %s: RSS_KEY[0] of function %0d answered %0d cycles after the release", name,
             when, last, took);
    if (d != 0) bad($sformatf("%s: RSS_KEY[0] of function %0d reads %08h, reset 0", when, last, d));
    if (took > bound)
      bad($sformatf("%s: RSS_KEY[0] answered after %0d cycles, bound %0d", when, took, bound));
    env.host.reg_rd(0, R_FN_STATUS, d);
    took = g_cycle - rel;
    $display("%s: %s: FN_STATUS answered %0d cycles after the release (bound %0d)", name, when,
             took, bound);
    if (took > bound)
      bad($sformatf("%s: FN_STATUS answered after %0d cycles, bound %0d", when, took, bound));
  endtask

  task check_word(int page, int ofs, string reg_name, int f, int w, string when);
    bit [31:0] d;
    env.host.reg_rd(page, ofs, d);
    n_read++;
    if (d != 0)
      bad($sformatf("%s: %s[%0d] of function %0d reads %08h, reset value 0", when, reg_name, w, f, d
          ));
  endtask

  // Every mailbox word and control of function f against its reset value.
  task check_reset(int f, string when);
    bit [31:0] d;
    for (int w = 0; w < 16; w++) begin
      check_word(f, MBOX_OUT + 4 * w, "MBOX_OUT", f, w, when);
      check_word(f, MBOX_IN + 4 * w, "MBOX_IN", f, w, when);
    end
    env.host.reg_rd(f, MBOX_CTRL, d);
    if (d != 0) bad($sformatf("%s: MBOX_CTRL of function %0d reads %08h, reset 0", when, f, d));
    env.host.reg_wr(0, R_FSEL, 32'(f));
    for (int w = 0; w < 16; w++) begin
      check_word(0, MBOX_PF_OUT + 4 * w, "MBOX_PF_OUT", f, w, when);
      check_word(0, MBOX_PF_IN + 4 * w, "MBOX_PF_IN", f, w, when);
    end
    env.host.reg_rd(0, MBOX_PF_CTRL, d);
    if (d != 0) bad($sformatf("%s: MBOX_PF_CTRL of function %0d reads %08h, reset 0", when, f, d));
  endtask

  task expect_word(int page, int ofs, bit [31:0] exp, string what);
    bit [31:0] d;
    env.host.reg_rd(page, ofs, d);
    if (d != exp) $fatal(1, "%s: %s reads %08h after writing %08h", name, what, d, exp);
  endtask

  // Both directions of function f written, read back through both views, and sent.
  task write_all(int f);
    bit [31:0] d;
    for (int w = 0; w < 16; w++) env.host.reg_wr(f, MBOX_OUT + 4 * w, pattern(f, 0, w));
    env.host.reg_wr(0, R_FSEL, 32'(f));
    for (int w = 0; w < 16; w++) env.host.reg_wr(0, MBOX_PF_OUT + 4 * w, pattern(f, 1, w));
    for (int w = 0; w < 16; w++) begin
      expect_word(f, MBOX_OUT + 4 * w, pattern(f, 0, w), $sformatf("MBOX_OUT[%0d] of %0d", w, f));
      expect_word(f, MBOX_IN + 4 * w, pattern(f, 1, w), $sformatf("MBOX_IN[%0d] of %0d", w, f));
    end
    env.host.reg_wr(0, R_FSEL, 32'(f));
    for (int w = 0; w < 16; w++) begin
      expect_word(0, MBOX_PF_OUT + 4 * w, pattern(f, 1, w), $sformatf(
                  "MBOX_PF_OUT[%0d] of %0d", w, f));
      expect_word(0, MBOX_PF_IN + 4 * w, pattern(f, 0, w), $sformatf("MBOX_PF_IN[%0d] of %0d", w, f
                  ));
    end
    env.host.reg_wr(f, MBOX_CTRL, 32'h1);
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_wr(0, MBOX_PF_CTRL, 32'h1);
    env.host.reg_rd(f, MBOX_CTRL, d);
    if (d[1] != 1'b1 || d[8] != 1'b1)
      $fatal(1, "%s: MBOX_CTRL of function %0d reads %08h after both sends", name, f, d);
  endtask

  virtual task run();
    int funcs[2];
    int hold;
    int first_lag;
    longint unsigned rel;
    if (!$value$plusargs("first_lag=%d", first_lag)) first_lag = 1;
    funcs[0] = 0;
    funcs[1] = int'(env.cfg.num_func) - 1;
    // Phase 1: power-up reset (the test starts 10 cycles after its release).
    first_access(g_cycle - 10, "after the power-up reset");
    foreach (funcs[i]) check_reset(funcs[i], "after the power-up reset");
    $display("%s: power-up reset: %0d words read, %0d not at their reset value", name, n_read,
             n_bad);
    // Phase 2: written and sent, then a core reset alone.
    foreach (funcs[i]) write_all(funcs[i]);
    wait_cycles(int'(env.rng.range(0, 50)));
    @(negedge env.rst.clk);
    env.core_reset_assert();
    hold = int'(env.rng.range(2, 40));
    env.core_reset_release(hold);
    rel = g_cycle;
    wait_cycles(first_lag);
    begin
      int n_prev;
      n_prev = n_bad;
      first_access(rel, "after a core reset alone");
      foreach (funcs[i]) check_reset(funcs[i], "after a core reset alone");
      $display("%s: core reset alone (%0d cycles): %0d words not at their reset value", name, hold,
               n_bad - n_prev);
    end
    if (n_bad != 0)
      $fatal(
        1,
        "%s: %0d of %0d mailbox words or checks not at their reset value; first: %s",
        name,
        n_bad,
        n_read,
        first_bad
      );
    finish();
  endtask
endclass
