// Classes of the asynchronous FIFO unit bench.
package tb_fifo_pkg;
  import tb_util_pkg::*;
  `include "tb_fifo_sb.svh"
  `include "tb_fifo_writer.svh"
  `include "tb_fifo_reader.svh"
  `include "tb_fifo_test.svh"
endpackage
