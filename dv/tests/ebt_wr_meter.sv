// ebt_wr_meter: AXI listener that sorts every write burst matched with its data into
// completion-ring writes (the burst starts inside a ring added with add_ring), MSI writes (the
// address was added with add_msi) and the rest (payload), and counts the bursts and W beats
// of each kind and the 16-byte completion entries written (strobed bytes / 16). A test takes
// snapshot() at the ends of its window; the counts are from the start of the run.
class ebt_wr_meter extends ebt_axi_listener;
  bit     [63:0] ring_lo    [$];
  bit     [63:0] ring_hi    [$];
  bit            msi_at[bit      [63:0]];
  longint        cq_bursts;
  longint        cq_beats;
  longint        cq_bytes;
  longint        msi_bursts;
  longint        msi_beats;
  longint        pay_bursts;
  longint        pay_beats;

  function void add_ring(bit [63:0] base, int bytes);
    ring_lo.push_back(base);
    ring_hi.push_back(base + 64'(bytes));
  endfunction

  function void add_msi(bit [63:0] a);
    msi_at[a] = 1;
  endfunction

  function bit in_ring(bit [63:0] a);
    foreach (ring_lo[i]) if (a >= ring_lo[i] && a < ring_hi[i]) return 1;
    return 0;
  endfunction

  virtual function void on_w_done(ebt_axi_txn t);
    longint beats;
    beats = longint'(t.len) + 1;
    if (msi_at.exists(t.addr)) begin
      msi_bursts++;
      msi_beats += beats;
    end else if (in_ring(t.addr)) begin
      cq_bursts++;
      cq_beats += beats;
      foreach (t.wstrb[b]) cq_bytes += longint'($countones(t.wstrb[b]));
    end else begin
      pay_bursts++;
      pay_beats += beats;
    end
  endfunction

  // The counts so far: completion bursts, entries, beats; MSI bursts, beats; payload bursts,
  // beats.
  function void snapshot(output longint s[7]);
    s = '{cq_bursts, cq_bytes / 16, cq_beats, msi_bursts, msi_beats, pay_bursts, pay_beats};
  endfunction
endclass
