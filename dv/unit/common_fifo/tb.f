-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common_fifo/tb_common_fifo.sv
-f dv/formal/formal.f
