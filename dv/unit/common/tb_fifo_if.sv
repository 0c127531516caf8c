// Both ports of one arp_async_fifo under test (data padded to 32 bits).
interface tb_fifo_if;
  logic        wclk;
  logic        wrst_n;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic        rclk;
  logic        rrst_n;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
endinterface
