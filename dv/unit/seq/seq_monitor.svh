// Monitor of the sequencer's ports: every cycle it records the responders' side (grant, segment
// acknowledge pins, clock state and deny, reset acknowledge, delay tick) in a history ring and
// turns every output change into events (seq_ev_t), handed to the scoreboard as one batch per
// cycle.
class seq_monitor;
  localparam int unsigned HLEN = 8192;

  virtual seq_if vif;
  int unsigned n_seg[2];

  // history, indexed by cycle modulo HLEN
  bit h_gnt[HLEN];
  bit [3:0] h_ack[2][HLEN];
  int unsigned h_clk[HLEN];
  bit h_den[HLEN];
  bit h_rst[HLEN];
  bit h_tick[HLEN];

  // previous output sample
  bit valid = 0;
  int unsigned p_clk;
  bit p_iso, p_save, p_rest, p_rst, p_areq, p_rel, p_ack, p_fault;
  bit [3:0] p_ctrl;
  bit [3:0] p_en[2];

  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    this.vif = vif;
    n_seg[0] = n_lgc;
    n_seg[1] = n_ram;
  endfunction

  function bit [3:0] smask(int c);
    return 4'((1 << n_seg[c]) - 1);
  endfunction

  function void record(longint unsigned cyc);
    int unsigned k = cyc % HLEN;
    h_gnt[k]    = vif.cb.arb_gnt;
    h_ack[0][k] = vif.cb.lgc_seg_ack & smask(0);
    h_ack[1][k] = vif.cb.ram_seg_ack & smask(1);
    h_clk[k]    = vif.cb.clk_rsp.state;
    h_den[k]    = vif.cb.clk_rsp.denied;
    h_rst[k]    = vif.cb.rst_ack;
    h_tick[k]   = vif.cb.dly_tick;
  endfunction

  function bit [3:0] cur_ctrl();
    return {vif.cb.lgcpwrn, vif.cb.lgcretn, vif.cb.rampwrn, vif.cb.ramretn};
  endfunction

  // Events of this cycle (outputs compared with the previous cycle).
  function void events(ref seq_ev_t b[$]);
    seq_ev_t       e;
    bit      [3:0] en[2];
    b.delete();
    en[0] = vif.cb.lgc_seg_en & smask(0);
    en[1] = vif.cb.ram_seg_en & smask(1);
    if (valid) begin
      if (vif.cb.clk_req.state != p_clk) b.push_back('{EV_CLK, vif.cb.clk_req.state});
      if (vif.cb.iso_en != p_iso) b.push_back('{EV_ISO, vif.cb.iso_en});
      if (vif.cb.ret_save != p_save) b.push_back('{EV_SAVE, vif.cb.ret_save});
      if (vif.cb.ret_restore != p_rest) b.push_back('{EV_RESTORE, vif.cb.ret_restore});
      if (vif.cb.rst_req != p_rst) b.push_back('{EV_RST, vif.cb.rst_req});
      if (cur_ctrl() != p_ctrl) b.push_back('{EV_CTRL, cur_ctrl()});
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < 4; i++)
        if (en[c][i] && !p_en[c][i]) b.push_back('{EV_SEG_ON, c * 8 + i});
        if ((p_en[c] & ~en[c]) != 0) begin
          if (en[c] == 0) b.push_back('{EV_CHAIN_OFF, c});
          else b.push_back('{EV_SEG_BAD, c});
        end
      end
      if (vif.cb.arb_req.req && !p_areq) b.push_back('{EV_AREQ, vif.cb.arb_req.ram});
      if (vif.cb.arb_req.rel && !p_rel) b.push_back('{EV_REL, 0});
      if (vif.cb.rsp.ack && !p_ack) b.push_back('{EV_ACK, vif.cb.rsp.result * 4 + vif.cb.rsp.mode});
      if (vif.cb.rsp.fault && !p_fault)
        b.push_back('{EV_FAULT, vif.cb.rsp.fault_code * 16 + vif.cb.rsp.fault_step});
      if (!vif.cb.rsp.fault && p_fault) b.push_back('{EV_FAULT_CLR, 0});
    end
    p_clk   = vif.cb.clk_req.state;
    p_iso   = vif.cb.iso_en;
    p_save  = vif.cb.ret_save;
    p_rest  = vif.cb.ret_restore;
    p_rst   = vif.cb.rst_req;
    p_ctrl  = cur_ctrl();
    p_en    = en;
    p_areq  = vif.cb.arb_req.req;
    p_rel   = vif.cb.arb_req.rel;
    p_ack   = vif.cb.rsp.ack;
    p_fault = vif.cb.rsp.fault;
    valid   = 1;
  endfunction

  static function string ev_str(seq_ev_e k, int unsigned v);
    case (k)
      EV_CLK:       return $sformatf("CLK(%0d)", v);
      EV_ISO:       return $sformatf("ISO(%0d)", v);
      EV_SAVE:      return $sformatf("SAVE(%0d)", v);
      EV_RESTORE:   return $sformatf("RESTORE(%0d)", v);
      EV_RST:       return $sformatf("RST(%0d)", v);
      EV_CTRL:      return $sformatf("CTRL(%4b)", v);
      EV_SEG_ON:    return $sformatf("SEG_ON(%s%0d)", (v >= 8) ? "ram" : "lgc", v % 8);
      EV_CHAIN_OFF: return $sformatf("CHAIN_OFF(%s)", v ? "ram" : "lgc");
      EV_SEG_BAD:   return $sformatf("PARTIAL_OFF(%s)", v ? "ram" : "lgc");
      EV_AREQ:      return $sformatf("AREQ(ram=%0d)", v);
      EV_REL:       return "REL";
      EV_ACK:       return $sformatf("ACK(result %0d mode %0d)", v / 4, v % 4);
      EV_FAULT:     return $sformatf("FAULT(code %0d step %0d)", v / 16, v % 16);
      default:      return "FAULT_CLR";
    endcase
  endfunction
endclass
