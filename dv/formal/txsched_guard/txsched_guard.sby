# Grant conditions and the re-set of a granted queue's bit in the transmit scheduler's queue
# search (ebt_txsched_queue in the Compact configuration, through the harness
# ebt_txsched_queue_c1.sv beside this file), proved in place by PDR (unbounded): at every
# grant a probe finds a context credit and a packet grant a non-zero count, so the
# grant-time credit guard and the count check at grant, which this design does not have,
# would never refuse a grant; and an availability counted in the re-set cycle of its queue
# finds the re-set writing one, so the availability's hold in that cycle changes nothing.
# The three faults are equivalent (verification page, "Faults the tests did not catch"). Every input of
# the queue search is free, and so is every undefined value (setundef after techmap: on
# Compact's one bitmap word a wider word index reads beyond the bitmap); reset is low in
# the first cycle.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ebt_txsched_queue_c1 -f files.f
prep -top ebt_txsched_queue_c1
flatten
memory_map
opt_clean
techmap
opt_clean
setundef -anyseq

[files]
../../../rtl/pkg/ebt_cfg_pkg.sv
../../../rtl/pkg/ebt_pkg.sv
../../../rtl/common/ebt_ram_1r1w_2c.sv
../../../rtl/common/ebt_ram_1r1w.sv
../../../rtl/common/ebt_prio_enc.sv
../../../rtl/txsched/ebt_txsched_pkg.sv
../../../rtl/txsched/ebt_txsched_qcnt.sv
../../../rtl/txsched/ebt_txsched_qtab.sv
../../../rtl/txsched/ebt_txsched_ffs.sv
../../../rtl/txsched/ebt_txsched_dec.sv
../../../rtl/txsched/ebt_txsched_lsend.sv
../../../rtl/txsched/ebt_txsched_queue.sv
ebt_txsched_queue_c1.sv
ebt_txsched_guard_props.sv
ebt_txsched_rehold_props.sv
ebt_txsched_guard_bind.sv

[file files.f]
ebt_cfg_pkg.sv
ebt_pkg.sv
ebt_ram_1r1w_2c.sv
ebt_ram_1r1w.sv
ebt_prio_enc.sv
ebt_txsched_pkg.sv
ebt_txsched_qcnt.sv
ebt_txsched_qtab.sv
ebt_txsched_ffs.sv
ebt_txsched_dec.sv
ebt_txsched_lsend.sv
ebt_txsched_queue.sv
ebt_txsched_queue_c1.sv
ebt_txsched_guard_props.sv
ebt_txsched_rehold_props.sv
ebt_txsched_guard_bind.sv
