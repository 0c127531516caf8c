// Top-level tests written for mutants of the mutant table that no earlier test caught, one class
// per included file, and their selection by name.
`include "arp_test_mut_strb.svh"
`include "arp_test_mut_avgk.svh"
`include "arp_test_mut2_strb.svh"
`include "arp_test_mut2_avstmo.svh"
`include "arp_test_mut2_opprst.svh"
`include "arp_test_mut2_avsent.svh"

// The test named name; null for any other name.
function automatic arp_test_base create_mut_test(string name, arp_env env);
  arp_test_mut_strb    t_mut_strb;
  arp_test_mut_avgk    t_mut_avgk;
  arp_test_mut2_strb   t_mut2_strb;
  arp_test_mut2_avstmo t_mut2_avstmo;
  arp_test_mut2_opprst t_mut2_opprst;
  arp_test_mut2_avsent t_mut2_avsent;
  case (name)
    "mut_strb": begin
      t_mut_strb = new(env);
      return t_mut_strb;
    end
    "mut_avgk": begin
      t_mut_avgk = new(env, name);
      return t_mut_avgk;
    end
    "mut2_strb": begin
      t_mut2_strb = new(env);
      return t_mut2_strb;
    end
    "mut2_avstmo": begin
      t_mut2_avstmo = new(env, name);
      return t_mut2_avstmo;
    end
    "mut2_opprst": begin
      t_mut2_opprst = new(env, name);
      return t_mut2_opprst;
    end
    "mut2_avsent": begin
      t_mut2_avsent = new(env, name);
      return t_mut2_avsent;
    end
    default: return null;
  endcase
endfunction
