// Classes of the Q-Channel combiner unit bench (one class per file).
package qch_tb_pkg;
  `include "qch_util.svh"
  `include "qch_ctl_agent.svh"
  `include "qch_dev_agent.svh"
  `include "qch_checker.svh"
  `include "qch_test_base.svh"
  `include "qch_test_rand.svh"
  `include "qch_test_deny.svh"
  `include "qch_test_overlap.svh"
endpackage
