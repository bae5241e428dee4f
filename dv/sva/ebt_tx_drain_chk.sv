// ebt_tx_drain_chk: transmit reset-drain check of ebt_nic (bound to it).
// Checks: txdma_fm_tx_busy[f] is high in every cycle in which a job of function f sent to
//         txoff (a meta without flush) is still there. The checker keeps its own record of
//         each port's jobs: a job enters at its meta, leaves at the finalize stage's advance
//         if dropped there, else when its frame's last beat leaves txoff; jobs reach the
//         finalize stage in meta order and sent frames leave in that order, so two queues
//         of functions per port name every job that leaves. Busy is compared from the
//         second cycle of a job's stay (the drain's count shows a job two cycles after it
//         takes it, at the earliest one cycle before the meta).
// Reaches into each port's txoff (finalize advance and drop, TX buffer sent) by
// hierarchical names below the bound ebt_nic instance.
`timescale 1ns / 1ps
module ebt_tx_drain_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func
) (
  input logic                                core_clk,
  input logic                                core_rst_n,
  input logic                                meta_valid[NumPorts],
  input logic                                meta_ready[NumPorts],
  input ebt_pkg::ebt_tx_meta_t               meta      [NumPorts],
  input logic                  [NumFunc-1:0] tx_busy
);

  logic fin_adv [NumPorts];
  logic fin_drop[NumPorts];
  logic sent    [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_tap
    assign fin_adv[p]  = g_port[p].u_txoff.u_fin.c_adv;
    assign fin_drop[p] = g_port[p].u_txoff.u_fin.c_drop;
    assign sent[p]     = g_port[p].u_txoff.u_txbuf.sent;
  end

  int unsigned jobs[NumFunc];  // jobs of each function in txoff, all ports
  int unsigned jobs_q[NumFunc];  // the same, one cycle before
  int unsigned to_fin[NumPorts][$];  // functions of the jobs before the finalize stage
  int unsigned to_send[NumPorts][$];  // functions of the finalized frames not yet sent
  logic chk_on;

  // Queues change with blocking assignments (the assertion reads only the counts, which
  // change with nonblocking ones).
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
      for (int f = 0; f < NumFunc; f++) begin
        jobs[f]   <= 0;
        jobs_q[f] <= 0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        to_fin[p].delete();
        to_send[p].delete();
      end
    end else begin
      int unsigned jobs_n[NumFunc];
      jobs_n = jobs;
      chk_on <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        int unsigned f_fin;
        int unsigned f_sent;
        int unsigned f_meta;
        // The finalize stage and the port take older jobs than a meta of this cycle.
        if (fin_adv[p]) begin
          if (to_fin[p].size() == 0) begin
            $error("ebt_tx_drain_chk: port %0d finalized a job that has no meta", p);
          end else begin
            f_fin = to_fin[p].pop_front();
            if (fin_drop[p]) jobs_n[f_fin] = jobs_n[f_fin] - 1;
            else to_send[p].push_back(f_fin);
          end
        end
        if (sent[p]) begin
          if (to_send[p].size() == 0) begin
            $error("ebt_tx_drain_chk: port %0d sent a frame that was not finalized", p);
          end else begin
            f_sent         = to_send[p].pop_front();
            jobs_n[f_sent] = jobs_n[f_sent] - 1;
          end
        end
        if (meta_valid[p] && meta_ready[p] && !meta[p].flush) begin
          f_meta = 32'(meta[p].func);
          to_fin[p].push_back(f_meta);
          jobs_n[f_meta] = jobs_n[f_meta] + 1;
        end
      end
      jobs   <= jobs_n;
      jobs_q <= jobs;
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    a_busy_while_in_txoff :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      ((jobs[f] != 0) && (jobs_q[f] != 0)) |-> tx_busy[f]);
  end

endmodule
