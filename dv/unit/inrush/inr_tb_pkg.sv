// Classes of the inrush arbiter unit bench (one class per file).
package inr_tb_pkg;
  `include "inr_util.svh"
  `include "inr_model.svh"
  `include "inr_driver.svh"
  `include "inr_checker.svh"
  `include "inr_test_base.svh"
  `include "inr_test_rand.svh"
  `include "inr_test_heavy.svh"
  `include "inr_test_overbudget.svh"
  `include "inr_test_wchange.svh"
  `include "inr_test_budget.svh"
  `include "inr_test_age.svh"
  `include "inr_test_age0.svh"
  `include "inr_test_second.svh"
endpackage
