// ebt_axil_drv: AXI4-Lite manager driving the block's register port.
// Function: write and read tasks, one access at a time; each write presents AW and W in a
//           random order with random delays (0..max_delay cycles each), and B/R ready after
//           a random delay. Counts SLVERR and DECERR answers. write_read overlaps a write and
//           a read: AW and W at once, AR lag cycles after both were accepted (B may still be
//           outstanding), B and R ready at once; the block may serve the two in either
//           order. write_pair overlaps two writes the same way (the second lag cycles after
//           the first was accepted).
// Timing:   drives on the falling core clock edge, samples 10 ps later.
class ebt_axil_drv;
  virtual ebt_axil_if vif;
  ebt_rng rng;
  int unsigned max_delay = 3;
  // An access may wait up to the integration page's bound after a reset (4,192 cycles on
  // Dual: the longest clear walk), so the time-out lies above it.
  int unsigned timeout = 8000;
  bit busy = 0;
  longint unsigned n_wr = 0;
  longint unsigned n_rd = 0;
  longint unsigned last_wr_cycle = 0;  // core cycle at which the last write's AW and W were both in
  longint unsigned last_rd_cycle = 0;  // core cycle at which the last read's AR was accepted
  ebt_order_mon omon;  // told of every write when its AW and W are both in (MSI arming rule)

  function new(virtual ebt_axil_if v, ebt_rng r);
    vif = v;
    rng = r;
  endfunction

  function void init();
    vif.awvalid = 0;
    vif.awaddr  = 0;
    vif.awprot  = 0;
    vif.wvalid  = 0;
    vif.wdata   = 0;
    vif.wstrb   = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.araddr  = 0;
    vif.arprot  = 0;
    vif.rready  = 0;
  endfunction

  // Reset hook: an access cut by a reset of the block is dropped, the bus returns to idle.
  function void reset();
    init();
    busy = 0;
  endfunction

  local task lock();
    while (busy) @(negedge vif.clk);
    busy = 1;
  endtask

  task write(bit [31:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    int aw_dly;
    int w_dly;
    int b_dly;
    bit aw_done;
    bit w_done;
    bit b_done;
    bit both;
    int t;
    lock();
    both    = 0;
    aw_dly  = rng.range(0, max_delay);
    w_dly   = rng.range(0, max_delay);
    b_dly   = rng.range(0, max_delay);
    aw_done = 0;
    w_done  = 0;
    b_done  = 0;
    t       = 0;
    while (!b_done) begin
      @(negedge vif.clk);
      vif.awvalid = !aw_done && (aw_dly <= 0);
      vif.awaddr  = 18'(addr);
      vif.wvalid  = !w_done && (w_dly <= 0);
      vif.wdata   = data;
      vif.wstrb   = strb;
      vif.bready  = aw_done && w_done && (b_dly <= 0);
      aw_dly--;
      w_dly--;
      if (aw_done && w_done) b_dly--;
      #0.01;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (aw_done && w_done && !both) begin
        both          = 1;
        last_wr_cycle = g_cycle + 1;
        if (omon != null) omon.note_reg_wr(addr, data);
      end
      if (vif.bready && vif.bvalid) begin
        b_done = 1;
        resp   = vif.bresp;
      end
      if (++t > int'(timeout)) $fatal(1, "axil: write %h timed out", addr);
    end
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    n_wr++;
    busy = 0;
  endtask

  task write_read(bit [31:0] waddr, bit [31:0] wdata, bit [31:0] raddr, int lag,
                  output bit [1:0] wresp, output bit [31:0] rdata, output bit [1:0] rresp);
    bit aw_done;
    bit w_done;
    bit b_done;
    bit ar_done;
    bit r_done;
    int ar_dly;
    int t;
    lock();
    aw_done = 0;
    w_done  = 0;
    b_done  = 0;
    ar_done = 0;
    r_done  = 0;
    ar_dly  = lag;
    t       = 0;
    while (!b_done || !r_done) begin
      @(negedge vif.clk);
      vif.awvalid = !aw_done;
      vif.awaddr  = 18'(waddr);
      vif.wvalid  = !w_done;
      vif.wdata   = wdata;
      vif.wstrb   = 4'hF;
      vif.bready  = aw_done && w_done && !b_done;
      vif.arvalid = aw_done && w_done && !ar_done && (ar_dly <= 0);
      vif.araddr  = 18'(raddr);
      vif.rready  = ar_done && !r_done;
      if (aw_done && w_done) ar_dly--;
      #0.01;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if ((vif.awvalid || vif.wvalid) && aw_done && w_done) begin
        last_wr_cycle = g_cycle + 1;
        if (omon != null) omon.note_reg_wr(waddr, wdata);
      end
      if (vif.arvalid && vif.arready) begin
        ar_done       = 1;
        last_rd_cycle = g_cycle + 1;
      end
      if (vif.bready && vif.bvalid) begin
        b_done = 1;
        wresp  = vif.bresp;
      end
      if (vif.rready && vif.rvalid) begin
        r_done = 1;
        rdata  = vif.rdata;
        rresp  = vif.rresp;
        if (omon != null) omon.note_reg_rd(raddr, rdata);
      end
      if (++t > int'(timeout)) $fatal(1, "axil: write %h with read %h timed out", waddr, raddr);
    end
    @(negedge vif.clk);
    init();
    n_wr++;
    n_rd++;
    busy = 0;
  endtask

  // Two writes overlapped on the register port: the first's AW and W at once, the second's
  // lag cycles after both of the first were accepted (its B may still be outstanding), B
  // ready at once for both; the block answers them in order. last_wr_cycle is the second's.
  task write_pair(bit [31:0] addr1, bit [31:0] data1, bit [31:0] addr2, bit [31:0] data2, int lag,
                  output bit [1:0] resp1, output bit [1:0] resp2);
    bit aw_done[2];
    bit w_done [2];
    int n_b;
    int k;
    int dly;
    int t;
    lock();
    aw_done = '{0, 0};
    w_done  = '{0, 0};
    n_b     = 0;
    k       = 0;
    dly     = lag;
    t       = 0;
    while (n_b < 2) begin
      @(negedge vif.clk);
      if (k == 1 && dly > 0) dly--;
      vif.awvalid = (k < 2) && !aw_done[k%2] && (k == 0 || dly <= 0);
      vif.awaddr  = 18'((k == 0) ? addr1 : addr2);
      vif.wvalid  = (k < 2) && !w_done[k%2] && (k == 0 || dly <= 0);
      vif.wdata   = (k == 0) ? data1 : data2;
      vif.wstrb   = 4'hF;
      vif.bready  = (n_b < k);
      #0.01;
      if (k < 2) begin
        if (vif.awvalid && vif.awready) aw_done[k] = 1;
        if (vif.wvalid && vif.wready) w_done[k] = 1;
        if (aw_done[k] && w_done[k]) begin
          last_wr_cycle = g_cycle + 1;
          if (omon != null) omon.note_reg_wr((k == 0) ? addr1 : addr2, (k == 0) ? data1 : data2);
          k++;
        end
      end
      if (vif.bready && vif.bvalid) begin
        if (n_b == 0) resp1 = vif.bresp;
        else resp2 = vif.bresp;
        n_b++;
      end
      if (++t > int'(timeout)) $fatal(1, "axil: write pair %h, %h timed out", addr1, addr2);
    end
    @(negedge vif.clk);
    init();
    n_wr += 2;
    busy = 0;
  endtask

  task read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int r_dly;
    bit ar_done;
    bit r_done;
    int t;
    lock();
    r_dly   = rng.range(0, max_delay);
    ar_done = 0;
    r_done  = 0;
    t       = 0;
    while (!r_done) begin
      @(negedge vif.clk);
      vif.arvalid = !ar_done;
      vif.araddr  = 18'(addr);
      vif.rready  = ar_done && (r_dly <= 0);
      if (ar_done) r_dly--;
      #0.01;
      if (vif.arvalid && vif.arready) begin
        ar_done       = 1;
        last_rd_cycle = g_cycle + 1;
      end
      if (vif.rready && vif.rvalid) begin
        r_done = 1;
        data   = vif.rdata;
        resp   = vif.rresp;
        if (omon != null) omon.note_reg_rd(addr, data);
      end
      if (++t > int'(timeout)) $fatal(1, "axil: read %h timed out", addr);
    end
    @(negedge vif.clk);
    vif.arvalid = 0;
    vif.rready  = 0;
    n_rd++;
    busy = 0;
  endtask
endclass
