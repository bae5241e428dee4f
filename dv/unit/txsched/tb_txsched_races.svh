// Race scenarios of tb_txsched (included in the module body), written from the scheduler
// page: "Queue search" (a granted queue's bit is clear for the two cycles after its grant,
// an availability event in those cycles is folded into the re-set, so the searches behind
// the grant never grant it again and the round-robin order is kept) and "Per-queue and
// per-function state" (a configuration is applied two cycles after the push, the
// availability channel is not ready in the configuration's read cycle, and an availability
// counts for the function its queue was enabled with).

// ---------------------------------------------------------------- re-grant monitor
// With rg_on, every job of function rg_f is checked: a queue's bit is clear for the two
// cycles after its grant, so the two searches behind the grant never grant it again, and
// its next grant is at least three cycles later. With the job port always ready the jobs
// leave the job FIFO at the spacing of their grants, so two jobs of one queue are at least
// three cycles apart.
localparam int unsigned RegrantMin = 3;
bit rg_on;
int unsigned rg_f;
int unsigned rg_errors;
int unsigned rg_jobs;
int unsigned rg_hits;  // announcements of a queue that met its grant in flight
longint unsigned last_job[NumQ];  // cycle of the queue's last job
bit job_seen[NumQ];

// ---------------------------------------------------------------- enable monitor
// A configuration push is sampled here as the DUT takes it; the availability channel's
// not-ready cycle that follows (the configuration's read cycle) and the first
// announcement accepted after it are recorded.
longint unsigned push_cycle;  // cycle of the last ENABLE push of this port
int unsigned push_q;
bit push_seen;
longint unsigned notready_cycle;  // last cycle the availability channel was not ready
int unsigned en_hits;  // announcements accepted in the first cycle after the read cycle
int unsigned en_late;  // ... accepted later after their enable
int unsigned en_off_hist[8];  // accept cycle minus push cycle

