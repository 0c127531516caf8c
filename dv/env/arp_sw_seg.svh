// Power-switch segment model: the project's four-phase enable/acknowledge. The acknowledge rises
// a charge time after the enable rises and falls a discharge time after it falls; either can be
// random in a range, and a withheld segment never acknowledges (for the timeout test).
// Called once per aon_clk cycle.
class arp_sw_seg;
  string       name;
  int unsigned weight;  // inrush weight the test programmed for this segment
  int unsigned chg_min;  // charge time range, aon_clk cycles
  int unsigned chg_max;
  int unsigned dis_min;  // discharge time range
  int unsigned dis_max;
  bit          withhold_on;  // never raise the acknowledge
  bit          withhold_off;  // never drop the acknowledge
  logic        ack;
  logic        en_prev;
  int unsigned cnt;
  bit          busy;
  longint      t_en_rise;  // aon cycle of the last enable rise
  longint      t_ack_rise;
  longint      cycle;

  function new(string name);
    this.name    = name;
    weight       = 1;
    chg_min      = 1;
    chg_max      = 1;
    dis_min      = 1;
    dis_max      = 1;
    withhold_on  = 1'b0;
    withhold_off = 1'b0;
    reset();
  endfunction

  function void reset();
    ack        = 1'b0;
    en_prev    = 1'b0;
    cnt        = 0;
    busy       = 1'b0;
    t_en_rise  = -1;
    t_ack_rise = -1;
    cycle      = 0;
  endfunction

  function int unsigned pick(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return $urandom_range(hi, lo);
  endfunction

  function void tick(logic en);
    cycle++;
    if (en === 1'b1 && en_prev !== 1'b1) begin
      t_en_rise = cycle;
      busy      = 1'b1;
      cnt       = pick(chg_min, chg_max);
    end else if (en === 1'b0 && en_prev === 1'b1) begin
      busy = 1'b1;
      cnt  = pick(dis_min, dis_max);
    end
    if (busy) begin
      if (cnt > 1) begin
        cnt--;
      end else if (en === 1'b1 && !withhold_on) begin
        ack        = 1'b1;
        t_ack_rise = cycle;
        busy       = 1'b0;
      end else if (en === 1'b0 && !withhold_off) begin
        ack  = 1'b0;
        busy = 1'b0;
      end
    end
    en_prev = en;
  endfunction
endclass
