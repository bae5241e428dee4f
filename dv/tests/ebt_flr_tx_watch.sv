// ebt_flr_tx_watch: no frame of a reset function's old incarnation on a MAC TX wire after its
// done. The function manager page (section "Reset length bound") ends a drain only when the
// function's frames have left, and the transmit DMA reader page (section "Function-level
// reset") keeps a job sent to txoff in the function's work count until txoff returns its
// credit, which comes when the frame's last beat leaves on the port. After that beat the
// port adds at most its TX FIFO (16 entries) drained at the line rate and its latency (at
// most 9 port cycles, the port page, section "Latency"): margin_of() in core cycles.
// As a sink of every MAC TX monitor, called before the scoreboard: at a reset's request
// (start) it keeps every TX frame the model still expects or tolerates on the function's
// TX queues; at its done (ended, with the cycle the read showing done returned) each of
// those frames gets the deadline done + margin, and one that ends on the wire later stops
// the run. A reset that ended by its drain time-out sets no deadline (the page does not
// promise that its frames have left). A frame equal to the head of a queue's current
// prediction that is not one of the kept frames is a new frame, not an old one.
class ebt_flr_tx_watch extends ebt_frame_sink;
  localparam int PortFifoEntries = 16;
  localparam int PortLatCycles = 9;
  localparam int WireOverhead = 8 + 4 + 12;  // preamble, FCS, inter-frame gap

  ebt_scoreboard sb;
  ebt_nic_model model;
  ebt_tb_cfg cfg;
  // Per function: the frames of its old incarnation and their deadlines (core cycles;
  // NoDeadline until the reset's done).
  ebt_frame old_fr[int][$];
  longint old_dl[int][$];
  longint unsigned n_before_done[int];  // old frames seen after the request, before done
  longint unsigned n_kept[int];  // old frames kept at the request
  longint unsigned n_checked = 0;  // frames compared against the kept ones
  localparam longint NoDeadline = 64'h7FFF_FFFF_FFFF_FFFF;

  function new(ebt_scoreboard s, ebt_nic_model m, ebt_tb_cfg c);
    sb    = s;
    model = m;
    cfg   = c;
  endfunction

  // Core cycles from the credit of a frame's last beat to that beat on the wire, at most:
  // the FIFO's entries ahead of it, each a whole beat and the last beat of a frame, at the
  // line rate, then the port latency; port cycles times the clock ratio (Dual 74, Compact 120).
  function longint margin_of();
    real port_cycles;
    port_cycles = real'(PortLatCycles) + real'(PortFifoEntries * (cfg.beat_bytes + WireOverhead))
      / real'(cfg.line_bytes_per_port_clk());
    return longint'(port_cycles * cfg.port_period_ns / cfg.core_period_ns + 0.999) + 2;
  endfunction

  local function void keep_queue(int f, int abs_q);
    if (sb.tx_exp.exists(abs_q))
      foreach (sb.tx_exp[abs_q][i]) begin
        old_fr[f].push_back(sb.tx_exp[abs_q][i]);
        old_dl[f].push_back(NoDeadline);
      end
    if (sb.tolerated.exists(abs_q))
      foreach (sb.tolerated[abs_q][i]) begin
        old_fr[f].push_back(sb.tolerated[abs_q][i]);
        old_dl[f].push_back(NoDeadline);
      end
  endfunction

  // The reset of function f was requested: keep the frames still expected of its TX queues.
  function void start(int f);
    ebt_fn_state s;
    int n0;
    s  = model.fn[f];
    n0 = old_fr.exists(f) ? old_fr[f].size() : 0;
    for (int k = 0; k < s.txq_count; k++) keep_queue(f, s.txq_base + k);
    n_kept[f]        = longint'(old_fr.exists(f) ? old_fr[f].size() - n0 : 0);
    n_before_done[f] = 0;
  endfunction

  // f's done was seen by a read that returned at cycle done_hi.
  function void ended(int f, longint unsigned done_hi, bit timed_out);
    if (!old_fr.exists(f)) return;
    for (int i = old_fr[f].size() - 1; i >= 0; i--) begin
      if (old_dl[f][i] != NoDeadline) continue;
      if (timed_out) begin
        old_fr[f].delete(i);
        old_dl[f].delete(i);
      end else begin
        old_dl[f][i] = longint'(done_hi) + margin_of();
      end
    end
  endfunction

  local function bit is_kept(ebt_frame h);
    foreach (old_fr[f]) foreach (old_fr[f][i]) if (old_fr[f][i] == h) return 1;
    return 0;
  endfunction

  virtual function void put_tx_frame(ebt_frame fr);
    n_checked++;
    foreach (sb.tx_exp[q]) begin
      if (sb.tx_port_of[q] != fr.port || sb.tx_exp[q].size() == 0) continue;
      if (ebt_scoreboard::same(fr.data, sb.tx_exp[q][0].data) && !is_kept(sb.tx_exp[q][0])) return;
    end
    foreach (old_fr[f]) begin
      for (int i = 0; i < old_fr[f].size(); i++) begin
        if (!ebt_scoreboard::same(fr.data, old_fr[f][i].data)) continue;
        if (fr.last_cycle > old_dl[f][i])
          $fatal(
            1,
            "flr_tx_watch: port %0d: frame of %0d bytes of function %0d's %s %0d, %s %0d",
            fr.port,
            fr.data.size(),
            f,
            "old incarnation ended on the wire at cycle",
            fr.last_cycle,
            "after its reset's done plus the port's margin:",
            old_dl[f][i]
          );
        if (old_dl[f][i] == NoDeadline) n_before_done[f]++;
        old_fr[f].delete(i);
        old_dl[f].delete(i);
        return;
      end
    end
  endfunction
endclass
