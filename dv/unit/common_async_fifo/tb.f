-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common_async_fifo/tb_afifo_bind.sv
dv/unit/common_async_fifo/tb_afifo_stream.sv
dv/unit/common_async_fifo/tb_afifo_packet.sv
dv/unit/common_async_fifo/tb_common_async_fifo.sv
