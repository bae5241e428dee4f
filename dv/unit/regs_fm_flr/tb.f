-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/fm/fm.f
dv/unit/regs_fm_flr/tb_fm_flr.sv
