rtl/common/ebt_ram_1rw.sv
rtl/common/ebt_ram_1r1w.sv
rtl/common/ebt_ram_1r1w_2c.sv
rtl/common/ebt_sync.sv
rtl/common/ebt_rst_sync.sv
rtl/common/ebt_pulse_sync.sv
rtl/common/ebt_clock_gate.sv
rtl/common/ebt_prio_enc.sv
rtl/common/ebt_rr_arb.sv
rtl/common/ebt_reg_slice.sv
rtl/common/ebt_fifo.sv
rtl/common/ebt_fifo_ram.sv
rtl/common/ebt_async_fifo.sv
rtl/common/ebt_cam.sv
rtl/common/ebt_bitmap_rr.sv
rtl/common/ebt_fifo_chk.sv
rtl/common/ebt_reg_slice_chk.sv
rtl/common/ebt_rr_arb_chk.sv
rtl/common/ebt_bitmap_rr_chk.sv
rtl/common/ebt_async_fifo_chk.sv
rtl/common/ebt_cam_chk.sv
rtl/common/ebt_common_bind.sv
