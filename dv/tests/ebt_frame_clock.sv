// ebt_frame_clock: first-beat clock of one awaited frame, a sink of a MAC TX monitor.
// A test names the frame it waits for by its expected bytes (the model's prediction) and
// its port; the first frame on that port with exactly those bytes gives its first-beat core
// cycle (ebt_frame.first_cycle, taken by the monitor at the frame's first beat). Every frame
// of the port is also kept, first and last beat, for the last `hist_len` frames, so a test
// can tell what the port sent over an interval (frames, longest idle gap).
class ebt_frame_clock extends ebt_frame_sink;
  int port;
  int hist_len = 4096;
  byte unsigned want[$];
  bit waiting = 0;
  longint seen_first = -1;  // first beat of the awaited frame, once seen
  longint h_first[$];  // first and last beats of the port's recent frames
  longint h_last[$];
  bit h_mark[$];  // the frame was an awaited one
  longint unsigned n_seen = 0;

  function new(int p);
    port = p;
  endfunction

  // Wait for the frame with bytes d (the next one of that content on the port).
  function void expect_frame(const ref byte unsigned d[$]);
    want       = d;
    waiting    = 1;
    seen_first = -1;
  endfunction

  virtual function void put_tx_frame(ebt_frame f);
    bit hit;
    if (f.port != port) return;
    hit = waiting && ebt_scoreboard::same(f.data, want);
    if (hit) begin
      waiting    = 0;
      seen_first = f.first_cycle;
      n_seen++;
    end
    h_first.push_back(f.first_cycle);
    h_last.push_back(f.last_cycle);
    h_mark.push_back(hit);
    if (h_first.size() > hist_len) begin
      void'(h_first.pop_front());
      void'(h_last.pop_front());
      void'(h_mark.pop_front());
    end
  endfunction

  // Frames (not awaited ones) whose first beat is in [t0, t1), and the longest time in
  // [t0, t1) with no beat of any frame on the port (gaps between frames and at the edges).
  function void between(longint t0, longint t1, output int n, output longint max_gap);
    longint busy_to;
    n       = 0;
    max_gap = 0;
    busy_to = t0 - 1;
    foreach (h_first[i]) begin
      if (h_last[i] < t0) continue;
      if (h_first[i] >= t1) break;
      if (!h_mark[i] && h_first[i] >= t0) n++;
      if (h_first[i] > busy_to && h_first[i] - busy_to - 1 > max_gap)
        max_gap = h_first[i] - busy_to - 1;
      if (h_last[i] > busy_to) busy_to = h_last[i];
    end
    if (t1 > busy_to && t1 - busy_to - 1 > max_gap) max_gap = t1 - busy_to - 1;
  endfunction
endclass
