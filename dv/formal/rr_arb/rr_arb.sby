# ebt_rr_arb: every property proved unbounded (PDR), N = 5 (not a power of two) and N = 8.
[tasks]
n5
n8

[options]
mode prove

[engines]
abc pdr

[script]
n5: read_slang -G N=5 --top ebt_rr_arb_fv -f files.f
n8: read_slang -G N=8 --top ebt_rr_arb_fv -f files.f
prep -top ebt_rr_arb_fv

[files]
../../../rtl/common/ebt_prio_enc.sv
../../../rtl/common/ebt_rr_arb.sv
ebt_rr_arb_props.sv
ebt_rr_arb_fv.sv

[file files.f]
ebt_prio_enc.sv
ebt_rr_arb.sv
ebt_rr_arb_props.sv
ebt_rr_arb_fv.sv
