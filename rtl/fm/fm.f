rtl/fm/ebt_fm_err.sv
rtl/fm/ebt_fm_mbox.sv
rtl/fm/ebt_fm_flr.sv
rtl/fm/ebt_fm.sv
rtl/fm/ebt_fm_chk.sv
rtl/fm/ebt_fm_flr_chk.sv
rtl/fm/ebt_fm_err_chk.sv
rtl/fm/ebt_fm_mbox_chk.sv
rtl/fm/ebt_fm_bind.sv
