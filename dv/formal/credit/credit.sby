# Credit counters proved in place in their units (PDR, unbounded): the RX frame credits of
# the receive DMA writer and the scheduler's job credits. The unit is read whole; the
# receiver's returns are free inputs (cut points) under the assumption that a credit is
# returned only while one is in use; everything else is the unit's own logic with free
# inputs. Properties: dv/formal/credit/ebt_credit_props.sv.
[tasks]
rxdma
txsched

[options]
mode prove

[engines]
abc pdr

[script]
rxdma: read_slang --top ebt_rxdma_wr -G RetDepth=128 -f files_rxdma.f
rxdma: prep -top ebt_rxdma_wr
rxdma: flatten
rxdma: cutpoint w:frm_done_rel w:frm_done_empty
txsched: read_slang --top ebt_txsched -f files_txsched.f
txsched: prep -top ebt_txsched
txsched: flatten
txsched: cutpoint w:txoff_txsched_credit
txsched: cutpoint w:u_func.cand w:u_func.pos_q w:u_func.cur w:u_func.nxt w:u_func.skip
txsched: cutpoint w:u_func.cur_pos w:u_func.f_any w:job_count
txsched: cutpoint w:u_queue.b_hit* w:u_queue.cfg_en w:u_queue.cfg_rd w:u_queue.qg w:u_queue.qcq
opt_clean

[files]
../../../rtl/pkg/ebt_cfg_pkg.sv
../../../rtl/pkg/ebt_pkg.sv
../../../rtl/pkg/ebt_regmap_pkg.sv
../../../rtl/common/ebt_ram_1r1w_2c.sv
../../../rtl/common/ebt_ram_1r1w.sv
../../../rtl/common/ebt_ram_1rw.sv
../../../rtl/common/ebt_fifo.sv
../../../rtl/common/ebt_prio_enc.sv
../../../rtl/common/ebt_rr_arb.sv
../../../rtl/common/ebt_bitmap_rr.sv
../../../rtl/common/ebt_reg_slice.sv
rxdma: ../../../rtl/rxbuf/ebt_rxbuf_pkg.sv
rxdma: ../../../rtl/rxdma/ebt_rxdma_w.sv
rxdma: ../../../rtl/rxdma/ebt_rxdma_resv.sv
rxdma: ../../../rtl/rxdma/ebt_rxdma_wr_iss.sv
rxdma: ../../../rtl/rxdma/ebt_rxdma_wr_ret.sv
rxdma: ../../../rtl/rxdma/ebt_rxdma_wr.sv
txsched: ../../../rtl/txsched/ebt_txsched_pkg.sv
txsched: ../../../rtl/txsched/ebt_txsched_qcnt.sv
txsched: ../../../rtl/txsched/ebt_txsched_qtab.sv
txsched: ../../../rtl/txsched/ebt_txsched_ffs.sv
txsched: ../../../rtl/txsched/ebt_txsched_dec.sv
txsched: ../../../rtl/txsched/ebt_txsched_regs.sv
txsched: ../../../rtl/txsched/ebt_txsched_func.sv
txsched: ../../../rtl/txsched/ebt_txsched_lsend.sv
txsched: ../../../rtl/txsched/ebt_txsched_queue.sv
txsched: ../../../rtl/txsched/ebt_txsched.sv
ebt_credit_props.sv
rxdma: ebt_credit_fv_bind_rxdma.sv
txsched: ebt_credit_fv_bind_txsched.sv

[file files_rxdma.f]
ebt_cfg_pkg.sv
ebt_pkg.sv
ebt_rxbuf_pkg.sv
ebt_ram_1r1w_2c.sv
ebt_ram_1r1w.sv
ebt_fifo.sv
ebt_rxdma_w.sv
ebt_rxdma_resv.sv
ebt_rxdma_wr_iss.sv
ebt_rxdma_wr_ret.sv
ebt_rxdma_wr.sv
ebt_credit_props.sv
ebt_credit_fv_bind_rxdma.sv

[file files_txsched.f]
ebt_cfg_pkg.sv
ebt_pkg.sv
ebt_regmap_pkg.sv
ebt_ram_1r1w_2c.sv
ebt_ram_1r1w.sv
ebt_ram_1rw.sv
ebt_fifo.sv
ebt_prio_enc.sv
ebt_rr_arb.sv
ebt_bitmap_rr.sv
ebt_reg_slice.sv
ebt_txsched_pkg.sv
ebt_txsched_qcnt.sv
ebt_txsched_qtab.sv
ebt_txsched_ffs.sv
ebt_txsched_dec.sv
ebt_txsched_regs.sv
ebt_txsched_func.sv
ebt_txsched_lsend.sv
ebt_txsched_queue.sv
ebt_txsched.sv
ebt_credit_props.sv
ebt_credit_fv_bind_txsched.sv
