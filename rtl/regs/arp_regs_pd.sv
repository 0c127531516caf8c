// Register file of one power domain (aon_clk).
// Function : PD_CTRL, PD_SLOT, PD_WAKE_MASK, PD_WEIGHT, PD_DLY0..3 storage, PD_TO_SLOT (device
//            channel timeouts per slot), the read words of the domain's block (PD_STATUS and
//            PD_DEP from status inputs) and the word a read of the block selects, the domain's
//            wake level and its fault-clear pulse.
//            A slot type of 3 is written as absent: the field stores 0 and reads back 0.
// Latency  : aon_clk cycles. A write (wr_i with word_i) loads its register at the end of the
//            cycle. wake_o is a flop: OR(synchronized wake AND mask), one cycle after its input.
//            rd_word_o is combinational from the registers and status inputs: the word at
//            word_i while sel_i is high, else zero.
// Handshake: wr_i and to_evt_i are one-cycle strobes; fault_clr_o is a one-cycle pulse from a
//            flop. A timeout pulse sets its PD_TO_SLOT bit with priority over a same-cycle clear.
module arp_regs_pd
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned                     NUM_PD     = 3,
    parameter int unsigned                     NUM_SLOT   = 2,
    parameter int unsigned                     NUM_BRIDGE = 2,
    parameter int unsigned                     NUM_WAKE   = 4,
    parameter int unsigned                     PD_WORDS   = 16,
    parameter logic        [NUM_SLOT-1:0][1:0] SLOT_RST   = '0   // arp_slot_e reset value per slot
) (
    // Always-on clock and reset
    input  logic                                       aon_clk_i,
    input  logic                                       aon_rst_ni,
    // Execute stage: this domain's block addressed (read or write), and its write
    input  logic                                       sel_i,
    input  logic                                       wr_i,
    input  logic        [                    3:0]      word_i,
    input  logic        [             DATA_W-1:0]      wdata_i,
    input  logic        [                    3:0]      strb_i,
    // Status of the domain and its dependency row
    input  arp_pd_sts_t                                sts_i,
    input  logic        [             NUM_PD-1:0]      dep_row_i,
    // Device channel timeouts: bit s slot s, bit NUM_SLOT + b bridge slot b (one-cycle pulses)
    input  logic        [NUM_SLOT+NUM_BRIDGE-1:0]      to_evt_i,
    // Synchronized wake inputs
    input  logic        [           NUM_WAKE-1:0]      wake_sync_i,
    // Configuration, slot types, wake level, fault clear
    output arp_pd_cfg_t                                cfg_o,
    output logic        [           NUM_SLOT-1:0][1:0] slot_type_o,
    output logic                                       wake_o,
    output logic                                       fault_clr_o,
    // Read word at word_i while sel_i (zero where no register is mapped, and while not selected)
    output logic        [             DATA_W-1:0]      rd_word_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_regs_pd: NUM_PD out of range");
  end
  if (NUM_SLOT < 1 || NUM_SLOT > MAX_SLOT) begin : g_chk_num_slot
    $error("arp_regs_pd: NUM_SLOT out of range");
  end
  if (NUM_BRIDGE < 1 || NUM_BRIDGE > MAX_BRIDGE) begin : g_chk_num_bridge
    $error("arp_regs_pd: NUM_BRIDGE out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_chk_num_wake
    $error("arp_regs_pd: NUM_WAKE out of range");
  end
  if (PD_WORDS != 16) begin : g_chk_pd_words
    $error("arp_regs_pd: PD_WORDS must match the register map's address decode");
  end

  // Word indices inside the domain's block (byte offset / 4)
  localparam logic [3:0] PW_CTRL = PD_CTRL[5:2];
  localparam logic [3:0] PW_STATUS = PD_STATUS[5:2];
  localparam logic [3:0] PW_FAULT_CLR = PD_FAULT_CLR[5:2];
  localparam logic [3:0] PW_SLOT = PD_SLOT[5:2];
  localparam logic [3:0] PW_WAKE_MASK = PD_WAKE_MASK[5:2];
  localparam logic [3:0] PW_WEIGHT = PD_WEIGHT[5:2];
  localparam logic [3:0] PW_DEP = PD_DEP[5:2];
  localparam logic [3:0] PW_DLY0 = PD_DLY0[5:2];
  localparam logic [3:0] PW_TO_SLOT = PD_TO_SLOT[5:2];

  // PD_TO_SLOT field positions
  localparam int unsigned TO_SLOT_LSB = 0;  // [3:0] external slots
  localparam int unsigned TO_BRG_LSB = 8;  // [15:8] bridge slots

  localparam arp_pd_cfg_t PD_CFG_RST = '{
      dyn_en: 1'b0,
      floor_mode: MODE_OFF,
      idle_hyst: '0,
      dist_mode: DIST_EXPANDER,
      lat_crit: 1'b0,
      abort_en: 1'b0,
      lgc_weight: 8'h01,
      ram_weight: 8'h01,
      dly: '0
  };

  // Slot type 3 is not an encoding: it is written as absent
  function automatic logic [NUM_SLOT-1:0][1:0] slot_store(logic [2*NUM_SLOT-1:0] v);
    logic [NUM_SLOT-1:0][1:0] r;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      r[s] = (v[2*s+:2] == 2'd3) ? SLOT_ABSENT : v[2*s+:2];
    end
    return r;
  endfunction

  arp_pd_cfg_t                                       cfg_q;
  arp_pd_cfg_t                                       cfg_d;
  logic                                              cfg_en;
  logic        [           NUM_SLOT-1:0][       1:0] slot_q;
  logic        [           NUM_WAKE-1:0]             wake_mask_q;
  logic        [NUM_SLOT+NUM_BRIDGE-1:0]             to_q;
  logic        [NUM_SLOT+NUM_BRIDGE-1:0]             to_d;
  logic        [NUM_SLOT+NUM_BRIDGE-1:0]             to_clr;
  logic                                              wake_q;
  logic                                              wake_d;
  logic                                              fault_clr_q;
  logic                                              fault_clr_d;
  logic                                              ctrl_we;
  logic                                              slot_we;
  logic                                              mask_we;
  logic                                              weight_we;
  logic                                              to_we;
  logic        [                    3:0]             dly_we;
  logic        [             DATA_W-1:0]             ctrl_m;
  logic        [         2*NUM_SLOT-1:0]             slot_m;
  logic        [           NUM_WAKE-1:0]             mask_m;
  logic        [                   15:0]             weight_m;
  logic        [                    3:0][DATA_W-1:0] dly_m;
  logic        [             DATA_W-1:0]             w1c_mask;
  // Words of the block (zero where no register is mapped): the byte-lane merges of the RW
  // registers and the read select take them inside this file, where their constant bits are
  // seen, so only the selected word leaves it
  logic        [           PD_WORDS-1:0][DATA_W-1:0] word;

  always_comb begin : p_strobes
    ctrl_we   = wr_i && (word_i == PW_CTRL);
    slot_we   = wr_i && (word_i == PW_SLOT);
    mask_we   = wr_i && (word_i == PW_WAKE_MASK);
    weight_we = wr_i && (word_i == PW_WEIGHT);
    to_we     = wr_i && (word_i == PW_TO_SLOT);
    for (int unsigned i = 0; i < 4; i++) begin
      dly_we[i] = wr_i && (word_i == PW_DLY0 + 4'(i));
    end
    fault_clr_d = wr_i && (word_i == PW_FAULT_CLR) && wdata_i[0];
    w1c_mask    = wdata_i & {{8{strb_i[3]}}, {8{strb_i[2]}}, {8{strb_i[1]}}, {8{strb_i[0]}}};
  end

  always_comb begin : p_merge
    ctrl_m   = arp_wmerge(word[PW_CTRL], wdata_i, strb_i);
    slot_m   = (2 * NUM_SLOT)'(arp_wmerge(word[PW_SLOT], wdata_i, strb_i));
    mask_m   = NUM_WAKE'(arp_wmerge(word[PW_WAKE_MASK], wdata_i, strb_i));
    weight_m = 16'(arp_wmerge(word[PW_WEIGHT], wdata_i, strb_i));
    for (int unsigned i = 0; i < 4; i++) begin
      dly_m[i] = arp_wmerge(word[PW_DLY0+4'(i)], wdata_i, strb_i);
    end
  end

  // Configuration seen by the policy unit, device channel, sequencer and arbiter
  always_comb begin : p_cfg_next
    cfg_d = cfg_q;
    if (ctrl_we) begin
      cfg_d.dyn_en     = ctrl_m[PD_CTRL_DYN_EN];
      cfg_d.dist_mode  = arp_dist_e'(ctrl_m[PD_CTRL_DIST_MODE]);
      cfg_d.lat_crit   = ctrl_m[PD_CTRL_LAT_CRIT];
      cfg_d.abort_en   = ctrl_m[PD_CTRL_ABORT_EN];
      cfg_d.floor_mode = arp_mode_e'(ctrl_m[PD_CTRL_FLOOR_LSB+:MODE_W]);
      cfg_d.idle_hyst  = ctrl_m[PD_CTRL_HYST_LSB+:HYST_W];
    end
    if (weight_we) begin
      cfg_d.lgc_weight = weight_m[0+:WEIGHT_W];
      cfg_d.ram_weight = weight_m[8+:WEIGHT_W];
    end
    for (int unsigned i = 0; i < 4; i++) begin
      if (dly_we[i]) cfg_d.dly[4*i+:4] = dly_m[i];
    end
    cfg_en = ctrl_we || weight_we || (|dly_we);
  end

  // Timeout bits: W1C, a pulse wins over a same-cycle clear
  always_comb begin : p_to_next
    to_clr = '0;
    if (to_we) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        to_clr[s] = w1c_mask[TO_SLOT_LSB+s];
      end
      for (int unsigned b = 0; b < NUM_BRIDGE; b++) begin
        to_clr[NUM_SLOT+b] = w1c_mask[TO_BRG_LSB+b];
      end
    end
    to_d = (to_q & ~to_clr) | to_evt_i;
  end

  always_comb begin : p_wake_next
    wake_d = |(wake_sync_i & wake_mask_q);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cfg_q <= PD_CFG_RST;
    end else if (cfg_en) begin
      cfg_q <= cfg_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      slot_q      <= slot_store(SLOT_RST);
      wake_mask_q <= '0;
    end else begin
      if (slot_we) slot_q <= slot_store(slot_m);
      if (mask_we) wake_mask_q <= mask_m;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      to_q        <= '0;
      wake_q      <= 1'b0;
      fault_clr_q <= 1'b0;
    end else begin
      to_q        <= to_d;
      wake_q      <= wake_d;
      fault_clr_q <= fault_clr_d;
    end
  end

  always_comb begin : p_words
    word                                        = '0;
    word[PW_CTRL][PD_CTRL_DYN_EN]               = cfg_q.dyn_en;
    word[PW_CTRL][PD_CTRL_DIST_MODE]            = cfg_q.dist_mode;
    word[PW_CTRL][PD_CTRL_LAT_CRIT]             = cfg_q.lat_crit;
    word[PW_CTRL][PD_CTRL_ABORT_EN]             = cfg_q.abort_en;
    word[PW_CTRL][PD_CTRL_FLOOR_LSB+:MODE_W]    = cfg_q.floor_mode;
    word[PW_CTRL][PD_CTRL_HYST_LSB+:HYST_W]     = cfg_q.idle_hyst;
    word[PW_STATUS][PD_ST_CUR_LSB+:MODE_W]      = sts_i.cur_mode;
    word[PW_STATUS][PD_ST_TGT_LSB+:MODE_W]      = sts_i.tgt_mode;
    word[PW_STATUS][PD_ST_BUSY]                 = sts_i.busy;
    word[PW_STATUS][PD_ST_FAULT]                = sts_i.fault;
    word[PW_STATUS][PD_ST_RESULT_LSB+:2]        = sts_i.last_result[1:0];
    word[PW_STATUS][PD_ST_RESULT_HI]            = sts_i.last_result[2];
    word[PW_STATUS][PD_ST_QLEVEL_LSB+:QLEVEL_W] = sts_i.q_level;
    word[PW_STATUS][PD_ST_CLK_IDLE]             = sts_i.clk_idle;
    word[PW_STATUS][PD_ST_RAISE]                = sts_i.raise;
    word[PW_STATUS][PD_ST_PARENTS_RDY]          = sts_i.parents_ready;
    word[PW_STATUS][PD_ST_FSTEP_LSB+:STEP_W]    = sts_i.fault_step;
    word[PW_STATUS][PD_ST_FCODE_LSB+:3]         = sts_i.fault_code;
    word[PW_STATUS][PD_ST_ABORT_LSB+:3]         = sts_i.abort_stage;
    word[PW_SLOT][2*NUM_SLOT-1:0]               = slot_q;
    word[PW_WAKE_MASK][NUM_WAKE-1:0]            = wake_mask_q;
    word[PW_WEIGHT][0+:WEIGHT_W]                = cfg_q.lgc_weight;
    word[PW_WEIGHT][8+:WEIGHT_W]                = cfg_q.ram_weight;
    word[PW_DEP][NUM_PD-1:0]                    = dep_row_i;
    for (int unsigned i = 0; i < 4; i++) begin
      word[PW_DLY0+4'(i)] = cfg_q.dly[4*i+:4];
    end
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      word[PW_TO_SLOT][TO_SLOT_LSB+s] = to_q[s];
    end
    for (int unsigned b = 0; b < NUM_BRIDGE; b++) begin
      word[PW_TO_SLOT][TO_BRG_LSB+b] = to_q[NUM_SLOT+b];
    end
  end

  // Read select from the word offset (the block stride is a power of two)
  assign rd_word_o   = sel_i ? word[word_i] : '0;

  assign cfg_o       = cfg_q;
  assign slot_type_o = slot_q;
  assign wake_o      = wake_q;
  assign fault_clr_o = fault_clr_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot_chk
    `ARP_ASSERT_EXPR(a_slot_defined, slot_q[s] != 2'd3, aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT(a_to_evt_sets, |to_evt_i |=> ((to_q & $past(to_evt_i)) == $past(to_evt_i)),
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_wake_known, wake_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_fault_clr_known, fault_clr_o, aon_clk_i, aon_rst_ni)

  // The W1C mask is 32 bits; only the slot and bridge positions are used
  logic unused_bits;
  assign unused_bits = ^w1c_mask;

  // The transition's cause is not a PD_STATUS field (the trace buffer records it)
  logic unused_cause;
  assign unused_cause = ^sts_i.cause;

endmodule
