// ebt_msi_err_mon: observer of the AXI memory agent that counts, per function, the MSI writes
// (a function's vector window in the host address map) answered with SLVERR or DECERR and
// those answered OKAY, at their write response, keeping the order and cycle of every error
// response; it also records the cycle of the first completion-ring write AW in a watched
// range (a test's blocking completion).
class ebt_msi_err_mon extends ebt_axi_listener;
  int            num_func;
  int            n_err[int];
  int            n_ok[int];
  longint        err_cycle  [$];
  int            err_func   [$];
  bit     [63:0] watch_lo        = 0;
  bit     [63:0] watch_hi        = 0;
  longint        watch_aw        = -1;

  function new(int nf);
    num_func = nf;
  endfunction

  static function bit in_msi_window(bit [63:0] a, output int f);
    bit [63:0] base;
    f = ebt_host_drv::fn_of_addr(a);
    if (f < 0) return 0;
    base = ebt_host_drv::msi_addr(f, 0);
    return a >= base && a < base + 64'h100;
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (watch_aw < 0 && t.addr >= watch_lo && t.addr < watch_hi) watch_aw = t.hs_cycle;
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    int f;
    if (!in_msi_window(t.addr, f) || f >= num_func) return;
    if (t.resp != 2'b00) begin
      n_err[f] = get(n_err, f) + 1;
      err_cycle.push_back(t.resp_cycle);
      err_func.push_back(f);
    end else begin
      n_ok[f] = get(n_ok, f) + 1;
    end
  endfunction

  function int get(const ref int a[int], input int f);
    return a.exists(f) ? a[f] : 0;
  endfunction

  // Error responses of f answered in the cycle right after another error response of f.
  function int back_to_back(int f);
    int n;
    n = 0;
    for (int k = 1; k < err_cycle.size(); k++)
    if (err_func[k] == f && err_func[k-1] == f && err_cycle[k] == err_cycle[k-1] + 1) n++;
    return n;
  endfunction

  // Error responses of f and g answered in consecutive cycles (either order).
  function int interleaved(int f, int g);
    int n;
    n = 0;
    for (int k = 1; k < err_cycle.size(); k++)
    if (((err_func[k] == f && err_func[k-1] == g) || (err_func[k] == g && err_func[k-1] == f))
        && err_cycle[k] == err_cycle[k-1] + 1)
      n++;
    return n;
  endfunction
endclass
