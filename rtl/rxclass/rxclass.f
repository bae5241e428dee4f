rtl/rxclass/ebt_rxclass_pkg.sv
rtl/rxclass/ebt_rxclass_filt.sv
rtl/rxclass/ebt_rxclass_lookup.sv
rtl/rxclass/ebt_rxclass_regs.sv
rtl/rxclass/ebt_rxclass_rss.sv
rtl/rxclass/ebt_rxclass_hash.sv
rtl/rxclass/ebt_rxclass.sv
rtl/rxclass/ebt_rxclass_chk.sv
rtl/rxclass/ebt_rxclass_lookup_chk.sv
rtl/rxclass/ebt_rxclass_rss_chk.sv
rtl/rxclass/ebt_rxclass_hash_chk.sv
rtl/rxclass/ebt_rxclass_bind.sv