always @(posedge core_clk) begin
  if (core_rst_n) begin
    if (qm_all_qcfg_valid && !qm_all_qcfg.rx && qm_all_qcfg.op == QOP_ENABLE &&
        32'(qm_all_qcfg.port) == Port) begin
      push_cycle = cycle;
      push_q     = qm_all_qcfg.qid;
      push_seen  = 1;
      // The timed announcement of this queue goes out from the cycle after the push.
      if (av_timed_on && av_due == 0 && push_q == av_timed.q) av_due = cycle + 1 + av_late;
    end
    if (!dfetch_txsched_avail_ready) notready_cycle = cycle;
    if (dfetch_txsched_avail_valid && dfetch_txsched_avail_ready) begin
      int unsigned q;
      q = dfetch_txsched_avail.qid;
      if (push_seen && q == push_q && cycle - push_cycle < 8) begin
        en_off_hist[cycle-push_cycle]++;
        if (notready_cycle == cycle - 1 && notready_cycle > push_cycle) en_hits++;
        else en_late++;
      end
    end
    if (txsched_txdma_job_valid && txsched_txdma_job_ready && rg_on &&
        32'(txsched_txdma_job.func) == rg_f) begin
      int unsigned q;
      q = txsched_txdma_job.qid;
      rg_jobs++;
      if (cycle - last_av[q] >= 1 && cycle - last_av[q] <= 4) rg_hits++;
      if (job_seen[q] && cycle - last_job[q] < RegrantMin) begin
        if (rg_errors < 10)
          $display(
            "[%0d] queue %0d granted again %0d cycles after its previous grant",
            cycle,
            q,
            cycle - last_job[q]
          );
        rg_errors++;
      end
      job_seen[q] = 1;
      last_job[q] = cycle;
    end
  end
end

// Every queue off, the function table cleared; the model's caches emptied.
task automatic all_queues_off();
  for (int g = 0; g < NumFunc; g++) fm_all_func_cfg[g].enable = 1'b0;
  ack_any = 1;
  for (int q = 0; q < NumQ; q++) begin
    q_keep[q] = 0;
    if (q_en[q]) begin
      q_en[q] = 0;
      qcfg(q, QOP_DISABLE, q_here[q] ? Port : 1 - Port);
    end
  end
  while (qcfg_q.size() != 0) @(posedge core_clk);
  repeat (2000) @(posedge core_clk);
  ack_any = 0;
  for (int q = 0; q < NumQ; q++) begin
    q_here[q]   = 0;
    q_cached[q] = 0;
    q_pkts[q].delete();
  end
endtask

// ---------------------------------------------------------------- announcement at a grant
// One function, several queues in one bitmap word, each kept at one to three cached packets
// by one announcement per cycle to a random queue: announcements often reach a queue in
// the cycles of its own grant, while the searches behind that grant are in flight. Every
// job is checked by the re-grant monitor above; the run fails unless at least 200
// announcements met their queue's grant in flight (announced 1 to 4 cycles before its job).
task automatic race_grant_announce();
  int unsigned f;
  int unsigned nq;
  int unsigned base;
  int unsigned pend [NumQ];
  all_queues_off();
  f    = 1;
  nq   = (NumQ >= 64) ? 8 : 4;
  base = (NumQ >= 64) ? 64 : NumQ - nq;
  setup_func(f, base, nq);
  for (int j = 0; j < int'(nq); j++) begin
    q_tso_pct[base+j] = 0;
    enable_q(base + j, f, Port);
  end
  wait_qcfg();
  f_min[f]      = 64;
  f_max[f]      = 64;
  line_mode     = 1;
  charge_lat    = 4;
  job_ready_pct = 100;
  for (int q = 0; q < NumQ; q++) begin
    job_seen[q] = 0;
    pend[q]     = 0;
  end
  rg_f      = f;
  rg_errors = 0;
  rg_jobs   = 0;
  rg_hits   = 0;
  rg_on     = 1;
  for (int c = 0; c < 20000; c++) begin
    @(posedge core_clk);
    for (int q = 0; q < NumQ; q++) pend[q] = 0;
    foreach (av_q[i]) pend[av_q[i].q]++;
    if (av_q.size() < 2) begin
      int unsigned q;
      q = base + $urandom % nq;
      if (q_cached[q] + int'(pend[q]) < 3) av_q.push_back('{q: q, pkt: new_pkt(q)});
    end
  end
  rg_on = 0;
  $display("announcements at grants: %0d jobs, %0d announcements met their queue's grant", rg_jobs,
           rg_hits);
  $display("  in flight, %0d grants too soon after the queue's previous grant", rg_errors);
  if (rg_errors != 0) $fatal(1, "%0d grants by the searches behind a grant", rg_errors);
  if (rg_hits < 200) $fatal(1, "only %0d announcements met their queue's grant", rg_hits);
  if (rg_jobs < 10000) $fatal(1, "too few grants: %0d", rg_jobs);
  drain_all();
endtask

// ---------------------------------------------------------------- announcement at an enable
// One queue enabled alternately by two functions (the range moved between them while it is
// disabled), its first packet announced so that it is accepted in the first cycle the
// availability channel is ready after the enable's configuration read cycle (and, every
// fourth time, one to three cycles later). The packet counts for the function the queue was just
// enabled with, which has no other work: it must be granted within 300 cycles (the
// page's 9 cycles on an idle port, with margin). The run fails unless at least 30
// announcements were accepted in that first cycle.
task automatic race_enable_announce();
  int unsigned fa;
  int unsigned fb;
  int unsigned q;
  int unsigned iters;
  all_queues_off();
  fa    = 1;
  fb    = 2;
  q     = (NumQ >= 64) ? 40 : 5;
  iters = 48;
  for (int k = 0; k < 8; k++) en_off_hist[k] = 0;
  en_hits       = 0;
  en_late       = 0;
  f_min[fa]     = 64;
  f_max[fa]     = 64;
  f_min[fb]     = 64;
  f_max[fb]     = 64;
  line_mode     = 1;
  charge_lat    = 4;
  job_ready_pct = 100;
  q_tso_pct[q]  = 0;
  for (int it = 0; it < int'(iters); it++) begin
    int unsigned     fn;
    int unsigned     fo;
    int unsigned     g0;
    longint unsigned t0;
    fn = (it % 2 == 0) ? fa : fb;
    fo = (it % 2 == 0) ? fb : fa;
    // The range moves to the new function while the queue is disabled; the old function
    // stays on with an empty range.
    setup_func(fo, 0, 0);
    setup_func(fn, q, 1);
    repeat (3 * NumFunc + 20) @(posedge core_clk);
    av_late = (it % 4 == 3) ? 1 + $urandom % 3 : 0;
    g0      = q_grants[q];
    enable_q(q, fn, Port);
    // The push leaves the qm model in a later cycle; the announcement is presented from
    // the cycle after it (plus av_late), when the configuration's read cycle follows.
    av_timed    = '{q: q, pkt: new_pkt(q)};
    av_due      = 0;
    av_timed_on = 1;
    t0          = cycle;
    while (av_timed_on && cycle < t0 + 200) @(posedge core_clk);
    if (av_timed_on) $fatal(1, "announcement after the enable of queue %0d not accepted", q);
    t0 = cycle;
    while (q_grants[q] == g0 && cycle < t0 + 300) @(posedge core_clk);
    if (q_grants[q] == g0)
      $fatal(1, "queue %0d (function %0d): packet announced after its enable never granted", q, fn);
    repeat (20) @(posedge core_clk);
    disable_wait(q);
  end
  $display("announcements after an enable: %0d in the first ready cycle, %0d later; offsets",
           en_hits, en_late);
  for (int k = 0; k < 8; k++) if (en_off_hist[k] != 0) $display("  +%0d: %0d", k, en_off_hist[k]);
  if (en_hits < 30) $fatal(1, "only %0d announcements in the first cycle after an enable", en_hits);
  drain_all();
endtask

// ---------------------------------------------------------------- end word re-read
// "Queue search": stage B reads the candidate words again and masks each with the bit range
// of its pass in it, so a queue beyond the function's range end, in the same word, is never
// granted for it. Function f has three queues whose range ends in the middle of a word, and
// function g (not on: disabled in the function table) has the next queues of that word,
// enabled and holding packets (its grantable bits are set, but g is never decided). Each
// time, one packet of f's first queue is granted (last[f] is that queue, so the next pass
// runs from the second queue to the range end), f is taken off, its last queue is given
// three packets, and f is put on again: the decisions of three consecutive cycles go to f,
// the first grants the last queue, and the search right behind it, whose stage A saw that
// queue's bit in the end word, finds the bit clear when stage B reads the word again. Only
// the end-word mask then keeps it off g's queue behind the range end. Every job of g's queues
// fails the step; f's three packets must all be granted, f's last queue never twice within
// three cycles (its bit is clear for two cycles after a grant).
task automatic race_end_word();
  int unsigned     f;
  int unsigned     g;
  int unsigned     base;
  int unsigned     iters;
  int unsigned     gq0;
  int unsigned     met;
  longint unsigned t0;
  all_queues_off();
  f     = 1;
  g     = 2;
  base  = (NumQ >= 64) ? 96 : 0;  // a word's first queue
  iters = 24;
  met   = 0;
  setup_func(f, base, 3);
  setup_func(g, base + 3, 3);
  fm_all_func_cfg[g].enable = 1'b0;
  for (int j = 0; j < 6; j++) begin
    q_tso_pct[base+j] = 0;
    enable_q(base + j, (j < 3) ? f : g, Port);
  end
  wait_qcfg();
  f_min[f]      = 64;
  f_max[f]      = 64;
  f_min[g]      = 64;
  f_max[g]      = 64;
  line_mode     = 1;
  charge_lat    = 4;
  job_ready_pct = 100;
  // g's queues hold packets from now on: they are grantable, g is never decided.
  for (int j = 3; j < 6; j++) fill(base + j, 2);
  while (av_q.size() != 0) @(posedge core_clk);
  repeat (20) @(posedge core_clk);
  gq0 = q_grants[base+3] + q_grants[base+4] + q_grants[base+5];
  for (int k = 0; k < int'(iters); k++) begin
    int unsigned     g0;
    longint unsigned tj [$];
    // last[f] = f's first queue.
    g0 = q_grants[base];
    fill(base, 1);
    t0 = cycle;
    while (q_grants[base] == g0 && cycle < t0 + 300) @(posedge core_clk);
    if (q_grants[base] == g0) $fatal(1, "end word: f's first queue never granted");
    repeat (20) @(posedge core_clk);
    // f off while its last queue gets three packets, then on again.
    fm_all_func_cfg[f].enable = 1'b0;
    repeat (3 * NumFunc + 20) @(posedge core_clk);
    g0 = q_grants[base+2];
    fill(base + 2, 3);
    while (av_q.size() != 0) @(posedge core_clk);
    repeat (20) @(posedge core_clk);
    if (q_grants[base+2] != g0) $fatal(1, "end word: a function that is off was granted");
    fm_all_func_cfg[f].enable = 1'b1;
    t0                        = cycle;
    while (q_grants[base+2] != g0 + 3 && cycle < t0 + 400) begin
      @(posedge core_clk);
      #0.1;
      if (txsched_txdma_job_valid && txsched_txdma_job_ready &&
          32'(txsched_txdma_job.qid) == base + 2)
        tj.push_back(cycle);
      if (q_grants[base+3] + q_grants[base+4] + q_grants[base+5] != gq0)
        $fatal(
          1,
          "end word, time %0d: a queue of function %0d (off), past the end of %s %0d",
          k,
          g,
          "the range of function",
          f
        );
    end
    if (q_grants[base+2] != g0 + 3)
      $fatal(1, "end word, time %0d: %0d of f's 3 packets granted", k, q_grants[base+2] - g0);
    // The first grant and the next one of the last queue: the searches behind the first
    // missed (its bit clear), so the next comes at least three cycles later.
    if (tj.size() >= 2 && tj[1] - tj[0] >= RegrantMin) met++;
    repeat (40) @(posedge core_clk);
    if (q_grants[base+3] + q_grants[base+4] + q_grants[base+5] != gq0)
      $fatal(1, "end word, time %0d: a queue of function %0d (off) granted", k, g);
  end
  $display("end word re-read: %0d times, %0d with the last queue's grants 3 or more cycles %s",
           iters, met, "apart; no job of the queues past the range end");
  if (met != iters)
    $fatal(
      1,
      "end word: the last queue granted again within %0d cycles (%0d of %0d times)",
      RegrantMin,
      iters - met,
      iters
    );
  // g's packets stay cached until its queues are disabled.
  all_queues_off();
endtask
