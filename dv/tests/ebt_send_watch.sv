// ebt_send_watch: watches one large send's segments on one TX port. Holds the segment
// frames the model predicted for the send and, for every whole frame the MAC monitor hands
// over, finds it among them: the segments seen must be the send's first ones in order, each
// once. Counts the segments seen before and after `armed` is set (a test sets it at a core
// reset). in_segment tells whether the frame the MAC is inside is the next segment, from
// the bytes taken so far.
class ebt_send_watch extends ebt_frame_sink;
  int port;
  ebt_frame segs[$];  // the model's segment frames, in send order
  int n_seen = 0;  // segments seen whole, all in order from the first
  int n_after = 0;  // of them, seen while armed
  int n_bad = 0;  // seen out of order or twice
  bit armed = 0;
  string name;

  function new(string n, int p, ebt_frame s[$]);
    name = n;
    port = p;
    segs = s;
  endfunction

  virtual function void put_tx_frame(ebt_frame f);
    if (f.port != port) return;
    foreach (segs[i])
    if (ebt_scoreboard::same(f.data, segs[i].data)) begin
      if (i != n_seen) begin
        n_bad++;
        $display("[%0d] %s: segment %0d seen after %0d segments of the send", g_cycle, name, i,
                 n_seen);
      end
      n_seen = i + 1;
      if (armed) begin
        n_after++;
        $display("[%0d] %s: segment %0d seen whole after the core reset", g_cycle, name, i);
      end
      return;
    end
  endfunction

  // The MAC's current frame (bytes so far) is the start of the next segment.
  function bit in_segment(ebt_frame cur);
    if (cur == null || n_seen >= segs.size() || cur.data.size() > segs[n_seen].data.size())
      return 0;
    foreach (cur.data[i]) if (cur.data[i] != segs[n_seen].data[i]) return 0;
    return 1;
  endfunction
endclass
