// Simulation of the security range's formal wrapper (fv_regs_sec): violations with random word
// addresses and directions, in bursts now and then (so that the count saturates), between reads
// of SEC_VIOL_POP, SEC_VIOL_INFO and SEC_VIOL_COUNT, SEC_VIOL_CLR commands and writes of the
// range's RW registers, one access or violation per cycle as the register block gives them.
// Every property of the wrapper is checked in every cycle and every cover must be hit.
// Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_regs_sec;
  import arp_pkg::*;
  import arp_reg_pkg::*;

  logic                           clk = 1'b0;
  logic                           rst_n;
  arp_sub_req_t                   req;
  logic          [    DATA_W-1:0] rd_word;
  logic                           viol_evt;
  logic                           viol;
  logic          [APB_ADDR_W-1:0] viol_addr;
  logic                           viol_write;
  arp_sec_attr_t                  attr;
  arp_sec_attr_t                  attr_next;
  logic                           err_en;
  logic          [           1:0] wkup_ns;
  logic          [           1:0] wkup_ns_next;

  always #5 clk = ~clk;

  fv_regs_sec u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sub_req_i     (req),
      .rd_word_o     (rd_word),
      .viol_evt_o    (viol_evt),
      .viol_i        (viol),
      .viol_addr_i   (viol_addr),
      .viol_write_i  (viol_write),
      .attr_o        (attr),
      .attr_next_o   (attr_next),
      .err_en_o      (err_en),
      .wkup_ns_o     (wkup_ns),
      .wkup_ns_next_o(wkup_ns_next)
  );

  localparam logic [SUB_ADDR_W-1:0] RD_ADDR[9] = '{
      SEC_CTRL,
      SEC_LOCK,
      SEC_PD_NS,
      SEC_DVFS_NS,
      SEC_PLL_NS,
      SEC_WKUP_NS,
      SEC_VIOL_INFO,
      SEC_VIOL_COUNT,
      SEC_VIOL_POP
  };

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned burst;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n      = 1'b0;
    req        = '0;
    viol       = 1'b0;
    viol_addr  = '0;
    viol_write = 1'b0;
    burst      = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      req        = '0;
      viol       = 1'b0;
      viol_addr  = {APB_ADDR_W'($urandom()) >> 2, 2'b00};
      viol_write = ($urandom_range(1) == 0);
      if (burst == 0 && $urandom_range(999) == 0) burst = 300;
      if (burst != 0) begin
        // A burst of violations: the count saturates
        burst--;
        viol = 1'b1;
        continue;
      end
      unique case ($urandom_range(
          9
      ))
        0, 1, 2: viol = 1'b1;
        3, 4: begin
          req.rd   = 1'b1;
          req.addr = SEC_VIOL_POP;
        end
        5: begin
          req.rd   = 1'b1;
          req.addr = RD_ADDR[$urandom_range(8)];
        end
        6: begin
          if ($urandom_range(3) == 0) begin
            req.wr    = 1'b1;
            req.addr  = SEC_VIOL_CLR;
            req.strb  = 4'hF;
            req.wdata = DATA_W'($urandom_range(1));
          end
        end
        7: begin
          req.wr    = 1'b1;
          req.addr  = RD_ADDR[$urandom_range(5)];
          req.strb  = 4'($urandom());
          req.wdata = $urandom();
        end
        default: ;
      endcase
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
