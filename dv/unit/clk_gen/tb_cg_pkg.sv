// Classes of the clock generator unit bench.
package tb_cg_pkg;
  import tb_util_pkg::*;
  `include "tb_cg_div_model.svh"
  `include "tb_cg_mon.svh"
  `include "tb_cg_aon.svh"
  `include "tb_cg_test.svh"
endpackage
