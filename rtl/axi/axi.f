rtl/axi/ebt_axi_outst.sv
rtl/axi/ebt_axi.sv
rtl/axi/ebt_axi_chk.sv
rtl/axi/ebt_axi_outst_chk.sv
rtl/axi/ebt_axi_bind.sv
