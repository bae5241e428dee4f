dv/formal/axi_outst/ebt_axi_outst_props.sv
dv/formal/axi_outst/ebt_axi_outst_bind.sv
