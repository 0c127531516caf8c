// Classes of the clock mux unit bench.
package tb_mux_pkg;
  import tb_util_pkg::*;
  `include "tb_mux_mon.svh"
  `include "tb_mux_test.svh"
endpackage
