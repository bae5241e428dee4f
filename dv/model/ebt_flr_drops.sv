// ebt_flr_drops: which incarnation of a function counts the RX drop of a frame that reaches
// it around its function-level reset (statistics page, "Function-level reset scrub": an
// event in the scrub request's cycle or earlier belongs to the old incarnation and is
// discarded; a later one counts in the new incarnation, drops of frames refused while the
// function stays in reset included). A test records each frame it sends to function f
// without a prediction from before f's reset request until f's RX queue is enabled again
// (add): such a frame is admitted (decided before the request) or refused and counted as a
// drop on its RX_DEFQ queue (FUNC_OFF while f is in reset, RSS held off; QUEUE_OFF after
// done, the queue scrubbed and RSS_CTRL zero; receive buffer page, "Admission"; classifier
// page, "RSS key and table", its function-level reset paragraph). Neither the admission
// decision nor the scrub request is seen on the block's ports, so both are bounded:
//   decision: in [first beat + DEC_MIN, min(last beat, first beat + HDR_SPAN) + DEC_LAT],
//   the bounds of ebt_rxb_win (header window, port FIFO, parser, classifier, admission);
//   scrub request S: later than s_lo and earlier than s_hi. s_lo is the later of the
//   request and the function's last AXI response before done (the drain ends only once its
//   outstanding transactions are answered, function manager page, "Function-level reset"),
//   or, when the drain timed out, the request plus the drain time-out; s_hi is the return of
//   the FN_STATUS read that showed done (done comes after the scrub's answers).
// settle() sorts every recorded frame of f: decided for certain at s_hi or later, a drop of
// the new incarnation (counted exactly); decided for certain no later than s_lo, the old
// incarnation's (admitted before the request, or refused and discarded); otherwise in the
// window, where the drop may count or not. The new drops and the window go into the
// admission model's counts (ebt_rxb_model::count_drop, count_maybe), which the counter
// checks then compare exactly or within the window.
class ebt_flr_drops;
  ebt_frame frms[int][$];  // per function: frames recorded since its last settle
  int qs[int][$];  // the absolute queue each one's drop counts on
  // Totals over every settle: decided no later than the scrub request for certain (n_old:
  // after the reset request for certain, so refused; n_before: the others), counted in the
  // new incarnation for certain (n_new), in the window (n_win).
  int n_before = 0;
  int n_old = 0;
  int n_new = 0;
  int n_win = 0;

  // A frame not yet sent (last_cycle 0, as a new ebt_frame) of function f, whose drop would
  // count on absolute queue abs_q.
  function void add(int f, ebt_frame fr, int abs_q);
    if (fr.last_cycle != 0)
      $fatal(1, "ebt_flr_drops: frame %s recorded after it was sent", fr.name);
    frms[f].push_back(fr);
    qs[f].push_back(abs_q);
  endfunction

  static function longint dec_lo(ebt_frame fr);
    return fr.first_cycle + ebt_rxb_win::DEC_MIN;
  endfunction

  static function longint dec_hi(ebt_frame fr);
    longint h;
    h = fr.first_cycle + ebt_rxb_win::HDR_SPAN;
    if (fr.last_cycle < h) h = fr.last_cycle;
    return h + ebt_rxb_win::DEC_LAT;
  endfunction

  // Every recorded frame of f has been decided by cycle now (its last beat sent, its
  // decision window over).
  function bit decided(int f, longint now);
    if (!frms.exists(f)) return 1;
    foreach (frms[f][i]) begin
      if (frms[f][i].last_cycle == 0) return 0;
      if (dec_hi(frms[f][i]) >= now) return 0;
    end
    return 1;
  endfunction

  // Sort f's frames against the scrub request's bounds (req: the reset request's cycle);
  // the new drops and the window into m; the record of f is emptied. Returns a summary.
  function string settle(int f, longint req, longint s_lo, longint s_hi, ebt_rxb_model m);
    int nb;
    int no;
    int nn;
    int nw;
    nb = 0;
    no = 0;
    nn = 0;
    nw = 0;
    if (frms.exists(f))
      foreach (frms[f][i]) begin
        ebt_frame fr;
        fr = frms[f][i];
        if (fr.last_cycle == 0)
          $fatal(1, "ebt_flr_drops: frame %s of function %0d not sent at its settle", fr.name, f);
        if (dec_lo(fr) >= s_hi) begin
          m.count_drop(f, qs[f][i]);
          nn++;
        end else if (dec_hi(fr) <= s_lo) begin
          if (dec_lo(fr) > req) no++;
          else nb++;
        end else begin
          m.count_maybe(f, qs[f][i]);
          nw++;
        end
      end
    frms.delete(f);
    qs.delete(f);
    n_before += nb;
    n_old += no;
    n_new += nn;
    n_win += nw;
    return $sformatf(
      "%0d frames decided before the scrub request (%0d of them %s), %0d %s, %0d %s",
      nb + no,
      no,
      "refused in the reset",
      nn,
      "after it (new incarnation)",
      nw,
      "in the window"
    );
  endfunction
endclass
