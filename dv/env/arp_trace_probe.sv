// Probe on the trace buffer's ports (bound into arp_trace): at every rising aon_clk edge the
// values of the cycle that edge ends, recorded into arp_trace_probe_pkg's queue when the cycle
// carries anything the specification's rules read (see the package). The unit's inputs are the
// model's inputs; its read data and event output are recorded only for comparison. Drives
// nothing in the design.
module arp_trace_probe
  import arp_pkg::*;
#(
    parameter int unsigned NPD = 3,
    parameter int unsigned NK  = 1,
    parameter int unsigned NP  = 2,
    parameter int unsigned NS  = 2
) (
    input logic                          aon_clk,
    input logic                          rst_n,
    input arp_sub_req_t                  sub_req,
    input arp_sub_rsp_t                  sub_rsp,
    input logic          [   31:0]       ts_lo,
    input arp_pd_sts_t   [NPD-1:0]       pd_sts,
    input arp_pd_evt_t   [NPD-1:0]       pd_evt,
    input arp_dvfs_sts_t [ NK-1:0]       dvfs_sts,
    input arp_dvfs_evt_t [ NK-1:0]       dvfs_evt,
    input arp_pll_sts_t  [ NP-1:0]       pll_sts,
    input arp_pll_evt_t  [ NP-1:0]       pll_evt,
    input arp_ts_sts_t   [ NS-1:0]       ts_sts,
    input arp_ts_evt_t   [ NS-1:0]       ts_evt,
    input arp_emg_sts_t                  emg_sts,
    input arp_emg_evt_t                  emg_evt,
    input arp_sys_sts_t                  sys_sts,
    input arp_sys_evt_t                  sys_evt,
    input logic                          viol,
    input logic          [   15:0]       viol_addr,
    input logic                          viol_write,
    input logic          [   NP:0]       clkmon_evt,
    input logic          [   NP:0][21:0] clkmon_info,
    input logic          [ NK-1:0]       droop_evt,
    input logic          [ NK-1:0][21:0] droop_info
);
  logic            [NPD-1:0][1:0] cur_q;
  logic            [NPD-1:0][1:0] tgt_q;
  logic            [NPD-1:0]      busy_q;
  logic                           sleep_q;
  logic                           rd_q;
  logic                           rst_q;
  longint unsigned                t;

  initial begin
    if (NPD > arp_trace_probe_pkg::MAXPD || NK > arp_trace_probe_pkg::MAXK ||
        NP > arp_trace_probe_pkg::MAXP || NS > arp_trace_probe_pkg::MAXS)
      $fatal(1, "arp_trace_probe: sizes above the probe's");
    arp_trace_probe_pkg::present = 1'b1;
    cur_q                        = '0;
    tgt_q                        = '0;
    busy_q                       = '0;
    sleep_q                      = 1'b0;
    rd_q                         = 1'b0;
    rst_q                        = 1'b0;
    t                            = 0;
  end

  always @(posedge aon_clk) begin
    arp_trace_probe_pkg::smp_t s;
    bit                        keep;
    s       = '0;
    s.t     = t;
    s.rst_n = rst_n;
    s.wr    = sub_req.wr;
    s.rd    = sub_req.rd;
    s.addr  = sub_req.addr;
    s.strb  = sub_req.strb;
    s.wdata = sub_req.wdata;
    s.rdata = sub_rsp.rdata;
    s.evt   = sub_rsp.evt[7:0];
    s.ts    = ts_lo;
    keep    = (rst_n !== 1'b1) || (rst_q !== 1'b1) || s.wr || s.rd || rd_q || (s.evt != 0);
    for (int d = 0; d < NPD; d++) begin
      s.cur[d]         = pd_sts[d].cur_mode;
      s.cur_p[d]       = cur_q[d];
      s.tgt_p[d]       = tgt_q[d];
      s.busy[d]        = pd_sts[d].busy;
      s.busy_p[d]      = busy_q[d];
      s.fault[d]       = pd_sts[d].fault;
      s.cause[d]       = pd_sts[d].cause;
      s.abort_stage[d] = 3'(pd_sts[d].abort_stage);
      s.fault_code[d]  = 3'(pd_sts[d].fault_code);
      s.pd_evt[d]      = pd_evt[d];
      if (s.busy[d] != busy_q[d]) keep = 1'b1;
      if (pd_evt[d].done || pd_evt[d].denied || pd_evt[d].fault || pd_evt[d].aborted ||
          pd_evt[d].fclr_done || pd_evt[d].fclr_fail)
        keep = 1'b1;
    end
    for (int k = 0; k < NK; k++) begin
      s.dvfs_pay[k] = {
        dvfs_sts[k].capped,
        dvfs_sts[k].emergency,
        1'b0,
        dvfs_sts[k].tgt_opp,
        dvfs_sts[k].volt_opp,
        dvfs_sts[k].freq_opp
      };
      s.dvfs_evt[k] = {dvfs_evt[k].fault, dvfs_evt[k].done};
      if (s.dvfs_evt[k] != 0 || droop_evt[k]) keep = 1'b1;
      s.droop_evt[k]  = droop_evt[k];
      s.droop_info[k] = droop_info[k];
    end
    for (int p = 0; p < NP; p++) begin
      s.pll_cfg[p]      = pll_sts[p].cfg;
      s.pll_loss_cnt[p] = pll_sts[p].loss_cnt;
      s.pll_state[p]    = 3'(pll_sts[p].state);
      s.pll_evt[p]      = {pll_evt[p].lock_err, pll_evt[p].loss, pll_evt[p].locked};
      if (s.pll_evt[p] != 0) keep = 1'b1;
    end
    for (int m = 0; m <= NP; m++) begin
      s.clkmon_evt[m]  = clkmon_evt[m];
      s.clkmon_info[m] = clkmon_info[m];
      if (clkmon_evt[m]) keep = 1'b1;
    end
    for (int x = 0; x < NS; x++) begin
      s.ts_evt[x]    = ts_evt[x];
      s.ts_level[x]  = ts_sts[x].level;
      s.ts_avg[x]    = ts_sts[x].avg;
      s.ts_failed[x] = ts_sts[x].failed;
      if (s.ts_evt[x] != 0) keep = 1'b1;
    end
    s.emg_evt        = emg_evt;
    s.emg_step       = emg_sts.step;
    s.emg_by_timeout = emg_sts.by_timeout;
    s.emg_by_trig    = emg_sts.by_trig;
    s.sys_evt        = sys_evt;
    s.sys_cur        = sys_sts.cur_row;
    s.sys_tgt        = sys_sts.tgt_row;
    s.sys_sleep      = sys_sts.sleep;
    s.sys_sleep_p    = sleep_q;
    s.sys_cause      = sys_sts.cause;
    s.viol           = viol;
    s.viol_addr      = viol_addr;
    s.viol_write     = viol_write;
    if (s.emg_evt != 0 || s.sys_evt != 0 || s.sys_sleep != sleep_q || viol) keep = 1'b1;
    if (keep) begin
      arp_trace_probe_pkg::q.push_back(s);
      arp_trace_probe_pkg::n_pushed++;
    end
    for (int d = 0; d < NPD; d++) begin
      cur_q[d]  = pd_sts[d].cur_mode;
      tgt_q[d]  = pd_sts[d].tgt_mode;
      busy_q[d] = pd_sts[d].busy;
    end
    sleep_q                       = sys_sts.sleep;
    rd_q                          = s.rd;
    rst_q                         = rst_n;
    t                             = (rst_n === 1'b1) ? t + 1 : 0;
    arp_trace_probe_pkg::t_now    = t;
    arp_trace_probe_pkg::in_reset = (rst_n !== 1'b1);
  end
endmodule

bind arp_trace arp_trace_probe #(
    .NPD(NUM_PD),
    .NK (NUM_DVFS),
    .NP (NUM_PLL),
    .NS (NUM_SENSOR)
) u_trace_probe (
    .aon_clk    (aon_clk_i),
    .rst_n      (aon_rst_ni),
    .sub_req    (sub_req_i),
    .sub_rsp    (sub_rsp_o),
    .ts_lo      (ts_lo_i),
    .pd_sts     (pd_sts_i),
    .pd_evt     (pd_evt_i),
    .dvfs_sts   (dvfs_sts_i),
    .dvfs_evt   (dvfs_evt_i),
    .pll_sts    (pll_sts_i),
    .pll_evt    (pll_evt_i),
    .ts_sts     (ts_sts_i),
    .ts_evt     (ts_evt_i),
    .emg_sts    (emg_sts_i),
    .emg_evt    (emg_evt_i),
    .sys_sts    (sys_sts_i),
    .sys_evt    (sys_evt_i),
    .viol       (viol_i),
    .viol_addr  (viol_addr_i),
    .viol_write (viol_write_i),
    .clkmon_evt (clkmon_evt_i),
    .clkmon_info(clkmon_info_i),
    .droop_evt  (droop_evt_i),
    .droop_info (droop_info_i)
);
