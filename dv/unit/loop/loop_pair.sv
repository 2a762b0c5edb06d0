module loop_pair
  import rdm_pkg::*;
#(
    parameter int LANES = 16
) (
    input logic clk,
    input logic rst_n
);

  localparam real KAPPA_020 = 0.624;

  longint run_cycles;
  string mode;
  real blt_a;
  real blt_b;
  real esn0;
  real k_err_a;
  real k_err_b;
  real ppm;
  real delay0;
  real sps;

  loop_inst #(
      .LANES(LANES)
  ) u_a (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );
  loop_inst #(
      .LANES(LANES)
  ) u_b (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  bit average;

  // register values from the loop bandwidth, as the detector chapter gives them
  function automatic ted_cfg_t program_loop(real blt, real k_prog, real sps_prog, int lanes);
    ted_cfg_t cfg;
    real v, n, q, zeta, b, theta, den, gp, gi, kp, ki, g, r, mag;
    int e, s;
    cfg = '0;
    v = real'(lanes) / sps_prog;
    n = 2.0 * v;
    zeta = 2.0;
    b = blt * v / (1.0 + 5.5 * blt * v);
    theta = b / (zeta + 1.0 / (4.0 * zeta));
    den = 1.0 + 2.0 * zeta * theta + theta * theta;
    gp = 4.0 * zeta * theta / den;
    gi = 4.0 * theta * theta / den;
    // detector gain per vector in units of K: v in the sum form, and in the average form the
    // share of vectors that complete a symbol
    q = average ? (v < 1.0 ? v : 1.0) : v;
    kp = gp * 65536.0 / (k_prog * n * q);
    ki = gi * 65536.0 / (k_prog * n * q);
    cfg.average = average;
    e = 0;
    while (kp * (2.0 ** e) < 32768.0 && e < 63) e++;
    cfg.kp_exp = 6'(e);
    cfg.kp_mant = 16'(longint'($floor(kp * (2.0 ** e) + 0.5)) > 65535 ? 65535 :
                      longint'($floor(kp * (2.0 ** e) + 0.5)));
    e = 0;
    while (ki * (2.0 ** e) < 32768.0 && e < 63) e++;
    cfg.ki_exp = 6'(e);
    cfg.ki_mant = 16'(longint'($floor(ki * (2.0 ** e) + 0.5)) > 65535 ? 65535 :
                      longint'($floor(ki * (2.0 ** e) + 0.5)));
    g = real'(cfg.kp_mant) * (2.0 ** (-16.0 - real'(cfg.kp_exp))) * k_prog * q;
    r = g;
    for (int d = 0; d < 3; d++) begin
      mag = r < 0.0 ? -r : r;
      if (mag > 0.0) begin
        s = int'($floor(-$ln(mag) / $ln(2.0) + 0.5));
        if (s < 1) s = 1;
        if (s <= 15) begin
          cfg.comp_sd[5*d+:4] = 4'(s);
          cfg.comp_sd[5*d+4] = r < 0.0;
          r = r - (r < 0.0 ? -1.0 : 1.0) * (2.0 ** (-s));
        end
      end
    end
    cfg.lock_win = 4'd6;
    cfg.lock_on  = 16'(longint'(0.2 / 16.0 * 65536.0));
    cfg.lock_off = 16'(longint'(0.2 / 32.0 * 65536.0));
    $display("B_L*T %g, K %.2f, %s form: gp %.4g gi %.4g kp %0d/2^%0d ki %0d/2^%0d G %.5g comp_sd %04h",
             blt, k_prog, average ? "average" : "sum", gp, gi, cfg.kp_mant, cfg.kp_exp, cfg.ki_mant,
             cfg.ki_exp, g, cfg.comp_sd);
    return cfg;
  endfunction

  task automatic setup(input real blt, input real k_err, input real step_size,
                       input int step_period, input longint seed, input string which,
                       input bit quiet = 1'b0);
    real es_nominal;
    real k_true;
    ted_cfg_t cfg;
    // detector gain at the nominal in-band level
    es_nominal = 4096.0 ** 2;
    k_true = KAPPA_020 * es_nominal / (1024.0 * sps);
    cfg = program_loop(blt, k_true * k_err, sps, LANES);
    if (which == "a") begin
      u_a.sps_nominal = sps;
      u_a.ppm = ppm;
      u_a.rolloff = 0.2;
      u_a.esn0_db = esn0;
      u_a.delay0 = delay0;
      u_a.amplitude = 4096.0;
      u_a.step_size = step_size;
      u_a.step_period = step_period;
      u_a.ramp_samples = ramp_syms * sps;
      u_a.drop_from = drop_from;
      u_a.drop_len = drop_len;
      u_a.noiseless = quiet;
      u_a.seed_data = seed;
      u_a.seed_noise = seed * 7 + 3;
      u_a.ted_cfg = cfg;
      u_a.step_reg = STEP_W'(longint'(sps / 2.0 * 4294967296.0));
      u_a.init_tables();
    end else begin
      u_b.sps_nominal = sps;
      u_b.ppm = ppm;
      u_b.rolloff = 0.2;
      u_b.esn0_db = esn0;
      u_b.delay0 = delay0;
      u_b.amplitude = 4096.0;
      u_b.step_size = step_size;
      u_b.step_period = step_period;
      u_b.ramp_samples = ramp_syms * sps;
      u_b.drop_from = drop_from;
      u_b.drop_len = drop_len;
      u_b.noiseless = quiet;
      u_b.seed_data = seed;
      u_b.seed_noise = seed * 7 + 3;
      u_b.ted_cfg = cfg;
      u_b.step_reg = STEP_W'(longint'(sps / 2.0 * 4294967296.0));
      u_b.init_tables();
    end
  endtask

  // statistics of the per-vector timing error over a range of vectors, in units of T
  task automatic stats(input string name, input real err[], input bit has[], input longint v0,
                       input longint v1, output real mean, output real rms, output real swing);
    real s, s2, m, lo, hi;
    longint n, nm;
    s  = 0.0;
    s2 = 0.0;
    n  = 0;
    lo = 1.0;
    hi = -1.0;
    for (longint v = v0; v < v1; v++) begin
      if (has[v]) begin
        s += err[v];
        s2 += err[v] * err[v];
        n++;
      end
    end
    mean = s / n;
    rms  = $sqrt(s2 / n);
    // swing of a 1,000-symbol moving average, to expose a sustained oscillation
    for (longint v = v0; v + span < v1; v += span / 6) begin
      m  = 0.0;
      nm = 0;
      for (longint w = v; w < v + span; w++)
      if (has[w]) begin
        m += err[w];
        nm++;
      end
      m = m / nm;
      if (m < lo) lo = m;
      if (m > hi) hi = m;
    end
    swing = hi - lo;
  endtask

  // rms and mean of the on-time instants against the true symbol times, in units of T
  task automatic jitter(input real sq[], input real err[], input int on[], input longint v0,
                        input longint v1, output real mean, output real rms, output longint count);
    real s, s2;
    s = 0.0;
    s2 = 0.0;
    count = 0;
    for (longint v = v0; v < v1; v++) begin
      s += err[v] * on[v];
      s2 += sq[v];
      count += on[v];
    end
    mean = s / count;
    rms  = $sqrt(s2 / count);
  endtask

  bit failed;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $error("loop: %s", what);
      failed = 1;
    end
  endtask

  task automatic lock_time(input string name, input real err[], input bit has[], input longint v1,
                           output longint when);
    real m;
    longint nm;
    when = -1;
    for (longint v = 0; v + span < v1; v += 10) begin
      m  = 0.0;
      nm = 0;
      for (longint w = v; w < v + span; w++)
      if (has[w]) begin
        m += (err[w] < 0 ? -err[w] : err[w]);
        nm++;
      end
      if (m / nm < 0.03) begin
        when = v;
        return;
      end
    end
  endtask

  real mean_a, rms_a, swing_a, mean_b, rms_b, swing_b;
  longint lock_a, lock_b, nvec;
  real syms_per_vec;
  int step_period;
  int span;
  real step_size;
  real ramp_syms;
  longint drop_from;
  longint drop_len;

  // the response to the channel-delay steps is the difference between loop A (stepped) and
  // loop B (same symbols and noise, no steps); the noise floor of h is taken from the tail
  task automatic analyse_bl();
    real r_sum [];
    real r_own [];
    int  n_own;
    real s_prev, s_now, h, h2, tail2, delta, meas;
    int n_steps;
    int resp;
    int sig_len;
    int blk;
    resp = step_period - 20;
    sig_len = step_period * 6 / 10;
    r_sum = new[resp];
    r_own = new[resp];
    foreach (r_sum[i]) r_sum[i] = 0.0;
    foreach (r_own[i]) r_own[i] = 0.0;
    n_steps = 0;
    n_own   = 0;
    for (longint v = 1000; v + resp < nvec; v++) begin
      if (u_a.vec_step[v] != u_a.vec_step[v-1]) begin
        delta = (u_a.vec_step[v] - u_a.vec_step[v-1]) / u_a.t_sym;
        for (int i = 0; i < resp; i++) r_sum[i] += (u_a.vec_err[v+i] - u_b.vec_err[v+i]) / (-delta);
        // loop A against its own error before a rising step, without loop B
        if (delta > 0.0) begin
          for (int i = 0; i < resp; i++)
          r_own[i] += (u_a.vec_err[v+i] - u_a.vec_err[v-1]) / (-delta);
          n_own++;
        end
        n_steps++;
      end
    end
    // average blocks of about 6.7 symbols before differencing, as the gateway vector does
    blk = int'($floor(6.67 / syms_per_vec + 0.5));
    if (blk < 1) blk = 1;
    h2 = 0.0;
    tail2 = 0.0;
    s_prev = 0.0;
    for (int i = 0; i + blk <= resp; i += blk) begin
      s_now = 0.0;
      for (int k = i; k < i + blk; k++) s_now += 1.0 - r_sum[k] / n_steps;
      s_now = s_now / blk;
      h = s_now - s_prev;
      if (i < sig_len) h2 += h * h;
      else tail2 += h * h;
      s_prev = s_now;
    end
    tail2 = tail2 * sig_len / (resp - sig_len);
    meas  = (h2 - tail2) / (2.0 * syms_per_vec * blk);
    for (int i = 0; i < resp; i += 40)
      $display(
          "loop bl: step response at %0d vectors %.4f (loop A alone, rising steps %.4f)",
          i,
          1.0 - r_sum[i] / n_steps,
          1.0 - r_own[i] / n_own
      );
    $display(
        "loop bl: Es/N0 %.0f dB, programmed B_L*T %g, measured B_L*T %.4g (%.1f%%) from %0d steps, noise floor %.4g",
        esn0, blt_a, meas, 100.0 * (meas / blt_a - 1.0), n_steps,
        tail2 / (2.0 * syms_per_vec * blk));
    check(n_steps >= 20, "too few steps");
    check(meas < 1.2 * blt_a && meas > 0.8 * blt_a, "measured B_L*T outside 20% of programmed");
  endtask

  task automatic configure();
    failed = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "lock";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 20.0;
    if (!$value$plusargs("sps=%f", sps)) sps = 2.4;
    if (!$value$plusargs("ramp=%f", ramp_syms)) ramp_syms = 0.0;
    average = $test$plusargs("average");
    drop_from = -1;
    drop_len = 0;
    syms_per_vec = LANES / sps;
    span = int'(1000.0 / syms_per_vec);
    case (mode)
      "lock": begin
        // K programmed 25% high in loop A and 25% low in loop B
        blt_a = 1e-2;
        blt_b = 1e-2;
        ppm = 200e-6;
        delay0 = 0.3 * sps;
        setup(blt_a, 1.25, 0.0, 0, 101, "a");
        setup(blt_b, 0.75, 0.0, 0, 101, "b");
      end
      "ppm": begin
        blt_a = 1e-2;
        blt_b = 1e-3;
        ppm = 200e-6;
        delay0 = 0.1 * sps;
        setup(blt_a, 1.0, 0.0, 0, 202, "a");
        setup(blt_b, 1.0, 0.0, 0, 202, "b");
      end
      "bl": begin
        if (!$value$plusargs("blt=%f", blt_a)) blt_a = 1e-2;
        blt_b = blt_a;
        if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
        ppm = ppm * 1e-6;
        if (!$value$plusargs("delay=%f", delay0)) delay0 = 0.0;
        delay0 = delay0 * sps;
        if (!$value$plusargs("step_period=%d", step_period)) step_period = 600;
        if (!$value$plusargs("step_size=%f", step_size)) step_size = 0.05;
        setup(blt_a, 1.0, step_size, step_period, 303, "a");
        setup(blt_b, 1.0, 0.0, 0, 303, "b");
      end
      "dropout": begin
        // both loops at 200 ppm, loop A loses its input for 3,000 clocks after lock
        blt_a = 1e-3;
        blt_b = 1e-3;
        ppm = 200e-6;
        delay0 = 0.3 * sps;
        drop_from = run_cycles / 2;
        drop_len = 3000;
        setup(blt_a, 1.0, 0.0, 0, 505, "a");
        drop_from = -1;
        setup(blt_b, 1.0, 0.0, 0, 505, "b");
      end
      "jitter": begin
        // loop A with noise and loop B noiseless, same symbols and clock offset
        if (!$value$plusargs("blt=%f", blt_a)) blt_a = 1e-3;
        if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
        if (!$value$plusargs("settle=%d", settle)) settle = 40000;
        if (!$value$plusargs("symbols=%d", measure_syms)) measure_syms = 33000;
        blt_b = blt_a;
        ppm = ppm * 1e-6;
        delay0 = 0.3 * sps;
        setup(blt_a, 1.0, 0.0, 0, 404, "a");
        setup(blt_b, 1.0, 0.0, 0, 404, "b", 1'b1);
      end
      default: $fatal(1, "unknown mode %s", mode);
    endcase
  endtask

  longint settle;
  int measure_syms;

  // integrator across the dropout of loop A
  longint integ_before;
  longint integ_after;
  bit integ_held;

  always @(negedge clk) begin
    if (rst_n && mode == "dropout" && u_a.drop_from >= 0) begin
      if (u_a.cyc == u_a.drop_from + 20) begin
        integ_before = longint'(u_a.ted_stat.integ);
        integ_held   = 1'b1;
      end
      if (u_a.cyc > u_a.drop_from + 20 && u_a.cyc < u_a.drop_from + u_a.drop_len) begin
        if (longint'(u_a.ted_stat.integ) != integ_before) integ_held = 1'b0;
      end
      if (u_a.cyc == u_a.drop_from + u_a.drop_len) integ_after = longint'(u_a.ted_stat.integ);
    end
  end

  task automatic analyse_jitter();
    longint v0, v1, n_a, n_b;
    v0 = settle;
    v1 = settle + longint'($ceil(measure_syms / syms_per_vec));
    check(v1 <= nvec, "run too short for the measurement");
    if (v1 > nvec) v1 = nvec;
    jitter(u_a.vec_sq, u_a.vec_err, u_a.vec_on, v0, v1, mean_a, rms_a, n_a);
    jitter(u_b.vec_sq, u_b.vec_err, u_b.vec_on, v0, v1, mean_b, rms_b, n_b);
    $display(
        "loop jitter L=%0d, B_L*T %g, %.0f ppm: Es/N0 %.0f dB rms %.4f T mean %.5f T; noiseless rms %.4f T mean %.5f T; %0d symbols from vector %0d",
        LANES, blt_a, ppm * 1e6, esn0, rms_a, mean_a, rms_b, mean_b, n_a, v0);
    check(n_a >= measure_syms * 0.99 && n_b >= measure_syms * 0.99, "too few symbols measured");
    check(rms_a <= 0.01, "rms timing error above 1% of T");
    check(rms_b <= 0.01, "noiseless rms timing error above 1% of T");
  endtask

  task automatic analyse();
    nvec = u_a.place_seq < u_b.place_seq ? u_a.place_seq : u_b.place_seq;
    $display(
        "loop L=%0d %s: %0d clocks, %0d vectors, %.0f symbols, Es/N0 %.0f dB, clamps %0d/%0d, saturation events %0d/%0d, lock %0b/%0b",
        LANES, mode, run_cycles, nvec, nvec * syms_per_vec, esn0, u_a.clamps, u_b.clamps,
        u_a.sat_events, u_b.sat_events, u_a.ted_stat.lock, u_b.ted_stat.lock);
    case (mode)
      "lock": begin
        lock_time("a", u_a.vec_err, u_a.vec_has, nvec, lock_a);
        lock_time("b", u_b.vec_err, u_b.vec_has, nvec, lock_b);
        stats("a", u_a.vec_err, u_a.vec_has, nvec / 2, nvec, mean_a, rms_a, swing_a);
        stats("b", u_b.vec_err, u_b.vec_has, nvec / 2, nvec, mean_b, rms_b, swing_b);
        $display(
            "loop lock K+25%%: lock after %.0f symbols, mean %.4f%% T, rms %.3f%% T, 1,000-symbol average swing %.3f%% T",
            lock_a * syms_per_vec, 100 * mean_a, 100 * rms_a, 100 * swing_a);
        $display(
            "loop lock K-25%%: lock after %.0f symbols, mean %.4f%% T, rms %.3f%% T, 1,000-symbol average swing %.3f%% T",
            lock_b * syms_per_vec, 100 * mean_b, 100 * rms_b, 100 * swing_b);
        check(lock_a >= 0 && lock_b >= 0, "loop did not lock");
        check(rms_a < 0.03 && rms_b < 0.03, "timing error rms above 3% of T after lock");
        check(swing_a < 0.03 && swing_b < 0.03, "sustained oscillation of the timing error");
        check(u_a.ted_stat.lock && u_b.ted_stat.lock, "lock detector not locked");
      end
      "ppm": begin
        stats("a", u_a.vec_err, u_a.vec_has, nvec / 3, nvec, mean_a, rms_a, swing_a);
        stats("b", u_b.vec_err, u_b.vec_has, nvec / 3, nvec, mean_b, rms_b, swing_b);
        $display(
            "loop ppm 200: B_L*T 1e-2 mean %.4f%% T rms %.3f%% T; B_L*T 1e-3 mean %.4f%% T rms %.3f%% T",
            100 * mean_a, 100 * rms_a, 100 * mean_b, 100 * rms_b);
        check(mean_a < 0.001 && mean_a > -0.001, "mean timing error at 1e-2 not under 0.1% of T");
        check(mean_b < 0.001 && mean_b > -0.001, "mean timing error at 1e-3 not under 0.1% of T");
      end
      "jitter": analyse_jitter();
      "dropout": begin
        stats("a", u_a.vec_err, u_a.vec_has, nvec * 3 / 4, nvec, mean_a, rms_a, swing_a);
        $display(
            "loop dropout: integrator %0d before, %0d after, held %0d clocks; after return mean %.4f%% T rms %.3f%% T, lock %0b",
            integ_before, integ_after, u_a.drop_len, 100 * mean_a, 100 * rms_a, u_a.ted_stat.lock);
        check(integ_before == integ_after && integ_held, "integrator changed during the dropout");
        check(rms_a < 0.03, "timing error rms above 3% of T after the dropout");
        check(u_a.ted_stat.lock, "lock detector not locked after the dropout");
      end
      default:  analyse_bl();
    endcase
  endtask

endmodule
