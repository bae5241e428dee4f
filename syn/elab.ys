# Elaboration checks run by "make elab" after read_slang: the design must have a complete
# hierarchy, no latch (the design has none; the clock-gate wrapper is not instantiated), no
# combinational loop, and no multiply driven net. Any finding fails the target. The Yosys
# SystemVerilog front end drives a never-assigned variable with X, so "check" cannot see it;
# "make elab" runs the same front end's unassigned-variable check, as an error, beforehand.
hierarchy -check -top ebt_nic
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u
check -assert
