module tb_interp_core
  import rdm_pkg::*;
  import rdm_interp_coef_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input logic i_clk,
    input logic i_enable
);

  localparam int BASE_W = $clog2(LANES);
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam longint ONE = 64'd1 << 32;

  logic                            rst_n;
  logic                            valid;
  cplx_t [  LANES-1:0]             vec;
  logic  [ FREQ_W-1:0]             freq;
  logic                            place_valid;
  logic  [COUNT_W-1:0]             count;
  logic                            parity;
  logic  [  LANES-1:0][BASE_W-1:0] base;
  logic  [  LANES-1:0][  MU_W-1:0] mu;
  logic                            out_valid;
  logic  [COUNT_W-1:0]             out_count;
  logic                            out_parity;
  sym_t  [  LANES-1:0]             out_pts;
  logic  [ FREQ_W-1:0]             out_freq;

  rdm_interp #(
      .LANES(LANES)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_vec        (vec),
      .i_freq       (freq),
      .i_place_valid(place_valid),
      .i_count      (count),
      .i_parity     (parity),
      .i_base       (base),
      .i_mu         (mu),
      .o_valid      (out_valid),
      .o_count      (out_count),
      .o_parity     (out_parity),
      .o_pts        (out_pts),
      .o_freq       (out_freq)
  );

  // one placed vector and what must come out for it
  class place_item;
    int vector;
    int cycle;
    int count;
    bit parity;
    int base[LANES];
    int mu[LANES];
    int exp_re[LANES];
    int exp_im[LANES];
    logic [FREQ_W-1:0] freq;
  endclass

  int cycle;
  int errors;
  int checked;
  int samples_re[$];
  int samples_im[$];
  logic [FREQ_W-1:0] tags[$];
  place_item plan[$];
  place_item expect_q[$];

  // accuracy against the continuous signal
  bit measure;
  real sps;
  real amplitude;
  real rolloff;
  int symbols_re[$];
  int symbols_im[$];
  real err_power;
  real sig_power;
  real exact_power;
  real exact_re[$];
  real exact_im[$];
  int measured;

  always @(posedge i_clk) cycle <= cycle + 1;

  // reference model, written from the arithmetic of the interpolator specification
  function automatic int model_rail(ref int samples[$], input int index, input int mu_value);
    longint branch[4];
    longint q3;
    longint q2;
    longint q1;
    for (int b = 1; b < 4; b++) begin
      branch[b] = 2048;
      for (int k = 0; k < 8; k++) begin
        branch[b] += longint'(FARROW_COEF[b][k]) * samples[index-3+k];
      end
    end
    branch[0] = longint'(samples[index]) * 16384 + 1024;
    q3 = branch[3] >>> 12;
    q2 = (((q3 * mu_value) >>> 4) + branch[2]) >>> 12;
    q1 = (((q2 * mu_value) >>> 4) + branch[1]) >>> 12;
    if (q3 >= 32768 || q3 < -32768 || q2 >= 32768 || q2 < -32768 || q1 >= 32768 || q1 < -32768) begin
      $error("model operand out of range at sample %0d mu %0d", index, mu_value);
      errors++;
    end
    return int'((((q1 * mu_value) >>> 4) + branch[0]) >>> 11);
  endfunction

  // the table in real arithmetic on the unquantized samples
  function automatic real exact_farrow(ref real samples[$], input int index, input int mu_value);
    real acc;
    real tap;
    real mu_real;
    mu_real = real'(mu_value) / 65536.0;
    acc = 0.0;
    for (int k = 0; k < 8; k++) begin
      tap = 0.0;
      for (int b = 3; b >= 0; b--) tap = tap * mu_real + real'(FARROW_COEF[b][k]) / 16384.0;
      acc += tap * samples[index-3+k];
    end
    return acc;
  endfunction

  // raised-cosine pulse, t in symbols
  function automatic real rc_pulse(real t);
    real x;
    real denom;
    if (t == 0.0) return 1.0;
    x = 3.14159265358979 * t;
    denom = 1.0 - (2.0 * rolloff * t) * (2.0 * rolloff * t);
    if (denom < 1e-9 && denom > -1e-9) return (3.14159265358979 / 4.0) * $sin(x) / x;
    return $sin(x) / x * $cos(rolloff * x) / denom;
  endfunction

  function automatic real signal_at(ref int symbols[$], input real t);
    real acc;
    int  centre;
    acc = 0.0;
    centre = int'($floor(t / sps));
    for (int n = centre - 24; n <= centre + 24; n++) begin
      if (n >= 0 && n < symbols.size()) acc += symbols[n] * rc_pulse(t / sps - n);
    end
    return amplitude * acc;
  endfunction

  // placements from a one-instant-at-a-time position counter
  longint tau;
  bit next_parity;

  function automatic place_item nco_place(int v, longint step_lo, longint step_hi);
    place_item item;
    longint step;
    item = new();
    item.vector = v;
    item.count = 0;
    item.parity = next_parity;
    while (tau < LANES * ONE) begin
      item.base[item.count] = int'(tau >>> 32);
      item.mu[item.count]   = int'((tau >>> 16) & 64'hffff);
      item.count++;
      step = step_lo + longint'($urandom_range(0, 1 << 20)) * (step_hi - step_lo) / (1 << 20);
      tau += step;
      next_parity = !next_parity;
    end
    tau -= LANES * ONE;
    return item;
  endfunction

  function automatic void push_sample(int re, int im);
    if (re > 2047 || re < -2048 || im > 2047 || im < -2048) begin
      $error("stimulus sample out of the 12-bit range");
      errors++;
    end
    samples_re.push_back(re);
    samples_im.push_back(im);
  endfunction

  // drive every vector, then the placements the cycle after the following vector
  task automatic drive(int vectors, int gap_percent);
    int v_next;
    bit place_due;
    place_item item;
    v_next = 0;
    place_due = 1'b0;
    while (v_next < vectors || place_due) begin
      @(negedge i_clk);
      place_valid = 1'b0;
      if (place_due) begin
        item = plan.pop_front();
        place_valid = 1'b1;
        count = COUNT_W'(item.count);
        parity = item.parity;
        for (int j = 0; j < LANES; j++) begin
          base[j] = BASE_W'(item.base[j]);
          mu[j]   = MU_W'(item.mu[j]);
        end
        item.cycle = cycle + INTERP_LAT;
        item.freq  = tags[item.vector];
        for (int j = 0; j < item.count; j++) begin
          item.exp_re[j] = model_rail(samples_re, item.vector * LANES + item.base[j], item.mu[j]);
          item.exp_im[j] = model_rail(samples_im, item.vector * LANES + item.base[j], item.mu[j]);
        end
        expect_q.push_back(item);
        place_due = 1'b0;
      end
      valid = 1'b0;
      if (v_next < vectors && $urandom_range(0, 99) >= gap_percent) begin
        valid = 1'b1;
        for (int n = 0; n < LANES; n++) begin
          vec[n].re = SMP_W'(samples_re[v_next*LANES+n]);
          vec[n].im = SMP_W'(samples_im[v_next*LANES+n]);
        end
        freq = tags[v_next];
        place_due = v_next >= 2;
        v_next++;
      end
    end
    @(negedge i_clk);
    place_valid = 1'b0;
    valid = 1'b0;
    repeat (INTERP_LAT + 4) @(negedge i_clk);
  endtask

  // outputs, checked at the exact cycle
  always @(negedge i_clk) begin
    if (i_enable && rst_n) begin
      if (expect_q.size() > 0 && expect_q[0].cycle < cycle) begin
        $error("vector %0d expected in cycle %0d did not come out", expect_q[0].vector,
               expect_q[0].cycle);
        errors++;
        void'(expect_q.pop_front());
      end
      if (out_valid) begin
        if (expect_q.size() == 0 || expect_q[0].cycle != cycle) begin
          $error("unexpected output in cycle %0d", cycle);
          errors++;
        end else begin
          check_output(expect_q.pop_front());
        end
      end
    end
  end

  function automatic void check_output(place_item item);
    real t;
    real err_re;
    real err_im;
    real ideal_re;
    real ideal_im;
    if (int'(out_count) != item.count || out_parity != item.parity || out_freq != item.freq) begin
      $error("vector %0d: count %0d parity %0d freq %h, expected %0d %0d %h", item.vector,
             out_count, out_parity, out_freq, item.count, item.parity, item.freq);
      errors++;
    end
    for (int j = 0; j < item.count; j++) begin
      checked++;
      if (int'(out_pts[j].re) != item.exp_re[j] || int'(out_pts[j].im) != item.exp_im[j]) begin
        $error("vector %0d lane %0d base %0d mu %0d: got %0d %0d, expected %0d %0d", item.vector,
               j, item.base[j], item.mu[j], out_pts[j].re, out_pts[j].im, item.exp_re[j],
               item.exp_im[j]);
        errors++;
      end
      if (item.mu[j] == 0) begin
        // mu = 0 returns the base sample exactly
        if (int'(out_pts[j].re) != 8 * samples_re[item.vector*LANES+item.base[j]] ||
            int'(out_pts[j].im) != 8 * samples_im[item.vector*LANES+item.base[j]]) begin
          $error("vector %0d lane %0d: mu = 0 does not return the base sample", item.vector, j);
          errors++;
        end
      end
      if (measure) begin
        t = real'(item.vector * LANES + item.base[j]) + real'(item.mu[j]) / 65536.0;
        ideal_re = signal_at(symbols_re, t);
        ideal_im = signal_at(symbols_im, t);
        err_re = real'(out_pts[j].re) / 8.0 - ideal_re;
        err_im = real'(out_pts[j].im) / 8.0 - ideal_im;
        // leave out the ends, where the pulse train is still building up
        if (t > 40.0 * sps && t < real'(samples_re.size()) - 40.0 * sps) begin
          err_power += err_re * err_re + err_im * err_im;
          err_re = exact_farrow(exact_re, item.vector * LANES + item.base[j], item.mu[j]) -
              ideal_re;
          err_im = exact_farrow(exact_im, item.vector * LANES + item.base[j], item.mu[j]) -
              ideal_im;
          exact_power += err_re * err_re + err_im * err_im;
          sig_power += ideal_re * ideal_re + ideal_im * ideal_im;
          measured++;
        end
      end
    end
  endfunction

  // samples that drive one branch quantity to its largest magnitude
  function automatic void plant_extreme(int v, int m, int branch_from, int mu_value, int sign);
    real part;
    real mu_real;
    mu_real = real'(mu_value) / 65536.0;
    for (int k = 0; k < 8; k++) begin
      part = 0.0;
      for (int b = 3; b >= branch_from; b--) begin
        part = part * (b == 3 ? 1.0 : mu_real) + real'(FARROW_COEF[b][k]);
      end
      samples_re[v*LANES+m-3+k] = ((part >= 0.0) == (sign > 0)) ? 2047 : -2048;
      samples_im[v*LANES+m-3+k] = ((part >= 0.0) == (sign > 0)) ? -2048 : 2047;
    end
  endfunction

  function automatic int worst_mu(int branch_from);
    real best;
    real total;
    real part;
    real mu_real;
    int  best_mu;
    best = -1.0;
    best_mu = 0;
    for (int mu_value = 0; mu_value < 65536; mu_value += 7) begin
      mu_real = real'(mu_value) / 65536.0;
      total   = 0.0;
      for (int k = 0; k < 8; k++) begin
        part = 0.0;
        for (int b = 3; b >= branch_from; b--) begin
          part = part * (b == 3 ? 1.0 : mu_real) + real'(FARROW_COEF[b][k]);
        end
        total += part < 0.0 ? -part : part;
      end
      if (total > best) begin
        best = total;
        best_mu = mu_value;
      end
    end
    return best_mu;
  endfunction

  function automatic place_item fixed_place(int v, int n, int bases[], int mus[], bit par);
    place_item item;
    item = new();
    item.vector = v;
    item.count = n;
    item.parity = par;
    for (int j = 0; j < LANES; j++) begin
      item.base[j] = j < n ? bases[j] : 0;
      item.mu[j]   = j < n ? mus[j] : 0;
    end
    return item;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    valid = 1'b0;
    place_valid = 1'b0;
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_random(int vectors);
    longint step_lo;
    longint step_hi;
    for (int n = 0; n < (vectors + 1) * LANES; n++) begin
      push_sample($urandom_range(0, 4095) - 2048, $urandom_range(0, 4095) - 2048);
    end
    for (int v = 0; v <= vectors; v++) tags.push_back($urandom());
    tau = longint'($urandom_range(0, 32'hffff_ffff));
    for (int v = 1; v < vectors; v++) begin
      case ($urandom_range(
          0, 5
      ))
        0: begin
          step_lo = ONE;
          step_hi = ONE;
        end
        1: begin
          step_lo = 5 * ONE / 2;
          step_hi = step_lo;
        end
        default: begin
          step_lo = ONE;
          step_hi = 5 * ONE / 2;
        end
      endcase
      plan.push_back(nco_place(v, step_lo, step_hi));
    end
    drive(vectors + 1, 30);
  endtask

  task automatic test_corner();
    int vectors;
    int bases[];
    int mus[];
    int worst[3];
    int v;
    vectors = 24;
    for (int n = 0; n < (vectors + 1) * LANES; n++) begin
      push_sample($urandom_range(0, 4095) - 2048, $urandom_range(0, 4095) - 2048);
    end
    for (int n = 0; n <= vectors; n++) tags.push_back($urandom());
    bases = new[LANES];
    mus   = new[LANES];

    // every strobe on a lane boundary, then every strobe just before the next one
    for (int j = 0; j < LANES; j++) begin
      bases[j] = j;
      mus[j]   = 0;
    end
    plan.push_back(fixed_place(1, LANES, bases, mus, 1'b0));
    for (int j = 0; j < LANES; j++) mus[j] = 65535;
    plan.push_back(fixed_place(2, LANES, bases, mus, 1'b1));

    // window edges
    bases[0] = 0;
    mus[0]   = 0;
    bases[1] = LANES - 1;
    mus[1]   = 65535;
    plan.push_back(fixed_place(3, 2, bases, mus, 1'b0));
    bases[0] = 0;
    mus[0]   = 65535;
    bases[1] = LANES - 1;
    mus[1]   = 0;
    plan.push_back(fixed_place(4, 2, bases, mus, 1'b1));
    bases[0] = LANES - 1;
    mus[0]   = 32768;
    plan.push_back(fixed_place(5, 1, bases, mus, 1'b0));
    plan.push_back(fixed_place(6, 0, bases, mus, 1'b1));

    // full-scale inputs at the worst mu of each Horner operand and of the output
    worst[0] = worst_mu(0);
    worst[1] = worst_mu(1);
    worst[2] = worst_mu(2);
    v = 7;
    for (int from = 0; from < 4; from ++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        plant_extreme(v, LANES / 2, from, from == 3 ? 0 : worst[from], sign);
        bases[0] = LANES / 2;
        mus[0]   = from == 3 ? 0 : worst[from];
        plan.push_back(fixed_place(v, 1, bases, mus, 1'b0));
        v++;
      end
    end
    while (v < vectors) begin
      plan.push_back(nco_place(v, ONE, 5 * ONE / 2));
      v++;
    end
    drive(vectors + 1, 20);
  endtask

  task automatic test_accuracy(int vectors);
    int symbol_count;
    longint step;
    rolloff = 0.35;
    amplitude = 900.0;
    measure = 1'b1;
    symbol_count = int'(real'((vectors + 1) * LANES) / sps) + 2;
    for (int n = 0; n < symbol_count; n++) begin
      symbols_re.push_back($urandom_range(0, 1) ? 1 : -1);
      symbols_im.push_back($urandom_range(0, 1) ? 1 : -1);
    end
    for (int n = 0; n < (vectors + 1) * LANES; n++) begin
      exact_re.push_back(signal_at(symbols_re, real'(n)));
      exact_im.push_back(signal_at(symbols_im, real'(n)));
      push_sample(int'($floor(exact_re[n] + 0.5)), int'($floor(exact_im[n] + 0.5)));
    end
    for (int v = 0; v <= vectors; v++) tags.push_back($urandom());
    step = longint'(sps / 2.0 * 4294967296.0);
    tau  = longint'($urandom_range(0, 32'hffff_ffff));
    for (int v = 1; v < vectors; v++) plan.push_back(nco_place(v, step, step));
    drive(vectors + 1, 25);
  endtask

  // noise floor of the fixed-point path: input rounding through the taps, Horner and output rounding
  function automatic real noise_floor();
    real worst;
    real total;
    real part;
    real mu_real;
    worst = 0.0;
    for (int mu_value = 0; mu_value < 65536; mu_value += 64) begin
      mu_real = real'(mu_value) / 65536.0;
      total   = 0.0;
      for (int k = 0; k < 8; k++) begin
        part = 0.0;
        for (int b = 3; b >= 0; b--) part = part * mu_real + real'(FARROW_COEF[b][k]) / 16384.0;
        total += part * part;
      end
      if (total > worst) worst = total;
    end
    return worst / 12.0 + 3.0 * (0.25 * 0.25 / 12.0) + 0.125 * 0.125 / 12.0;
  endfunction

  initial begin
    string test;
    real   claim_db;
    real   limit;
    real   measured_db;
    cycle = 0;
    errors = 0;
    checked = 0;
    measure = 1'b0;
    err_power = 0.0;
    sig_power = 0.0;
    exact_power = 0.0;
    measured = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    place_valid = 1'b0;
    @(posedge i_clk);
    if (i_enable) begin
      if (!$value$plusargs("test=%s", test)) test = "random";
      reset_dut();
      case (test)
        "random": test_random(LANES == 16 ? 1500 : 4000);
        "corner": test_corner();
        "accuracy": begin
          if (!$value$plusargs("sps=%f", sps)) $fatal(1, "accuracy test needs +sps");
          test_accuracy(LANES == 16 ? 1200 : 4000);
        end
        default:  $fatal(1, "unknown test %s", test);
      endcase
      if (expect_q.size() != 0 || plan.size() != 0) begin
        $error("%0d placements still outstanding", expect_q.size() + plan.size());
        errors++;
      end
      if (checked == 0) begin
        $error("no interpolant was checked");
        errors++;
      end
      $display("lanes %0d test %s: %0d interpolants checked bit-exact", LANES, test, checked);
      if (measure) begin
        // the claims of the specification for the interpolation error alone
        claim_db = sps < 3.0 ? -71.0 : (sps < 4.0 ? -79.0 : -80.0);
        limit = 10.0 ** (claim_db / 10.0) * sig_power + noise_floor() * 2.0 * measured;
        measured_db = 10.0 * $log10(err_power / sig_power);
        $display("sps %.2f: error %.2f dB of signal over %0d points, limit %.2f dB", sps,
                 measured_db, measured, 10.0 * $log10(limit / sig_power));
        $display("sps %.2f: table alone %.2f dB, claim %.1f dB", sps, 10.0 * $log10
                 (exact_power / sig_power), claim_db);
        if (measured == 0 || err_power > limit || exact_power > 10.0 ** (claim_db / 10.0) * sig_power) begin
          $error("interpolation error above the specified accuracy");
          errors++;
        end
      end
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
