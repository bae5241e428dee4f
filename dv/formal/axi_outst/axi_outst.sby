# ebt_axi_outst: the count of each function proved unbounded (PDR), two functions, IDs 0..3
# (the harness's assumptions carry the AXI rules).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ebt_axi_outst_fv -f files.f
prep -top ebt_axi_outst_fv

[files]
../../../rtl/pkg/ebt_cfg_pkg.sv
../../../rtl/pkg/ebt_pkg.sv
../../../rtl/axi/ebt_axi_outst.sv
ebt_axi_outst_props.sv
ebt_axi_outst_fv.sv

[file files.f]
ebt_cfg_pkg.sv
ebt_pkg.sv
ebt_axi_outst.sv
ebt_axi_outst_props.sv
ebt_axi_outst_fv.sv
