# ebt_reg_slice: every property proved unbounded (PDR), 4-bit words.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G Width=4 --top ebt_reg_slice_fv -f files.f
prep -top ebt_reg_slice_fv

[files]
../../../rtl/common/ebt_reg_slice.sv
ebt_reg_slice_props.sv
ebt_reg_slice_fv.sv

[file files.f]
ebt_reg_slice.sv
ebt_reg_slice_props.sv
ebt_reg_slice_fv.sv
