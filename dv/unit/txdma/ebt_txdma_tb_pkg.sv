// ebt_txdma_tb_pkg: job record of the txdma unit test.
// Function: one transmit job as the test generates it: a packet (its job, its buffers and
//           the expected outcome: error injected, stale descriptor response), the first
//           segment of a large send (the packet carries the send), or a continuation (it
//           refers to its send's first job and gets its segment number from the charge).
//           Host memory is a pure function of the address, so the expected bytes of every
//           packet and segment follow from the buffers and the specification's cut rule.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txdma_tb_pkg;

  // Byte of host memory at an address (the memory model answers with the same function).
  function automatic logic [7:0] mem_byte(logic [63:0] a);
    return a[7:0] ^ a[15:8] ^ (a[23:16] * 8'd7) ^ a[31:24] ^ 8'h5a;
  endfunction

  class txdma_pkt;
    int unsigned        port;
    int unsigned        qid;
    int unsigned        func;
    int unsigned        epoch;
    int unsigned        seq;
    int unsigned        first_idx;
    bit                 probe;  // job carries a context credit
    bit                 cont;  // continuation job
    bit                 stale;  // dfetch answers this job's request as stale
    bit                 err;  // one buffer lies in the error region of the memory model
    int                 err_buf;  // that buffer
    bit          [ 4:0] flags;  // offload flags of the first descriptor (eop excluded)
    bit          [ 7:0] hdr_len;
    bit          [15:0] mss;
    bit          [15:0] tci;
    logic        [63:0] addr                                                                   [$];
    int unsigned        len                                                                    [$];
    longint             grant_at;  // cycle the job was offered (its epoch was taken)
    longint             chg_at;  // cycle of its charge
    // Outcome decided by the charge
    bit                 killed;  // a large send dropped at its first segment (queue operation)
    bit                 cut_stale;  // continuation found no context
    int unsigned        k;  // segment number of this job (large sends)
    txdma_pkt           send;  // continuation: the first job of its send
    // Send state, on a large send's first job
    bit                 alive;  // segments remain to be cut
    bit                 freed;  // a queue operation freed the send's context
    longint             freed_at;
    int unsigned        next_k;
    int unsigned        ctx;
    bit                 ctx_known;
    // Failure of the send (large sends, interface page, "Large sends"): a segment with a
    // payload error or txoff's report of the first segment may end the send at its next
    // cut (may_end), and must from must_end_at on (must_end); the end of the send (its last
    // segment's last beat, or the end job's meta) comes after every read of it (rd_out),
    // and no read of it follows (ended). The error report of a failed segment that does not
    // end the send comes with the send's last job (rep_pending).
    bit                 cut_end;  // continuation: cut as the end of its failed send
    bit                 may_end;
    bit                 must_end;
    longint             must_end_at;
    bit                 rep_pending;
    bit                 ended;
    int                 rd_out;  // reads of the packet or send issued and not yet answered
    // Error stops of the send's queue aimed at the send: while its segments were being cut
    // (stop_live) or while its probe was collecting its descriptors (stop_probe). Neither
    // ends the send (interface page, "Queue configuration push").
    bit                 stop_live;
    bit                 stop_probe;
    int unsigned        segs_out;  // segments drained with their data (not flushed)

    function int unsigned total();
      int unsigned t = 0;
      foreach (len[i]) t += len[i];
      return t;
    endfunction

    function bit is_tso();
      return flags[2];
    endfunction

    function int unsigned vlan_bytes();
      return flags[3] ? 4 : 0;
    endfunction

    // The send is within the specification's large-send limits.
    function bit tso_ok(int unsigned max_frame);
      int unsigned t = total();
      return (mss >= 64) && (hdr_len >= 54) && (hdr_len + mss + vlan_bytes() <= max_frame) &&
             (t > hdr_len) && (t <= 262143);
    endfunction

    function int unsigned payload();
      return total() - hdr_len;
    endfunction

    function int unsigned nsegs();
      return (payload() + mss - 1) / mss;
    endfunction

    // Packet bytes [from, to) of the send.
    function void range_bytes(int unsigned from, int unsigned to, ref logic [7:0] q[$]);
      int unsigned pos = 0;
      q.delete();
      foreach (addr[i]) begin
        for (int unsigned b = 0; b < len[i]; b++) begin
          if (pos >= from && pos < to) q.push_back(mem_byte(addr[i] + 64'(b)));
          pos++;
        end
      end
    endfunction

    // Byte range of segment kk of a large send: the first segment starts with the header.
    function void seg_range(int unsigned kk, output int unsigned from, output int unsigned to);
      int unsigned p = payload();
      int unsigned e = (kk + 1) * mss;
      if (e > p) e = p;
      from = (kk == 0) ? 0 : hdr_len + kk * mss;
      to   = hdr_len + e;
    endfunction

    // A byte range touches the error buffer.
    function bit range_err(int unsigned from, int unsigned to);
      int unsigned pos = 0;
      if (!err) return 0;
      foreach (len[i]) begin
        if (i == err_buf && len[i] != 0 && from < pos + len[i] && to > pos) return 1;
        pos += len[i];
      end
      return 0;
    endfunction
  endclass

endpackage
