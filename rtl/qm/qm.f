rtl/qm/ebt_qm_pkg.sv
rtl/qm/ebt_qm_miss.sv
rtl/qm/ebt_qm_ctx.sv
rtl/qm/ebt_qm_drain.sv
rtl/qm/ebt_qm_notify.sv
rtl/qm/ebt_qm_flr.sv
rtl/qm/ebt_qm.sv
rtl/qm/ebt_qm_chk.sv
rtl/qm/ebt_qm_ctx_chk.sv
rtl/qm/ebt_qm_drain_chk.sv
rtl/qm/ebt_qm_flr_chk.sv
rtl/qm/ebt_qm_bind.sv
