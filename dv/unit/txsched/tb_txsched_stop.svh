// Error-stop scenarios of tb_txsched (included in the module body), written from the
// interface page: "Queue configuration push" (QOP_STOP stops new work only; every job
// granted before the stop, and every large send whose probe was granted before it, runs to
// its end) and "Large sends (TSO)" (QOP_STOP leaves seg_active and hold as they are: the
// queue gets no packet or probe grant, but its send in progress keeps its continuations).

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
// a continuation waits for its charge, and (3) between two segments with the disable two
// continuations after the stop, before the send's end. In cases 0 to 2 every continuation
// of the send is granted to its last segment, which returns the context's credit; then,
// with packets cached, the queue gets no packet or probe grant for 2,000 cycles while the
// plain queue keeps being granted. In every case the disable that follows is acknowledged
// only once no job of the queue is in flight (drain acknowledgement check), case 3's frees
// the context with a ctx_free pulse, and no credit is returned twice (txdma model). The
// next phase ("every context in use") holds every context at once, so no credit was lost.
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
      if (!seg_on[qa]) $fatal(1, "stop case 3: the send ended before the disable");
    end
    disable_wait(qa);
    while (free_q.size() != 0) @(posedge core_clk);
    repeat (20) @(posedge core_clk);
    if (c == 3 && n_free != free0 + 1)
      $fatal(1, "stop case 3: %0d context frees by the disable", n_free - free0);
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
