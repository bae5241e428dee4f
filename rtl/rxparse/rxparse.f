rtl/rxparse/ebt_rxparse_pkg.sv
rtl/rxparse/ebt_rxparse_csum.sv
rtl/rxparse/ebt_rxparse_l3.sv
rtl/rxparse/ebt_rxparse_l4.sv
rtl/rxparse/ebt_rxparse_status.sv
rtl/rxparse/ebt_rxparse.sv
rtl/rxparse/ebt_rxparse_chk.sv
rtl/rxparse/ebt_rxparse_status_chk.sv
rtl/rxparse/ebt_rxparse_bind.sv
