// Cover points of last-man-down cluster idle, counted where their cause is decided: every
// transition of the cluster state table (by the cluster model, when the state before and after
// is certain and one cause of the table explains the change, or by the arrival window of a change
// of the cluster domain or member set), each abort stage (by the model, when every state that
// explains an ABORTED record agrees on the stage, at its close or after a PD_STATUS read that
// leaves one stage) and a wake past the point of no return (by the test that saw the transition
// complete and the domain come straight back up). Printed as one COVERAGE line per test for
// dv/cov_check.py.
class arp_cl_cov;

  arp_ref_model m;
  int unsigned  past;  // cluster domain transitions that completed past the point of no return

  function new(arp_ref_model m);
    this.m = m;
    past   = 0;
  endfunction

  function string line(string test);
    string s;
    s = $sformatf("COVERAGE %s cluster transitions:%s; abort stages 1-5:", test, m.clu.cov_line());
    for (int i = 1; i < 6; i++) s = {s, $sformatf(" %0d", m.trans.cov_abort[i])};
    s = {s, $sformatf("; past the point of no return %0d", past)};
    return s;
  endfunction
endclass
