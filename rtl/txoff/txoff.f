rtl/txoff/ebt_txoff_pkg.sv
rtl/txoff/ebt_txoff_recq.sv
rtl/txoff/ebt_txoff_parse_ext.sv
rtl/txoff/ebt_txoff_parse.sv
rtl/txoff/ebt_txoff_scan.sv
rtl/txoff/ebt_txoff_fin.sv
rtl/txoff/ebt_txoff_txbuf.sv
rtl/txoff/ebt_txoff_srccheck.sv
rtl/txoff/ebt_txoff_in.sv
rtl/txoff/ebt_txoff_credit.sv
rtl/txoff/ebt_txoff.sv
rtl/txoff/ebt_txoff_chk.sv
rtl/txoff/ebt_txoff_credit_chk.sv
rtl/txoff/ebt_txoff_bind.sv
rtl/txoff/ebt_txoff_sav.sv
rtl/txoff/ebt_txoff_sav_chk.sv
rtl/txoff/ebt_txoff_sav_bind.sv
