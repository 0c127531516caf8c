// Reference model of the switch sequencer, written from the specification's sequence section
// and the paper "Low Power Design Using Arm Low Power IP Components", Section 6.2: Tables 1 and
// 2 (the controls after each step), Table 3 (the step lists of the pairs it lists) and the
// specification's direct lists for the downward pairs Table 3 omits. It does not use the
// design's package tables. For one request it builds the ordered list of expected event groups:
// clock requests, isolation, save and restore, reset, each step's controls, segment enables in
// index order under arbiter grants, releases, and the delays and waits between them. The up path
// overlaps stages as the sequence section states: the next segment's grant is requested while the
// current acknowledge is in flight, the clocks open with the first RAM step, and the acknowledge
// comes with isolation off, before the clocks report RUN.
class seq_ref_model;
  // mode encodings and step indices (the delay table index) are the package's enumerations
  localparam int M_OFF = 0;
  localparam int M_MEM = 1;
  localparam int M_FULL = 2;
  localparam int M_ON = 3;

  int unsigned n_seg[ 2];  // segments of the logic (0) and RAM (1) chains
  int unsigned dly  [16];  // delay ticks per step index

  // control state: [chain] pwrn, retn
  bit          pwrn [ 2];
  bit          retn [ 2];
  bit          iso;

  function new(int unsigned n_lgc, int unsigned n_ram);
    n_seg[0] = n_lgc;
    n_seg[1] = n_ram;
  endfunction

  static function string mode_name(int m);
    case (m)
      M_OFF:   return "OFF";
      M_MEM:   return "MEM_RET";
      M_FULL:  return "FULL_RET";
      default: return "ON";
    endcase
  endfunction

  // The four controls of a mode (the specification's mode table), {lgcpwrn, lgcretn, rampwrn,
  // ramretn}.
  static function bit [3:0] mode_ctrl(int m);
    case (m)
      M_ON:    return 4'b0101;
      M_FULL:  return 4'b1010;
      M_MEM:   return 4'b1110;
      default: return 4'b1111;
    endcase
  endfunction

  function void set_mode(int m);
    bit [3:0] c = mode_ctrl(m);
    pwrn[0] = c[3];
    retn[0] = c[2];
    pwrn[1] = c[1];
    retn[1] = c[0];
    iso     = (m != M_ON);
  endfunction

  function bit [3:0] ctrl();
    return {pwrn[0], retn[0], pwrn[1], retn[1]};
  endfunction

  // Step of Tables 1 and 2: chain, and the controls after it.
  typedef struct {
    int    idx;    // arp_step_e value (delay index)
    int    chain;  // 0 logic, 1 RAM
    bit    pwrn;
    bit    retn;
    string name;
  } step_t;

  static function step_t mk(int idx, int chain, bit pwrn, bit retn, string name);
    step_t s;
    s.idx   = idx;
    s.chain = chain;
    s.pwrn  = pwrn;
    s.retn  = retn;
    s.name  = name;
    return s;
  endfunction

  // Table 1 (logic) and Table 2 (RAM): lgcpwrn/lgcretn or rampwrn/ramretn after the step.
  static function step_t step_of(string name);
    case (name)
      "LGC_ON":        return mk(arp_pkg::STEP_LGC_ON, 0, 0, 1, name);
      "LGC_OFF":       return mk(arp_pkg::STEP_LGC_OFF, 0, 1, 1, name);
      "LGC_ON_ONRET":  return mk(arp_pkg::STEP_LGC_ON_ONRET, 0, 0, 0, name);
      "LGC_ONRET_RET": return mk(arp_pkg::STEP_LGC_ONRET_RET, 0, 1, 0, name);
      "LGC_RET_ONRET": return mk(arp_pkg::STEP_LGC_RET_ONRET, 0, 0, 0, name);
      "LGC_ONRET_ON":  return mk(arp_pkg::STEP_LGC_ONRET_ON, 0, 0, 1, name);
      "RAM_ON":        return mk(arp_pkg::STEP_RAM_ON, 1, 0, 1, name);
      "RAM_OFF":       return mk(arp_pkg::STEP_RAM_OFF, 1, 1, 1, name);
      "RAM_ON_ONRET":  return mk(arp_pkg::STEP_RAM_ON_ONRET, 1, 0, 0, name);
      "RAM_ONRET_RET": return mk(arp_pkg::STEP_RAM_ONRET_RET, 1, 1, 0, name);
      "RAM_RET_ONRET": return mk(arp_pkg::STEP_RAM_RET_ONRET, 1, 0, 0, name);
      "RAM_ONRET_ON":  return mk(arp_pkg::STEP_RAM_ONRET_ON, 1, 0, 1, name);
      default:         $fatal(1, "unknown step %s", name);
    endcase
    return mk(0, 0, 1, 1, name);
  endfunction

  // Step names of a direct pair: Table 3 and the specification's downward pairs.
  static function void steps_of(int from, int to, ref string l[$]);
    l.delete();
    if (from == M_OFF && to == M_ON) l = '{"LGC_ON", "RAM_ON"};
    else if (from == M_FULL && to == M_ON)
      l = '{"LGC_RET_ONRET", "LGC_ONRET_ON", "RAM_RET_ONRET", "RAM_ONRET_ON"};
    else if (from == M_MEM && to == M_ON) l = '{"LGC_ON", "RAM_RET_ONRET", "RAM_ONRET_ON"};
    else if (from == M_ON && to == M_OFF) l = '{"RAM_OFF", "LGC_OFF"};
    else if (from == M_ON && to == M_FULL)
      l = '{"RAM_ON_ONRET", "RAM_ONRET_RET", "LGC_ON_ONRET", "LGC_ONRET_RET"};
    else if (from == M_ON && to == M_MEM) l = '{"RAM_ON_ONRET", "RAM_ONRET_RET", "LGC_OFF"};
    else if (from == M_FULL && to == M_MEM) l = '{"LGC_OFF"};
    else if (from == M_FULL && to == M_OFF) l = '{"RAM_OFF", "LGC_OFF"};
    else if (from == M_MEM && to == M_OFF) l = '{"RAM_OFF"};
    else $fatal(1, "no direct list for %s -> %s", mode_name(from), mode_name(to));
  endfunction

  static function bit via_on(int from, int to);
    return (from == M_OFF && (to == M_MEM || to == M_FULL)) || (from == M_MEM && to == M_FULL);
  endfunction

  // ----------------------------------------------------------------------------------------
  // List building. The pending delay / wait of the next group are carried in nd / nw / na.
  int          nd;
  seq_wait_e   nw;
  int unsigned na;

  int          cur_step = -1;

  function seq_grp grp(ref seq_grp l[$], input string what);
    seq_grp g = new(what);
    g.step = cur_step;
    l.push_back(g);
    return g;
  endfunction

  // adds one event carrying the pending delay and wait; a pending delay of zero with no wait
  // adds no cycle ("a delay of zero adds no cycle"), so the group may start in the cycle of the
  // previous group's last event
  function void ev1(seq_grp g, seq_ev_e k, int unsigned v);
    g.add(k, v, nd, nw, na);
    if (nd == 0 && nw == W_NONE) g.may_share = 1;
  endfunction

  function void clear_pending();
    nd = -1;
    nw = W_NONE;
    na = 0;
  endfunction

  // The switch steps of a pair. open_at_ram: going up, CLKD_OPEN is requested in the cycle the
  // first RAM step starts (every logic step has completed with its delay).
  function void steps(ref seq_grp l[$], input int from, input int to, input bit open_at_ram = 0);
    string names      [$];
    bit    opened = 0;
    steps_of(from, to, names);
    foreach (names[k]) begin
      step_t        s = step_of(names[k]);
      int           c = s.chain;
      seq_grp       g;
      bit     [3:0] nc;
      bit           was_pwrn = pwrn[c];
      bit           open_now = open_at_ram && !opened && c == 1;
      cur_step = s.idx;
      pwrn[c]  = s.pwrn;
      retn[c]  = s.retn;
      nc       = ctrl();
      if (open_now) opened = 1;
      if (was_pwrn && !s.pwrn) begin
        // power switch on: one segment at a time under a grant; while a segment's acknowledge
        // is awaited the next segment's grant is requested (from the second cycle after the
        // enabling grant), and the next enable rises once both that grant and the current
        // acknowledge have been seen
        g = grp(l, {s.name, " request segment 0"});
        ev1(g, EV_AREQ, c);
        clear_pending();
        if (open_now) begin
          // requested when the first RAM step starts (its request flop and the clock request
          // flop may be a cycle apart): not before it, within the latency bound after it
          g           = grp(l, "clocks open");
          g.may_share = 1;
          g.add(EV_CLK, arp_pkg::CLKD_OPEN);
        end
        for (int unsigned i = 0; i < n_seg[c]; i++) begin
          g            = grp(l, $sformatf("%s enable segment %0d", s.name, i));
          g.same_cycle = 1;
          if (i == 0) begin
            g.add(EV_SEG_ON, c * 8 + i, -1, W_GNT, 0);
            g.add(EV_CTRL, nc, -1, W_GNT, 0);
          end else begin
            g.may_share = 1;
            g.add(EV_SEG_ON, c * 8 + i, -1, W_ACK_HI, c * 8 + i - 1);
            g.add_wait2(W_GNT_HELD, c);
          end
          if (i + 1 < n_seg[c]) begin
            // requested once segment i is enabled, two cycles after its grant at the earliest:
            // it may share the cycle of the enable
            g           = grp(l, $sformatf("%s request segment %0d", s.name, i + 1));
            g.may_share = 1;
            g.add(EV_AREQ, c);
          end
          g = grp(l, $sformatf("%s release segment %0d", s.name, i));
          g.add(EV_REL, 0, -1, W_ACK_HI, c * 8 + i);
        end
        nd = dly[s.idx];
      end else if (!was_pwrn && s.pwrn) begin
        // power switch off: every enable of the chain with pwrn in one cycle
        g            = grp(l, {s.name, " chain off"});
        g.same_cycle = 1;
        g.add(EV_CTRL, nc, nd, nw, na);
        g.add(EV_CHAIN_OFF, c, nd, nw, na);
        if (nd == 0 && nw == W_NONE) g.may_share = 1;
        clear_pending();
        nd = dly[s.idx];
        nw = W_CHAIN_LO;
        na = c;
      end else begin
        // retention only
        g = grp(l, {s.name, " retention"});
        ev1(g, EV_CTRL, nc);
        clear_pending();
        if (open_now) begin
          g           = grp(l, "clocks open");
          g.may_share = 1;
          g.add(EV_CLK, arp_pkg::CLKD_OPEN);
        end
        nd = dly[s.idx];
      end
    end
    if (open_at_ram && !opened) $fatal(1, "reference model: no RAM step going up");
    cur_step = -1;
  endfunction

  // Going down from ON to a lower mode (one half). The clocks must report RUN first (after an
  // up sequence the sequencer takes no request until they do).
  function void down(ref seq_grp l[$], input int to);
    seq_grp g;
    g = grp(l, "clocks stop");
    g.add(EV_CLK, arp_pkg::CLKD_STOP, nd, W_CLK_RUN, 0);
    clear_pending();
    g = grp(l, "isolation on");
    g.add(EV_ISO, 1, -1, W_CLK, arp_pkg::CLKD_STOP);
    iso = 1;
    nd  = dly[arp_pkg::STEP_ISO];
    if (to == M_FULL) begin
      g = grp(l, "retention save");
      ev1(g, EV_SAVE, 1);
      clear_pending();
      nd = dly[arp_pkg::STEP_SAVE];
      g  = grp(l, "retention save end");
      ev1(g, EV_SAVE, 0);
      clear_pending();
    end
    g           = grp(l, "reset on");
    // rst_req is a request to the reset controller, which asserts the reset from its own flop:
    // it may rise in the cycle the save strobe falls
    g.may_share = (to == M_FULL);
    ev1(g, EV_RST, 1);
    clear_pending();
    nw = W_RST;
    na = 1;
    steps(l, M_ON, to);
  endfunction

  // Going up from a lower mode to ON (one half): the switch steps, with the clocks opening at the
  // first RAM step; restore (FULL_RET) and reset release once every step with its delay is done
  // and the clocks report OPEN; CLKD_RUN in the cycle the reset acknowledge is seen low, and the
  // isolation delay from that cycle, then isolation off; with ack, the acknowledge DONE in the
  // cycle isolation goes off (the clock Q-Channels may still be exiting).
  function void up(ref seq_grp l[$], input int from, input bit ack);
    seq_grp g;
    steps(l, from, M_ON, 1);
    nw = W_CLK;
    na = arp_pkg::CLKD_OPEN;
    if (from == M_FULL) begin
      g = grp(l, "retention restore");
      ev1(g, EV_RESTORE, 1);
      clear_pending();
      nd = dly[arp_pkg::STEP_RESTORE];
      g  = grp(l, "retention restore end");
      ev1(g, EV_RESTORE, 0);
      clear_pending();
    end
    g           = grp(l, "reset release");
    // the release goes through the reset controller's synchronizers: rst_req may fall in the
    // cycle the restore strobe falls
    g.may_share = (from == M_FULL);
    ev1(g, EV_RST, 0);
    clear_pending();
    g = grp(l, "clocks run");
    g.add(EV_CLK, arp_pkg::CLKD_RUN, -1, W_RST, 0);
    g           = grp(l, "isolation off");
    g.may_share = 1;
    g.add(EV_ISO, 0, dly[arp_pkg::STEP_ISO], W_RST, 0);
    if (ack) begin
      g.same_cycle = 1;
      // the mode in the answer reads ON only once the clocks run: the result is compared, the
      // mode is checked by the scoreboard until it reads ON
      g.add(EV_ACK, arp_pkg::RES_DONE * 4 + M_ON, dly[arp_pkg::STEP_ISO], W_RST, 0, 32'hFFFF_FFFC);
    end
    iso = 0;
  endfunction

  // Expected groups of one request from `from` to `to`; deny: the clock controller denies the
  // stop (only from ON to a lower mode).
  function void build(ref seq_grp l[$], input int from, input int to, input bit deny);
    seq_grp g;
    l.delete();
    set_mode(from);
    clear_pending();
    if (from == to) begin
      g = grp(l, "acknowledge (same mode)");
      // in ON, no request is taken before the clocks report RUN
      if (from == M_ON) g.add(EV_ACK, arp_pkg::RES_DONE * 4 + to, -1, W_CLK_RUN, 0);
      else g.add(EV_ACK, arp_pkg::RES_DONE * 4 + to);
      return;
    end
    if (deny) begin
      g = grp(l, "clocks stop");
      g.add(EV_CLK, arp_pkg::CLKD_STOP, -1, W_CLK_RUN, 0);
      g = grp(l, "clocks run after the deny");
      g.add(EV_CLK, arp_pkg::CLKD_RUN, -1, W_DENIED, 0);
      g           = grp(l, "acknowledge DENIED");
      g.may_share = 1;
      g.add(EV_ACK, arp_pkg::RES_DENIED * 4 + from, -1, W_CLK, arp_pkg::CLKD_RUN);
      return;
    end
    if (from == M_ON) begin
      down(l, to);
    end else if (to == M_ON) begin
      // the acknowledge is part of the up half
      up(l, from, 1);
      if (ctrl() != mode_ctrl(to))
        $fatal(1, "reference model: controls %b after the up half", ctrl());
      return;
    end else if (via_on(from, to)) begin
      up(l, from, 0);
      down(l, to);
    end else begin
      steps(l, from, to);
    end
    if (ctrl() != mode_ctrl(to))
      $fatal(
          1,
          "reference model: controls %b after %s -> %s, mode table %b",
          ctrl(),
          mode_name(
              from
          ),
          mode_name(
              to
          ),
          mode_ctrl(
              to
          )
      );
    g           = grp(l, "acknowledge DONE");
    g.may_share = 1;
    ev1(g, EV_ACK, arp_pkg::RES_DONE * 4 + to);
  endfunction
endclass
