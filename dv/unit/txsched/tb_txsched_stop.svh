// Error-stop scenarios of tb_txsched (included in the module body), written from the
// interface page: "Queue configuration push" (QOP_STOP stops new work only; every job
// granted before the stop, and every large send whose probe was granted before it, runs to
// its end; the txsched instance of the queue's port acknowledges the stop once every job
// granted for the queue has returned its credit and the queue has no large send in
// progress), "Drain acknowledgement" (one per stop) and "Large sends (TSO)" (QOP_STOP
// leaves seg_active and hold as they are: the queue gets no packet or probe grant, but its
// send in progress keeps its continuations).

// The state a stop is aimed at, by case: 0 and 3 a send between its segments (seg_active
// set, at least StopSegLeft segments to go), 1 its probe waiting for its charge, 2 one of
// its continuations waiting for its charge with more segments to come.
localparam int unsigned StopSegs = 8;
localparam int unsigned StopSegLeft = 6;

function automatic bit stop_aim(int unsigned c, int unsigned q);
  case (c)
    0, 3: return seg_on[q] && seg_left[q] >= StopSegLeft;
    default: begin
      foreach (job_q[i]) begin
        if (job_q[i].q == q && job_q[i].due > cycle + 20) begin
          if (c == 1 && job_q[i].probe) return 1'b1;
          if (c == 2 && job_q[i].cont && seg_left[q] >= 2) return 1'b1;
        end
      end
      return 1'b0;
    end
  endcase
endfunction

// ---------------------------------------------------------------- stop during a send
// One function with a queue of large sends (StopSegs segments each, none refused) and a
// queue of plain packets. The large-send queue is stopped (0) between two segments, (1)
// while its probe waits for its charge, which comes after the stop with seg_more, (2) while
// a continuation waits for its charge, and (3) between two segments with a scrub of the
// queue (a function-level reset) two continuations after the stop, before the send's end.
// In cases 0 to 2 every continuation of the send is granted to its last segment, which
// returns the context's credit, and the stop is acknowledged only after that segment's
// credit (not while a segment waits for its charge or the send waits for its next
// segment, drain acknowledgement check), within AckLag cycles of it; then, with packets
// cached, the queue gets no packet or probe grant for 2,000 cycles while the plain queue
// keeps being granted, and qm's disable follows. In case 3 the scrub ends the send, frees
// the context with a ctx_free pulse, and the stop is acknowledged once the send's jobs
// have returned. No credit is returned twice (txdma model). The next phase ("every context
// in use") holds every context at once, so no credit was lost.
task automatic stop_during_send();
  int unsigned f;
  int unsigned qa;
  int unsigned qp;
  int unsigned base;
  all_queues_off();
  f    = 1;
  base = (NumQ >= 64) ? 200 : NumQ - 2;
  qa   = base;
  qp   = base + 1;
  setup_func(f, base, 2);
  q_tso_pct[qa] = 100;
  q_tso_pct[qp] = 0;
  enable_q(qa, f, Port);
  enable_q(qp, f, Port);
  wait_qcfg();
  f_min[f]      = (LineB > 10) ? 600 : 200;
  f_max[f]      = (LineB > 10) ? 1000 : 400;
  line_mode     = 0;
  job_ready_pct = 100;
  seg_min       = StopSegs;
  seg_max       = StopSegs;
  bad_pct       = 0;
  // The plain queue stays backlogged with 8 packets throughout (refilled at each grant).
  q_keep[qp]    = 1;
  fill(qp, 8);
  for (int c = 0; c < 4; c++) begin
    int unsigned     more0;
    int unsigned     end0;
    int unsigned     cont0;
    int unsigned     free0;
    int unsigned     g0;
    longint unsigned t0;
    charge_lat = (c == 1 || c == 2) ? 60 : 8;
    fill(qa, 3);
    t0 = cycle;
    while (cycle < t0 + 40000 && !stop_aim(c, qa)) @(posedge core_clk);
    if (!stop_aim(c, qa)) $fatal(1, "stop case %0d: queue %0d never reached its state", c, qa);
    more0 = n_stop_more;
    end0  = n_stop_end;
    cont0 = n_stop_cont;
    free0 = n_free;
    stop_push(qa);
    if (c != 3) begin
      stop_send_end(qa);
      if (n_stop_end != end0 + 1)
        $fatal(1, "stop case %0d: the send of queue %0d did not end by its last segment", c, qa);
      ack_wait_for(qa);
      if (!(q_stop_end_at[qa] < q_last_credit[qa] && q_last_credit[qa] < q_ack_at[qa]))
        $fatal(1, "stop case %0d: send end %0d, last credit %0d, acknowledgement %0d", c,
               q_stop_end_at[qa], q_last_credit[qa], q_ack_at[qa]);
      if (c == 1 && n_stop_more != more0 + 1)
        $fatal(1, "stop case 1: the held probe was not charged with seg_more after the stop");
      if (n_stop_cont == cont0)
        $fatal(1, "stop case %0d: no continuation granted after the stop", c);
      g0 = q_grants[qp];
      repeat (2000) @(posedge core_clk);
      if (q_cached[qa] == 0) $fatal(1, "stop case %0d: no packet cached on the stopped queue", c);
      if (q_grants[qp] == g0)
        $fatal(1, "stop case %0d: the plain queue not granted beside the stopped queue", c);
    end else begin
      t0 = cycle;
      while (n_stop_cont < cont0 + 2 && cycle < t0 + 20000) @(posedge core_clk);
      if (n_stop_cont < cont0 + 2) $fatal(1, "stop case 3: no continuation after the stop");
      if (!seg_on[qa]) $fatal(1, "stop case 3: the send ended before the scrub");
      if (!ack_wait[qa]) $fatal(1, "stop case 3: acknowledged before the send's end");
      scrub_push(qa);
      ack_wait_for(qa);
    end
    disable_wait(qa);
    while (free_q.size() != 0) @(posedge core_clk);
    repeat (20) @(posedge core_clk);
    if (c == 3 && n_free != free0 + 1)
      $fatal(1, "stop case 3: %0d context frees by the scrub", n_free - free0);
    if (c != 3 && n_free != free0)
      $fatal(1, "stop case %0d: a context freed for a send that ended by itself", c);
    if (ctx_out != 0 || ctx_busy != 0)
      $fatal(1, "stop case %0d: %0d context credits out, %0d contexts busy", c, ctx_out, ctx_busy);
    enable_q(qa, f, Port);
    wait_qcfg();
    $display("stop case %0d: %0d continuations granted after the stop", c, n_stop_cont - cont0);
  end
  q_keep[qp] = 0;
  drain_all();
  charge_lat    = 12;
  job_ready_pct = 90;
  seg_min       = 2;
  seg_max       = 6;
  bad_pct       = 10;
  for (int q = 0; q < NumQ; q++) q_tso_pct[q] = 0;
