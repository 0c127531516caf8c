// What the controller samples at one rising edge of aon_clk (inputs only).
class sys_snap;
  arp_sys_cfg_t                    cfg;
  arp_sys_row_t [ MAX_SYS_ROW-1:0] row;
  arp_sys_cmd_t                    cmd;
  logic                            sleep_req;
  logic         [    MAX_WAKE-1:0] wake;
  logic         [MAX_WKUP_CMP-1:0] wkup;
  logic                            irq_s;
  logic                            irq_ns;
  arp_pd_sts_t  [      MAX_PD-1:0] pd_sts;
  logic         [      MAX_PD-1:0] drop;
  logic         [      MAX_PD-1:0] emerg;
  logic                            frozen;
endclass
