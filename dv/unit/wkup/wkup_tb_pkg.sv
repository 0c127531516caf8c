// Classes of the wake-up timer unit bench (one class per file).
package wkup_tb_pkg;
  import arp_pkg::*;
  `include "wkup_model.svh"
  `include "wkup_test.svh"
endpackage
