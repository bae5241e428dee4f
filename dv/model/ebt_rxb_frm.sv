// ebt_rxb_frm: one delivery of a received frame to a queue without posted buffers, as the
// limit-change admission model (ebt_rxb_win) evaluates it: the frame as sent (its first and
// last beat cycles are set by the MAC driver), its cells, the model's prediction, and the
// possible outcomes of its admission (quota bucket, pool bucket, drop); exactly one possible
// outcome is an exact prediction, more than one an accepted window.
class ebt_rxb_frm;
  int           func;
  int           abs_q;
  int           port;
  int           seq;  // order among the round's frames of its port
  int           cells;
  ebt_frame     fr;
  ebt_rx_expect x;
  bit           evaluated;
  bit           can_q;  // may be admitted in the quota bucket
  bit           can_p;  // may be admitted in the pool bucket
  bit           can_drop;  // may be refused (NO_SPACE)
  bit           delivered;  // resolved after delivery: seen by the scoreboard
  bit           in_window;  // more than one outcome possible when first evaluated

  function bit sure();
    return (int'(can_q) + int'(can_p) + int'(can_drop)) == 1;
  endfunction

  function bit may_admit();
    return can_q || can_p;
  endfunction
endclass
