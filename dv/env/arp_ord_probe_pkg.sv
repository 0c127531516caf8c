// Command order at the register block's aon side (specification: registers, access classes,
// "Read behind a command"), written by the probe bound into arp_regs and read by the tests of
// reads behind commands. While `on` is set, every aon_clk cycle in which something of interest
// happens at the block's ports is recorded: a command taken from the command FIFO (pop), the
// command at the FIFO head, a response written into the response FIFO, a unit range's write or
// read strobe, a policy queue push and a fault-clear strobe. A command enters the execute stage
// in the cycle after its pop; a read's value enters the response FIFO two cycles after its
// execute cycle (the register block's microarchitecture, "Read mux" and "Latency").
package arp_ord_probe_pkg;
  localparam int unsigned MAXPD = 32;
  localparam int unsigned NRANGE = 15;

  // One aon_clk cycle (sampled at the rising edge that ends it)
  typedef struct {
    longint                 cyc;        // the probe's cycle count
    bit                     head_vld;   // a command at the FIFO head
    bit                     pop;        // the head taken in this cycle
    bit                     head_wr;    // the head is a write
    logic [15:0]            head_addr;
    bit                     rsp;        // a response written into the response FIFO
    logic [NRANGE-1:0]      sub_wr;     // unit range write strobe, by range
    logic [NRANGE-1:0]      sub_rd;     // unit range read strobe, by range
    logic [NRANGE-1:0][9:0] sub_addr;   // offset in the range
    logic [MAXPD-1:0]       push;       // policy queue push taken
    logic [MAXPD-1:0]       fclr;       // fault-clear strobe
  } smp_t;

  bit present;  // the probe is bound and running
  bit on;  // record while set
  longint cyc;  // aon_clk rising edges seen since time 0
  smp_t q[$];  // the recorded cycles, oldest first
endpackage
