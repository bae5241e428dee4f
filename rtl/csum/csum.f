rtl/csum/ebt_csum_pkg.sv
rtl/csum/ebt_ones_add16.sv
rtl/csum/ebt_csum.sv
rtl/csum/ebt_csum_incr.sv
rtl/csum/ebt_csum_chk.sv
rtl/csum/ebt_csum_bind.sv
