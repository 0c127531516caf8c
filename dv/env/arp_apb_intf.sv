// APB4 requester-side interface of the top-level test bench. The driver samples the completer's
// outputs through drv_cb (one step before each apb_clk edge) and drives the request with
// nonblocking assignments right after the edge.
interface arp_apb_intf (
    input logic clk
);
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking drv_cb @(posedge clk);
    default input #1step;
    input pready, prdata, pslverr;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input psel, penable, pwrite, paddr, pwdata, pstrb, pready, prdata, pslverr;
  endclocking
endinterface
