# Equivalence of planted fault M06 (dv/mutants/mutants.tsv) with the design: ebt_stats_regs
# in the Compact configuration, gold the unmutated RTL (gold/rtl, made by
# dv/mutants/run_mutants.sh in the fault's copy), gate the mutated copy (rtl). Every
# partition is proved by SAT induction; the fault changes the default of a variable of the
# decode block that every path assigns before it is read.
[gold]
read_slang --top ebt_stats_regs_c1 gold/rtl/pkg/ebt_cfg_pkg.sv gold/rtl/pkg/ebt_pkg.sv gold/rtl/pkg/ebt_regmap_pkg.sv gold/rtl/stats/ebt_stats_pkg.sv gold/rtl/stats/ebt_stats_regs.sv dv/mutants/eqy/ebt_stats_regs_c1.sv
prep -flatten -top ebt_stats_regs_c1

[gate]
read_slang --top ebt_stats_regs_c1 rtl/pkg/ebt_cfg_pkg.sv rtl/pkg/ebt_pkg.sv rtl/pkg/ebt_regmap_pkg.sv rtl/stats/ebt_stats_pkg.sv rtl/stats/ebt_stats_regs.sv dv/mutants/eqy/ebt_stats_regs_c1.sv
prep -flatten -top ebt_stats_regs_c1

[strategy sat]
use sat
depth 10
