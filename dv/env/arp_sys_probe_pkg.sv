// Storage of the DVFS request pulses around the system power-state controller (specification:
// system power-state controller section, "DVFS domains" and the interface table; DVFS controller,
// the request path): the edge times at which a row's request (the controller's
// dvfs_req_valid_o[k]) and a DVFS_REQ write's pulse (the DVFS register file's req_valid_o[k])
// are seen, and every change of each DVFS controller's requested index (its status). The probes
// bound into those units write it; the system state tests read it to know which of two requests
// came first or in the same cycle, which the APB side cannot tell. Expected values still come
// from the specification and the reference models.
package arp_sys_probe_pkg;
  localparam int unsigned MAXK = 4;

  // Edge times of the request pulses, per DVFS domain: SRC 0 a row's, SRC 1 a DVFS_REQ write's
  realtime row_t[MAXK][$];
  realtime sw_t[MAXK][$];
  // Requested index of each DVFS controller (probe instance id in binding order): the edge time
  // at which a new value was first seen, and the value
  int unsigned n_req_probe;
  realtime rq_t[MAXK][$];
  int rq_v[MAXK][$];

  function automatic int unsigned register_req();
    n_req_probe++;
    return n_req_probe - 1;
  endfunction

  function automatic void clear();
    for (int k = 0; k < MAXK; k++) begin
      row_t[k].delete();
      sw_t[k].delete();
      rq_t[k].delete();
      rq_v[k].delete();
    end
  endfunction
endpackage
