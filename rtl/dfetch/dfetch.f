rtl/dfetch/ebt_dfetch_pkg.sv
rtl/dfetch/ebt_dfetch_tags.sv
rtl/dfetch/ebt_dfetch_stream.sv
rtl/dfetch/ebt_dfetch_engine.sv
rtl/dfetch/ebt_dfetch.sv
rtl/dfetch/ebt_dfetch_chk.sv
rtl/dfetch/ebt_dfetch_bind.sv
