// Functional coverage of the AVS units and the governors: every decision and event of the AVS
// reference model (cp_avs_dec, cp_avs_evt; the up step taken, 1, 2 or 4 codes: cp_avs_up) and
// every decision of the governor reference model (cp_gov_dec). Bin names carry the index; the
// names are in arp_avs_ref::dec_e, the AVS_EVT bit order and arp_gov_ref::gdec_e, and
// dv/cov_check.py checks them over the passing top-level tests.
class arp_avs_cov;
  localparam int unsigned NUM_AVS_DEC = 9;
  localparam int unsigned NUM_AVS_EVT = 4;
  localparam int unsigned NUM_GOV_DEC = 9;

  int          cg_avs_dec_i;
  int          cg_avs_evt_i;
  int          cg_avs_up_i;
  int          cg_gov_dec_i;
  int unsigned n_avs_dec    [NUM_AVS_DEC];
  int unsigned n_avs_evt    [NUM_AVS_EVT];
  int unsigned n_gov_dec    [NUM_GOV_DEC];

  covergroup cg_avs_dec;
    cp_avs_dec: coverpoint cg_avs_dec_i {bins a[] = {[0 : NUM_AVS_DEC - 1]};}
  endgroup

  covergroup cg_avs_evt;
    cp_avs_evt: coverpoint cg_avs_evt_i {bins e[] = {[0 : NUM_AVS_EVT - 1]};}
  endgroup

  // Codes an up step moved the effective code by: 1, 2, 3 or 4 (3 and less than the step: the
  // clamp at vmax)
  covergroup cg_avs_up;
    cp_avs_up: coverpoint cg_avs_up_i {bins u[] = {[1 : 4]};}
  endgroup

  covergroup cg_gov_dec;
    cp_gov_dec: coverpoint cg_gov_dec_i {bins g[] = {[0 : NUM_GOV_DEC - 1]};}
  endgroup

  function new();
    cg_avs_dec = new();
    cg_avs_evt = new();
    cg_avs_up  = new();
    cg_gov_dec = new();
    foreach (n_avs_dec[i]) n_avs_dec[i] = 0;
    foreach (n_avs_evt[i]) n_avs_evt[i] = 0;
    foreach (n_gov_dec[i]) n_gov_dec[i] = 0;
  endfunction

  function void sample_avs_dec(int d);
    cg_avs_dec_i = d;
    cg_avs_dec.sample();
    n_avs_dec[d]++;
  endfunction

  function void sample_avs_evt(int e);
    cg_avs_evt_i = e;
    cg_avs_evt.sample();
    n_avs_evt[e]++;
  endfunction

  function void sample_avs_upstep(int n);
    cg_avs_up_i = n;
    cg_avs_up.sample();
  endfunction

  function void sample_gov_dec(int d);
    cg_gov_dec_i = d;
    cg_gov_dec.sample();
    n_gov_dec[d]++;
  endfunction

  function void report(string test);
    string s;
    s = "";
    foreach (n_avs_dec[i]) s = {s, $sformatf(" %0d", n_avs_dec[i])};
    s = {s, ";"};
    foreach (n_avs_evt[i]) s = {s, $sformatf(" %0d", n_avs_evt[i])};
    s = {s, ";"};
    foreach (n_gov_dec[i]) s = {s, $sformatf(" %0d", n_gov_dec[i])};
    $display("COVERAGE %s avs decisions; events; governor decisions:%s", test, s);
  endfunction
endclass
