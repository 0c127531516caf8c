// Reference model, interrupt bits of the PLL manager, the DVFS controllers and the thermal
// manager (IRQ_RAW bits 6 to 11: PLL, DVFS, thermal warm, hot, critical, sensor fail) and of the
// system state controller, the wake-up timer and the debug requests (bits 20 to 22): every
// event their reference models report (through an arp_irq_src) sets its bit, a write of one to
// IRQ_RAW clears it in its command's arrival window, an event in the clear's cycle wins. Those
// models see an event at the pins; the unit sets its event flop after its synchronizers and
// state machine and the register block one cycle later, while the models' cycle can be a few
// cycles before or after the design's: an event is placed within EV_SLACK cycles either side of
// the cycle the model sees it. A bit no added source predicts is not compared.
class arp_ref_unit_irq;

  localparam int unsigned FIRST = IRQ_PLL;
  localparam int unsigned NLOW = IRQ_SENSOR_FAIL - IRQ_PLL + 1;  // bits 6 to 11
  localparam int unsigned NBITS = NLOW + IRQ_DBG - IRQ_SYS + 1;  // and bits 20 to 22
  localparam int EV_SLACK = 10;

  arp_ref_model    m;
  arp_ref_evt_bits evt;
  int unsigned     last[$];  // count of each source x and bit b at the last cycle (x * NBITS + b)

  function new(arp_ref_model m);
    this.m = m;
    evt    = new(m, NBITS);
  endfunction

  // IRQ_RAW position of the model's bit b
  static function int unsigned pos(int unsigned b);
    return (b < NLOW) ? FIRST + b : IRQ_SYS + b - NLOW;
  endfunction

  function void reset();
    evt.reset();
    for (int i = 0; i < last.size(); i++) last[i] = m.evts.irq_srcs[i/NBITS].count(pos(i % NBITS));
  endfunction

  // Bits predicted by some source (IRQ_RAW positions)
  function logic [31:0] owned();
    logic [31:0] v;
    v = '0;
    foreach (m.evts.irq_srcs[x]) v = v | m.evts.irq_srcs[x].bits();
    return v & 32'h0070_0FC0;
  endfunction

  // Every aon_clk cycle: new events of the sources
  function void tick();
    while (last.size() < NBITS * m.evts.irq_srcs.size()) begin
      last.push_back(m.evts.irq_srcs[last.size()/NBITS].count(pos(last.size() % NBITS)));
    end
    foreach (m.evts.irq_srcs[x]) begin
      for (int b = 0; b < NBITS; b++) begin
        int unsigned c;
        c = m.evts.irq_srcs[x].count(pos(b));
        // A count below the last one: the source's models were reset
        if (c > last[x*NBITS+b]) void'(evt.add(b, m.now - EV_SLACK, m.now + EV_SLACK, 1'b1));
        last[x*NBITS+b] = c;
      end
    end
  endfunction

  // A write of one to these IRQ_RAW bits (command n).
  function void cleared(logic [31:0] bits, int n);
    for (int b = 0; b < NBITS; b++) if (bits[pos(b)]) evt.cleared(b, n);
  endfunction

  // Expected IRQ_RAW bits 6 to 11 and 20 to 22 of a read sampled in x_lo .. x_hi, and the bits
  // predicted.
  function void expect_bits(longint x_lo, longint x_hi, output logic [31:0] v,
                            output logic [31:0] mask);
    logic [31:0] own;
    own  = owned();
    v    = '0;
    mask = '0;
    for (int b = 0; b < NBITS; b++) begin
      bit x;
      bit k;
      if (!own[pos(b)]) continue;
      evt.expect_bit(b, x_lo, x_hi, x, k);
      v[pos(b)]    = x;
      mask[pos(b)] = k;
    end
  endfunction
endclass
