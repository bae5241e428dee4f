// Gate-level build of the top-level testbench (make gates): the packages the testbench and
// the gate-level shell import, the RAM macro models, the shell in place of the RTL of
// ebt_nic, and the testbench. The netlist and the cell models (the kit's combinational
// models, the sequential models of dv/gates/gen_seq_models.py) are added by
// dv/gates/run_gates.sh; no RTL unit and no checker bind is read.
rtl/pkg/ebt_cfg_pkg.sv
rtl/pkg/ebt_pkg.sv
rtl/pkg/ebt_regmap_pkg.sv
-f syn/ram_asap7_models.f
dv/gates/ebt_nic.sv
-f dv/tb/tb_nic.f
