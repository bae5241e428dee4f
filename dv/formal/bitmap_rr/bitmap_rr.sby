# ebt_bitmap_rr: every property proved unbounded (PDR). w2: N = 8 in two words of 4;
# w4: N = 16 in four words of 4; w1: N = 4 in one word.
[tasks]
w1
w2
w4

[options]
mode prove

[engines]
abc pdr

[script]
w1: read_slang -G N=4 -G Ways=4 --top ebt_bitmap_rr_fv -f files.f
w2: read_slang -G N=8 -G Ways=4 --top ebt_bitmap_rr_fv -f files.f
w4: read_slang -G N=16 -G Ways=4 --top ebt_bitmap_rr_fv -f files.f
prep -top ebt_bitmap_rr_fv

[files]
../../../rtl/common/ebt_prio_enc.sv
../../../rtl/common/ebt_bitmap_rr.sv
ebt_bitmap_rr_props.sv
ebt_bitmap_rr_fv.sv

[file files.f]
ebt_prio_enc.sv
ebt_bitmap_rr.sv
ebt_bitmap_rr_props.sv
ebt_bitmap_rr_fv.sv
