// ebt_frame: one Ethernet frame without FCS on a MAC stream, with its port, the MAC error
// flag (RX tuser), a corpus name and the core cycles of its first and last beats.
class ebt_frame;
  int                  port;
  byte unsigned        data                                                        [$];
  bit                  err;
  string               name;
  int                  id;
  longint              first_cycle;
  longint              last_cycle;
  bit                  has_exp;  // corpus carries independently computed RX fields
  bit           [15:0] exp_flags;
  int                  exp_l3;
  int                  exp_l4;

  function new(int p = 0);
    port = p;
    err  = 0;
    name = "";
    id   = -1;
  endfunction

  function string hex();
    string s = "";
    foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction
endclass