endtask

// ---------------------------------------------------------------- stop acknowledgements
// One function with three queues of this port, idle (qi), plain packets (qp) and large
// sends (qs), and on Dual a queue of the other port (qo). (a) A stop of the idle queue is
// acknowledged as promptly as a disable of it: both AckIdle cycles or less after the push,
// in the same number of cycles. (b) A stop of qp with jobs of it in flight (1,400-byte
// packets at line rate) is acknowledged after the last credit of its jobs, within AckLag
// cycles of it. (c) A stop of qs during a send (StopSegs segments), credits back at once
// and a long charge latency, once between two segments and once while its probe waits for
// its charge: the send's jobs leave txoff while they wait for their charges, and between a
// charge with seg_more and the next segment's grant no job of the queue is in flight at
// all (counted: gap_cycles); the stop is acknowledged only after the send's last charge,
// within AckLag cycles of it. (d) A stop of qo (the other port's) gets
// no acknowledgement from this instance for 2,000 cycles (nothing waits for one: the ack
// monitor fails on any). After each stop qm's disable follows. (e) A disable of qs during a
// send, its function turned off between two segments so that no job of the queue is in
// flight and seg_active is set: acknowledged in as many cycles as the idle queue's disable
// (a disable does not wait for the send state). (f) A stop of qp with its jobs in flight,
// then a scrub of qp (a function-level reset ends qm's wait) and a disable of qi while the
// stop's acknowledgement is still pending: qi's disable is acknowledged once, as fast as in
// (a), and the stop's acknowledgement, replaced, does not come.
localparam int unsigned AckIdle = 5;

int          gap_watch_q;  // queue whose send is watched, -1 none
int unsigned gap_cycles;  // cycles its send was in progress with no job of it in txoff

always @(posedge core_clk) begin
  if (core_rst_n && gap_watch_q >= 0 && send_live(gap_watch_q)) begin
    bit in_line;
    in_line = 0;
    foreach (line_qid[i]) if (line_qid[i] == gap_watch_q) in_line = 1;
    if (!in_line) gap_cycles++;
  end
