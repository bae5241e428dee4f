-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/fm/fm.f
dv/unit/regs_fm/tb_fm.sv
