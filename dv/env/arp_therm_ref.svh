// Reference model of the thermal manager (specification: thermal manager): per sensor the
// sampling handshake (period, timeout and the failed flag), the average of 2^k samples taken from
// the data pins at each acknowledge, the warm / hot / critical flags with their bands, the level
// and the events; per DVFS domain the cap over the mapped enabled sensors (a failed sensor counts
// as hot), handed to the DVFS reference; and the emergency sequence (start by a critical flag or
// TH_TRIG, DVFS to point 0, masked domains OFF, trip, or the trip timeout). It predicts TS_STATUS,
// TH_STATUS and the event registers, and gives the checker the step the trip may come in.
class arp_therm_ref;
  // Event bit positions (specification: registers of the range)
  localparam int unsigned E_TH_EVT0_WARM_ENTER = 0;
  localparam int unsigned E_TH_EVT0_WARM_LEAVE = 8;
  localparam int unsigned E_TH_EVT0_HOT_ENTER = 16;
  localparam int unsigned E_TH_EVT0_HOT_LEAVE = 24;
  localparam int unsigned E_TH_EVT1_CRIT = 0;
  localparam int unsigned E_TH_EVT1_FAILED = 8;
  localparam int unsigned E_TH_EVT1_STARTED = 16;
  localparam int unsigned E_TH_EVT1_DVFS_LOW = 17;
  localparam int unsigned E_TH_EVT1_PD_OFF = 18;
  localparam int unsigned E_TH_EVT1_TRIP = 19;
  localparam int TL_NORMAL = 0;
  localparam int TL_WARM = 1;
  localparam int TL_HOT = 2;
  localparam int TL_CRIT = 3;
  localparam int unsigned SYNC_SLACK = 4;

  arp_pdt_regs regs;
  arp_dvfs_ref dvfs;
  string tag;
  // Per sensor
  bit en[NUM_SENSOR];
  int unsigned kavg[NUM_SENSOR];
  longint acc[NUM_SENSOR];
  int unsigned nacc[NUM_SENSOR];
  int avg[NUM_SENSOR];
  bit valid[NUM_SENSOR];
  bit f_warm[NUM_SENSOR];
  bit f_hot[NUM_SENSOR];
  bit f_crit[NUM_SENSOR];
  bit failed[NUM_SENSOR];
  bit reached_crit[NUM_SENSOR];
  longint t_req[NUM_SENSOR];
  longint t_req_prev[NUM_SENSOR];
  longint t_ack_fall[NUM_SENSOR];
  longint t_en[NUM_SENSOR];  // last enable (TH_CTRL write)
  longint t_dis[NUM_SENSOR];  // last disable
  bit req_open[NUM_SENSOR];  // request high, acknowledge not yet seen
  logic req_q[NUM_SENSOR];
  logic ack_q[NUM_SENSOR];
  int unsigned n_avg[NUM_SENSOR];
  int unsigned n_samples[NUM_SENSOR];
  int avgs[NUM_SENSOR][$];  // every average computed, in order
  // Events
  logic [31:0] evt0;
  logic [31:0] evt1;
  logic [3:0] irq;  // IRQ_THERM_WARN, _HOT, _CRIT, IRQ_SENSOR_FAIL expected set
  int unsigned n_irq[4];  // events that set each of those bits since reset
  // Emergency
  int step;  // arp_emg_step_e value
  bit by_trig;
  bit by_timeout;
  longint t_start;
  longint t_step;
  logic [31:0] emg_mask;
  bit pd_off_ok;  // every masked domain settled OFF (set by the checker)
  int cap_k[NUM_DVFS];
  longint now;
  int unsigned n_errors;

  function new(arp_pdt_regs regs, arp_dvfs_ref dvfs);
    this.regs = regs;
    this.dvfs = dvfs;
    tag       = "THERMAL REF";
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < NUM_SENSOR; s++) begin
      en[s]           = 1'b0;
      kavg[s]         = 2;
      failed[s]       = 1'b0;
      reached_crit[s] = 1'b0;
      t_req[s]        = -1;
      t_req_prev[s]   = -1;
      t_ack_fall[s]   = -1;
      t_en[s]         = -1;
      t_dis[s]        = -1000;
      req_open[s]     = 1'b0;
      req_q[s]        = 1'b0;
      ack_q[s]        = 1'b0;
      n_avg[s]        = 0;
      n_samples[s]    = 0;
      avgs[s].delete();
      clear_sensor(s);
    end
    evt0       = '0;
    evt1       = '0;
    irq        = '0;
    n_irq      = '{default: 0};
    step       = 0;
    by_trig    = 1'b0;
    by_timeout = 1'b0;
    t_start    = 0;
    t_step     = 0;
    emg_mask   = '0;
    pd_off_ok  = 1'b0;
    for (int k = 0; k < NUM_DVFS; k++) cap_k[k] = NUM_OPP - 1;
    now      = 0;
    n_errors = 0;
  endfunction

  function void clear_sensor(int unsigned s);
    acc[s]    = 0;
    nacc[s]   = 0;
    avg[s]    = 0;
    valid[s]  = 1'b0;
    f_warm[s] = 1'b0;
    f_hot[s]  = 1'b0;
    f_crit[s] = 1'b0;
  endfunction

  function void err(string msg);
    n_errors++;
    $error("%s: %s", tag, msg);
  endfunction

  // ---- Configuration -----------------------------------------------------------------------
  function int unsigned period();
    return regs.get_rw(regs.th_addr(arp_pdt_regs::TH_PERIOD)) [15:0];
  endfunction

  function int unsigned s_timeout();
    return regs.get_rw(regs.th_addr(arp_pdt_regs::TH_PERIOD)) [31:16];
  endfunction

  function int unsigned thr(int unsigned s, int l);
    logic [31:0] t;
    logic [31:0] c;
    t = regs.get_rw(regs.ts_addr(s, arp_pdt_regs::TS_THR));
    c = regs.get_rw(regs.ts_addr(s, arp_pdt_regs::TS_CRIT));
    case (l)
      TL_WARM: return t[9:0];
      TL_HOT:  return t[25:16];
      default: return c[9:0];
    endcase
  endfunction

  function int unsigned band(int unsigned s, int l);
    logic [31:0] h;
    h = regs.get_rw(regs.ts_addr(s, arp_pdt_regs::TS_HYST));
    case (l)
      TL_WARM: return h[7:0];
      TL_HOT:  return h[15:8];
      default: return h[23:16];
    endcase
  endfunction

  // TH_PERIOD about to be written: the request due under the old period may still come at it
  function void period_written(int unsigned old_period);
    for (int s = 0; s < NUM_SENSOR; s++) t_en[s] = now + old_period;
  endfunction

  // TH_CTRL written (the test calls this when the write completes): enables and k
  function void ctrl_written();
    logic [31:0] v;
    v = regs.get_rw(regs.th_addr(arp_pdt_regs::TH_CTRL));
    for (int s = 0; s < NUM_SENSOR; s++) begin
      if (!v[s] && en[s]) begin
        clear_sensor(s);
        failed[s] = 1'b0;
        t_dis[s]  = now;
      end
      if (v[s] && !en[s]) begin
        // A new enable: the accumulation starts afresh, the first request may come at once
        acc[s]  = 0;
        nacc[s] = 0;
        t_en[s] = now;
      end
      if (v[10:8] != kavg[s]) begin
        acc[s]  = 0;
        nacc[s] = 0;
      end
      en[s]   = v[s];
      kavg[s] = v[10:8];
    end
    update_caps();
  endfunction

  function int level(int unsigned s);
    if (f_crit[s]) return TL_CRIT;
    if (f_hot[s]) return TL_HOT;
    if (f_warm[s]) return TL_WARM;
    return TL_NORMAL;
  endfunction

  function void set_evt0(int unsigned b, int unsigned irq_i);
    evt0[b]    = 1'b1;
    irq[irq_i] = 1'b1;
    n_irq[irq_i]++;
  endfunction

  function void set_evt1(int unsigned b, int unsigned irq_i);
    evt1[b]    = 1'b1;
    irq[irq_i] = 1'b1;
    n_irq[irq_i]++;
  endfunction

  // One flag: set at or above the threshold, clear when average + band < threshold
  function bit flag_next(bit f, int a, int unsigned t, int unsigned b);
    if (a >= int'(t)) return 1'b1;
    if (a + int'(b) < int'(t)) return 1'b0;
    return f;
  endfunction

  function void new_average(int unsigned s, int a);
    bit w;
    bit h;
    bit c;
    avg[s]   = a;
    valid[s] = 1'b1;
    n_avg[s]++;
    avgs[s].push_back(a);
    w = flag_next(f_warm[s], a, thr(s, TL_WARM), band(s, TL_WARM));
    h = flag_next(f_hot[s], a, thr(s, TL_HOT), band(s, TL_HOT));
    c = flag_next(f_crit[s], a, thr(s, TL_CRIT), band(s, TL_CRIT));
    if (w && !f_warm[s]) set_evt0(E_TH_EVT0_WARM_ENTER + s, 0);
    if (!w && f_warm[s]) set_evt0(E_TH_EVT0_WARM_LEAVE + s, 0);
    if (h && !f_hot[s]) set_evt0(E_TH_EVT0_HOT_ENTER + s, 1);
    if (!h && f_hot[s]) set_evt0(E_TH_EVT0_HOT_LEAVE + s, 1);
    if (c && !f_crit[s]) begin
      set_evt1(E_TH_EVT1_CRIT + s, 2);
      reached_crit[s] = 1'b1;
      start_emergency(1'b0);
    end
    f_warm[s] = w;
    f_hot[s]  = h;
    f_crit[s] = c;
    update_caps();
  endfunction

  function void update_caps();
    logic [31:0] map;
    logic [31:0] capw;
    map  = regs.get_rw(regs.th_addr(arp_pdt_regs::TH_MAP));
    capw = regs.get_rw(regs.th_addr(arp_pdt_regs::TH_CAP));
    for (int k = 0; k < NUM_DVFS; k++) begin
      int worst;
      int c;
      worst = TL_NORMAL;
      for (int s = 0; s < NUM_SENSOR; s++) begin
        int l;
        if (!en[s] || !map[4*s+k]) continue;
        l = level(s);
        if (failed[s] && l < TL_HOT) l = TL_HOT;
        if (l > worst) worst = l;
      end
      if (worst >= TL_HOT) c = capw[8*k+4+:4];
      else if (worst == TL_WARM) c = capw[8*k+:4];
      else c = NUM_OPP - 1;
      if (c != cap_k[k]) begin
        cap_k[k] = c;
        dvfs.set_cap(k, c);
      end
    end
  endfunction

  function void start_emergency(bit trig);
    if (step != 0) return;
    step    = 1;
    by_trig = trig;
    t_start = now;
    t_step  = now;
    set_evt1(E_TH_EVT1_STARTED, 2);
    dvfs.set_emerg(1'b1);
  endfunction

  function int unsigned trip_timeout();
    return 16 * regs.get_rw(regs.th_addr(arp_pdt_regs::TH_EMG_TIMING)) [15:0];
  endfunction

  // ---- Per-cycle observation ----------------------------------------------------------------
  function void tick(longint t, logic [NUM_SENSOR-1:0] req, logic [NUM_SENSOR-1:0] ack,
                     logic [NUM_SENSOR-1:0][9:0] data);
    now = t;
    for (int s = 0; s < NUM_SENSOR; s++) begin
      bit rise;
      bit arise;
      bit afall;
      rise  = req[s] === 1'b1 && req_q[s] !== 1'b1;
      arise = ack[s] === 1'b1 && ack_q[s] !== 1'b1;
      afall = ack[s] !== 1'b1 && ack_q[s] === 1'b1;
      if (rise) begin
        // A disable takes effect a few cycles after its APB write completes
        if (!en[s] && now - t_dis[s] > 16) err($sformatf("sensor %0d: request while disabled", s));
        // The period counts from the previous request's start (in this enable)
        if (t_req[s] >= t_en[s] && period() > 0 && now - t_req[s] < longint'(period())) begin
          err($sformatf(
              "sensor %0d: request %0d cycles after the previous one, period %0d",
              s,
              now - t_req[s],
              period()
              ));
        end
        t_req_prev[s] = t_req[s];
        t_req[s]      = now;
        req_open[s]   = 1'b1;
      end
      if (arise && req_open[s]) begin
        req_open[s] = 1'b0;
        n_samples[s]++;
        if (en[s]) begin
          acc[s] += data[s];
          nacc[s]++;
          if (nacc[s] == (1 << kavg[s])) begin
            new_average(s, int'(acc[s] >> kavg[s]));
            acc[s]  = 0;
            nacc[s] = 0;
          end
        end
      end
      if (afall) t_ack_fall[s] = now;
      // Failed in the timeout-th cycle of the wait; taken two cycles early here, so that the cap
      // of a failed sensor is known to the DVFS model before the controller can act on it
      if (req_open[s] && en[s] && !failed[s] && s_timeout() != 0 &&
          now - t_req[s] >= longint'(s_timeout()) - 2) begin
        failed[s] = 1'b1;
        set_evt1(E_TH_EVT1_FAILED + s, 3);
        update_caps();
      end
      // An enabled sensor is sampled: the next request comes after the period
      if (en[s] && !req_open[s] && req[s] !== 1'b1 && ack[s] !== 1'b1 &&
          now - ((t_req[s] > t_en[s]) ? t_req[s] : t_en[s]) > longint'(period()) + 16 &&
          now - t_ack_fall[s] > 16) begin
        err($sformatf(
            "sensor %0d: no request %0d cycles after the previous one (period %0d)",
            s,
            now - t_req[s],
            period()
            ));
        t_req[s] = now;
        t_en[s]  = now;
      end
      req_q[s] = req[s];
      ack_q[s] = ack[s];
    end
    // Emergency steps
    if (step == 1 || step == 2) begin
      if (trip_timeout() != 0 && now - t_start >= trip_timeout()) begin
        step       = 3;
        by_timeout = 1'b1;
        t_step     = now;
        set_evt1(E_TH_EVT1_TRIP, 2);
      end
    end
    if (step == 1) begin
      bit all;
      all = 1'b1;
      for (int k = 0; k < NUM_DVFS; k++) if (!dvfs.emg_done(k)) all = 1'b0;
      if (all) begin
        step     = 2;
        t_step   = now;
        emg_mask = regs.get_rw(regs.th_addr(arp_pdt_regs::TH_EMG_MASK));
        set_evt1(E_TH_EVT1_DVFS_LOW, 2);
      end
    end else if (step == 2 && pd_off_ok) begin
      step   = 3;
      t_step = now;
      set_evt1(E_TH_EVT1_PD_OFF, 2);
      set_evt1(E_TH_EVT1_TRIP, 2);
    end
  endfunction

  // ---- Predicted registers ------------------------------------------------------------------
  function void ts_status(int unsigned s, output logic [31:0] v, output logic [31:0] m);
    v        = '0;
    m        = 32'h0000_3FFF;
    v[9:0]   = 10'(avg[s]);
    v[11:10] = 2'(level(s));
    v[12]    = failed[s];
    v[13]    = valid[s];
  endfunction

  function void th_status(output logic [31:0] v, output logic [31:0] m);
    v = '0;
    m = 32'h00FF_0FFF;
    for (int s = 0; s < NUM_SENSOR; s++) begin
      v[s]    = failed[s];
      v[16+s] = reached_crit[s];
    end
    v[9:8] = 2'(step);
    v[10]  = by_timeout;
    v[11]  = by_trig;
  endfunction
endclass
