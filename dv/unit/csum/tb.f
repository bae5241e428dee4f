-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csum/csum.f
dv/unit/csum/tb_csum_lanes.sv
dv/unit/csum/tb_csum.sv
