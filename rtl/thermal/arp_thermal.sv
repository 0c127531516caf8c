// Thermal manager (aon_clk, power-on reset only).
// Function : per sensor a sampler (handshake, period, timeout) and a filter (2^k average, warm,
//            hot and critical flags with their bands, events); per DVFS domain k a cap from the
//            worst level over the enabled sensors s mapped to k (cap_map_i[s][k]): hot or above,
//            or a failed sensor, gives the hot cap, warm the warm cap, else NUM_OPP - 1, each
//            limited to NUM_OPP - 1; the emergency sequencer, started by a critical flag rising
//            on an enabled sensor or by emg_trig_i. Sticky record of the sensors that reached
//            critical. Status and events go to the register file.
// Latency  : caps registered: a level or configuration change in cycle c gives the cap in c+1.
//            Sampling, averaging and emergency: see arp_ts_sampler, arp_ts_filter, arp_emg_seq.
// Handshake: ts_req_o / ts_ack_i four-phase per sensor; emerg_o / emg_done_i and the OFF
//            requests / pd_off_i are levels; every event output is a one-cycle pulse.
module arp_thermal
  import arp_pkg::*;
#(
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned NUM_DVFS   = 1,
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_OPP    = 4
) (
    // Clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also sampled by assertions
    // Configuration from the register file
    input logic [NUM_SENSOR-1:0] ts_en_i,  // TH_CTRL sensor enable
    input logic [AVG_K_W-1:0] avg_k_i,  // TH_CTRL averaging k
    input arp_ts_timing_t ts_timing_i,  // TH_PERIOD
    input arp_ts_thr_t [NUM_SENSOR-1:0] ts_thr_i,  // TS_THR, TS_CRIT, TS_HYST
    input logic [NUM_SENSOR-1:0][NUM_DVFS-1:0] cap_map_i,  // TH_MAP
    input arp_th_cap_t [NUM_DVFS-1:0] cap_cfg_i,  // TH_CAP
    input logic [NUM_PD-1:0] emg_mask_i,  // TH_EMG_MASK
    input arp_emg_timing_t emg_timing_i,  // TH_EMG_TIMING
    input logic emg_trig_i,  // TH_TRIG key (one cycle)
    // Status and one-cycle events to the register file
    output arp_ts_sts_t [NUM_SENSOR-1:0] ts_sts_o,
    output arp_ts_evt_t [NUM_SENSOR-1:0] ts_evt_o,
    output logic [NUM_SENSOR-1:0] crit_seen_o,  // reached critical (sticky)
    output arp_emg_sts_t emg_sts_o,
    output arp_emg_evt_t emg_evt_o,
    // DVFS controllers
    output logic [NUM_DVFS-1:0][OPP_W-1:0] cap_o,  // highest OPP allowed
    output logic emerg_o,
    input logic [NUM_DVFS-1:0] emg_done_i,
    // Policy units
    output arp_emg_pd_t emg_pd_o,
    input logic [NUM_PD-1:0] pd_off_i,  // domain settled OFF
    // Reset controller
    output logic trip_o,  // equal to thermtrip_o
    // Sensor pins and thermal trip pin
    output logic [NUM_SENSOR-1:0] ts_req_o,
    input logic [NUM_SENSOR-1:0] ts_ack_i,  // asynchronous
    input logic [NUM_SENSOR-1:0][TEMP_W-1:0] ts_data_i,  // stable while ack high
    output logic thermtrip_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_SENSOR < 1 || NUM_SENSOR > MAX_SENSOR) begin : g_chk_sensor
    $error("arp_thermal: NUM_SENSOR out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_dvfs
    $error("arp_thermal: NUM_DVFS out of range");
  end
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_pd
    $error("arp_thermal: NUM_PD out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_opp
    $error("arp_thermal: NUM_OPP out of range");
  end

  localparam logic [OPP_W-1:0] OPP_TOP = OPP_W'(NUM_OPP - 1);  // no cap

  logic        [NUM_SENSOR-1:0] crit_flag;  // critical flag per sensor
  logic        [NUM_SENSOR-1:0] crit_rise;  // critical flag rose (event)
  arp_tlevel_e [NUM_SENSOR-1:0] cap_level;  // level as the caps see it (failed counts as hot)

  // ----------------------------------------------------------------------------------------------
  // Per sensor: sampler and filter
  // ----------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SENSOR; s++) begin : g_sensor
    logic                     sample_vld;
    logic        [TEMP_W-1:0] sample;
    logic                     failed;
    logic                     fail_evt;
    logic        [TEMP_W-1:0] avg;
    arp_tlevel_e              level;
    logic                     valid;

    arp_ts_sampler u_sampler (
        .aon_clk_i   (aon_clk_i),
        .aon_rst_ni  (aon_rst_ni),
        .en_i        (ts_en_i[s]),
        .timing_i    (ts_timing_i),
        .sample_vld_o(sample_vld),
        .sample_o    (sample),
        .failed_o    (failed),
        .fail_evt_o  (fail_evt),
        .ts_req_o    (ts_req_o[s]),
        .ts_ack_i    (ts_ack_i[s]),
        .ts_data_i   (ts_data_i[s])
    );

    arp_ts_filter u_filter (
        .aon_clk_i   (aon_clk_i),
        .aon_rst_ni  (aon_rst_ni),
        .en_i        (ts_en_i[s]),
        .avg_k_i     (avg_k_i),
        .thr_i       (ts_thr_i[s]),
        .sample_vld_i(sample_vld),
        .sample_i    (sample),
        .avg_o       (avg),
        .level_o     (level),
        .valid_o     (valid),
        .crit_o      (crit_flag[s]),
        .warm_enter_o(ts_evt_o[s].warm_enter),
        .warm_leave_o(ts_evt_o[s].warm_leave),
        .hot_enter_o (ts_evt_o[s].hot_enter),
        .hot_leave_o (ts_evt_o[s].hot_leave),
        .crit_evt_o  (crit_rise[s])
    );

    assign ts_evt_o[s].crit   = crit_rise[s];
    assign ts_evt_o[s].failed = fail_evt;
    assign ts_sts_o[s].valid  = valid;
    assign ts_sts_o[s].failed = failed;
    assign ts_sts_o[s].level  = level;
    assign ts_sts_o[s].avg    = avg;

    // A failed sensor counts as hot for the caps, never as cooler (and never as critical: the
    // caps treat critical as hot anyway).
    assign cap_level[s]       = (failed && level < TLVL_HOT) ? TLVL_HOT : level;
  end

  // ----------------------------------------------------------------------------------------------
  // Caps: worst mapped enabled sensor per DVFS domain (8 x 4 two-bit levels, one cycle)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][OPP_W-1:0] cap_d;
  logic [NUM_DVFS-1:0][OPP_W-1:0] cap_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_cap
    logic any_hot;  // a mapped enabled sensor at hot or above, or failed
    logic any_warm;  // a mapped enabled sensor at warm or above

    always_comb begin
      any_hot  = 1'b0;
      any_warm = 1'b0;
      for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
        if (ts_en_i[s] && cap_map_i[s][k]) begin
          any_hot  = any_hot || (cap_level[s] >= TLVL_HOT);
          any_warm = any_warm || (cap_level[s] >= TLVL_WARM);
        end
      end
    end

    // Cap fields limited to NUM_OPP - 1 (the field holds 0 to 15 in every configuration)
    logic [OPP_W-1:0] hot_cap;
    logic [OPP_W-1:0] warm_cap;
    if (NUM_OPP < MAX_OPP) begin : g_clamp
      assign hot_cap  = (cap_cfg_i[k].hot > OPP_TOP) ? OPP_TOP : cap_cfg_i[k].hot;
      assign warm_cap = (cap_cfg_i[k].warm > OPP_TOP) ? OPP_TOP : cap_cfg_i[k].warm;
    end else begin : g_full
      assign hot_cap  = cap_cfg_i[k].hot;
      assign warm_cap = cap_cfg_i[k].warm;
    end

    always_comb begin
      if (any_hot) begin
        cap_d[k] = hot_cap;
      end else if (any_warm) begin
        cap_d[k] = warm_cap;
      end else begin
        cap_d[k] = OPP_TOP;
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cap_q <= {NUM_DVFS{OPP_TOP}};
    end else begin
      cap_q <= cap_d;
    end
  end

  assign cap_o = cap_q;

  // ----------------------------------------------------------------------------------------------
  // Sensors that reached critical (TH_STATUS, reset by power-on only)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SENSOR-1:0] crit_seen_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      crit_seen_q <= '0;
    end else begin
      crit_seen_q <= crit_seen_q | crit_rise;
    end
  end

  assign crit_seen_o = crit_seen_q;

  // ----------------------------------------------------------------------------------------------
  // Emergency sequence
  // ----------------------------------------------------------------------------------------------
  arp_emg_seq #(
      .NUM_DVFS(NUM_DVFS),
      .NUM_PD  (NUM_PD)
  ) u_emg (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .mask_i     (emg_mask_i),
      .timing_i   (emg_timing_i),
      .crit_i     (|crit_rise),
      .trig_i     (emg_trig_i),
      .emerg_o    (emerg_o),
      .emg_done_i (emg_done_i),
      .emg_pd_o   (emg_pd_o),
      .pd_off_i   (pd_off_i),
      .trip_o     (trip_o),
      .thermtrip_o(thermtrip_o),
      .sts_o      (emg_sts_o),
      .evt_o      (emg_evt_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  if (NUM_OPP < MAX_OPP) begin : g_cap_chk
    for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dom
      `ARP_ASSERT_EXPR(a_cap_in_range, cap_o[k] <= OPP_TOP, aon_clk_i, aon_rst_ni)
    end
  end
  // A critical event (and so an emergency start) only with the sensor's flag high.
  `ARP_ASSERT_EXPR(a_crit_rise_flag, (crit_rise & ~crit_flag) == '0, aon_clk_i, aon_rst_ni)
  // Critical flags exist only on enabled sensors (they clear in the cycle after a disable).
  `ARP_ASSERT(a_crit_enabled, (crit_flag & ~$past(ts_en_i)) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_thermtrip_stays, $past(thermtrip_o) |-> thermtrip_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_trip_pin_equal, trip_o == thermtrip_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_cap_known, cap_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_req_known, ts_req_o, aon_clk_i, aon_rst_ni)

endmodule
