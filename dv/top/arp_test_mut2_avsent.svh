// The entry of an AVS round is the domain's target at the round's start (specification:
// adaptive voltage scaling, WAIT: the round's entry is T; AVS_STATUS [7:4] entry of the last
// decision), also when the DVFS target changes as the round ends. Each monitor answers 40
// cycles after its request, the timeout is 0 (none) and the period 128 cycles (so that the AVS
// registers can be read between rounds), the counts inside the band. In each of 64 attempts the
// test waits for a round to start at point a, writes DVFS_REQ to the other point b of two (t and
// t + 1) w cycles later, w = 0 to 63, and waits until the domain is settled at b: the write
// reaches the controller during the round (abandoned), in the cycles of its decision, or after
// it, across the attempts. After each attempt AVS_STATUS, AVS_EVT and AVS_CNT_m are compared
// with the AVS reference model, which takes the entry at the round's start; the DVFS reference
// model follows every step.
class arp_test_mut2_avsent extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned b;
    int unsigned n;
    int unsigned n_dec0;
    localparam int unsigned LATE = 40;
    localparam int unsigned TRIES = 64;
    k = 0;
    t = NUM_OPP / 2 - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, 8, 0);
    for (int m = 0; m < NUM_ROSC; m++) ae.rosc[k][m].late_ns = LATE * AON_PERIOD_PS / 1000;
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * (avs.period_cycles(k) + 400), "first round");
    check_avs(k, "first round");
    n_dec0 = avs.n_dec[k][arp_avs_ref::D_BAND];
    for (int w = 0; w < TRIES; w++) begin
      b = (w % 2 == 0) ? t + 1 : t;
      // A round starts: the request of monitor 0 rises
      n = 0;
      while (env.avs.vif.rosc_req[k][0] !== 1'b0 && n < 4000) begin
        env.wait_cycles(1);
        n++;
      end
      while (env.avs.vif.rosc_req[k][0] !== 1'b1 && n < 4000) begin
        env.wait_cycles(1);
        n++;
      end
      check(n < 4000, $sformatf("attempt %0d: no round started", w));
      env.wait_cycles(w);
      dvfs_req(k, b);
      wait_dvfs(k, 6000, $sformatf("attempt %0d: settled at point %0d", w, b));
      check_avs(k, $sformatf("attempt %0d (DVFS_REQ %0d cycles into the round)", w, w));
    end
    $display("MUT2 AVSENT: %0d attempts, %0d decisions inside the band after the first", TRIES,
             avs.n_dec[k][arp_avs_ref::D_BAND] - n_dec0);
    for (int m = 0; m < NUM_ROSC; m++) ae.rosc[k][m].late_ns = 0;
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check_avs(k, "loop off");
    check_irq("loop off");
    avs_finish();
  endtask
endclass
