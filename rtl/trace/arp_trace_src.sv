// Trace buffer record sources: the record each source produces in this cycle.
// Function : forms, for every source in the arbiter's order, the record of an event at its inputs
//            in this cycle: the timestamp's low word, the type, the instance and the type's
//            payload (the trace section gives each). Follows the units with flops of its own from
//            reset, whatever the trace's enables: per power domain the previous cycle's busy,
//            settled mode and effective target, the open transition and its target; per PLL the
//            relock flag (set by a loss, cleared by a lock or an ERROR); the previous sleep
//            acknowledge.
// Latency  : prod_o and rec_o are combinational from the inputs and those flops (the record of
//            an event in cycle t is formed in cycle t).
// Handshake: none: every event input is a one-cycle pulse or a level seen in its cycle; nothing
//            is ever held up.
module arp_trace_src
  import arp_pkg::*;
  import arp_trace_pkg::*;
#(
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_DVFS   = 1,
    parameter int unsigned NUM_PLL    = 2,
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned N_SRC      = tr_num_src(NUM_PD, NUM_DVFS, NUM_PLL, NUM_SENSOR)
) (
    // Always-on clock and reset
    input  logic                                         aon_clk_i,
    input  logic                                         aon_rst_ni,
    // Wake-up timer: timestamp bits 31:0
    input  logic          [   TR_TS_W-1:0]               ts_lo_i,
    // Policy units
    input  arp_pd_sts_t   [    NUM_PD-1:0]               pd_sts_i,
    input  arp_pd_evt_t   [    NUM_PD-1:0]               pd_evt_i,
    // DVFS controllers
    input  arp_dvfs_sts_t [  NUM_DVFS-1:0]               dvfs_sts_i,
    input  arp_dvfs_evt_t [  NUM_DVFS-1:0]               dvfs_evt_i,
    // PLL manager
    input  arp_pll_sts_t  [   NUM_PLL-1:0]               pll_sts_i,
    input  arp_pll_evt_t  [   NUM_PLL-1:0]               pll_evt_i,
    // Thermal manager: sensors and the emergency sequence
    input  arp_ts_sts_t   [NUM_SENSOR-1:0]               ts_sts_i,
    input  arp_ts_evt_t   [NUM_SENSOR-1:0]               ts_evt_i,
    input  arp_emg_sts_t                                 emg_sts_i,
    input  arp_emg_evt_t                                 emg_evt_i,
    // System power-state controller
    input  arp_sys_sts_t                                 sys_sts_i,
    input  arp_sys_evt_t                                 sys_evt_i,
    // Register block: a security violation executes (pulse), its address and direction
    input  logic                                         viol_i,
    input  logic          [APB_ADDR_W-1:0]               viol_addr_i,
    input  logic                                         viol_write_i,
    // Clock monitors (PLL monitors, then the reference clock's) and droop throttles: pulse and
    // payload
    input  logic          [     NUM_PLL:0]               clkmon_evt_i,
    input  logic          [     NUM_PLL:0][TR_PAY_W-1:0] clkmon_info_i,
    input  logic          [  NUM_DVFS-1:0]               droop_evt_i,
    input  logic          [  NUM_DVFS-1:0][TR_PAY_W-1:0] droop_info_i,
    // Records produced in this cycle, per source
    output logic          [     N_SRC-1:0]               prod_o,
    output arp_tr_rec_t   [     N_SRC-1:0]               rec_o
);

  `include "arp_assert.svh"

  localparam int unsigned B_PLL = tr_base_pll(NUM_PD, NUM_DVFS);
  localparam int unsigned B_TS = tr_base_ts(NUM_PD, NUM_DVFS, NUM_PLL);
  localparam int unsigned B_X = tr_base_x(NUM_PD, NUM_DVFS, NUM_PLL, NUM_SENSOR);
  localparam int unsigned B_DROOP = B_X + TR_X_CLKMON + NUM_PLL + 1;

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_trace_src: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_trace_src: NUM_DVFS out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_trace_src: NUM_PLL out of range");
  end
  if (NUM_SENSOR < 1 || NUM_SENSOR > MAX_SENSOR) begin : g_chk_num_sensor
    $error("arp_trace_src: NUM_SENSOR out of range");
  end
  if (N_SRC != tr_num_src(NUM_PD, NUM_DVFS, NUM_PLL, NUM_SENSOR)) begin : g_chk_n_src
    $error("arp_trace_src: N_SRC does not match the configuration");
  end

  // Record of source s: timestamp of this cycle, type, instance, payload
  function automatic arp_tr_rec_t f_rec(logic [TR_TS_W-1:0] ts, arp_tr_type_e t,
                                        logic [TR_INST_W-1:0] inst, logic [TR_PAY_W-1:0] pay);
    arp_tr_rec_t r;
    r.ts    = ts;
    r.rtype = t;
    r.inst  = inst;
    r.pay   = pay;
    return r;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Power domains: type 0 at the end of a transition or of a fault clear
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    logic               busy_q;  // PD_STATUS busy of the previous cycle
    arp_mode_e          cur_q;  // settled mode of the previous cycle
    arp_mode_e          tgtp_q;  // effective target of the previous cycle
    logic               open_q;  // a transition is open (started, not yet ended)
    logic               open_d;
    arp_mode_e          to_q;  // the open transition's target
    logic               start;  // first busy cycle of a transition (not the fault clear's entry)
    logic               end_ev;  // an open transition ends
    logic               clr_ev;  // a fault clear ends
    arp_result_e        res;
    logic        [21:0] pay;
    arp_pd_evt_t        ev;
    arp_pd_sts_t        st;

    assign ev     = pd_evt_i[d];
    assign st     = pd_sts_i[d];
    assign start  = st.busy && !st.fault && !busy_q;
    assign end_ev = open_q && (ev.done || ev.denied || ev.fault || ev.aborted);
    assign clr_ev = !open_q && (ev.fclr_done || ev.fclr_fail || ev.denied);

    always_comb begin : p_res
      if (end_ev) begin
        if (ev.fault) res = RES_FAULT;
        else if (ev.aborted) res = RES_ABORTED;
        else if (ev.denied) res = RES_DENIED;
        else res = RES_DONE;
      end else begin
        if (ev.fclr_fail) res = RES_FAULT;
        else if (ev.denied) res = RES_DENIED;
        else res = RES_DONE;
      end
    end

    always_comb begin : p_pay
      pay        = '0;
      pay[1:0]   = cur_q;
      pay[3:2]   = end_ev ? to_q : MODE_OFF;
      pay[6:4]   = res;
      pay[9:7]   = end_ev ? st.cause : CAUSE_SW;
      pay[10]    = !end_ev;
      pay[13:11] = (res == RES_ABORTED) ? st.abort_stage : ABORT_NONE;
      pay[16:14] = (res == RES_FAULT) ? st.fault_code : FLT_NONE;
    end

    assign open_d = start || (open_q && !end_ev);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        busy_q <= 1'b0;
        cur_q  <= MODE_OFF;
        tgtp_q <= MODE_OFF;
        open_q <= 1'b0;
        to_q   <= MODE_OFF;
      end else begin
        busy_q <= st.busy;
        cur_q  <= st.cur_mode;
        tgtp_q <= st.tgt_mode;
        open_q <= open_d;
        if (start) to_q <= tgtp_q;
      end
    end

    // The wake pulse and the status fields no record of a domain takes
    logic unused_pd;
    assign unused_pd = ^{ev.wake, st.tgt_mode, st.q_level, st.clk_idle, st.fault_step, st.raise,
                         st.parents_ready, st.last_result};

    assign prod_o[d] = end_ev || clr_ev;
    assign rec_o[d] = f_rec(ts_lo_i, TR_T_PD, TR_INST_W'(d), pay);

    // A start and an end never fall in one cycle (the end's event follows the completion, and a
    // new start needs both acknowledges low again)
    `ARP_ASSERT_EXPR(a_start_end, !(start && end_ev), aon_clk_i, aon_rst_ni)
    // A start only when no transition is open
    `ARP_ASSERT_EXPR(a_start_closed, !(start && open_q), aon_clk_i, aon_rst_ni)
    `ARP_COVER(c_pd_end, end_ev, aon_clk_i, aon_rst_ni)
    `ARP_COVER(c_pd_clr, clr_ev, aon_clk_i, aon_rst_ni)
  end

  // ----------------------------------------------------------------------------------------------
  // DVFS domains: type 1
  // ----------------------------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dvfs
    logic [21:0] pay;

    always_comb begin : p_pay
      pay       = '0;
      pay[3:0]  = dvfs_sts_i[k].freq_opp;
      pay[7:4]  = dvfs_sts_i[k].volt_opp;
      pay[11:8] = dvfs_sts_i[k].tgt_opp;
      pay[12]   = dvfs_evt_i[k].fault;
      pay[13]   = dvfs_sts_i[k].emergency;
      pay[14]   = dvfs_sts_i[k].capped;
    end

    assign prod_o[NUM_PD+k] = dvfs_evt_i[k].done || dvfs_evt_i[k].fault;
    assign rec_o[NUM_PD+k]  = f_rec(ts_lo_i, TR_T_DVFS, TR_INST_W'(k), pay);
  end

  // ----------------------------------------------------------------------------------------------
  // PLLs: types 2 (lock), 3 (loss) and 4 (relock)
  // ----------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PLL; p++) begin : g_pll
    logic                relock_q;  // a loss since the last lock or ERROR
    logic                lock_ev;
    arp_tr_type_e        t;
    logic         [21:0] pay;

    assign lock_ev = pll_evt_i[p].locked || pll_evt_i[p].lock_err;

    always_comb begin : p_type
      if (pll_evt_i[p].loss) t = TR_T_PLL_LOSS;
      else if (relock_q) t = TR_T_PLL_RELOCK;
      else t = TR_T_PLL_LOCK;
    end

    always_comb begin : p_pay
      pay        = '0;
      pay[7:0]   = pll_sts_i[p].cfg;
      pay[8]     = pll_evt_i[p].locked;
      pay[9]     = pll_evt_i[p].lock_err;
      pay[10]    = pll_evt_i[p].loss;
      pay[18:11] = pll_sts_i[p].loss_cnt;
      pay[21:19] = pll_sts_i[p].state;
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        relock_q <= 1'b0;
      end else if (pll_evt_i[p].loss) begin
        relock_q <= 1'b1;
      end else if (lock_ev) begin
        relock_q <= 1'b0;
      end
    end

    assign prod_o[B_PLL+p] = lock_ev || pll_evt_i[p].loss;
    assign rec_o[B_PLL+p]  = f_rec(ts_lo_i, t, TR_INST_W'(p), pay);

    `ARP_COVER(c_pll_relock, lock_ev && relock_q && !pll_evt_i[p].loss, aon_clk_i, aon_rst_ni)
  end

  // ----------------------------------------------------------------------------------------------
  // Thermal sensors: type 5
  // ----------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SENSOR; s++) begin : g_ts
    logic [21:0] pay;

    always_comb begin : p_pay
      pay       = '0;
      pay[5:0]  = ts_evt_i[s];
      pay[7:6]  = ts_sts_i[s].level;
      pay[17:8] = ts_sts_i[s].avg;
      pay[18]   = ts_sts_i[s].failed;
    end

    assign prod_o[B_TS+s] = |ts_evt_i[s];
    assign rec_o[B_TS+s]  = f_rec(ts_lo_i, TR_T_THERM, TR_INST_W'(s), pay);
  end

  // ----------------------------------------------------------------------------------------------
  // Single sources: emergency, system move, sleep entry, wake, security violation
  // ----------------------------------------------------------------------------------------------
  logic        sleep_q;  // the sleep acknowledge of the previous cycle
  logic [21:0] pay_emg;
  logic [21:0] pay_move;
  logic [21:0] pay_sleep;
  logic [21:0] pay_wake;
  logic [21:0] pay_sec;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sleep_q <= 1'b0;
    end else begin
      sleep_q <= sys_sts_i.sleep;
    end
  end

  always_comb begin : p_pay_x
    pay_emg        = '0;
    pay_emg[3:0]   = emg_evt_i;
    pay_emg[7:4]   = emg_sts_i;
    pay_move       = '0;
    pay_move[2:0]  = sys_sts_i.cur_row;
    pay_move[5:3]  = sys_sts_i.tgt_row;
    pay_move[6]    = sys_evt_i.move_done;
    pay_move[7]    = sys_evt_i.partial;
    pay_move[8]    = sys_evt_i.cmd_err;
    pay_sleep      = '0;
    pay_sleep[2:0] = sys_sts_i.cur_row;
    pay_sleep[5:3] = sys_sts_i.tgt_row;
    pay_wake       = '0;
    pay_wake[4:0]  = sys_sts_i.cause;
    pay_wake[7:5]  = sys_sts_i.cur_row;
    pay_wake[8]    = sys_evt_i.partial;
    pay_sec        = '0;
    pay_sec[13:0]  = viol_addr_i[APB_ADDR_W-1:2];
    pay_sec[14]    = viol_write_i;
  end

  assign prod_o[B_X+TR_X_EMG]   = |emg_evt_i;
  assign rec_o[B_X+TR_X_EMG]    = f_rec(ts_lo_i, TR_T_EMG, TR_INST_W'(0), pay_emg);
  assign prod_o[B_X+TR_X_MOVE]  = sys_evt_i.move_done || sys_evt_i.partial || sys_evt_i.cmd_err;
  assign rec_o[B_X+TR_X_MOVE]   = f_rec(ts_lo_i, TR_T_SYS_MOVE, TR_INST_W'(0), pay_move);
  assign prod_o[B_X+TR_X_SLEEP] = sys_sts_i.sleep && !sleep_q;
  assign rec_o[B_X+TR_X_SLEEP]  = f_rec(ts_lo_i, TR_T_SLEEP, TR_INST_W'(0), pay_sleep);
  assign prod_o[B_X+TR_X_WAKE]  = sys_evt_i.wake_done;
  assign rec_o[B_X+TR_X_WAKE]   = f_rec(ts_lo_i, TR_T_WAKE, TR_INST_W'(0), pay_wake);
  assign prod_o[B_X+TR_X_SEC]   = viol_i;
  assign rec_o[B_X+TR_X_SEC]    = f_rec(ts_lo_i, TR_T_SEC, TR_INST_W'(0), pay_sec);

  // ----------------------------------------------------------------------------------------------
  // Clock monitors (m = NUM_PLL: the reference clock's) and droop throttles: types 11 and 12
  // ----------------------------------------------------------------------------------------------
  for (genvar m = 0; m <= NUM_PLL; m++) begin : g_clkmon
    assign prod_o[B_X+TR_X_CLKMON+m] = clkmon_evt_i[m];
    assign rec_o[B_X+TR_X_CLKMON+m]  = f_rec(ts_lo_i, TR_T_CLKMON, TR_INST_W'(m), clkmon_info_i[m]);
  end

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_droop
    assign prod_o[B_DROOP+k] = droop_evt_i[k];
    assign rec_o[B_DROOP+k]  = f_rec(ts_lo_i, TR_T_DROOP, TR_INST_W'(k), droop_info_i[k]);
  end

  // ----------------------------------------------------------------------------------------------
  // Status fields no record takes
  // ----------------------------------------------------------------------------------------------
  logic unused_sts;
  assign unused_sts = ^{pd_sts_i, dvfs_sts_i, pll_sts_i, ts_sts_i, sys_sts_i, viol_addr_i[1:0]};

  `ARP_ASSERT_KNOWN(a_known_prod, prod_o, aon_clk_i, aon_rst_ni)

endmodule
