// ebt_drv_port: runs operations of the C driver (sw/ebt_drv.c) against the block through
// DPI-C (dv/tb/ebt_drv_dpi.cpp). The driver runs on its own thread; every register or memory
// access it makes becomes a request that this class serves: registers on the AXI4-Lite
// driver (taking simulation time), memory on the host memory (at once). An operation is one
// driver call, run step by step until it returns.
import "DPI-C" function void ebt_dpi_arg(
  input int     i,
  input longint v
);
import "DPI-C" function longint ebt_dpi_result(input int i);
import "DPI-C" function int ebt_dpi_start(input int op);
import "DPI-C" function int ebt_dpi_next(
  output longint addr,
  output int     data,
  output int     n
);
import "DPI-C" function int ebt_dpi_mem_get(input int i);
import "DPI-C" function void ebt_dpi_mem_set(
  input int i,
  input int b
);
import "DPI-C" function void ebt_dpi_answer(
  input int rdata,
  input int resp
);

class ebt_drv_port;
  // Operation codes of ebt_drv_dpi.cpp.
  localparam int OP_INIT = 1;
  localparam int OP_FN_SETUP = 2;
  localparam int OP_MSI_SETUP = 3;
  localparam int OP_MSI_MASK = 4;
  localparam int OP_EVENT_VEC = 5;
  localparam int OP_Q_SETUP = 6;
  localparam int OP_Q_DISABLE = 7;
  localparam int OP_Q_STATUS = 8;
  localparam int OP_TX_POST = 9;
  localparam int OP_TX_DOORBELL = 10;
  localparam int OP_RX_POST = 11;
  localparam int OP_RX_DOORBELL = 12;
  localparam int OP_CQ_POLL = 13;
  localparam int OP_CQ_DOORBELL = 14;
  localparam int OP_MBOX_SEND = 15;
  localparam int OP_MBOX_RECV = 16;
  localparam int OP_FLR = 17;
  localparam int OP_STATS_RD64 = 18;
  localparam int OP_RSS_SET = 19;
  localparam int OP_RSS_ENABLE = 20;
  localparam int OP_RX_DEFQ = 21;
  localparam int OP_RX_MISS = 22;
  localparam int OP_FILT_ADD = 23;
  localparam int OP_FILT_DEL = 24;
  localparam int OP_TXS_SET = 25;
  localparam int OP_TXS_PERIOD = 26;
  localparam int OP_RXB_POOL_SIZE = 27;
  localparam int OP_RXB_SET = 28;
  localparam int OP_RXB_USE = 29;
  localparam int OP_RXB_TOTALS = 30;
  localparam int OP_SAV_SET = 31;
  // Request kinds.
  localparam int K_REG_RD = 1;
  localparam int K_REG_WR = 2;
  localparam int K_MEM_WR = 3;
  localparam int K_MEM_RD = 4;
  localparam int K_DONE = 5;
  // Driver return codes (ebt_drv.h).
  localparam int E_OK = 0;
  localparam int E_TIMEOUT = -1;
  localparam int E_BUSY = -4;
  localparam int E_EMPTY = -5;
  localparam int E_FULL = -7;
  localparam int E_NOENT = -8;

  ebt_axil_drv axil;
  ebt_mem mem;
  longint unsigned n_ops = 0;
  longint unsigned n_reg = 0;
  longint unsigned n_mem = 0;
  bit trace = 0;

  function new(ebt_axil_drv a, ebt_mem m);
    axil  = a;
    mem   = m;
    trace = $test$plusargs("trace_reg");
  endfunction

  // Run driver operation op with arguments args; returns the driver's return code.
  task run_op(int op, longint args[$], output int ret);
    longint addr;
    int data;
    int n;
    int kind;
    bit [31:0] rd;
    bit [1:0] resp;
    foreach (args[i]) ebt_dpi_arg(i, args[i]);
    if (ebt_dpi_start(op) != 0) $fatal(1, "drv_port: operation %0d cannot start", op);
    n_ops++;
    forever begin
      kind = ebt_dpi_next(addr, data, n);
      case (kind)
        K_REG_RD: begin
          axil.read(32'(addr), rd, resp);
          if (trace) $display("[%0d] drv: rd %05h = %08h (%0d)", g_cycle, addr, rd, resp);
          n_reg++;
          ebt_dpi_answer(int'(rd), int'(resp));
        end
        K_REG_WR: begin
          axil.write(32'(addr), 32'(data), resp);
          if (trace) $display("[%0d] drv: wr %05h = %08h (%0d)", g_cycle, addr, data, resp);
          n_reg++;
          ebt_dpi_answer(0, int'(resp));
        end
        K_MEM_WR: begin
          for (int i = 0; i < n; i++) mem.wr8(64'(addr) + 64'(i), 8'(ebt_dpi_mem_get(i)));
          n_mem++;
          ebt_dpi_answer(0, 0);
        end
        K_MEM_RD: begin
          for (int i = 0; i < n; i++) ebt_dpi_mem_set(i, int'(mem.rd8(64'(addr) + 64'(i))));
          n_mem++;
          ebt_dpi_answer(0, 0);
        end
        K_DONE: begin
          ret = data;
          return;
        end
        default: $fatal(1, "drv_port: unknown request kind %0d", kind);
      endcase
    end
  endtask

  // As run_op, and the driver must return EBT_OK.
  task run_ok(int op, longint args[$], string what);
    int ret;
    run_op(op, args, ret);
    if (ret != E_OK) $fatal(1, "drv_port: %s returned %0d", what, ret);
  endtask

  function longint result(int i);
    return ebt_dpi_result(i);
  endfunction
endclass
