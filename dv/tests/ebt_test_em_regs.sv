// ebt_test_em_regs: the exact-match table's registers through the AXI4-Lite port (classifier
// page, "Exact-match five-tuple table"; register map). The PF assigns function 1 and its
// quota of two entries (EM_QUOTA through FSEL; another page's access of it answers SLVERR);
// function 1 adds two IPv4 TCP keys on its own page (done), adds one again (duplicate, the
// same slot) and a third (full at the quota); queries one (done, EM_ACT and EM_MARK as
// written); function 2's query of the same tuple is of its own key (not found); EM_USED
// reads two; counter reads: by function 1 done with EM_COUNT zero (no frame matched), by
// function 2 not owned, by the PF done. A function-level reset of function 1 through the
// function manager: after done EM_USED reads zero, the PF's query naming function 1 is not
// found, function 1's operand words and EM_CMD read zero, EM_QUOTA survives. Expected values
// are the specification's; no frame is sent.
class ebt_test_em_regs extends ebt_test_isol;
  localparam int R_EM_KEY_SRC = 'h240;
  localparam int R_EM_KEY_DST = 'h250;
  localparam int R_EM_KEY_PORT = 'h260;
  localparam int R_EM_KEY_TYPE = 'h264;
  localparam int R_EM_ACT = 'h26C;
  localparam int R_EM_MARK = 'h270;
  localparam int R_EM_CMD = 'h274;
  localparam int R_EM_COUNT = 'h278;
  localparam int R_EM_QUOTA = 'h928;
  localparam int R_EM_USED = 'h92C;

  function new(ebt_env e);
    super.new(e, "em_regs");
  endfunction

  // Operands of an IPv4 TCP key on page f, action queue q with mark m.
  task operands(int f, bit [31:0] sa, bit [31:0] da, bit [15:0] sp, bit [15:0] dp, int q,
                bit [31:0] m);
    env.host.reg_wr(f, R_EM_KEY_SRC, sa);
    for (int i = 1; i < 4; i++) env.host.reg_wr(f, R_EM_KEY_SRC + 4 * i, 32'h0);
    env.host.reg_wr(f, R_EM_KEY_DST, da);
    for (int i = 1; i < 4; i++) env.host.reg_wr(f, R_EM_KEY_DST + 4 * i, 32'h0);
    env.host.reg_wr(f, R_EM_KEY_PORT, {sp, dp});
    env.host.reg_wr(f, R_EM_KEY_TYPE, (32'd1 << 4) | 32'd1);
    env.host.reg_wr(f, R_EM_ACT, (32'(q) << 16) | 32'd3);
    env.host.reg_wr(f, R_EM_MARK, m);
  endtask

  // EM_CMD on page f: op, owner (PF page), slot; polls busy; checks the status.
  task cmd(int f, int op, int owner, int slot_in, int exp_status, output int slot);
    bit [31:0] v;
    int        t;
    env.host.reg_wr(f, R_EM_CMD, (32'(op) << 28) | (32'(owner) << 20) | 32'(slot_in));
    t = 0;
    do begin
      env.host.reg_rd(f, R_EM_CMD, v);
      if (++t > 3000) $fatal(1, "%s: EM_CMD of page %0d stays busy", name, f);
    end while (v[31]);
    slot = int'(v[11:0]);
    expect_eq($sformatf("EM_CMD status (page %0d, op %0d)", f, op), v[18:16], exp_status);
  endtask

  virtual task run();
    bit [31:0] v;
    bit [31:0] flr;
    longint unsigned at;
    int s0;
    int s1;
    int s;
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_wr(0, R_EM_QUOTA, 32'd2);
    env.host.reg_rd(0, R_EM_QUOTA, v);
    expect_eq("EM_QUOTA", v, 2);
    env.host.reg_wr(2, R_EM_QUOTA, 32'd9, 2'b10);
    env.host.reg_rd(2, R_EM_USED, v, 2'b10);
    // Adds by the owner: done, duplicate (same slot), full at the quota.
    operands(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd80, 0, 32'hABCD_0001);
    cmd(1, 1, 0, 0, 0, s0);
    cmd(1, 1, 0, 0, 2, s);
    expect_eq("slot of the duplicate", s, s0);
    operands(1, 32'h0A00_0003, 32'h0A00_0002, 16'd1001, 16'd80, 0, 32'hABCD_0002);
    cmd(1, 1, 0, 0, 0, s1);
    operands(1, 32'h0A00_0004, 32'h0A00_0002, 16'd1002, 16'd80, 0, 32'hABCD_0003);
    cmd(1, 1, 0, 0, 1, s);
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_rd(0, R_EM_USED, v);
    expect_eq("EM_USED after two adds", v, 2);
    // Query of the first key; the action words are overwritten first.
    operands(1, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd80, 0, 32'h0);
    env.host.reg_wr(1, R_EM_ACT, 32'h0);
    cmd(1, 3, 0, 0, 0, s);
    expect_eq("slot of the query", s, s0);
    env.host.reg_rd(1, R_EM_ACT, v);
    expect_eq("EM_ACT after the query", v, 3);
    env.host.reg_rd(1, R_EM_MARK, v);
    expect_eq("EM_MARK after the query", v, 32'hABCD_0001);
    operands(2, 32'h0A00_0001, 32'h0A00_0002, 16'd1000, 16'd80, 0, 32'h0);
    cmd(2, 3, 0, 0, 3, s);
    // Counter reads.
    cmd(1, 4, 0, s0, 0, s);
    env.host.reg_rd(1, R_EM_COUNT, v);
    expect_eq("EM_COUNT without traffic", v, 0);
    cmd(2, 4, 0, s0, 4, s);
    cmd(0, 4, 0, s1, 0, s);
    // Function-level reset of function 1 through the function manager.
    flr_request(1, 0);
    flr_wait(1, 200000, flr, at);
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_rd(0, R_EM_USED, v);
    expect_eq("EM_USED after the reset", v, 0);
    env.host.reg_rd(0, R_EM_QUOTA, v);
    expect_eq("EM_QUOTA after the reset", v, 2);
    env.host.reg_rd(1, R_EM_MARK, v);
    expect_eq("EM_MARK after the reset", v, 0);
    env.host.reg_rd(1, R_EM_KEY_SRC, v);
    expect_eq("EM_KEY_SRC[0] after the reset", v, 0);
    env.host.reg_rd(1, R_EM_CMD, v);
    expect_eq("EM_CMD after the reset", v, 0);
    operands(0, 32'h0A00_0003, 32'h0A00_0002, 16'd1001, 16'd80, 0, 32'h0);
    cmd(0, 3, 1, 0, 3, s);
    finish();
  endtask
endclass
