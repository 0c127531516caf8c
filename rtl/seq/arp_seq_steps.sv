// Step engine of the switch sequencer: runs the switch steps of one leg of a transition.
// Function : holds the leg's step list (loaded by the ordering stages), starts each step from its
//            controls (arp_step_ctrl) and the chain's present pwrn: power on (the chain walks its
//            segments under inrush grants), power off (every enable at once) or retention only;
//            runs each step's programmable delay, then the next step. Drives the retention
//            controls and, through the two chain walkers, the segment enables and pwrn.
// Latency  : start_i in cycle s: the first step starts in s (a power-on step's first inrush
//            request is in s). A step completing in cycle c starts the next in c when its delay
//            is zero, else in the last cycle of its n-tick delay; end_o marks the cycle the last
//            step and its delay complete. Retention-only step: 1 cycle; power off: 3 cycles;
//            power on: 4 cycles for the first segment and 3 for each further one with an
//            immediate switch and no contention.
// Handshake: load_i and start_i are one-cycle commands from the ordering stages; the arbiter
//            request per arp_arb_req_t; segment en/ack four-phase (acknowledges synchronized in
//            arp_seq_chain). The step delays share the sequencer's delay counter (dly_load_o,
//            dly_done_i): the ordering stages never count a delay while a leg's steps run.
module arp_seq_steps
  import arp_pkg::*;
