// Single-25G Compact configuration of ebt_nic: every RTL file and the top parameter.
-f rtl/ebt_nic.f
-GCfgSel=1
