// Thermal manager register file (thermal range of the register block, aon_clk).
// Function : RW registers (byte enables honoured, unimplemented bits read zero), TH_EVT0/TH_EVT1
//            W1C with set-over-clear, TH_TRIG command (one-cycle emg_trig_o on the key; the
//            register port has already refused any other value), TH_STATUS and TS_STATUS read
//            from the unit, and the range's interrupt events: evt[0] warm, evt[1] hot, evt[2]
//            critical or emergency step, evt[3] sensor failed.
// Latency  : a write in cycle c takes effect at the end of c (configuration outputs from c+1,
//            emg_trig_o in c+1); read strobe in cycle c: rdata valid from c+1, held until the next
//            read; a unit event in cycle c sets its TH_EVT bit and pulses sub_rsp_o.evt in c+1.
// Handshake: sub_req_i wr / rd one-cycle strobes; the access class of every offset is checked
//            before (no write reaches a read-only or unmapped offset).
module arp_therm_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned NUM_DVFS   = 1,
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_OPP    = 4
) (
    // Clock and reset
    input  logic                                           aon_clk_i,
    input  logic                                           aon_rst_ni,    // also for assertions
    // Register block access
    input  arp_sub_req_t                                   sub_req_i,
    output arp_sub_rsp_t                                   sub_rsp_o,
    // Configuration to the thermal manager
    output logic            [NUM_SENSOR-1:0]               ts_en_o,
    output logic            [   AVG_K_W-1:0]               avg_k_o,
    output arp_ts_timing_t                                 ts_timing_o,
    output arp_ts_thr_t     [NUM_SENSOR-1:0]               ts_thr_o,
    output logic            [NUM_SENSOR-1:0][NUM_DVFS-1:0] cap_map_o,
    output arp_th_cap_t     [  NUM_DVFS-1:0]               cap_cfg_o,
    output logic            [    NUM_PD-1:0]               emg_mask_o,
    output arp_emg_timing_t                                emg_timing_o,
    output logic                                           emg_trig_o,    // one cycle
    // Status and one-cycle events from the thermal manager
    input  arp_ts_sts_t     [NUM_SENSOR-1:0]               ts_sts_i,
    input  arp_ts_evt_t     [NUM_SENSOR-1:0]               ts_evt_i,
    input  logic            [NUM_SENSOR-1:0]               crit_seen_i,
    input  arp_emg_sts_t                                   emg_sts_i,
    input  arp_emg_evt_t                                   emg_evt_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_SENSOR < 1 || NUM_SENSOR > MAX_SENSOR) begin : g_chk_sensor
    $error("arp_therm_regs: NUM_SENSOR out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_dvfs
    $error("arp_therm_regs: NUM_DVFS out of range");
  end
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_pd
    $error("arp_therm_regs: NUM_PD out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_opp
    $error("arp_therm_regs: NUM_OPP out of range");
  end

  localparam int unsigned TS_IDX_W = 3;  // sensor index field of a per-sensor offset
  localparam int unsigned EVT_WARM = 0;  // sub_rsp_o.evt bit: warm enter or leave
  localparam int unsigned EVT_HOT = 1;  // hot enter or leave
  localparam int unsigned EVT_CRIT = 2;  // critical, or an emergency step event
  localparam int unsigned EVT_FAIL = 3;  // sensor failed

  // Reset values of the fields (the specification's register table)
  localparam logic [AVG_K_W-1:0] AVG_K_RST = AVG_K_W'(2);  // TH_CTRL 0x200
  localparam arp_th_cap_t CAP_RST = '{hot: OPP_W'(NUM_OPP / 4), warm: OPP_W'(NUM_OPP / 2)};
  localparam arp_ts_thr_t THR_RST = '{
      crit_band: TS_HYST_RST[23:16],
      hot_band: TS_HYST_RST[15:8],
      warm_band: TS_HYST_RST[7:0],
      crit: TS_CRIT_RST[TEMP_W-1:0],
      hot: TS_THR_RST[16+:TEMP_W],
      warm: TS_THR_RST[TEMP_W-1:0]
  };

  // ----------------------------------------------------------------------------------------------
  // Decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  ts_sel;  // per-sensor offset
  logic [  TS_IDX_W-1:0] ts_idx;
  logic [           3:0] ts_reg;
  logic [    DATA_W-1:0] bmask;  // byte-enable mask of the write

  assign addr   = sub_req_i.addr;
  assign ts_sel = (addr[SUB_ADDR_W-1:7] == TS_S_BASE[SUB_ADDR_W-1:7]);
  assign ts_idx = addr[6:4];
  assign ts_reg = addr[3:0];
  assign bmask  = arp_strb_mask(sub_req_i.strb);


  logic wr_glb;  // write to a global offset
  assign wr_glb = sub_req_i.wr && !ts_sel;

  // ----------------------------------------------------------------------------------------------
  // Global RW registers (each kept as its fields; the image is the read value)
  // ----------------------------------------------------------------------------------------------
  logic            [NUM_SENSOR-1:0]               ts_en_q;
  logic            [   AVG_K_W-1:0]               avg_k_q;
  arp_ts_timing_t                                 ts_timing_q;
  logic            [    NUM_PD-1:0]               emg_mask_q;
  arp_emg_timing_t                                emg_timing_q;
  logic            [NUM_SENSOR-1:0][NUM_DVFS-1:0] cap_map_q;
  arp_th_cap_t     [  NUM_DVFS-1:0]               cap_cfg_q;

  logic            [    DATA_W-1:0]               ctrl_img;
  logic            [    DATA_W-1:0]               map_img;
  logic            [    DATA_W-1:0]               cap_img;
  logic            [    DATA_W-1:0]               ctrl_new;
  logic            [    DATA_W-1:0]               period_new;
  logic            [    DATA_W-1:0]               mask_new;
  logic            [    DATA_W-1:0]               timing_new;
  logic            [    DATA_W-1:0]               map_new;
  logic            [    DATA_W-1:0]               cap_new;

  always_comb begin
    ctrl_img                 = '0;
    ctrl_img[NUM_SENSOR-1:0] = ts_en_q;
    ctrl_img[8+:AVG_K_W]     = avg_k_q;
    map_img                  = '0;
    cap_img                  = '0;
    for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
      for (int unsigned k = 0; k < NUM_DVFS; k++) map_img[4*s+k] = cap_map_q[s][k];
    end
    for (int unsigned k = 0; k < NUM_DVFS; k++) cap_img[8*k+:8] = cap_cfg_q[k];
  end

  assign ctrl_new   = arp_wmerge(ctrl_img, sub_req_i.wdata, sub_req_i.strb);
  assign period_new = arp_wmerge(ts_timing_q, sub_req_i.wdata, sub_req_i.strb);
  assign mask_new   = arp_wmerge(DATA_W'(emg_mask_q), sub_req_i.wdata, sub_req_i.strb);
  assign timing_new = arp_wmerge(emg_timing_q, sub_req_i.wdata, sub_req_i.strb);
  assign map_new    = arp_wmerge(map_img, sub_req_i.wdata, sub_req_i.strb);
  assign cap_new    = arp_wmerge(cap_img, sub_req_i.wdata, sub_req_i.strb);

  // Merged images are 32 bits wide; only the implemented field bits are stored
  logic unused_merge;
  assign unused_merge = ^{ctrl_new, mask_new};

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ts_en_q <= '0;
      avg_k_q <= AVG_K_RST;
    end else if (wr_glb && addr == TH_CTRL) begin
      ts_en_q <= ctrl_new[NUM_SENSOR-1:0];
      avg_k_q <= ctrl_new[8+:AVG_K_W];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ts_timing_q <= TH_PERIOD_RST;
    end else if (wr_glb && addr == TH_PERIOD) begin
      ts_timing_q <= period_new;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      emg_mask_q <= '1;
    end else if (wr_glb && addr == TH_EMG_MASK) begin
      emg_mask_q <= mask_new[NUM_PD-1:0];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      emg_timing_q <= TH_EMG_TIMING_RST;
    end else if (wr_glb && addr == TH_EMG_TIMING) begin
      emg_timing_q <= timing_new;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cap_map_q <= '1;
    end else if (wr_glb && addr == TH_MAP) begin
      for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
        for (int unsigned k = 0; k < NUM_DVFS; k++) cap_map_q[s][k] <= map_new[4*s+k];
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cap_cfg_q <= {NUM_DVFS{CAP_RST}};
    end else if (wr_glb && addr == TH_CAP) begin
      for (int unsigned k = 0; k < NUM_DVFS; k++) cap_cfg_q[k] <= cap_new[8*k+:8];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // TH_TRIG: the register port checks the key in apb_clk; it is checked again here so that no
  // other value can start the sequence.
  // ----------------------------------------------------------------------------------------------
  logic trig_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      trig_q <= 1'b0;
    end else begin
      trig_q <= wr_glb && addr == TH_TRIG && sub_req_i.wdata == TH_TRIG_KEY;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Per-sensor RW registers: TS_THR, TS_CRIT, TS_HYST
  // ----------------------------------------------------------------------------------------------
  arp_ts_thr_t [NUM_SENSOR-1:0] thr_q;

  for (genvar s = 0; s < NUM_SENSOR; s++) begin : g_ts
    logic              wr_s;
    logic [DATA_W-1:0] thr_img;
    logic [DATA_W-1:0] crit_img;
    logic [DATA_W-1:0] hyst_img;
    logic [DATA_W-1:0] thr_new;
    logic [DATA_W-1:0] crit_new;
    logic [DATA_W-1:0] hyst_new;

    assign wr_s     = sub_req_i.wr && ts_sel && (32'(ts_idx) == s);
    assign thr_img  = {6'b0, thr_q[s].hot, 6'b0, thr_q[s].warm};
    assign crit_img = {22'b0, thr_q[s].crit};
    assign hyst_img = {8'b0, thr_q[s].crit_band, thr_q[s].hot_band, thr_q[s].warm_band};
    assign thr_new  = arp_wmerge(thr_img, sub_req_i.wdata, sub_req_i.strb);
    assign crit_new = arp_wmerge(crit_img, sub_req_i.wdata, sub_req_i.strb);
    assign hyst_new = arp_wmerge(hyst_img, sub_req_i.wdata, sub_req_i.strb);

    // Merged images are 32 bits wide; only the implemented field bits are stored
    logic unused_ts_merge;
    assign unused_ts_merge = ^{thr_new, crit_new, hyst_new};

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        thr_q[s] <= THR_RST;
      end else if (wr_s) begin
        unique case (ts_reg)
          TS_THR: begin
            thr_q[s].warm <= thr_new[TEMP_W-1:0];
            thr_q[s].hot  <= thr_new[16+:TEMP_W];
          end
          TS_CRIT: thr_q[s].crit <= crit_new[TEMP_W-1:0];
          TS_HYST: begin
            thr_q[s].warm_band <= hyst_new[7:0];
            thr_q[s].hot_band  <= hyst_new[15:8];
            thr_q[s].crit_band <= hyst_new[23:16];
          end
          default: ;  // TS_STATUS is read-only: no write reaches it
        endcase
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Event registers (W1C; a hardware set in the cycle of a software clear wins)
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] evt0_set;
  logic [DATA_W-1:0] evt1_set;
  logic [DATA_W-1:0] evt0_q;
  logic [DATA_W-1:0] evt1_q;
  logic [DATA_W-1:0] evt0_clr;
  logic [DATA_W-1:0] evt1_clr;

  always_comb begin
    evt0_set = '0;
    evt1_set = '0;
    for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
      evt0_set[s]    = ts_evt_i[s].warm_enter;
      evt0_set[8+s]  = ts_evt_i[s].warm_leave;
      evt0_set[16+s] = ts_evt_i[s].hot_enter;
      evt0_set[24+s] = ts_evt_i[s].hot_leave;
      evt1_set[s]    = ts_evt_i[s].crit;
      evt1_set[8+s]  = ts_evt_i[s].failed;
    end
    evt1_set[19:16] = emg_evt_i;
  end

  assign evt0_clr = (wr_glb && addr == TH_EVT0) ? (sub_req_i.wdata & bmask) : '0;
  assign evt1_clr = (wr_glb && addr == TH_EVT1) ? (sub_req_i.wdata & bmask) : '0;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      evt0_q <= '0;
      evt1_q <= '0;
    end else begin
      evt0_q <= (evt0_q & ~evt0_clr) | evt0_set;
      evt1_q <= (evt1_q & ~evt1_clr) | evt1_set;
    end
  end

  // Interrupt events: one pulse per cycle with any hardware set of the class (registered by the
  // range's response below)
  localparam int unsigned IRQ_EVT_N = EVT_FAIL + 1;  // event bits of the range
  logic [IRQ_EVT_N-1:0] irq_evt_d;

  always_comb begin
    irq_evt_d           = '0;
    irq_evt_d[EVT_WARM] = |evt0_set[15:0];
    irq_evt_d[EVT_HOT]  = |evt0_set[31:16];
    irq_evt_d[EVT_CRIT] = |evt1_set[7:0] || |evt1_set[19:16];
    irq_evt_d[EVT_FAIL] = |evt1_set[15:8];
  end


  // ----------------------------------------------------------------------------------------------
  // Read data: status images, then one registered mux over the range
  // ----------------------------------------------------------------------------------------------
  logic [    DATA_W-1:0]             status_img;
  logic [MAX_SENSOR-1:0][DATA_W-1:0] ts_rd;  // word of the addressed register of each sensor

  always_comb begin
    status_img = '0;
    for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
      status_img[s]    = ts_sts_i[s].failed;
      status_img[16+s] = crit_seen_i[s];
    end
    status_img[11:8] = emg_sts_i;
  end

  always_comb begin
    ts_rd = '0;
    for (int unsigned s = 0; s < NUM_SENSOR; s++) begin
      unique case (ts_reg)
        TS_THR:    ts_rd[s] = {6'b0, thr_q[s].hot, 6'b0, thr_q[s].warm};
        TS_CRIT:   ts_rd[s] = {22'b0, thr_q[s].crit};
        TS_HYST:   ts_rd[s] = {8'b0, thr_q[s].crit_band, thr_q[s].hot_band, thr_q[s].warm_band};
        TS_STATUS: ts_rd[s] = DATA_W'(ts_sts_i[s]);
        default:   ts_rd[s] = '0;
      endcase
    end
  end

  logic [DATA_W-1:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    if (ts_sel) begin
      rdata_d = ts_rd[ts_idx];
    end else begin
      unique case (addr)
        TH_CTRL:       rdata_d = ctrl_img;
        TH_PERIOD:     rdata_d = ts_timing_q;
        TH_EMG_MASK:   rdata_d = DATA_W'(emg_mask_q);
        TH_EMG_TIMING: rdata_d = emg_timing_q;
        TH_STATUS:     rdata_d = status_img;
        TH_EVT0:       rdata_d = evt0_q;
        TH_EVT1:       rdata_d = evt1_q;
        TH_MAP:        rdata_d = map_img;
        TH_CAP:        rdata_d = cap_img;
        default:       rdata_d = '0;  // TH_TRIG reads zero
      endcase
    end
  end

  arp_sub_rsp #(
      .EVT_N  (IRQ_EVT_N),
      .EVT_REG(1'b1)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rdata_d),
      .idx_i     (1'b0),
      .evt_i     (irq_evt_d),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  assign ts_en_o      = ts_en_q;
  assign avg_k_o      = avg_k_q;
  assign ts_timing_o  = ts_timing_q;
  assign ts_thr_o     = thr_q;
  assign cap_map_o    = cap_map_q;
  assign cap_cfg_o    = cap_cfg_q;
  assign emg_mask_o   = emg_mask_q;
  assign emg_timing_o = emg_timing_q;
  assign emg_trig_o   = trig_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The register block never sends a write and a read in one cycle.
  `ARP_ASSERT_EXPR(a_wr_rd_excl, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Writes reach only RW, W1C and CMD offsets of this configuration.
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || arp_therm_class(addr, NUM_SENSOR
                   ) inside {RC_RW, RC_W1C, RC_CMD}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || arp_therm_class(addr, NUM_SENSOR) != RC_UNMAPPED,
                   aon_clk_i, aon_rst_ni)
  // A TH_TRIG write carries the key (checked in apb_clk).
  `ARP_ASSERT_EXPR(a_trig_key, !(wr_glb && addr == TH_TRIG) || sub_req_i.wdata == TH_TRIG_KEY,
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_evt_known, sub_rsp_o.evt, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_trig_known, emg_trig_o, aon_clk_i, aon_rst_ni)

endmodule
