// Top-level tests written for mutants of the mutant table that no earlier test caught, one class
// per included file, and their selection by name.
`include "arp_test_mut_strb.svh"
`include "arp_test_mut_avgk.svh"

// The test named name; null for any other name.
function automatic arp_test_base create_mut_test(string name, arp_env env);
  arp_test_mut_strb t_mut_strb;
  arp_test_mut_avgk t_mut_avgk;
  case (name)
    "mut_strb": begin
      t_mut_strb = new(env);
      return t_mut_strb;
    end
    "mut_avgk": begin
      t_mut_avgk = new(env, name);
      return t_mut_avgk;
    end
    default: return null;
  endcase
endfunction
