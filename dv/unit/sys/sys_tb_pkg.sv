// System power-state controller unit bench: reference model and tests.
package sys_tb_pkg;
  import arp_pkg::*;

  `include "sys_snap.svh"
  `include "sys_model.svh"
  `include "sys_test_base.svh"
  `include "sys_test_rand.svh"
  `include "sys_test_sleep.svh"
  `include "sys_test_partial.svh"
endpackage
