rtl/stats/ebt_stats_pkg.sv
rtl/stats/ebt_stats_src.sv
rtl/stats/ebt_stats_bank.sv
rtl/stats/ebt_stats_cnt.sv
rtl/stats/ebt_stats_pipe.sv
rtl/stats/ebt_stats_regs.sv
rtl/stats/ebt_stats.sv
rtl/stats/ebt_stats_chk.sv
rtl/stats/ebt_stats_bank_chk.sv
rtl/stats/ebt_stats_pipe_chk.sv
rtl/stats/ebt_stats_bind.sv
