// ebt_req_watch: counts AXI requests carrying one stream ID while armed (a test arms it
// over a window in which the function must be silent).
class ebt_req_watch extends ebt_axi_listener;
  bit              [15:0] user;
  bit                     armed            = 0;
  longint unsigned        n_seen           = 0;
  longint                 first_addr_cycle = 0;

  function new(bit [15:0] u);
    user = u;
  endfunction

  virtual function void on_ar(ebt_axi_txn t);
    if (armed && t.user == user) n_seen++;
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (armed && t.user == user) n_seen++;
  endfunction
endclass
