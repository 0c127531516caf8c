// Classes of the handshake crossing unit bench.
package tb_hs_pkg;
  import tb_util_pkg::*;
  `include "tb_hs_sb.svh"
  `include "tb_hs_src.svh"
  `include "tb_hs_dst.svh"
  `include "tb_hs_test.svh"
endpackage
