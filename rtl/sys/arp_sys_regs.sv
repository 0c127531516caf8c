// Register file of the system power-state range (aon_clk, range RANGE_SYS, secure only).
// Function : SYS_CTRL, SYS_WAKE_EN, SYS_WAKE_SRC, the state table (per row: participation
//            masks, modes, wake row, DVFS points), the command SYS_CMD, the read-only status,
//            partial record and counts of arp_sys_state, and the SYS_EVT event bits with the
//            SYS interrupt source's pulse.
// Latency  : a write loads its register at the end of the strobe cycle; a SYS_CMD write gives a
//            one-cycle command pulse in the next cycle. Read data is registered, valid in the
//            cycle after rd and held until the next rd. An event pulse sets its SYS_EVT bit at
//            the end of its cycle (over a same-cycle clear) and is passed to the interrupt block
//            in the same cycle (sub_rsp_o.evt[0]).
// Handshake: sub_req_i.wr, sub_req_i.rd and evt_i are one-cycle strobes; the access class was
//            checked in apb_clk and the world in the execute stage, so only secure writes of
//            class RW, W1C or CMD and secure reads of mapped offsets arrive here.
module arp_sys_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_WAKE     = 4,
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_SYS_ROW  = 4
) (
    // Always-on clock and reset (power-on)
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,
    // Register block: accesses of the range, read data and the interrupt source's pulse
    input  arp_sub_req_t                   sub_req_i,
    output arp_sub_rsp_t                   sub_rsp_o,
    // Controller: configuration, table, command pulse, status and events
    output arp_sys_cfg_t                   cfg_o,
    output arp_sys_row_t [NUM_SYS_ROW-1:0] row_o,
    output arp_sys_cmd_t                   cmd_o,
    input  arp_sys_sts_t                   sts_i,
    input  arp_sys_evt_t                   evt_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_sys_regs: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_sys_regs: NUM_DVFS out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_chk_num_wake
    $error("arp_sys_regs: NUM_WAKE out of range");
  end
  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_wkup_cmp
    $error("arp_sys_regs: NUM_WKUP_CMP out of range");
  end
  if (NUM_SYS_ROW < 2 || NUM_SYS_ROW > MAX_SYS_ROW) begin : g_chk_num_sys_row
    $error("arp_sys_regs: NUM_SYS_ROW out of range");
  end

  localparam int unsigned EVT_W = $bits(arp_sys_evt_t);

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [ SUB_ADDR_W-1:0] addr;
  logic                   row_blk;  // the table
  logic [  SYS_ROW_W-1:0] row_idx;
  logic [            4:0] row_off;
  logic                   wr_ctrl;
  logic                   wr_cmd;
  logic                   wr_wake_en;
  logic                   wr_wake_src;
  logic                   wr_evt;
  logic [NUM_SYS_ROW-1:0] wr_mask;
  logic [NUM_SYS_ROW-1:0] wr_cfg;
  logic [NUM_SYS_ROW-1:0] wr_opp;
  logic [NUM_SYS_ROW-1:0] wr_mode0;
  logic [NUM_SYS_ROW-1:0] wr_mode1;

  assign addr        = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign row_blk     = (addr[9:8] == SYS_ROW_BASE[9:8]);
  assign row_idx     = addr[7:5];
  assign row_off     = addr[4:0];

  assign wr_ctrl     = sub_req_i.wr && !row_blk && (addr == SYS_CTRL);
  assign wr_cmd      = sub_req_i.wr && !row_blk && (addr == SYS_CMD);
  assign wr_wake_en  = sub_req_i.wr && !row_blk && (addr == SYS_WAKE_EN);
  assign wr_wake_src = sub_req_i.wr && !row_blk && (addr == SYS_WAKE_SRC);
  assign wr_evt      = sub_req_i.wr && !row_blk && (addr == SYS_EVT);

  always_comb begin : p_row_wr
    for (int unsigned r = 0; r < NUM_SYS_ROW; r++) begin
      wr_mask[r]  = sub_req_i.wr && row_blk && (32'(row_idx) == r) && (row_off == SYS_ROW_MASK);
      wr_cfg[r]   = sub_req_i.wr && row_blk && (32'(row_idx) == r) && (row_off == SYS_ROW_CFG);
      wr_opp[r]   = sub_req_i.wr && row_blk && (32'(row_idx) == r) && (row_off == SYS_ROW_OPP);
      wr_mode0[r] = sub_req_i.wr && row_blk && (32'(row_idx) == r) && (row_off == SYS_ROW_MODE0);
      wr_mode1[r] = sub_req_i.wr && row_blk && (32'(row_idx) == r) && (row_off == SYS_ROW_MODE1);
    end
  end

  // A row index field takes a written value only below the table's row count
  function automatic logic [SYS_ROW_W-1:0] row_field(logic [SYS_ROW_W-1:0] cur,
                                                     logic [SYS_ROW_W-1:0] val, logic en);
    if (en && (32'(val) < NUM_SYS_ROW)) return val;
    return cur;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------------------------
  logic                            sleep_en_q;
  logic                            sleep_en_d;
  logic                            part_back_q;
  logic                            part_back_d;
  logic         [   SYS_ROW_W-1:0] sleep_row_q;
  logic         [   SYS_ROW_W-1:0] sleep_row_d;
  logic         [    NUM_WAKE-1:0] wake_en_q;
  logic         [    NUM_WAKE-1:0] wake_en_d;
  logic         [NUM_WKUP_CMP-1:0] tmr_en_q;
  logic         [NUM_WKUP_CMP-1:0] tmr_en_d;
  logic                            irq_s_en_q;
  logic                            irq_s_en_d;
  logic                            irq_ns_en_q;
  logic                            irq_ns_en_d;
  logic         [       EVT_W-1:0] evt_bits_q;
  logic         [       EVT_W-1:0] evt_bits_d;
  arp_sys_cmd_t                    cmd_q;
  arp_sys_cmd_t                    cmd_d;

  always_comb begin : p_ctrl_next
    sleep_en_d  = sleep_en_q;
    part_back_d = part_back_q;
    sleep_row_d = sleep_row_q;
    if (wr_ctrl && sub_req_i.strb[0]) begin
      sleep_en_d  = sub_req_i.wdata[SYS_CTRL_SLEEP_EN];
      part_back_d = sub_req_i.wdata[SYS_CTRL_PART_BACK];
    end
    sleep_row_d = row_field(sleep_row_q, sub_req_i.wdata[SYS_CTRL_ROW_LSB+:SYS_ROW_W],
                            wr_ctrl && sub_req_i.strb[1]);
  end

  always_comb begin : p_wake_next
    wake_en_d   = wake_en_q;
    tmr_en_d    = tmr_en_q;
    irq_s_en_d  = irq_s_en_q;
    irq_ns_en_d = irq_ns_en_q;
    if (wr_wake_en) begin
      wake_en_d = NUM_WAKE'(arp_wmerge(DATA_W'(wake_en_q), sub_req_i.wdata, sub_req_i.strb));
    end
    if (wr_wake_src && sub_req_i.strb[0]) tmr_en_d = sub_req_i.wdata[NUM_WKUP_CMP-1:0];
    if (wr_wake_src && sub_req_i.strb[2]) begin
      irq_s_en_d  = sub_req_i.wdata[SYS_SRC_IRQ_S];
      irq_ns_en_d = sub_req_i.wdata[SYS_SRC_IRQ_NS];
    end
  end

  // Events: hardware sets win over a same-cycle clear
  logic [EVT_W-1:0] evt_wmask;  // event bits the write's byte enables reach

  assign evt_wmask = EVT_W'(arp_strb_mask(sub_req_i.strb));

  always_comb begin : p_evt_next
    evt_bits_d = evt_bits_q;
    if (wr_evt) evt_bits_d = evt_bits_q & ~(sub_req_i.wdata[EVT_W-1:0] & evt_wmask);
    evt_bits_d = evt_bits_d | evt_i;
  end

  // Command: a pulse in the cycle after the write (PSTRB is 4'hF for a CMD class register)
  always_comb begin : p_cmd_next
    cmd_d       = '0;
    cmd_d.valid = wr_cmd;
    cmd_d.row   = sub_req_i.wdata[SYS_ROW_W-1:0];
    cmd_d.hold  = sub_req_i.wdata[SYS_CMD_HOLD];
    cmd_d.rel   = sub_req_i.wdata[SYS_CMD_REL];
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sleep_en_q  <= 1'b0;
      part_back_q <= 1'b0;
      sleep_row_q <= '0;
      wake_en_q   <= '0;
      tmr_en_q    <= '0;
      irq_s_en_q  <= 1'b0;
      irq_ns_en_q <= 1'b0;
      evt_bits_q  <= '0;
      cmd_q       <= '0;
    end else begin
      sleep_en_q  <= sleep_en_d;
      part_back_q <= part_back_d;
      sleep_row_q <= sleep_row_d;
      wake_en_q   <= wake_en_d;
      tmr_en_q    <= tmr_en_d;
      irq_s_en_q  <= irq_s_en_d;
      irq_ns_en_q <= irq_ns_en_d;
      evt_bits_q  <= evt_bits_d;
      cmd_q       <= cmd_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // State table (configuration registers, reset to zero: no domain takes part in any row)
  // ----------------------------------------------------------------------------------------------
  logic      [NUM_SYS_ROW-1:0][   NUM_PD-1:0]            mask_q;
  arp_mode_e [NUM_SYS_ROW-1:0][   NUM_PD-1:0]            mode_q;
  logic      [NUM_SYS_ROW-1:0][SYS_ROW_W-1:0]            wrow_q;
  logic      [NUM_SYS_ROW-1:0][ NUM_DVFS-1:0]            dmask_q;
  logic      [NUM_SYS_ROW-1:0][ NUM_DVFS-1:0][OPP_W-1:0] opp_q;

  for (genvar r = 0; r < NUM_SYS_ROW; r++) begin : g_row
    logic [DATA_W-1:0] opp_word;  // the row's OPP register as read
    logic [DATA_W-1:0] opp_new;

    always_comb begin : p_opp_word
      opp_word = '0;
      for (int unsigned k = 0; k < NUM_DVFS; k++) opp_word[OPP_W*k+:OPP_W] = opp_q[r][k];
      opp_new = arp_wmerge(opp_word, sub_req_i.wdata, sub_req_i.strb);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        mask_q[r]  <= '0;
        mode_q[r]  <= {NUM_PD{MODE_OFF}};
        wrow_q[r]  <= '0;
        dmask_q[r] <= '0;
        opp_q[r]   <= '0;
      end else begin
        if (wr_mask[r]) begin
          mask_q[r] <= NUM_PD'(arp_wmerge(DATA_W'(mask_q[r]), sub_req_i.wdata, sub_req_i.strb));
        end
        if (wr_cfg[r]) begin
          wrow_q[r] <= row_field(wrow_q[r], sub_req_i.wdata[SYS_ROW_W-1:0], sub_req_i.strb[0]);
          if (sub_req_i.strb[1]) begin
            dmask_q[r] <= sub_req_i.wdata[SYS_ROW_DVFS_LSB+:NUM_DVFS];
          end
        end
        if (wr_opp[r]) begin
          for (int unsigned k = 0; k < NUM_DVFS; k++) opp_q[r][k] <= opp_new[OPP_W*k+:OPP_W];
        end
        // Modes: 2 bits per domain, SYS_MODES_PER_WORD domains per word, byte enables honoured
        for (int unsigned d = 0; d < NUM_PD; d++) begin
          if ((d < SYS_MODES_PER_WORD) ? wr_mode0[r] : wr_mode1[r]) begin
            if (sub_req_i.strb[(d%SYS_MODES_PER_WORD)/4]) begin
              mode_q[r][d] <= arp_mode_e'(sub_req_i.wdata[2*(d%SYS_MODES_PER_WORD)+:MODE_W]);
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs to the controller
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_cfg_out
    cfg_o              = '0;
    cfg_o.sleep_en     = sleep_en_q;
    cfg_o.partial_back = part_back_q;
    cfg_o.sleep_row    = sleep_row_q;
    cfg_o.wake_en      = MAX_WAKE'(wake_en_q);
    cfg_o.tmr_en       = MAX_WKUP_CMP'(tmr_en_q);
    cfg_o.irq_s_en     = irq_s_en_q;
    cfg_o.irq_ns_en    = irq_ns_en_q;
  end

  always_comb begin : p_row_out
    for (int unsigned r = 0; r < NUM_SYS_ROW; r++) begin
      row_o[r]           = '0;
      row_o[r].mask      = MAX_PD'(mask_q[r]);
      row_o[r].wake_row  = wrow_q[r];
      row_o[r].dvfs_mask = MAX_DVFS'(dmask_q[r]);
      for (int unsigned d = 0; d < NUM_PD; d++) row_o[r].mode[d] = mode_q[r][d];
      for (int unsigned k = 0; k < NUM_DVFS; k++) row_o[r].opp[k] = opp_q[r][k];
    end
  end

  assign cmd_o = cmd_q;

  // ----------------------------------------------------------------------------------------------
  // Read data (registered)
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] rdata_d;
  logic [DATA_W-1:0] row_word;

  always_comb begin : p_row_rd
    row_word = '0;
    for (int unsigned r = 0; r < NUM_SYS_ROW; r++) begin
      if (32'(row_idx) == r) begin
        unique case (row_off)
          SYS_ROW_MASK: row_word = DATA_W'(mask_q[r]);
          SYS_ROW_CFG: begin
            row_word[SYS_ROW_W-1:0]              = wrow_q[r];
            row_word[SYS_ROW_DVFS_LSB+:NUM_DVFS] = dmask_q[r];
          end
          SYS_ROW_OPP: begin
            for (int unsigned k = 0; k < NUM_DVFS; k++) row_word[OPP_W*k+:OPP_W] = opp_q[r][k];
          end
          SYS_ROW_MODE0: begin
            for (int unsigned d = 0; d < NUM_PD && d < SYS_MODES_PER_WORD; d++) begin
              row_word[2*d+:MODE_W] = mode_q[r][d];
            end
          end
          SYS_ROW_MODE1: begin
            for (int unsigned d = SYS_MODES_PER_WORD; d < NUM_PD; d++) begin
              row_word[2*(d-SYS_MODES_PER_WORD)+:MODE_W] = mode_q[r][d];
            end
          end
          default:      row_word = '0;
        endcase
      end
    end
  end

  always_comb begin : p_rdata
    rdata_d = '0;
    if (row_blk) begin
      rdata_d = row_word;
    end else begin
      unique case (addr)
        SYS_CTRL: begin
          rdata_d[SYS_CTRL_SLEEP_EN]           = sleep_en_q;
          rdata_d[SYS_CTRL_PART_BACK]          = part_back_q;
          rdata_d[SYS_CTRL_ROW_LSB+:SYS_ROW_W] = sleep_row_q;
        end
        SYS_WAKE_EN: rdata_d = DATA_W'(wake_en_q);
        SYS_WAKE_SRC: begin
          rdata_d[NUM_WKUP_CMP-1:0] = tmr_en_q;
          rdata_d[SYS_SRC_IRQ_S]    = irq_s_en_q;
          rdata_d[SYS_SRC_IRQ_NS]   = irq_ns_en_q;
        end
        SYS_STATUS: begin
          rdata_d[SYS_ROW_W-1:0]                 = sts_i.cur_row;
          rdata_d[SYS_ST_TGT_LSB+:SYS_ROW_W]     = sts_i.tgt_row;
          rdata_d[SYS_ST_ENTRY]                  = sts_i.entry;
          rdata_d[SYS_ST_EXIT]                   = sts_i.exit;
          rdata_d[SYS_ST_PARTIAL]                = (sts_i.partial != '0);
          rdata_d[SYS_ST_SLEEP]                  = sts_i.sleep;
          rdata_d[SYS_ST_HOLD]                   = sts_i.hold;
          rdata_d[SYS_ST_REQ]                    = sts_i.req;
          rdata_d[SYS_ST_CAUSE_LSB+:SYS_CAUSE_W] = sts_i.cause;
        end
        SYS_PARTIAL: rdata_d = DATA_W'(sts_i.partial[NUM_PD-1:0]);
        SYS_COUNT:   rdata_d = {sts_i.part_cnt, sts_i.sleep_cnt};
        SYS_EVT:     rdata_d = DATA_W'(evt_bits_q);
        default:     rdata_d = '0;
      endcase
    end
  end

  // Event bit SYS_EVT_SRC (0): any event of the controller, in its own cycle
  arp_sub_rsp #(
      .EVT_N  (SYS_EVT_SRC + 1),
      .EVT_REG(1'b0)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rdata_d),
      .idx_i     (1'b0),
      .evt_i     ((SYS_EVT_SRC + 1)'(evt_i != '0) << SYS_EVT_SRC),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_one_strobe, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Row index fields never hold a row past the table
  `ARP_ASSERT_EXPR(a_sleep_row, 32'(sleep_row_q) < NUM_SYS_ROW, aon_clk_i, aon_rst_ni)
  for (genvar r = 0; r < NUM_SYS_ROW; r++) begin : g_chk_row
    `ARP_ASSERT_EXPR(a_wake_row, 32'(wrow_q[r]) < NUM_SYS_ROW, aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT(a_cmd_pulse, cmd_q.valid |=> !cmd_q.valid || $past(wr_cmd), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_evt_known, sub_rsp_o.evt, aon_clk_i, aon_rst_ni)

  // Address bits [1:0] are always zero; partial bits past NUM_PD are zero
  logic unused_bits;
  assign unused_bits = ^{sub_req_i.addr[1:0], sts_i.partial};

endmodule
