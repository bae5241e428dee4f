// Dual-100G Server configuration of ebt_nic: every RTL file and the top parameter.
-f rtl/ebt_nic.f
-GCfgSel=0
