// Trace reader test package
package tb_trace_pkg;
  import sfl_pkg::*;

  `include "sfl_tb_trace.svh"
endpackage
