../../../rtl/sfl_pkg.sv
+incdir+../../tb
tb_trace_pkg.sv
tb_trace.sv
