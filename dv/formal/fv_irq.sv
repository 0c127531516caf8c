// Formal wrapper of the interrupt block (arp_irq), also run in simulation.
// Function : properties of the specification's interrupt rules (register section, "Interrupt
//            lines and banks", and the register block's microarchitecture, "Interrupts") against
//            a model of the ports: a pending bit per source and instance, set by its event and
//            cleared by a write-one-to-clear of the bank of its attribute in effect (an event in
//            the cycle of the clear wins), the two banks' IRQ_RAW, IRQ_EN and IRQ_STATUS, and the
//            two lines. Environment: a secure-only source's instances are always secure, and the
//            attribute in effect in a cycle is the next-cycle attribute given in the cycle
//            before (the security range's attribute registers; secure after reset).
// Latency  : a pending bit and IRQ_EN in the cycle after the event, clear or write; the lines in
//            the cycle their bank's IRQ_STATUS shows it.
// Handshake: none.
// Configuration: 4 sources of 2 instances: source 0 both instances, source 1 one (instance 1
//            absent), source 2 secure only (one instance), source 3 not served.
module fv_irq #(
    parameter int unsigned                           NUM_SRC   = 4,
    parameter int unsigned                           INST_W    = 2,
    parameter logic        [NUM_SRC-1:0][INST_W-1:0] INST_MASK = {2'b00, 2'b01, 2'b01, 2'b11},
    parameter logic        [NUM_SRC-1:0]             NS_SRC    = 4'b0011,
    parameter logic        [NUM_SRC-1:0]             SRC_IMPL  = 4'b0111
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Events and attributes
    input  logic [NUM_SRC-1:0][INST_W-1:0] evt_i,
    input  logic [NUM_SRC-1:0][INST_W-1:0] ns_i,
    input  logic [NUM_SRC-1:0][INST_W-1:0] ns_next_i,
    // Register writes
    input  logic [NUM_SRC-1:0]             clr_s_i,
    input  logic [NUM_SRC-1:0]             clr_ns_i,
    input  logic                           en_s_we_i,
    input  logic                           en_ns_we_i,
    input  logic [NUM_SRC-1:0]             en_i,
    // Banks and lines
    output logic [NUM_SRC-1:0]             raw_s_o,
    output logic [NUM_SRC-1:0]             raw_ns_o,
    output logic [NUM_SRC-1:0]             en_s_o,
    output logic [NUM_SRC-1:0]             en_ns_o,
    output logic [NUM_SRC-1:0]             status_s_o,
    output logic [NUM_SRC-1:0]             status_ns_o,
    output logic                           irq_s_o,
    output logic                           irq_ns_o
);

  `include "fv_prop.svh"

arp_irq #(
      .NUM_SRC  (NUM_SRC),
      .INST_W   (INST_W),
      .INST_MASK(INST_MASK),
      .NS_SRC   (NS_SRC),
      .SRC_IMPL (SRC_IMPL)
  ) u_dut (
      .aon_clk_i  (clk_i),
      .aon_rst_ni (rst_ni),
      .evt_i      (evt_i),
      .ns_i       (ns_i),
      .ns_next_i  (ns_next_i),
      .clr_s_i    (clr_s_i),
      .clr_ns_i   (clr_ns_i),
      .en_s_we_i  (en_s_we_i),
      .en_ns_we_i (en_ns_we_i),
      .en_i       (en_i),
      .raw_s_o    (raw_s_o),
      .raw_ns_o   (raw_ns_o),
      .en_s_o     (en_s_o),
      .en_ns_o    (en_ns_o),
      .status_s_o (status_s_o),
      .status_ns_o(status_ns_o),
      .irq_s_o    (irq_s_o),
      .irq_ns_o   (irq_ns_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Environment
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SRC-1:0][INST_W-1:0] ns_next_q;  // the next-cycle attribute given last cycle
  logic [NUM_SRC-1:0][INST_W-1:0] ns_src_mask;  // instances that may be non-secure

  always_comb begin : p_ns_src_mask
    for (int unsigned k = 0; k < NUM_SRC; k++) ns_src_mask[k] = NS_SRC[k] ? '1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ns_next_q <= '0;
    else ns_next_q <= ns_next_i;
  end

  `FV_ASSUME(m_ns_follows, ns_i == ns_next_q, clk_i, rst_ni)
  `FV_ASSUME(m_secure_only, ((ns_i | ns_next_i) & ~ns_src_mask) == '0, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Model
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SRC-1:0][INST_W-1:0] m_pend_q;
  logic [NUM_SRC-1:0]             m_en_s_q;
  logic [NUM_SRC-1:0]             m_en_ns_q;
  logic [NUM_SRC-1:0]             m_raw_s;
  logic [NUM_SRC-1:0]             m_raw_ns;
  logic [NUM_SRC-1:0][INST_W-1:0] evt_q;  // last cycle's events of existing instances

  always_comb begin : p_banks
    for (int unsigned k = 0; k < NUM_SRC; k++) begin
      m_raw_s[k]  = 1'b0;
      m_raw_ns[k] = 1'b0;
      for (int unsigned i = 0; i < INST_W; i++) begin
        if (m_pend_q[k][i] && !ns_i[k][i]) m_raw_s[k] = 1'b1;
        if (m_pend_q[k][i] && ns_i[k][i] && NS_SRC[k]) m_raw_ns[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_pend_q  <= '0;
      m_en_s_q  <= '0;
      m_en_ns_q <= '0;
      evt_q     <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        for (int unsigned i = 0; i < INST_W; i++) begin
          if (!INST_MASK[k][i]) m_pend_q[k][i] <= 1'b0;
          else if (evt_i[k][i]) m_pend_q[k][i] <= 1'b1;
          else if (ns_i[k][i] ? clr_ns_i[k] : clr_s_i[k]) m_pend_q[k][i] <= 1'b0;
        end
        if (en_s_we_i) m_en_s_q[k] <= en_i[k] && SRC_IMPL[k];
        if (en_ns_we_i) m_en_ns_q[k] <= en_i[k] && SRC_IMPL[k] && NS_SRC[k];
      end
      evt_q <= evt_i & INST_MASK;
    end
  end

  `FV_RESET_FIRST(clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // Banks: IRQ_RAW of each world, IRQ_EN, IRQ_STATUS
  `FV_ASSERT(p_raw_s, raw_s_o == m_raw_s, clk_i, rst_ni)
  `FV_ASSERT(p_raw_ns, raw_ns_o == m_raw_ns, clk_i, rst_ni)
  `FV_ASSERT(p_en, (en_s_o == m_en_s_q) && (en_ns_o == m_en_ns_q), clk_i, rst_ni)
  `FV_ASSERT(p_status,
             (status_s_o == (m_raw_s & m_en_s_q)) && (status_ns_o == (m_raw_ns & m_en_ns_q)),
             clk_i, rst_ni)
  // Lines: each line is its own bank's OR, so a pending bit never reaches the other world's
  `FV_ASSERT(p_irq_s, irq_s_o == |(m_raw_s & m_en_s_q), clk_i, rst_ni)
  `FV_ASSERT(p_irq_ns, irq_ns_o == |(m_raw_ns & m_en_ns_q), clk_i, rst_ni)

  // Set priority: an event's pending bit is in the bank of its attribute in the next cycle,
  // whatever clear of either bank shared its cycle
  logic [NUM_SRC-1:0] set_ok;

  always_comb begin : p_set_ok
    for (int unsigned k = 0; k < NUM_SRC; k++) begin
      set_ok[k] = 1'b1;
      for (int unsigned i = 0; i < INST_W; i++) begin
        if (evt_q[k][i] && !(ns_i[k][i] ? raw_ns_o[k] : raw_s_o[k])) set_ok[k] = 1'b0;
      end
    end
  end

  `FV_ASSERT(p_set_wins, set_ok == '1, clk_i, rst_ni)
  // A secure-only source never shows in the non-secure bank; a source not served has no enable
  `FV_ASSERT(p_ns_bank, ((raw_ns_o | en_ns_o) & ~NS_SRC) == '0, clk_i, rst_ni)
  `FV_ASSERT(p_impl, ((en_s_o | en_ns_o | raw_s_o | raw_ns_o) & ~SRC_IMPL) == '0, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemma: the model's pending bits are the unit's (names the unit's registers)
  // ----------------------------------------------------------------------------------------------
  `FV_ASSERT(l_pend, u_dut.pend_q == m_pend_q, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic               irq_s_q;
  logic               irq_ns_q;
  logic [NUM_SRC-1:0] clr_any_q;  // a clear of either bank last cycle
  // Last cycle: source 0 in both banks, only its secure bank cleared, no event of it
  logic               keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_s_q   <= 1'b0;
      irq_ns_q  <= 1'b0;
      clr_any_q <= '0;
      keep_q    <= 1'b0;
    end else begin
      irq_s_q   <= irq_s_o;
      irq_ns_q  <= irq_ns_o;
      clr_any_q <= clr_s_i | clr_ns_i;
      keep_q    <= raw_s_o[0] && raw_ns_o[0] && clr_s_i[0] && !clr_ns_i[0] && (evt_i[0] == '0);
    end
  end

  // An event winning over a clear of its bank; a pending bit moving from one line to the other
  // in one cycle (both ways); a secure clear leaving the same source's non-secure bit; both lines
  `FV_COVER(c_set_over_clr, |(clr_any_q & (raw_s_o | raw_ns_o)) && |evt_q, clk_i, rst_ni)
  `FV_COVER(c_move_to_ns, irq_ns_o && !irq_s_o && irq_s_q && !irq_ns_q, clk_i, rst_ni)
  `FV_COVER(c_move_to_s, irq_s_o && !irq_ns_o && !irq_s_q && irq_ns_q, clk_i, rst_ni)
  `FV_COVER(c_clr_s_keeps_ns, keep_q && raw_ns_o[0] && !raw_s_o[0], clk_i, rst_ni)
  `FV_COVER(c_both_lines, irq_s_o && irq_ns_o, clk_i, rst_ni)

endmodule
