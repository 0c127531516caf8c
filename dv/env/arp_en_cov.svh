// Functional coverage of the energy unit (specification: energy counters and budget throttling,
// cover points): each budget decision kind (lowered, over at the floor, raised, hold, under
// counting, under at the top) and each state class a domain entered (OFF, MEM_RET, FULL_RET,
// ON_RUN, ON_IDLE), sampled by the energy reference model; dv/cov_check.py checks the bins.
class arp_en_cov;
  int          cg_dec_i;
  int          cg_cls_i;
  int unsigned dec_hits [6];
  int unsigned cls_hits [5];

  covergroup cg_en_dec;
    cp_en_dec: coverpoint cg_dec_i {bins d[] = {[0 : 5]};}
  endgroup

  covergroup cg_en_cls;
    cp_en_cls: coverpoint cg_cls_i {bins c[] = {[0 : 4]};}
  endgroup

  function new();
    cg_en_dec = new();
    cg_en_cls = new();
    foreach (dec_hits[i]) dec_hits[i] = 0;
    foreach (cls_hits[i]) cls_hits[i] = 0;
  endfunction

  function void sample_dec(int d);
    cg_dec_i = d;
    cg_en_dec.sample();
    dec_hits[d]++;
  endfunction

  function void sample_cls(int c);
    cg_cls_i = c;
    cg_en_cls.sample();
    cls_hits[c]++;
  endfunction

  function string text();
    string s;
    s = "decisions lowered/floor/raised/hold/under counting/under at the top:";
    foreach (dec_hits[i]) s = {s, $sformatf(" %0d", dec_hits[i])};
    s = {s, "; classes entered OFF/MEM_RET/FULL_RET/ON_RUN/ON_IDLE:"};
    foreach (cls_hits[i]) s = {s, $sformatf(" %0d", cls_hits[i])};
    return s;
  endfunction
endclass
