// ebt_tx_count: the model's TX counters per absolute queue and per function, as the
// statistics page counts them: one TX packet of `len` bytes per txdma meta (a plain packet:
// its bytes in host memory; a large send: one packet per segment, the header and the
// segment's payload, before VLAN insertion and padding), one TX error per completion whose
// status is not OK. Where the specification does not fix the number of metas (a large send
// refused or failed: TSO_BAD, source denied, payload read error), the queue's and function's
// packet and byte counts are marked inexact and only the error count is compared.
class ebt_tx_count;
  longint unsigned pkts_q[int];
  longint unsigned bytes_q[int];
  longint unsigned errs_q[int];
  bit              exact_q[int];

  local function void touch(int q);
    if (!pkts_q.exists(q)) begin
      pkts_q[q]  = 0;
      bytes_q[q] = 0;
      errs_q[q]  = 0;
      exact_q[q] = 1;
    end
  endfunction

  // One predicted packet or large send of queue q: host bytes `len`, header `hdr` and
  // `nseg` segments for a large send (nseg 0 for a plain packet), predicted status.
  function void account(int q, int len, bit tso, int hdr, int nseg, int status);
    touch(q);
    if (status != ebt_pkg::TXS_OK) errs_q[q]++;
    if (!tso) begin
      pkts_q[q]++;
      bytes_q[q] += longint'(len);
    end else if (status == ebt_pkg::TXS_OK) begin
      pkts_q[q] += longint'(nseg);
      bytes_q[q] += longint'(len + hdr * (nseg - 1));
    end else begin
      exact_q[q] = 0;
    end
  endfunction

  // A prediction made with account() that the model takes back (a packet a descriptor
  // error keeps from being sent): its counts removed again.
  function void withdraw(int q, int len, bit tso, int hdr, int nseg, int status);
    touch(q);
    if (status != ebt_pkg::TXS_OK) errs_q[q]--;
    if (!tso) begin
      pkts_q[q]--;
      bytes_q[q] -= longint'(len);
    end else if (status == ebt_pkg::TXS_OK) begin
      pkts_q[q] -= longint'(nseg);
      bytes_q[q] -= longint'(len + hdr * (nseg - 1));
    end
  endfunction

  // A test changed a prediction of queue q from OK to an error status after the fact (a
  // payload read error it injects): one error more, packet counts no longer exact.
  function void to_error(int q);
    touch(q);
    errs_q[q]++;
    exact_q[q] = 0;
  endfunction

  function longint unsigned pkts(int q);
    return pkts_q.exists(q) ? pkts_q[q] : 0;
  endfunction

  function longint unsigned bytes(int q);
    return bytes_q.exists(q) ? bytes_q[q] : 0;
  endfunction

  function longint unsigned errs(int q);
    return errs_q.exists(q) ? errs_q[q] : 0;
  endfunction

  function bit exact(int q);
    return exact_q.exists(q) ? exact_q[q] : 1;
  endfunction

  function void reset();
    pkts_q.delete();
    bytes_q.delete();
    errs_q.delete();
    exact_q.delete();
  endfunction
endclass
