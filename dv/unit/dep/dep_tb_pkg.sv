// Classes of the dependency matrix unit bench (one class per file).
package dep_tb_pkg;
  `include "dep_util.svh"
  `include "dep_model.svh"
  `include "dep_driver.svh"
  `include "dep_checker.svh"
  `include "dep_test_base.svh"
  `include "dep_test_rand.svh"
  `include "dep_test_cycle.svh"
  `include "dep_test_b2b.svh"
  `include "dep_test_reset.svh"
endpackage
