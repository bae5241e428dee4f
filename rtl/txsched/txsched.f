rtl/txsched/ebt_txsched_pkg.sv
rtl/txsched/ebt_txsched_qcnt.sv
rtl/txsched/ebt_txsched_qtab.sv
rtl/txsched/ebt_txsched_ffs.sv
rtl/txsched/ebt_txsched_dec.sv
rtl/txsched/ebt_txsched_regs.sv
rtl/txsched/ebt_txsched_func.sv
rtl/txsched/ebt_txsched_lsend.sv
rtl/txsched/ebt_txsched_queue.sv
rtl/txsched/ebt_txsched.sv
rtl/txsched/ebt_txsched_chk.sv
rtl/txsched/ebt_txsched_lsend_chk.sv
rtl/txsched/ebt_txsched_qcnt_chk.sv
rtl/txsched/ebt_txsched_qtab_chk.sv
rtl/txsched/ebt_txsched_bind.sv
