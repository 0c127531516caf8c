// Model of the clock generator's output for one setting (source, ratio), from the
// specification: ratio 1 passes the source; an even ratio N has high and low phases of N / 2
// source periods; an odd ratio N > 1 has a high phase of (N - 1) / 2 and a low phase of
// (N + 1) / 2 source periods.
class tb_cg_div_model;
  tb_clk_src   src     [16];
  int unsigned num_src;

  function new(int unsigned num_src);
    this.num_src = num_src;
  endfunction

  function longint hi(int s, int unsigned ratio);
    if (ratio == 1) return src[s].hi_ps;
    return longint'(ratio / 2) * src[s].period_ps();
  endfunction

  function longint lo(int s, int unsigned ratio);
    if (ratio == 1) return src[s].lo_ps;
    return longint'((ratio + 1) / 2) * src[s].period_ps();
  endfunction

  function longint period(int s, int unsigned ratio);
    return hi(s, ratio) + lo(s, ratio);
  endfunction

  // Shorter phase of a setting.
  function longint short_phase(int s, int unsigned ratio);
    return (hi(s, ratio) < lo(s, ratio)) ? hi(s, ratio) : lo(s, ratio);
  endfunction

  // Shorter phase over every source at ratio 1 (used while the setting is not known).
  function longint min_any();
    longint m = -1;
    for (int s = 0; s < num_src; s++) if (m < 0 || short_phase(s, 1) < m) m = short_phase(s, 1);
    return m;
  endfunction

endclass
