// The AVS and governor reference models attached to a PLL, DVFS and thermal test: start() makes
// the DVFS reference model take the points' effective codes and know the AVS step, passes each
// governor request it sees on the request path to the DVFS model as a request of the domain, and
// starts the models; avs_wr and gov_wr write a register of the AVS or governor range and tell
// the model. Used by the AVS and governor tests and by the DVFS measurement with +AVS_GOV.
class arp_avs_ctl;
  arp_env         env;
  arp_pdt_checker chk;
  arp_avs_env     ae;
  arp_avs_ref     avs;
  arp_gov_ref     gov;
  arp_avs_opp_src src;

  function new(arp_env env, arp_pdt_checker chk);
    this.env = env;
    this.chk = chk;
    ae       = env.avs;
    avs      = ae.avs;
    gov      = ae.gov;
    src      = new(chk.regs);
  endfunction

  task start();
    avs.base_src = src;
    ae.start();
    chk.dvfs.avs = avs;
    fork
      forever begin
        @(posedge env.pmu_vif.aon_clk);
        #(2ns);
        for (int k = 0; k < NUM_DVFS; k++) begin
          if (gov.new_req[k] >= 0) begin
            chk.dvfs.set_req(k, gov.new_req[k]);
            gov.new_req[k] = -1;
          end
        end
      end
    join_none
  endtask

  task avs_wr(int unsigned k, logic [7:0] off, logic [31:0] data);
    chk.uwr(avs.addr(k, off), data);
    avs.sw_write(k, off, data);
  endtask

  task gov_wr(int unsigned k, logic [7:0] off, logic [31:0] data);
    chk.uwr(gov.addr(k, off), data);
    gov.sw_write(k, off, data);
  endtask
endclass
