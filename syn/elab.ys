# Elaboration checks run by "make elab" after read_slang: the design must have a complete
# hierarchy, no latch (the design has none; the clock-gate wrapper is not instantiated), no
# combinational loop, and no undriven or multiply driven net. Any finding fails the target.
hierarchy -check -top ebt_nic
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u
check -assert