end

task automatic stop_acks();
  int unsigned     f;
  int unsigned     base;
  int unsigned     qi;
  int unsigned     qp;
  int unsigned     qs;
  int unsigned     qo;
  int unsigned     lat_stop;
  int unsigned     lat_dis;
  int unsigned     acks0;
  longint unsigned t0;
  string           kind;
  all_queues_off();
  f    = 1;
  base = (NumQ >= 64) ? 300 : NumQ - 4;
  qi   = base;
  qp   = base + 1;
  qs   = base + 2;
  qo   = base + 3;
  setup_func(f, base, 4);
  q_tso_pct[qi] = 0;
  q_tso_pct[qp] = 0;
  q_tso_pct[qs] = 100;
  enable_q(qi, f, Port);
  enable_q(qp, f, Port);
  enable_q(qs, f, Port);
  if (Cfg.num_ports > 1) enable_q(qo, f, 1 - Port);
  wait_qcfg();
  line_mode     = 0;
  job_ready_pct = 100;
  charge_lat    = 12;
  bad_pct       = 0;
  f_min[f]      = 1400;
  f_max[f]      = 1400;

  // (a) Idle queue: stop, qm's disable, enable, disable.
  stop_push(qi);
  ack_wait_for(qi);
  lat_stop = int'(q_ack_at[qi] - ack_wait_at[qi]);
  disable_wait(qi);
  enable_q(qi, f, Port);
  wait_qcfg();
  disable_wait(qi);
  lat_dis = int'(q_ack_at[qi] - ack_wait_at[qi]);
  $display("stop of an idle queue acknowledged %0d cycles after its push, a disable %0d",
           lat_stop, lat_dis);
  if (lat_stop > AckIdle || lat_stop != lat_dis)
    $fatal(1, "idle queue %0d: stop acknowledged after %0d cycles, disable after %0d", qi,
           lat_stop, lat_dis);

  // (b) Plain packets with jobs in flight.
  q_keep[qp] = 1;
  fill(qp, 16);
  t0 = cycle;
  while (cycle < t0 + 20000) begin
    int unsigned n;
    n = 0;
    foreach (line_qid[i]) if (line_qid[i] == qp) n++;
    if (n >= 2 && cycle > t0 + 500) break;
    @(posedge core_clk);
  end
  stop_push(qp);
  ack_wait_for(qp);
  $display("stop with jobs in flight: acknowledged %0d cycles after the push, %0d after %s",
           q_ack_at[qp] - ack_wait_at[qp], q_ack_at[qp] - q_last_credit[qp],
           "the last credit of its jobs");
  if (q_last_credit[qp] <= ack_wait_at[qp])
    $fatal(1, "stop of queue %0d: no job of it in flight at the stop", qp);
  if (q_ack_at[qp] - q_last_credit[qp] > AckLag)
    $fatal(1, "stop of queue %0d acknowledged %0d cycles after its last credit", qp,
           q_ack_at[qp] - q_last_credit[qp]);
  disable_wait(qp);

  // (c) A large send, credits back at once, long charge latency: stopped between two
  // segments (stop_aim case 0), then while its probe waits for its charge (case 1).
  line_mode  = 1;
  charge_lat = 60;
  seg_min    = StopSegs;
  seg_max    = StopSegs;
  f_min[f]   = 64;
  f_max[f]   = 64;
  for (int c = 0; c < 2; c++) begin
    fill(qs, 2);
    t0 = cycle;
    while (cycle < t0 + 40000 && !stop_aim(c, qs)) @(posedge core_clk);
    if (!stop_aim(c, qs)) $fatal(1, "queue %0d: no send in progress", qs);
    gap_cycles  = 0;
    gap_watch_q = qs;
    stop_push(qs);
    ack_wait_for(qs);
    gap_watch_q = -1;
    if (c == 0) kind = "between segments";
    else kind = "probe held";
    $display("stop during a send (%s): acknowledged %0d cycles after the push, %0d after %s",
             kind, q_ack_at[qs] - ack_wait_at[qs], q_ack_at[qs] - q_stop_end_at[qs],
             "its last charge");
    $display("  %0d cycles with the send in progress and no job of it in txoff", gap_cycles);
    if (!(ack_wait_at[qs] < q_stop_end_at[qs] && q_stop_end_at[qs] < q_ack_at[qs]))
      $fatal(1, "stop of queue %0d at %0d: send end %0d, acknowledgement %0d", qs,
             ack_wait_at[qs], q_stop_end_at[qs], q_ack_at[qs]);
    if (q_ack_at[qs] - q_stop_end_at[qs] > AckLag)
      $fatal(1, "stop of queue %0d acknowledged %0d cycles after its send's end", qs,
             q_ack_at[qs] - q_stop_end_at[qs]);
    if (gap_cycles == 0) $fatal(1, "stop of queue %0d: its send always had a job in txoff", qs);
    disable_wait(qs);
    enable_q(qs, f, Port);
    wait_qcfg();
  end
  line_mode  = 0;
  charge_lat = 12;

  // (e) A disable during a send with no job of the queue in flight.
  line_mode  = 1;
  charge_lat = 60;
  fill(qs, 2);
  t0 = cycle;
  while (cycle < t0 + 40000 && !(seg_on[qs] && seg_left[qs] >= 3)) @(posedge core_clk);
  if (!(seg_on[qs] && seg_left[qs] >= 3)) $fatal(1, "queue %0d: no send in progress", qs);
  fm_all_func_cfg[f].enable = 1'b0;
  t0 = cycle;
  while (cycle < t0 + 2000 && in_flight(qs)) @(posedge core_clk);
  repeat (20) @(posedge core_clk);
  if (in_flight(qs) || !seg_on[qs])
    $fatal(1, "queue %0d: not between two segments with its function off", qs);
  disable_wait(qs);
  lat_stop = int'(q_ack_at[qs] - ack_wait_at[qs]);
  fm_all_func_cfg[f].enable = 1'b1;
  $display("disable between two segments, no job in flight: acknowledged %0d cycles %s",
           lat_stop, "after its push");
  if (lat_stop != lat_dis)
    $fatal(1, "disable of queue %0d mid-send acknowledged after %0d cycles, idle %0d", qs,
           lat_stop, lat_dis);
  enable_q(qs, f, Port);
  wait_qcfg();
  line_mode  = 0;
  charge_lat = 12;

  // (f) A pending stop's acknowledgement replaced after a scrub.
  enable_q(qp, f, Port);
  enable_q(qi, f, Port);
  wait_qcfg();
  f_min[f]   = 1400;
  f_max[f]   = 1400;
  q_keep[qp] = 1;
  fill(qp, 16);
  t0 = cycle;
  while (cycle < t0 + 20000) begin
    int unsigned n;
    n = 0;
    foreach (line_qid[i]) if (line_qid[i] == qp) n++;
    if (n >= 8) break;
    @(posedge core_clk);
  end
  acks0 = n_ack_dropped;
  stop_push(qp);
  scrub_push(qp);
  if (!ack_wait[qp] || !in_flight(qp))
    $fatal(1, "queue %0d: stop acknowledged before the scrub, no overlap", qp);
  disable_wait(qi);
  lat_stop = int'(q_ack_at[qi] - ack_wait_at[qi]);
  if (!in_flight(qp)) $fatal(1, "queue %0d: its jobs returned before the disable of %0d", qp, qi);
  while (in_flight(qp)) @(posedge core_clk);
  repeat (100) @(posedge core_clk);
  $display("disable while a scrubbed queue's stop is pending: acknowledged %0d cycles %s",
           lat_stop, "after its push; the stop's acknowledgement replaced");
  if (lat_stop != lat_dis || n_ack_dropped != acks0 + 1)
    $fatal(1, "disable of queue %0d after %0d cycles (idle %0d), %0d replaced", qi, lat_stop,
           lat_dis, n_ack_dropped - acks0);
  disable_wait(qp);

  // (d) A queue of the other port.
  if (Cfg.num_ports > 1) begin
    acks0      = n_acks_any;
    q_epoch[qo] = (q_epoch[qo] + 1) % 16;
    qcfg(qo, QOP_STOP, 1 - Port);
    wait_qcfg();
    repeat (2000) @(posedge core_clk);
    if (n_acks_any != acks0) $fatal(1, "acknowledgement of a stop of the other port");
    $display("stop of the other port's queue %0d: no acknowledgement in 2000 cycles", qo);
    q_en[qo] = 0;
    qcfg(qo, QOP_DISABLE, 1 - Port);
    wait_qcfg();
  end
  drain_all();
  job_ready_pct = 90;
  seg_min       = 2;
  seg_max       = 6;
  bad_pct       = 10;
  for (int q = 0; q < NumQ; q++) q_tso_pct[q] = 0;
endtask
