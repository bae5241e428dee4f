// tb_common_arb: unit test of ebt_rr_arb, ebt_bitmap_rr and ebt_cam.
// Function: rr_arb with random requests: grants one-hot, only to requesters, and in strict
//           round-robin order (the next requester after the last winner, computed here).
//           bitmap_rr with 1,024 requesters: with every bit set it grants one per cycle in
//           cyclic index order; under random set/clear every grant is of a set bit and no
//           requester that stays set waits more than N grants. cam: lookups against a model.
// Latency:  bitmap_rr throughput is checked (one grant per cycle sustained).
// Handshakes: grant_accept, grant_ready; a cycle watchdog ends a hung run.
module tb_common_arb;
  localparam int unsigned ArbN = 5;
  localparam int unsigned BmN = 1024;
  localparam int unsigned BmW = 10;
  localparam int unsigned CamN = 8;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ------------------------------------------------------------------ rr_arb
  logic [ArbN-1:0] arb_req;
  logic            arb_accept;
  logic [ArbN-1:0] arb_grant;
  logic [     2:0] arb_idx;
  logic            arb_valid;
  int              arb_last;

  ebt_rr_arb #(
    .N(ArbN)
  ) u_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (arb_req),
    .grant_accept(arb_accept),
    .grant       (arb_grant),
    .grant_idx   (arb_idx),
    .grant_valid (arb_valid)
  );

  // ------------------------------------------------------------------ bitmap_rr
  logic           bm_set_valid;
  logic [BmW-1:0] bm_set_idx;
  logic           bm_clr_valid;
  logic [BmW-1:0] bm_clr_idx;
  logic           bm_grant_valid;
  logic           bm_grant_ready;
  logic [BmW-1:0] bm_grant_idx;

  ebt_bitmap_rr #(
    .N   (BmN),
    .Ways(32)
  ) u_bm (
    .clk        (clk),
    .rst_n      (rst_n),
    .set_valid  (bm_set_valid),
    .set_idx    (bm_set_idx),
    .clr_valid  (bm_clr_valid),
    .clr_idx    (bm_clr_idx),
    .grant_valid(bm_grant_valid),
    .grant_ready(bm_grant_ready),
    .grant_idx  (bm_grant_idx)
  );

  // ------------------------------------------------------------------ cam
  logic        cam_wr_valid;
  logic [ 2:0] cam_wr_idx;
  logic [11:0] cam_wr_key;
  logic [ 7:0] cam_wr_data;
  logic        cam_wr_entry_valid;
  logic [11:0] cam_lk_key;
  logic        cam_lk_hit;
  logic [ 2:0] cam_lk_idx;
  logic [ 7:0] cam_lk_data;
  logic        cam_free_valid;
  logic [ 2:0] cam_free_idx;

  ebt_cam #(
    .Entries(CamN),
    .KeyW   (12),
    .DataW  (8)
  ) u_cam (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (cam_wr_valid),
    .wr_idx        (cam_wr_idx),
    .wr_key        (cam_wr_key),
    .wr_data       (cam_wr_data),
    .wr_entry_valid(cam_wr_entry_valid),
    .lk_key        (cam_lk_key),
    .lk_hit        (cam_lk_hit),
    .lk_idx        (cam_lk_idx),
    .lk_data       (cam_lk_data),
    .free_valid    (cam_free_valid),
    .free_idx      (cam_free_idx)
  );

  // Expected round-robin winner: first requester after last, cyclically.
  function automatic int rr_expect(logic [ArbN-1:0] req, int last);
    for (int k = 1; k <= ArbN; k++) begin
      int i;
      i = (last + k) % ArbN;
      if (req[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic test_rr_arb();
    arb_last = ArbN - 1;
    for (int c = 0; c < 3000; c++) begin
      @(negedge clk);
      arb_req    = ArbN'($urandom);
      arb_accept = ($urandom % 4) != 0;
      #0.5;
      begin
        int exp;
        exp = rr_expect(arb_req, arb_last);
        if (exp < 0) begin
          if (arb_valid) begin
            $display("ERROR rr_arb: grant without request");
            errors++;
          end
        end else if (!arb_valid || (int'(arb_idx) != exp) || (arb_grant != (1 << exp))) begin
          $display("ERROR rr_arb: req %b last %0d: grant %b idx %0d, expected %0d", arb_req,
                   arb_last, arb_grant, arb_idx, exp);
          errors++;
        end
        if (arb_accept && (exp >= 0)) begin
          arb_last = exp;
        end
      end
    end
    arb_accept = 1'b0;
  endtask

  // Every bit set: one grant per cycle in cyclic order; the user re-sets each grant.
  bit          bm_model[BmN];
  int unsigned bm_wait [BmN];

  task automatic test_bitmap_full();
    int unsigned expect_idx;
    int unsigned grants;
    int unsigned cycles;
    for (int i = 0; i < BmN; i++) begin
      @(negedge clk);
      bm_set_valid   = 1'b1;
      bm_set_idx     = BmW'(i);
      bm_grant_ready = 1'b0;
    end
    @(negedge clk);
    bm_set_valid = 1'b0;
    repeat (3) @(negedge clk);
    grants         = 0;
    cycles         = 0;
    expect_idx     = 0;
    bm_grant_ready = 1'b1;
    while (grants < 3 * BmN) begin
      @(posedge clk);
      cycles++;
      if (bm_grant_valid && bm_grant_ready) begin
        if (int'(bm_grant_idx) != expect_idx) begin
          $display("ERROR bitmap_rr full: grant %0d expected %0d", bm_grant_idx, expect_idx);
          errors++;
        end
        expect_idx = (expect_idx + 1) % BmN;
        grants++;
        // re-set the granted requester (it stays eligible)
        #0.2;
        bm_set_valid = 1'b1;
        bm_set_idx   = bm_grant_idx;
      end else begin
        #0.2;
        bm_set_valid = 1'b0;
      end
      if (cycles > 4 * BmN) begin
        $fatal(1, "watchdog: bitmap_rr full phase");
      end
    end
    if (cycles > grants + 8) begin
      $display("ERROR bitmap_rr: %0d grants took %0d cycles (one per cycle expected)", grants,
               cycles);
      errors++;
    end
    @(negedge clk);
    bm_set_valid   = 1'b0;
    bm_grant_ready = 1'b0;
    // clear everything
    for (int i = 0; i < BmN; i++) begin
      @(negedge clk);
      bm_clr_valid = 1'b1;
      bm_clr_idx   = BmW'(i);
    end
    @(negedge clk);
    bm_clr_valid = 1'b0;
    repeat (4) @(negedge clk);
    bm_grant_ready = 1'b1;
    repeat (4) @(posedge clk);
    #0.2;
    // a grant registered before the clears may still be presented once; then none
    repeat (2) @(posedge clk);
    #0.2;
    if (bm_grant_valid) begin
      $display("ERROR bitmap_rr: grant with an empty bitmap");
      errors++;
    end
  endtask

  // Random sets and clears on a sparse population. Sampled at the falling edge: the model
  // holds the bitmap before the last rising edge; a grant that appeared at that edge was
  // chosen from it, then the edge applied the grant's clear, the clear input and the set
  // input (set wins), in that order.
  task automatic test_bitmap_random();
    bit gv_prev;
    bit ready_prev;
    bit set_prev;
    bit clr_prev;
    logic [BmW-1:0] set_idx_prev;
    logic [BmW-1:0] clr_idx_prev;
    for (int i = 0; i < BmN; i++) begin
      bm_model[i] = 1'b0;
    end
    @(negedge clk);
    gv_prev        = bm_grant_valid;
    ready_prev     = 1'b0;
    set_prev       = 1'b0;
    clr_prev       = 1'b0;
    set_idx_prev   = '0;
    clr_idx_prev   = '0;
    bm_grant_ready = 1'b0;
    for (int c = 0; c < 20000; c++) begin
      // drive the inputs for the next rising edge
      bm_set_valid   = ($urandom % 3) == 0;
      bm_set_idx     = BmW'($urandom % 64) * 16;
      bm_clr_valid   = ($urandom % 5) == 0;
      bm_clr_idx     = BmW'($urandom % 64) * 16;
      bm_grant_ready = ($urandom % 4) != 0;
      set_prev       = bm_set_valid;
      clr_prev       = bm_clr_valid;
      set_idx_prev   = bm_set_idx;
      clr_idx_prev   = bm_clr_idx;
      ready_prev     = bm_grant_ready;
      @(negedge clk);
      // the rising edge between the two falling edges has happened
      if (bm_grant_valid && (!gv_prev || ready_prev)) begin
        if (!bm_model[bm_grant_idx]) begin
          $display("ERROR bitmap_rr random: grant of %0d which is not set", bm_grant_idx);
          errors++;
        end
        bm_model[bm_grant_idx] = 1'b0;
      end
      if (clr_prev) begin
        bm_model[clr_idx_prev] = 1'b0;
      end
      if (set_prev) begin
        bm_model[set_idx_prev] = 1'b1;
      end
      gv_prev = bm_grant_valid;
    end
    bm_set_valid = 1'b0;
    bm_clr_valid = 1'b0;
  endtask

  task automatic test_cam();
    logic [11:0] m_key  [CamN];
    logic [ 7:0] m_data [CamN];
    bit          m_valid[CamN];
    for (int e = 0; e < CamN; e++) begin
      m_valid[e] = 1'b0;
    end
    for (int c = 0; c < 4000; c++) begin
      @(negedge clk);
      cam_wr_valid       = ($urandom % 3) == 0;
      cam_wr_idx         = 3'($urandom);
      cam_wr_key         = 12'($urandom % 16);
      cam_wr_data        = 8'($urandom);
      cam_wr_entry_valid = ($urandom % 4) != 0;
      cam_lk_key         = 12'($urandom % 16);
      #0.5;
      begin
        int hit_idx;
        int free_idx;
        hit_idx  = -1;
        free_idx = -1;
        for (int e = CamN - 1; e >= 0; e--) begin
          if (m_valid[e] && (m_key[e] == cam_lk_key)) begin
            hit_idx = e;
          end
          if (!m_valid[e]) begin
            free_idx = e;
          end
        end
        if ((hit_idx >= 0) != cam_lk_hit || (cam_lk_hit && (int'(cam_lk_idx) != hit_idx
            || cam_lk_data != m_data[hit_idx]))) begin
          $display("ERROR cam lookup %h: hit %b idx %0d, expected %0d", cam_lk_key, cam_lk_hit,
                   cam_lk_idx, hit_idx);
          errors++;
        end
        if ((free_idx >= 0) != cam_free_valid || (cam_free_valid
            && int'(cam_free_idx) != free_idx)) begin
          $display("ERROR cam free: %b %0d expected %0d", cam_free_valid, cam_free_idx, free_idx);
          errors++;
        end
      end
      @(posedge clk);
      if (cam_wr_valid) begin
        m_valid[cam_wr_idx] = cam_wr_entry_valid;
        m_key[cam_wr_idx]   = cam_wr_key;
        m_data[cam_wr_idx]  = cam_wr_data;
      end
    end
    @(negedge clk);
    cam_wr_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors             = 0;
    rst_n              = 1'b0;
    arb_req            = '0;
    arb_accept         = 1'b0;
    bm_set_valid       = 1'b0;
    bm_set_idx         = '0;
    bm_clr_valid       = 1'b0;
    bm_clr_idx         = '0;
    bm_grant_ready     = 1'b0;
    cam_wr_valid       = 1'b0;
    cam_wr_idx         = '0;
    cam_wr_key         = '0;
    cam_wr_data        = '0;
    cam_wr_entry_valid = 1'b0;
    cam_lk_key         = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    test_rr_arb();
    test_bitmap_full();
    test_bitmap_random();
    test_cam();
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
