// ebt_rate_meter: byte counter of the transmit rate tests, a sink of the MAC TX monitors.
// Frames carry their function in the IPv4 source address (10.13.f.q, untagged frames);
// while a window is open the frame bytes (without preamble, FCS and gap) are summed per
// port and function, frames counted likewise, and the window's length is kept in core
// cycles.
class ebt_rate_meter extends ebt_frame_sink;
  longint unsigned bytes[int][int];  // port, function
  longint unsigned frames[int][int];  // port, function
  bit              open                                 = 0;
  longint unsigned t0                                   = 0;
  longint unsigned t1                                   = 0;

  virtual function void put_tx_frame(ebt_frame f);
    int fn;
    if (!open || f.data.size() < 34 || f.data[26] != 8'd10 || f.data[27] != 8'd13) return;
    fn = int'(f.data[28]);
    if (!bytes.exists(f.port) || !bytes[f.port].exists(fn)) bytes[f.port][fn] = 0;
    bytes[f.port][fn] += longint'(f.data.size());
    if (!frames.exists(f.port) || !frames[f.port].exists(fn)) frames[f.port][fn] = 0;
    frames[f.port][fn]++;
  endfunction

  function void start();
    bytes.delete();
    frames.delete();
    open = 1;
    t0   = g_cycle;
  endfunction

  function void stop();
    open = 0;
    t1   = g_cycle;
  endfunction

  function longint unsigned get(int p, int fn);
    return (bytes.exists(p) && bytes[p].exists(fn)) ? bytes[p][fn] : 0;
  endfunction

  function longint unsigned get_frames(int p, int fn);
    return (frames.exists(p) && frames[p].exists(fn)) ? frames[p][fn] : 0;
  endfunction

  // Bytes per core cycle of function fn on port p over the window.
  function real rate(int p, int fn);
    return real'(get(p, fn)) / real'(t1 - t0);
  endfunction
endclass
