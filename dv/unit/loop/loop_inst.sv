module loop_inst
  import rdm_pkg::*;
#(
    parameter int LANES = 16
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int BASE_W = $clog2(LANES);
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int SPAN = 8;
  localparam int TABLE_RES = 256;
  localparam int RING = 64;

  // set by the testbench before reset is released
  real sps_nominal;
  real ppm;
  real rolloff;
  real esn0_db;
  real delay0;
  real amplitude;
  real step_size;
  bit noiseless;
  int step_period;
  longint seed_data;
  longint seed_noise;
  ted_cfg_t ted_cfg;
  logic [STEP_W-1:0] step_reg;

  // loop
  logic signed [CORR_W-1:0] corr;
  logic place_valid;
  logic [COUNT_W-1:0] place_count;
  logic place_parity;
  logic [LANES-1:0][BASE_W-1:0] place_base;
  logic [LANES-1:0][MU_W-1:0] place_mu;
  logic [31:0] place_strobes;
  logic signed [CORR_W+BASE_W+5:0] wsum;
  logic switch_done;
  ictl_evt_t ictl_evt;
  ictl_cfg_t ictl_cfg;
  logic vec_valid;
  dropout_t drop;
  longint drop_from;
  longint drop_len;

  logic ted_valid;
  logic [COUNT_W-1:0] ted_count;
  logic ted_parity;
  sym_t [LANES-1:0] ted_pts;
  ted_stat_t ted_stat;
  ted_evt_t ted_evt;

  assign ictl_cfg.step = step_reg;

  rdm_ictl #(
      .LANES(LANES)
  ) u_ictl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (ictl_cfg),
      .i_valid        (vec_valid),
      .i_dropout      (drop),
      .i_corr         (corr),
      .i_switch       (1'b0),
      .i_switch_step  (step_reg),
      .i_switch_strobe(32'd0),
      .o_switch_done  (switch_done),
      .o_place_valid  (place_valid),
      .o_count        (place_count),
      .o_parity       (place_parity),
      .o_base         (place_base),
      .o_mu           (place_mu),
      .o_strobe_cnt   (place_strobes),
      .o_wsum         (wsum),
      .o_evt          (ictl_evt)
  );

  rdm_ted #(
      .LANES(LANES)
  ) u_ted (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (ted_cfg),
      .i_hold  (1'b0),
      .i_dropout(drop),
      .i_valid (ted_valid),
      .i_count (ted_count),
      .i_parity(ted_parity),
      .i_pts   (ted_pts),
      .i_wsum  (wsum),
      .o_corr  (corr),
      .o_stat  (ted_stat),
      .o_evt   (ted_evt)
  );

  // pulse table over -SPAN to SPAN symbols
  real pulse[2*SPAN*TABLE_RES+2];

  function automatic real rc(real x);
    real den;
    if (x == 0.0) return 1.0;
    den = 1.0 - (2.0 * rolloff * x) ** 2;
    if (den < 1e-9 && den > -1e-9)
      return ($sin(
          $acos(-1.0) / (2.0 * rolloff)
      ) / ($acos(
          -1.0
      ) / (2.0 * rolloff))) * $acos(
          -1.0
      ) / 4.0;
    return $sin($acos(-1.0) * x) / ($acos(-1.0) * x) * $cos($acos(-1.0) * rolloff * x) / den;
  endfunction

  function automatic real pulse_at(real x);
    real p;
    int  i;
    if (x <= -SPAN || x >= SPAN) return 0.0;
    p = (x + SPAN) * TABLE_RES;
    i = int'($floor(p));
    return pulse[i] + (p - i) * (pulse[i+1] - pulse[i]);
  endfunction

  // deterministic symbols and noise, keyed by symbol index
  function automatic longint unsigned mix(longint unsigned z);
    z = z + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic real uniform(longint unsigned z);
    return (real'(z >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  longint noise_tag[RING];
  real noise_re[RING];
  real noise_im[RING];

  task automatic noise_symbol(longint k, output real re, output real im);
    int  s;
    real u1;
    real u2;
    real r;
    s = int'(((k % RING) + RING) % RING);
    if (noise_tag[s] != k) begin
      u1 = uniform(mix(longint'(k) * 2 + seed_noise));
      u2 = uniform(mix(longint'(k) * 2 + 1 + seed_noise));
      r = $sqrt(-2.0 * $ln(u1));
      noise_tag[s] = k;
      noise_re[s] = r * $cos(2.0 * $acos(-1.0) * u2);
      noise_im[s] = r * $sin(2.0 * $acos(-1.0) * u2);
    end
    re = noise_re[s];
    im = noise_im[s];
  endtask

  function automatic void data_symbol(longint k, output real re, output real im);
    longint unsigned z = mix(longint'(k) ^ seed_data);
    re = z[0] ? 0.7071067811865476 : -0.7071067811865476;
    im = z[1] ? 0.7071067811865476 : -0.7071067811865476;
  endfunction

  real sig_amp;
  real noise_amp;
  real t_sym;

  // channel delay in samples at absolute sample time t
  real step_offset;
  real step_from;
  real step_time;
  real ramp_samples;

  // optional linear ramp of the delay step, so that no step falls between the
  // instants of one Gardner error
  function automatic real channel_delay(real t);
    real frac;
    if (ramp_samples <= 0.0 || t >= step_time + ramp_samples) return delay0 + step_offset;
    if (t <= step_time) return delay0 + step_from;
    frac = (t - step_time) / ramp_samples;
    return delay0 + step_from + frac * (step_offset - step_from);
  endfunction

  task automatic waveform(real t, output real re, output real im);
    real x;
    real nx;
    longint k0;
    longint n0;
    real sr;
    real si;
    real g;
    real nr;
    real ni;
    re = 0.0;
    im = 0.0;
    x  = (t - channel_delay(t)) / t_sym;
    k0 = longint'($floor(x));
    for (longint k = k0 - SPAN + 1; k <= k0 + SPAN; k++) begin
      g = pulse_at(x - real'(k));
      data_symbol(k, sr, si);
      re += g * sr;
      im += g * si;
    end
    re *= sig_amp;
    im *= sig_amp;
    // noise on the nominal grid, so it does not move with the channel delay
    nx = t / sps_nominal;
    n0 = longint'($floor(nx));
    for (longint k = n0 - SPAN + 1; k <= n0 + SPAN; k++) begin
      g = pulse_at(nx - real'(k));
      noise_symbol(k, nr, ni);
      re += g * nr * noise_amp;
      im += g * ni * noise_amp;
    end
  endtask

  function automatic logic signed [SYM_W-1:0] quantize(real v);
    real r = $floor(v + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return SYM_W'(longint'(r));
  endfunction

  // interpolator pipeline model
  logic p_valid[INTERP_LAT+1];
  logic [COUNT_W-1:0] p_count[INTERP_LAT+1];
  logic p_parity[INTERP_LAT+1];
  sym_t [LANES-1:0] p_pts[INTERP_LAT+1];

  // measurements per vector
  longint max_vec;
  real vec_err[];
  bit vec_has[];
  real vec_step[];
  real vec_sq[];
  int vec_on[];
  longint n_vec;
  // index of the latest placed vector, counted from the first placement after reset
  longint place_seq;
  bit placed_any;
  longint cyc;
  real sum_err;
  real sum_err2;
  longint n_err;
  int clamps;
  int sat_events;

  task automatic place_vector();
    real t;
    real re;
    real im;
    real x;
    real e;
    real acc;
    real sq;
    int n_on;
    longint v;
    v = longint'(place_seq);
    acc = 0.0;
    sq = 0.0;
    n_on = 0;
    p_valid[0] = 1'b1;
    p_count[0] = place_count;
    p_parity[0] = place_parity;
    for (int j = 0; j < LANES; j++) begin
      if (j < place_count) begin
        t = real'(v * LANES) + real'(place_base[j]) + real'(place_mu[j]) / 65536.0;
        waveform(t, re, im);
        p_pts[0][j].re = quantize(re);
        p_pts[0][j].im = quantize(im);
        if (((j + int'(place_parity)) % 2) == 0) begin
          x = (t - channel_delay(t)) / t_sym;
          e = x - $floor(x + 0.5);
          acc += e;
          sq += e * e;
          n_on++;
        end
      end else begin
        p_pts[0][j] = '0;
      end
    end
    if (v < max_vec) begin
      vec_has[v]  = n_on > 0;
      vec_err[v]  = n_on > 0 ? acc / n_on : 0.0;
      // a step counts from the first vector placed after its ramp
      vec_step[v] = (real'(v * LANES) >= step_time + ramp_samples) ? step_offset : step_from;
      vec_sq[v]   = sq;
      vec_on[v]   = n_on;
    end
  endtask

  task automatic init_tables();
    // one vector per clock at most
    if (!$value$plusargs("cycles=%d", max_vec)) max_vec = 20000;
    max_vec += 16;
    vec_err  = new[max_vec];
    vec_has  = new[max_vec];
    vec_step = new[max_vec];
    vec_sq   = new[max_vec];
    vec_on   = new[max_vec];
    for (int i = 0; i < 2 * SPAN * TABLE_RES + 2; i++) begin
      pulse[i] = rc(real'(i) / TABLE_RES - SPAN);
    end
    for (int s = 0; s < RING; s++) noise_tag[s] = -1000000;
    // the in-band gain control is taken as ideal, so the signal level does not depend on the noise
    sig_amp   = amplitude;
    // complex noise variance Es / (Es/N0) at the detector, spread over two rails
    noise_amp = sig_amp * $sqrt(10.0 ** (-esn0_db / 10.0) / 2.0 / (1.0 - rolloff / 4.0));
    if (noiseless) noise_amp = 0.0;
    t_sym = sps_nominal * (1.0 + ppm);
  endtask

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      vec_valid = 1'b0;
      drop = '0;
      ted_valid = 1'b0;
      for (int d = 0; d <= INTERP_LAT; d++) p_valid[d] = 1'b0;
      cyc = 0;
      n_vec = 0;
      place_seq = 0;
      placed_any = 1'b0;
      sum_err = 0.0;
      sum_err2 = 0.0;
      n_err = 0;
      clamps = 0;
      sat_events = 0;
      step_offset = 0.0;
      step_from = 0.0;
      step_time = -1.0e9;
    end else begin
      cyc++;
      if (place_valid) begin
        place_seq  = placed_any ? place_seq + 1 : 0;
        placed_any = 1'b1;
      end
      if (ictl_evt.clamp) clamps++;
      if (ted_evt.int_sat) sat_events++;
      for (int d = INTERP_LAT; d > 0; d--) begin
        p_valid[d] = p_valid[d-1];
        p_count[d] = p_count[d-1];
        p_parity[d] = p_parity[d-1];
        p_pts[d] = p_pts[d-1];
      end
      p_valid[0] = 1'b0;
      if (step_period > 0 && (cyc % step_period) == 0 && cyc > 0) begin
        step_from   = step_offset;
        step_time   = real'(longint'(place_seq) * LANES);
        step_offset = (((cyc / step_period) % 2) == 1) ? step_size * t_sym : 0.0;
      end
      if (place_valid) place_vector();
      ted_valid = p_valid[INTERP_LAT];
      ted_count = p_count[INTERP_LAT];
      ted_parity = p_parity[INTERP_LAT];
      ted_pts = p_pts[INTERP_LAT];
      // a dropout stops the vectors; the sample time stops with them
      drop.start = cyc == drop_from;
      drop.active = drop_from >= 0 && cyc >= drop_from && cyc < drop_from + drop_len;
      vec_valid = !drop.active;
    end
  end

endmodule