#(
    parameter int unsigned NUM_LGC_SEG = 2,
    parameter int unsigned NUM_RAM_SEG = 1
) (
    // Clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also sampled by assertions
    // Ordering stages: leg step list, start, progress
    input logic load_i,  // take list_i as the leg's list
    input arp_step_list_t list_i,
    input logic start_i,  // start the leg's first step now
    output logic busy_o,  // a step or its delay is running
    output logic end_o,  // last step and delay done now
    output logic ram_go_o,  // a RAM step starts now
    // Fault: hold (flt_i), drive every enable low and the controls to OFF (clr_i)
    input logic flt_i,
    input logic clr_i,
    // Step delays (delay ticks) through the shared delay counter
    input logic [NUM_DLY-1:0][DLY_W-1:0] dly_i,
    output logic dly_load_o,
    output logic [DLY_W-1:0] dly_val_o,
    input logic dly_done_i,
    // Acknowledge wait of the running step, for the shared timeout counter
    output logic wait_o,  // waiting, acknowledge not there
    output logic restart_o,  // a new wait starts next cycle
    output arp_step_e wait_step_o,  // step reported on a timeout
    output arp_fault_e wait_code_o,
    output logic lgc_idle_o,  // logic chain idle
    output logic ram_idle_o,  // RAM chain idle
    // Inrush arbiter
    output arp_arb_req_t arb_req_o,
    input logic arb_gnt_i,
    // Power and retention controls (active low)
    output logic lgcpwrn_o,
    output logic lgcretn_o,
    output logic rampwrn_o,
    output logic ramretn_o,
    // Switch segments (acknowledges asynchronous)
    output logic [NUM_LGC_SEG-1:0] lgc_seg_en_o,
    input logic [NUM_LGC_SEG-1:0] lgc_seg_ack_i,
    output logic [NUM_RAM_SEG-1:0] ram_seg_en_o,
    input logic [NUM_RAM_SEG-1:0] ram_seg_ack_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters
  // ----------------------------------------------------------------------------------------------
  if (NUM_LGC_SEG < 1 || NUM_LGC_SEG > MAX_SEG) begin : g_chk_lgc_seg
    $error("arp_seq_steps: NUM_LGC_SEG out of range");
  end
  if (NUM_RAM_SEG < 1 || NUM_RAM_SEG > MAX_SEG) begin : g_chk_ram_seg
    $error("arp_seq_steps: NUM_RAM_SEG out of range");
  end

  // Kind of a switch step, from the step's controls and the chain's current pwrn
  typedef enum logic [1:0] {
    K_RET = 2'd0,  // retention control only
    K_ON  = 2'd1,  // power switch on: segments walked under grants
    K_OFF = 2'd2   // power switch off: every enable at once
  } step_kind_e;

  // ----------------------------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------------------------
  arp_step_list_t       steps_q;  // step list of the current leg
  arp_step_list_t       steps_d;
  logic           [2:0] nxt_q;  // index of the next step to start
  logic           [2:0] nxt_d;
  arp_step_e            run_step_q;  // step running (or whose delay runs)
  arp_step_e            run_step_d;
  step_kind_e           run_kind_q;
  step_kind_e           run_kind_d;
  logic                 run_ram_q;  // the running step drives the RAM switch
  logic                 run_ram_d;
  logic                 run_q;  // a step has started and not completed
  logic                 run_d;
  logic                 in_dly_q;  // the completed step's delay is counting
  logic                 in_dly_d;
  logic                 ret_done_q;  // the retention-only step started last cycle is done
  logic                 ret_done_d;
  logic                 lgcretn_q;
  logic                 lgcretn_d;
  logic                 ramretn_q;
  logic                 ramretn_d;

  // ----------------------------------------------------------------------------------------------
  // Switch chains
  // ----------------------------------------------------------------------------------------------
  logic                 lgc_on;
  logic                 lgc_off;
  logic                 lgc_req;
  logic                 lgc_rel;
  logic                 lgc_done;
  logic                 lgc_wait;
  logic                 lgc_restart;
  logic                 lgc_pwrn;
  logic                 ram_on;
  logic                 ram_off;
  logic                 ram_req;
  logic                 ram_rel;
  logic                 ram_done;
  logic                 ram_wait;
  logic                 ram_restart;
  logic                 ram_pwrn;

  arp_seq_chain #(
      .NUM_SEG(NUM_LGC_SEG)
  ) u_lgc_chain (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .on_i      (lgc_on),
      .off_i     (lgc_off),
      .flt_i     (flt_i),
      .clr_i     (clr_i),
      .req_o     (lgc_req),
      .rel_o     (lgc_rel),
      .gnt_i     (arb_gnt_i),
      .done_o    (lgc_done),
      .wait_o    (lgc_wait),
      .restart_o (lgc_restart),
      .idle_o    (lgc_idle_o),
      .pwrn_o    (lgc_pwrn),
      .seg_en_o  (lgc_seg_en_o),
      .seg_ack_i (lgc_seg_ack_i)
  );

  arp_seq_chain #(
      .NUM_SEG(NUM_RAM_SEG)
  ) u_ram_chain (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .on_i      (ram_on),
      .off_i     (ram_off),
      .flt_i     (flt_i),
      .clr_i     (clr_i),
      .req_o     (ram_req),
      .rel_o     (ram_rel),
      .gnt_i     (arb_gnt_i),
      .done_o    (ram_done),
      .wait_o    (ram_wait),
      .restart_o (ram_restart),
      .idle_o    (ram_idle_o),
      .pwrn_o    (ram_pwrn),
      .seg_en_o  (ram_seg_en_o),
      .seg_ack_i (ram_seg_ack_i)
  );

  // ----------------------------------------------------------------------------------------------
  // Step start (go): the leg's first step at start_i (from list_i when it is loaded in the same
  // cycle), then each next step in the cycle the previous one completes when its delay is zero,
  // or in the last cycle of its delay.
  // ----------------------------------------------------------------------------------------------
  arp_step_e      go_step;
  arp_step_ctrl_t go_ctrl;
  logic           go_cur_pwrn;
  step_kind_e     go_kind;
  logic           step_done;  // the running step completes in this cycle
  logic           run_dly_zero;
  logic           more_steps;
  logic           go;

  assign go_step     = load_i ? list_i.step[0] : steps_q.step[nxt_q[1:0]];
  assign go_ctrl     = arp_step_ctrl(go_step);
  assign go_cur_pwrn = go_ctrl.ram ? ram_pwrn : lgc_pwrn;

  always_comb begin
    if (go_cur_pwrn && !go_ctrl.pwrn) begin
      go_kind = K_ON;
    end else if (!go_cur_pwrn && go_ctrl.pwrn) begin
      go_kind = K_OFF;
    end else begin
      go_kind = K_RET;
    end
  end

  always_comb begin
    step_done = 1'b0;
    if (run_q) begin
      unique case (run_kind_q)
        K_ON, K_OFF: step_done = run_ram_q ? ram_done : lgc_done;
        default:     step_done = ret_done_q;
      endcase
    end
  end

  assign run_dly_zero = (dly_i[run_step_q] == '0);
  assign more_steps = (nxt_q < steps_q.count);
  assign go           = !flt_i && (start_i || (step_done && run_dly_zero && more_steps) ||
                                   (in_dly_q && dly_done_i && more_steps));
  assign end_o        = !flt_i && ((step_done && run_dly_zero && !more_steps) ||
                                   (in_dly_q && dly_done_i && !more_steps));

  assign lgc_on = go && !go_ctrl.ram && go_kind == K_ON;
  assign lgc_off = go && !go_ctrl.ram && go_kind == K_OFF;
  assign ram_on = go && go_ctrl.ram && go_kind == K_ON;
  assign ram_off = go && go_ctrl.ram && go_kind == K_OFF;
  assign ram_go_o = go && go_ctrl.ram;
  assign busy_o = run_q || in_dly_q;

  // Step delay: loaded when a step with a non-zero delay completes
  assign dly_load_o = step_done && !run_dly_zero && !flt_i;
  assign dly_val_o = dly_i[run_step_q];

  // ----------------------------------------------------------------------------------------------
  // Next state of the engine
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    steps_d    = load_i ? list_i : steps_q;
    nxt_d      = load_i ? '0 : nxt_q;
    run_step_d = run_step_q;
    run_kind_d = run_kind_q;
    run_ram_d  = run_ram_q;
    run_d      = run_q && !step_done;
    in_dly_d   = (in_dly_q && !dly_done_i) || dly_load_o;
    ret_done_d = 1'b0;
    if (go) begin
      nxt_d      = (load_i ? 3'd0 : nxt_q) + 3'd1;
      run_step_d = go_step;
      run_kind_d = go_kind;
      run_ram_d  = go_ctrl.ram;
      run_d      = 1'b1;
      ret_done_d = (go_kind == K_RET);
    end
    if (end_o) begin
      nxt_d = '0;  // the next leg starts from its first step
    end
    if (flt_i || clr_i) begin
      nxt_d    = '0;
      run_d    = 1'b0;
      in_dly_d = 1'b0;
    end
  end

  // Retention controls: set at the start of each step; all high on a fault clear
  always_comb begin
    lgcretn_d = lgcretn_q;
    ramretn_d = ramretn_q;
    if (go && !go_ctrl.ram) begin
      lgcretn_d = go_ctrl.retn;
    end
    if (go && go_ctrl.ram) begin
      ramretn_d = go_ctrl.retn;
    end
    if (clr_i) begin
      lgcretn_d = 1'b1;
      ramretn_d = 1'b1;
    end
  end

  // Acknowledge wait of the running step: each wait counts from a segment grant or a drop
  assign wait_o      = run_q && (run_ram_q ? ram_wait : lgc_wait);
  assign restart_o   = lgc_restart || ram_restart;
  assign wait_step_o = run_step_q;
  assign wait_code_o = run_ram_q ? FLT_SW_RAM : FLT_SW_LGC;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      steps_q    <= '0;
      nxt_q      <= '0;
      run_step_q <= STEP_NONE;
      run_kind_q <= K_RET;
      run_ram_q  <= 1'b0;
      run_q      <= 1'b0;
      in_dly_q   <= 1'b0;
      ret_done_q <= 1'b0;
      lgcretn_q  <= 1'b1;
      ramretn_q  <= 1'b1;
    end else begin
      steps_q    <= steps_d;
      nxt_q      <= nxt_d;
      run_step_q <= run_step_d;
      run_kind_q <= run_kind_d;
      run_ram_q  <= run_ram_d;
      run_q      <= run_d;
      in_dly_q   <= in_dly_d;
      ret_done_q <= ret_done_d;
      lgcretn_q  <= lgcretn_d;
      ramretn_q  <= ramretn_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    arb_req_o     = '0;
    arb_req_o.req = lgc_req || ram_req;
    arb_req_o.ram = ram_req;
    arb_req_o.rel = lgc_rel || ram_rel;
  end

  assign lgcpwrn_o = lgc_pwrn;
  assign lgcretn_o = lgcretn_q;
  assign rampwrn_o = ram_pwrn;
  assign ramretn_o = ramretn_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // A step starts only with a step to run, and never while another runs or counts its delay
  `ARP_ASSERT_EXPR(a_go_step,
                   !go || (go_step != STEP_NONE && (load_i ? list_i.count != '0 : more_steps)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_go_free, !go || !(run_q && !step_done) && !(in_dly_q && !dly_done_i),
                   aon_clk_i, aon_rst_ni)
  // A step and its own delay never overlap
  `ARP_ASSERT_EXPR(a_run_dly_excl, !(run_q && in_dly_q), aon_clk_i, aon_rst_ni)
  // Only one chain requests the arbiter at a time
  `ARP_ASSERT_EXPR(a_one_chain_req, !(lgc_req && ram_req), aon_clk_i, aon_rst_ni)
  // A grant answers a request of the previous cycle
  `ARP_ASSERT(a_gnt_after_req, arb_gnt_i |-> $past(arb_req_o.req), aon_clk_i, aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_arb_known, arb_req_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctrl_known, {lgcpwrn_o, lgcretn_o, rampwrn_o, ramretn_o, busy_o, end_o},
                    aon_clk_i, aon_rst_ni)

endmodule
