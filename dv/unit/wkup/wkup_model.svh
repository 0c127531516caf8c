// Reference model of the wake-up timer and its register range, cycle by cycle, written from the
// specification's rules (Timestamp, Comparators, Registers). step() takes the inputs of cycle t
// (the range's strobes, the comparators' and the power domains' attributes) and moves every
// value to cycle t + 1; the fields hold the values of the current cycle.
class wkup_model;
  int unsigned        ncmp;
  int unsigned        npd;
  bit          [31:0] pd_bits;  // the implemented bits of a domain mask

  bit          [63:0] ts;  // T(t)
  bit          [63:0] tp;  // TP(t) = T(t - 1)
  bit                 en                                                [8];
  bit                 per                                               [8];
  bit          [63:0] val                                               [8];
  bit          [31:0] ival                                              [8];
  bit          [31:0] mask                                              [8];
  bit          [ 1:0] evt                                               [8];
  bit          [31:0] snap_s;
  bit          [31:0] snap_ns;
  bit          [31:0] rdata;
  bit          [ 7:0] match;
  bit          [ 7:0] late;
  bit          [31:0] wake;

  // Counts of the cases the tests must reach
  int unsigned        n_oneshot;
  int unsigned        n_periodic;
  int unsigned        n_late;
  int unsigned        n_catchup;
  int unsigned        n_two;
  int unsigned        n_masked;
  int unsigned        n_sw_hw;
  int unsigned        n_rd_carry;
  int unsigned        n_wake;

  function new(int unsigned ncmp, int unsigned npd);
    this.ncmp    = ncmp;
    this.npd     = npd;
    this.pd_bits = (npd >= 32) ? '1 : ((32'd1 << npd) - 1);
    reset();
  endfunction

  function void reset();
    ts      = '0;
    tp      = '0;
    snap_s  = '0;
    snap_ns = '0;
    rdata   = '0;
    match   = '0;
    late    = '0;
    wake    = '0;
    for (int j = 0; j < 8; j++) begin
      en[j]   = 0;
      per[j]  = 0;
      val[j]  = '0;
      ival[j] = '0;
      mask[j] = '0;
      evt[j]  = '0;
    end
  endfunction

  // The timestamp jumps to t (the bench forces the counter): TP follows as the value before it.
  function void jump(bit [63:0] t);
    ts = t;
    tp = t - 1;
  endfunction

  static function bit is_glb(bit [9:0] a);
    return a[9:6] == 4'h0;
  endfunction

  static function int cmp_of(bit [9:0] a);
    return int'(a[8:5]) - 2;
  endfunction

  static function bit [31:0] merge(bit [31:0] cur, bit [31:0] wd, bit [3:0] strb);
    bit [31:0] m;
    m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (cur & ~m) | (wd & m);
  endfunction

  // Read data of address a in the current cycle
  function bit [31:0] read_val(bit [9:0] a);
    int j;
    if (is_glb(a)) begin
      case (a[5:0])
        6'h00, 6'h08: return ts[31:0];
        6'h04:        return snap_s;
        6'h0C:        return snap_ns;
        default:      return '0;
      endcase
    end
    j = cmp_of(a);
    case (a[4:0])
      5'h00:   return {30'd0, per[j], en[j]};
      5'h04:   return val[j][31:0];
      5'h08:   return val[j][63:32];
      5'h0C:   return ival[j];
      5'h10:   return mask[j];
      5'h14:   return {30'd0, evt[j]};
      default: return '0;
    endcase
  endfunction

  function void step(bit wr, bit rd, bit [9:0] a, bit [3:0] strb, bit [31:0] wd, bit [7:0] cns,
                     bit [31:0] pns);
    bit [ 7:0] hit;
    bit [ 7:0] past;
    bit [31:0] wk;
    bit [ 7:0] n_en;
    bit [ 7:0] n_per;
    bit [63:0] n_val [8];
    bit [31:0] n_ival[8];
    bit [31:0] n_mask[8];
    bit [ 1:0] n_evt [8];
    int        wj;
    bit [ 4:0] off;
    wj   = (wr && !is_glb(a)) ? cmp_of(a) : -1;
    off  = a[4:0];
    // Rule 1: compare with the previous cycle's timestamp
    hit  = '0;
    past = '0;
    wk   = '0;
    for (int j = 0; j < ncmp; j++) begin
      hit[j]  = en[j] && (tp >= val[j]);
      past[j] = (tp != val[j]);
      // Rule 2: a non-secure comparator's mask has no effect on a secure domain
      if (hit[j]) begin
        bit [31:0] eff;
        eff = mask[j] & pd_bits & (cns[j] ? pns : '1);
        if (eff != (mask[j] & pd_bits)) n_masked++;
        wk |= eff;
      end
    end
    // Reads take this cycle's values; a low word's read loads its pair's snapshot
    if (rd) begin
      rdata = read_val(a);
      if (a == 10'h000) snap_s = ts[63:32];
      if (a == 10'h008) snap_ns = ts[63:32];
      if ((a == 10'h000 || a == 10'h008) && ts[31:0] == 32'h0) n_rd_carry++;
    end
    // Registers
    for (int j = 0; j < ncmp; j++) begin
      bit [63:0] adv_v;
      bit [ 1:0] clr;
      bit        adv;
      adv      = hit[j] && per[j];
      adv_v    = val[j] + ((ival[j] == 0) ? 64'd1 : 64'(ival[j]));
      n_en[j]  = en[j];
      n_per[j] = per[j];
      // Rules 3 and 5: a one-shot hit clears the enable; a WK_CTRL write in that cycle wins
      if (wj == j && off == 5'h00 && strb[0]) begin
        n_en[j]  = wd[0];
        n_per[j] = wd[1];
        if (hit[j] && !per[j]) n_sw_hw++;
      end else if (hit[j] && !per[j]) begin
        n_en[j] = 0;
      end
      // Rules 4 and 5: a periodic hit advances the value; a write in that cycle takes its bytes
      // onto the advanced value
      n_val[j] = adv ? adv_v : val[j];
      if (wj == j && off == 5'h04) begin
        n_val[j][31:0] = merge(n_val[j][31:0], wd, strb);
        if (adv) n_sw_hw++;
      end else if (adv) begin
        n_val[j][31:0] = adv_v[31:0];
      end
      if (wj == j && off == 5'h08) begin
        n_val[j][63:32] = merge(n_val[j][63:32], wd, strb);
        if (adv) n_sw_hw++;
      end else if (adv) begin
        n_val[j][63:32] = adv_v[63:32];
      end
      n_ival[j] = (wj == j && off == 5'h0C) ? merge(ival[j], wd, strb) : ival[j];
      n_mask[j] = (wj == j && off == 5'h10) ? (merge(mask[j], wd, strb) & pd_bits) : mask[j];
      // Events: set from this cycle's match and late outputs, write one to clear, set wins
      clr       = (wj == j && off == 5'h14) ? (wd[1:0] & {2{strb[0]}}) : 2'b00;
      n_evt[j]  = (evt[j] & ~clr) | {late[j], match[j]};
      if (hit[j]) begin
        if (per[j]) n_periodic++;
        else n_oneshot++;
        if (past[j]) n_late++;
        if (per[j] && match[j]) n_catchup++;
      end
    end
    if (!$onehot0(hit)) n_two++;
    if (wk != 0) n_wake++;
    for (int j = 0; j < ncmp; j++) begin
      en[j]   = n_en[j];
      per[j]  = n_per[j];
      val[j]  = n_val[j];
      ival[j] = n_ival[j];
      mask[j] = n_mask[j];
      evt[j]  = n_evt[j];
    end
    // Rule 2: the outputs of a hit are in the next cycle
    match = hit;
    late  = hit & past;
    wake  = wk;
    tp    = ts;
    ts    = ts + 1;
  endfunction
endclass
