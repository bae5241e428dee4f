dv/formal/prio_enc/ebt_prio_enc_props.sv
dv/formal/rr_arb/ebt_rr_arb_props.sv
dv/formal/reg_slice/ebt_reg_slice_props.sv
dv/formal/fifo/ebt_fifo_props.sv
dv/formal/bitmap_rr/ebt_bitmap_rr_props.sv
dv/formal/ebt_formal_bind.sv
