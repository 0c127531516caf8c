// Top-level tests of reads behind commands (the register section's ordering rule) and of the
// driver's PLL enable retried after a lock error, one class per included file, and their
// selection by name.
`include "arp_order_pair.svh"
`include "arp_test_order_unit.svh"
`include "arp_test_order_pd.svh"
`include "arp_test_pll_retry.svh"

// The test named name; null for any other name.
function automatic arp_test_base create_order_test(string name, arp_env env);
  arp_test_order_unit t_order_unit;
  arp_test_order_pd   t_order_pd;
  arp_test_pll_retry  t_pll_retry;
  case (name)
    "order_unit": begin
      t_order_unit = new(env, name);
      return t_order_unit;
    end
    "order_pd": begin
      t_order_pd = new(env, name);
      return t_order_pd;
    end
    "pll_retry": begin
      t_pll_retry = new(env, name);
      return t_pll_retry;
    end
    default: return null;
  endcase
endfunction
