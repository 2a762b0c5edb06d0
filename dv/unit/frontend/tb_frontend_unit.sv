module tb_frontend_unit
  import rdm_pkg::*;
  import tb_frontend_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input logic i_clk
);

  localparam real TWO_PI = 6.283185307179586;
  localparam real PSK_PHASES[3] = '{0.0, 0.3, -0.6};
  localparam real NARROW_POLE = 0.9;
  localparam real NARROW_DRIVE = 0.4358898943540674;

  logic                    rst_n;
  int                      errors;
  int                      notes;

  // front end
  front_cfg_t              front_cfg;
  logic                    front_restart;
  logic                    front_in_valid;
  cplx_t       [LANES-1:0] front_in_vec;
  logic                    front_out_valid;
  cplx_t       [LANES-1:0] front_out_vec;
  front_stat_t             front_stat;
  front_evt_t              front_evt;
  logic                    front_loud;

  rdm_front #(
      .LANES(LANES)
  ) u_front (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_cfg    (front_cfg),
      .i_restart(front_restart),
      .i_valid  (front_in_valid),
      .i_vec  (front_in_vec),
      .o_valid(front_out_valid),
      .o_vec  (front_out_vec),
      .o_stat (front_stat),
      .o_evt  (front_evt),
      .o_loud (front_loud)
  );

  // loop accumulator alone, for its limits
  localparam int ACC_STAT_W = 20;

  logic                         acc_override;
  logic                         acc_freeze;
  logic signed [     EST_W-1:0] acc_load;
  logic        [           3:0] acc_shift;
  logic                         acc_valid;
  logic signed [ACC_STAT_W-1:0] acc_stat;
  logic signed [     EST_W-1:0] acc_estimate;
  logic                         acc_sat;

  initial begin
    acc_override = 1'b0;
    acc_freeze   = 1'b0;
    acc_load     = '0;
    acc_shift    = 4'd8;
    acc_valid    = 1'b0;
    acc_stat     = '0;
  end

  rdm_front_acc #(
      .STAT_W(ACC_STAT_W)
  ) u_acc (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_override(acc_override),
      .i_freeze  (acc_freeze),
      .i_load    (acc_load),
      .i_shift   (acc_shift),
      .i_valid   (acc_valid),
      .i_jump    (1'b0),
      .i_jump_value('0),
      .i_stat    (acc_stat),
      .o_estimate(acc_estimate),
      .o_sat     (acc_sat)
  );

  // derotator
  derot_cfg_t               derot_cfg;
  logic signed [FREQ_W-1:0] derot_fll;
  logic                     derot_rescale;
  logic signed [       3:0] derot_shift;
  logic                     derot_in_valid;
  cplx_t       [ LANES-1:0] derot_in_vec;
  logic                     derot_out_valid;
  cplx_t       [ LANES-1:0] derot_out_vec;
  logic        [FREQ_W-1:0] derot_out_freq;
  derot_stat_t              derot_stat;
  derot_evt_t               derot_evt;

  rdm_derot #(
      .LANES(LANES)
  ) u_derot (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (derot_cfg),
      .i_fll_freq     (derot_fll),
      .i_rescale      (derot_rescale),
      .i_rescale_shift(derot_shift),
      .i_valid        (derot_in_valid),
      .i_vec          (derot_in_vec),
      .o_valid        (derot_out_valid),
      .o_vec          (derot_out_vec),
      .o_freq         (derot_out_freq),
      .o_stat         (derot_stat),
      .o_evt          (derot_evt)
  );

  // matched filter
  mfilt_cfg_t               mfilt_cfg;
  logic                     mfilt_in_valid;
  cplx_t       [ LANES-1:0] mfilt_in_vec;
  logic        [FREQ_W-1:0] mfilt_in_freq;
  logic                     mfilt_out_valid;
  cplx_t       [ LANES-1:0] mfilt_out_vec;
  logic        [FREQ_W-1:0] mfilt_out_freq;
  mfilt_stat_t              mfilt_stat;
  logic                     mfilt_fade;
  logic                     mfilt_fade_hold;
  logic                     mfilt_loud;
  logic                     mfilt_low;
  mfilt_evt_t               mfilt_evt;

  rdm_mfilt #(
      .LANES(LANES)
  ) u_mfilt (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_cfg  (mfilt_cfg),
      .i_valid(mfilt_in_valid),
      .i_vec  (mfilt_in_vec),
      .i_freq (mfilt_in_freq),
      .o_valid(mfilt_out_valid),
      .o_vec  (mfilt_out_vec),
      .o_freq (mfilt_out_freq),
      .o_stat (mfilt_stat),
      .o_fade (mfilt_fade),
      .o_fade_hold(mfilt_fade_hold),
      .o_loud (mfilt_loud),
      .o_low  (mfilt_low),
      .o_evt  (mfilt_evt)
  );

  // stimulus controls
  typedef enum int {
    GEN_ZERO,
    GEN_DC_NOISE,
    GEN_IQ_SKEW,
    GEN_QPSK,
    GEN_FULL_SCALE,
    GEN_I_ONLY,
    GEN_CONST,
    GEN_IMPULSE,
    GEN_NARROW
  } gen_e;

  gen_e       front_gen;
  gen_e       derot_gen;
  gen_e       mfilt_gen;
  int         valid_percent;
  int         dc_i;
  int         dc_q;
  int         noise_amp;
  real        skew_gain;
  real        skew_phase;
  real        tone_freq;
  real        carrier_phase;
  int         const_re;
  int         const_im;
  int         impulse_vector;
  int         impulse_lane;
  int         impulse_value;
  int         mfilt_sent;
  int         mfilt_fades;
  int         mfilt_louds;
  int         front_fades;
  real        narrow_re;
  real        narrow_im;

  // observed results
  longint     front_sum_re;
  longint     front_sum_im;
  longint     front_sum_power;
  real        front_sum_cross;
  real        front_sum_re2;
  real        front_sum_im2;
  longint     front_samples;
  longint     mfilt_sum_power;
  longint     mfilt_samples;
  int         front_sat_seen  [4];
  int         derot_sat_seen  [2];
  int         mfilt_sat_seen  [3];
  vec_item    derot_seen      [$];
  vec_item    mfilt_seen      [$];

  front_model fm;
  derot_model dm;
  mfilt_model mm;
  longint     cycle;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int clip12(int value);
    return value > 2047 ? 2047 : (value < -2048 ? -2048 : value);
  endfunction

  // roughly gaussian, unit variance
  function automatic real rand_normal();
    real sum;
    sum = 0.0;
    for (int k = 0; k < 12; k++) sum += real'($urandom % 65536) / 65536.0;
    return sum - 6.0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("L=%0d cycle %0d: %s", LANES, cycle, what);
  endtask

  // drivers, one vector per clock at most
  always @(posedge i_clk) begin
    #1;
    front_in_valid <= ($urandom % 100) < valid_percent;

    // narrowband gaussian signal, the same on every lane of a vector, drawn only while it is
    // driven so that the other tests keep their random sequence
    if (front_gen == GEN_NARROW) begin
      narrow_re = NARROW_POLE * narrow_re + NARROW_DRIVE * rand_normal();
      narrow_im = NARROW_POLE * narrow_im + NARROW_DRIVE * rand_normal();
    end

    for (int l = 0; l < LANES; l++) begin
      int a;
      int b;
      case (front_gen)
        GEN_DC_NOISE: begin
          front_in_vec[l].re <= SMP_W'(clip12(dc_i + rand_range(-noise_amp, noise_amp)));
          front_in_vec[l].im <= SMP_W'(clip12(dc_q + rand_range(-noise_amp, noise_amp)));
        end
        GEN_IQ_SKEW: begin
          real angle;
          angle = TWO_PI * tone_freq * real'(cycle * LANES + l);
          a = int'(real'(noise_amp) * $cos(angle)) + rand_range(-20, 20);
          b = int'(real'(noise_amp) * $sin(angle)) + rand_range(-20, 20);
          front_in_vec[l].re <= SMP_W'(a);
          front_in_vec[l].im <= SMP_W'(clip12(
              int'(skew_gain * (real'(b) * $cos(skew_phase) + real'(a) * $sin(skew_phase)))
          ));
        end
        GEN_QPSK: begin
          real angle;
          angle = carrier_phase + TWO_PI * (0.125 + 0.25 * real'((cycle + l) % 4));
          front_in_vec[l].re <= SMP_W'(int'(real'(noise_amp) * $cos(angle)) + rand_range(-20, 20));
          front_in_vec[l].im <= SMP_W'(int'(real'(noise_amp) * $sin(angle)) + rand_range(-20, 20));
        end
        GEN_NARROW: begin
          a = int'(narrow_re * real'(noise_amp) / $sqrt(3.0));
          b = int'(narrow_im * real'(noise_amp) / $sqrt(3.0));
          front_in_vec[l].re <= SMP_W'(clip12(dc_i + a));
          front_in_vec[l].im <= SMP_W'(clip12(dc_q + b));
        end
        GEN_FULL_SCALE: begin
          front_in_vec[l].re <= SMP_W'(rand_range(-2048, 2047));
          front_in_vec[l].im <= SMP_W'(rand_range(-2048, 2047));
        end
        GEN_I_ONLY: begin
          front_in_vec[l].re <= SMP_W'(rand_range(-noise_amp, noise_amp));
          front_in_vec[l].im <= '0;
        end
        default: begin
          front_in_vec[l] <= '0;
        end
      endcase
    end

    derot_in_valid <= ($urandom % 100) < valid_percent;
    for (int l = 0; l < LANES; l++) begin
      case (derot_gen)
        GEN_CONST: begin
          derot_in_vec[l].re <= SMP_W'(const_re);
          derot_in_vec[l].im <= SMP_W'(const_im);
        end
        GEN_FULL_SCALE: begin
          derot_in_vec[l].re <= SMP_W'(rand_range(-2048, 2047));
          derot_in_vec[l].im <= SMP_W'(rand_range(-2048, 2047));
        end
        GEN_DC_NOISE: begin
          derot_in_vec[l].re <= SMP_W'(rand_range(-noise_amp, noise_amp));
          derot_in_vec[l].im <= SMP_W'(rand_range(-noise_amp, noise_amp));
        end
        default: derot_in_vec[l] <= '0;
      endcase
    end
  end

  // the matched-filter driver counts its vectors to place the impulse
  always @(posedge i_clk) begin
    logic valid;
    #1;
    valid = ($urandom % 100) < valid_percent && rst_n;
    mfilt_in_valid <= valid;
    mfilt_in_freq  <= FREQ_W'($urandom);
    for (int l = 0; l < LANES; l++) begin
      case (mfilt_gen)
        GEN_IMPULSE: begin
          mfilt_in_vec[l].re <= (mfilt_sent == impulse_vector && l == impulse_lane)
              ? SMP_W'(impulse_value) : '0;
          mfilt_in_vec[l].im <= (mfilt_sent == impulse_vector && l == impulse_lane)
              ? SMP_W'(-impulse_value) : '0;
        end
        GEN_CONST: begin
          mfilt_in_vec[l].re <= SMP_W'(const_re);
          mfilt_in_vec[l].im <= SMP_W'(const_im);
        end
        GEN_FULL_SCALE: begin
          mfilt_in_vec[l].re <= SMP_W'(rand_range(-2048, 2047));
          mfilt_in_vec[l].im <= SMP_W'(rand_range(-2048, 2047));
        end
        GEN_DC_NOISE: begin
          mfilt_in_vec[l].re <= SMP_W'(rand_range(-noise_amp, noise_amp));
          mfilt_in_vec[l].im <= SMP_W'(rand_range(-noise_amp, noise_amp));
        end
        default: mfilt_in_vec[l] <= '0;
      endcase
    end
    if (valid) mfilt_sent++;
  end

  // compare with the models, then let them take this cycle's inputs
  always @(posedge i_clk) begin
    cplx_t in_vec[MAX_LANES];
    #2;
    cycle++;
    check_front();
    check_derot();
    check_mfilt();
    if (!rst_n) begin
      fm.reset();
      dm.reset();
      mm.reset();
    end else begin
      for (int l = 0; l < MAX_LANES; l++) in_vec[l] = l < LANES ? front_in_vec[l] : '0;
      fm.step(cycle, front_in_valid, in_vec, front_cfg, front_restart);
      for (int l = 0; l < MAX_LANES; l++) in_vec[l] = l < LANES ? derot_in_vec[l] : '0;
      dm.step(cycle, derot_in_valid, in_vec, derot_cfg, derot_fll, derot_rescale,
              int'(derot_shift));
      for (int l = 0; l < MAX_LANES; l++) in_vec[l] = l < LANES ? mfilt_in_vec[l] : '0;
      mm.step(cycle, mfilt_in_valid, in_vec, longint'(mfilt_in_freq), mfilt_cfg);
      mm.end_cycle(cycle, mfilt_cfg);
    end
  end

  task automatic check_front();
    bit expect_valid;
    expect_valid = fm.out_due.exists(cycle);
    if (front_out_valid !== expect_valid)
      fail($sformatf("front valid %b, model %b", front_out_valid, expect_valid));
    if (expect_valid && front_out_valid === 1'b1) begin
      vec_item y;
      y = fm.out_due[cycle];
      for (int l = 0; l < LANES; l++) begin
        if (int'(front_out_vec[l].re) != y.re[l] || int'(front_out_vec[l].im) != y.im[l]) begin
          fail($sformatf(
               "front lane %0d (%0d,%0d), model (%0d,%0d)",
               l,
               front_out_vec[l].re,
               front_out_vec[l].im,
               y.re[l],
               y.im[l]
               ));
        end
        front_sum_re += front_out_vec[l].re;
        front_sum_im += front_out_vec[l].im;
        front_sum_power += int'(front_out_vec[l].re) * front_out_vec[l].re
            + int'(front_out_vec[l].im) * front_out_vec[l].im;
        front_sum_cross += real'(front_out_vec[l].re) * real'(front_out_vec[l].im);
        front_sum_re2 += real'(front_out_vec[l].re) * real'(front_out_vec[l].re);
        front_sum_im2 += real'(front_out_vec[l].im) * real'(front_out_vec[l].im);
        front_samples++;
      end
    end
    fm.out_due.delete(cycle);
    if (int'(front_evt.dc_sat) != fm.evt_at(fm.dc_evt, cycle)) fail("front dc_sat count");
    if (int'(front_evt.iq_sat) != fm.evt_at(fm.iq_evt, cycle)) fail("front iq_sat count");
    if (int'(front_evt.agc_sat) != fm.evt_at(fm.agc_evt, cycle)) fail("front agc_sat count");
    if (front_evt.loop_sat !== fm.loop_sat_now) fail("front loop_sat pulse");
    fm.dc_evt.delete(cycle);
    fm.iq_evt.delete(cycle);
    fm.agc_evt.delete(cycle);
    front_sat_seen[0] += int'(front_evt.dc_sat);
    front_sat_seen[1] += int'(front_evt.iq_sat);
    front_sat_seen[2] += int'(front_evt.agc_sat);
    front_sat_seen[3] += int'(front_evt.loop_sat);
    if (longint'(front_stat.dc_re) != fm.dc_re.estimate()) fail("front dc_re status");
    if (longint'(front_stat.dc_im) != fm.dc_im.estimate()) fail("front dc_im status");
    if (longint'(front_stat.iq_gain) != fm.iq_gain.estimate()) fail("front iq_gain status");
    if (longint'(front_stat.iq_phase) != fm.iq_phase.estimate()) fail("front iq_phase status");
    if (int'(front_stat.agc_gain) != fm.agc.gain()) fail("front agc_gain status");
    if (u_front.u_agc.o_fade !== fm.agc.fade) fail("front fade flag");
    if (u_front.u_agc.o_fade) front_fades++;
    if (front_loud !== (fm.agc.loud && !front_cfg.agc_override && !front_cfg.agc_freeze))
      fail("front loud flag");
    begin
      int dc_shift;
      int iq_shift;
      bit done;
      fm.gear_shifts(front_cfg, dc_shift, iq_shift, done);
      if (int'(front_stat.gear_step) != fm.gear_step
          || int'(front_stat.dc_shift) != dc_shift || int'(front_stat.iq_shift) != iq_shift
          || front_stat.gear_tracking !== fm.gear_tracking)
        fail($sformatf(
             "front gear step %0d shifts %0d %0d tracking %b, model %0d %0d %0d %b",
             front_stat.gear_step,
             front_stat.dc_shift,
             front_stat.iq_shift,
             front_stat.gear_tracking,
             fm.gear_step,
             dc_shift,
             iq_shift,
             fm.gear_tracking
             ));
    end
  endtask

  task automatic check_derot();
    bit expect_valid;
    dm.begin_cycle(cycle);
    expect_valid = dm.out_due.exists(cycle);
    if (derot_out_valid !== expect_valid)
      fail($sformatf("derot valid %b, model %b", derot_out_valid, expect_valid));
    if (expect_valid && derot_out_valid === 1'b1) begin
      vec_item y;
      vec_item seen;
      y = dm.out_due[cycle];
      seen = new();
      for (int l = 0; l < LANES; l++) begin
        if (int'(derot_out_vec[l].re) != y.re[l] || int'(derot_out_vec[l].im) != y.im[l]) begin
          fail($sformatf(
               "derot lane %0d (%0d,%0d), model (%0d,%0d)",
               l,
               derot_out_vec[l].re,
               derot_out_vec[l].im,
               y.re[l],
               y.im[l]
               ));
        end
        seen.re[l] = derot_out_vec[l].re;
        seen.im[l] = derot_out_vec[l].im;
      end
      seen.tag = longint'($signed(derot_out_freq));
      if (seen.tag != y.tag) fail($sformatf("derot freq %0d, model %0d", seen.tag, y.tag));
      derot_seen.push_back(seen);
    end
    dm.out_due.delete(cycle);
    if (derot_evt.freq_sat !== (dm.freq_sat_due.exists(
            cycle
        ) ? dm.freq_sat_due[cycle] : 1'b0)) begin
      fail("derot freq_sat pulse");
    end
    if (int'(derot_evt.mult_sat) != (dm.mult_evt.exists(cycle) ? dm.mult_evt[cycle] : 0)) begin
      fail("derot mult_sat count");
    end
    dm.freq_sat_due.delete(cycle);
    dm.mult_evt.delete(cycle);
    derot_sat_seen[0] += int'(derot_evt.freq_sat);
    derot_sat_seen[1] += int'(derot_evt.mult_sat);
    if (longint'(derot_stat.freq) != dm.stat_freq) fail("derot freq status");
  endtask

  task automatic check_mfilt();
    bit expect_valid;
    expect_valid = mm.out_due.exists(cycle);
    if (mfilt_out_valid !== expect_valid)
      fail($sformatf("mfilt valid %b, model %b", mfilt_out_valid, expect_valid));
    if (expect_valid && mfilt_out_valid === 1'b1) begin
      vec_item y;
      vec_item seen;
      y = mm.out_due[cycle];
      seen = new();
      for (int l = 0; l < LANES; l++) begin
        if (int'(mfilt_out_vec[l].re) != y.re[l] || int'(mfilt_out_vec[l].im) != y.im[l]) begin
          fail($sformatf(
               "mfilt lane %0d (%0d,%0d), model (%0d,%0d)",
               l,
               mfilt_out_vec[l].re,
               mfilt_out_vec[l].im,
               y.re[l],
               y.im[l]
               ));
        end
        seen.re[l] = mfilt_out_vec[l].re;
        seen.im[l] = mfilt_out_vec[l].im;
        mfilt_sum_power += int'(mfilt_out_vec[l].re) * mfilt_out_vec[l].re
            + int'(mfilt_out_vec[l].im) * mfilt_out_vec[l].im;
        mfilt_samples++;
      end
      if (longint'(mfilt_out_freq) != y.tag) fail("mfilt frequency tag");
      mfilt_seen.push_back(seen);
    end
    mm.out_due.delete(cycle);
    if (int'(mfilt_evt.out_sat) != (mm.out_evt.exists(cycle) ? mm.out_evt[cycle] : 0)) begin
      fail("mfilt out_sat count");
    end
    if (int'(mfilt_evt.gain_sat) != (mm.gain_evt.exists(cycle) ? mm.gain_evt[cycle] : 0)) begin
      fail("mfilt gain_sat count");
    end
    if (mfilt_evt.loop_sat !== mm.agc.sat_now) fail("mfilt loop_sat pulse");
    mm.out_evt.delete(cycle);
    mm.gain_evt.delete(cycle);
    mfilt_sat_seen[0] += int'(mfilt_evt.out_sat);
    mfilt_sat_seen[1] += int'(mfilt_evt.gain_sat);
    mfilt_sat_seen[2] += int'(mfilt_evt.loop_sat);
    if (int'(mfilt_stat.gain) != mm.agc.gain()) fail("mfilt gain status");
    if (mfilt_fade !== mm.agc.fade) fail("mfilt fade");
    if (mfilt_fade) mfilt_fades++;
    if (mfilt_loud !== (mm.agc.loud && !mfilt_cfg.agc_override && !mfilt_cfg.agc_freeze))
      fail("mfilt loud flag");
    if (mfilt_low !== (mm.agc.low && !mfilt_cfg.agc_override && !mfilt_cfg.agc_freeze))
      fail("mfilt low flag");
    if (mfilt_fade_hold !== (mm.agc.fade && !mfilt_cfg.agc_override && !mfilt_cfg.agc_freeze))
      fail("mfilt fade hold flag");
    if (mfilt_loud) mfilt_louds++;
  endtask

  // shared test tasks
  task automatic wait_cycles(int count);
    repeat (count) @(posedge i_clk);
    #1;
  endtask

  task automatic apply_reset();
    @(posedge i_clk);
    #1;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    mfilt_sent = 0;
  endtask

  task automatic clear_observed();
    front_sum_re = 0;
    front_sum_im = 0;
    front_sum_power = 0;
    front_sum_cross = 0.0;
    front_sum_re2 = 0.0;
    front_sum_im2 = 0.0;
    front_samples = 0;
    mfilt_sum_power = 0;
    mfilt_samples = 0;
    derot_seen.delete();
    mfilt_seen.delete();
  endtask

  task automatic expect_near(string what, real value, real target, real tolerance);
    if (value > target + tolerance || value < target - tolerance) begin
      fail($sformatf("%s is %f, expected %f within %f", what, value, target, tolerance));
    end else begin
      notes++;
      $display("L=%0d %s = %f (expected %f within %f)", LANES, what, value, target, tolerance);
    end
  endtask

  task automatic set_defaults();
    front_cfg = '0;
    front_cfg.dc_shift = 4'd8;
    front_cfg.iq_shift = 4'd8;
    front_cfg.dc_acq_shift = 4'd8;
    front_cfg.iq_acq_shift = 4'd8;
    front_cfg.agc_shift = 4'd4;
    front_cfg.agc_gain = 16'd4096;
    front_cfg.agc_target = 16'd2048;
    derot_cfg = '0;
    derot_fll = '0;
    derot_rescale = 1'b0;
    derot_shift = '0;
    mfilt_cfg = '0;
    mfilt_cfg.agc_shift = 4'd4;
    mfilt_cfg.agc_gain = 16'd4096;
    mfilt_cfg.agc_target = 16'd2048;
    front_gen = GEN_ZERO;
    derot_gen = GEN_ZERO;
    mfilt_gen = GEN_ZERO;
    valid_percent = 75;
    noise_amp = 0;
    dc_i = 0;
    dc_q = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    notes = 0;
    cycle = 0;
    mfilt_sent = 0;
    fm = new(LANES);
    dm = new(LANES);
    mm = new(LANES);
    front_in_valid = 1'b0;
    front_restart = 1'b0;
    derot_in_valid = 1'b0;
    mfilt_in_valid = 1'b0;
    front_in_vec = '0;
    derot_in_vec = '0;
    mfilt_in_vec = '0;
    mfilt_in_freq = '0;
    foreach (front_sat_seen[i]) front_sat_seen[i] = 0;
    foreach (derot_sat_seen[i]) derot_sat_seen[i] = 0;
    foreach (mfilt_sat_seen[i]) mfilt_sat_seen[i] = 0;
    set_defaults();
    clear_observed();
  end

  // front end: dc removal, freeze and override
  task automatic average_dc(int count, output real mean_re, output real mean_im);
    mean_re = 0.0;
    mean_im = 0.0;
    for (int i = 0; i < count; i++) begin
      wait_cycles(1);
      mean_re += real'(front_stat.dc_re) / real'(count);
      mean_im += real'(front_stat.dc_im) / real'(count);
    end
  endtask

  task automatic test_front_dc();
    longint held_re;
    longint held_im;
    real    mean_re;
    real    mean_im;
    set_defaults();
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_override = 1'b1;
    front_cfg.dc_shift = LANES == 16 ? 4'd4 : 4'd2;
    front_gen = GEN_DC_NOISE;
    dc_i = 300;
    dc_q = -200;
    noise_amp = 50;
    apply_reset();
    wait_cycles(3000);
    average_dc(2000, mean_re, mean_im);
    expect_near("dc_re after convergence", mean_re, 16.0 * dc_i, 16.0);
    expect_near("dc_im after convergence", mean_im, 16.0 * dc_q, 16.0);
    clear_observed();
    wait_cycles(1000);
    expect_near("output mean I", real'(front_sum_re) / real'(front_samples), 0.0, 1.0);
    expect_near("output mean Q", real'(front_sum_im) / real'(front_samples), 0.0, 1.0);

    // freeze holds the estimate while the offset moves
    front_cfg.dc_freeze = 1'b1;
    held_re = longint'(front_stat.dc_re);
    held_im = longint'(front_stat.dc_im);
    dc_i = -500;
    dc_q = 700;
    wait_cycles(20);
    clear_observed();
    wait_cycles(1000);
    if (longint'(front_stat.dc_re) != held_re || longint'(front_stat.dc_im) != held_im) begin
      fail("dc estimate moved while frozen");
    end
    expect_near("frozen output mean I", real'(front_sum_re) / real'(front_samples),
                real'(dc_i) - real'(held_re) / 16.0, 1.5);
    expect_near("frozen output mean Q", real'(front_sum_im) / real'(front_samples),
                real'(dc_q) - real'(held_im) / 16.0, 1.5);

    // override takes effect one clock later and wins over freeze
    @(posedge i_clk);
    #1;
    front_cfg.dc_override = 1'b1;
    front_cfg.dc_re = 16'sd1234;
    front_cfg.dc_im = -16'sd4321;
    @(posedge i_clk);
    #3;
    if (front_stat.dc_re != 16'sd1234 || front_stat.dc_im != -16'sd4321) begin
      fail("dc override not applied one clock later");
    end
    wait_cycles(20);
    clear_observed();
    wait_cycles(1000);
    expect_near("override output mean I", real'(front_sum_re) / real'(front_samples),
                real'(dc_i) - 1234.0 / 16.0, 1.5);
    expect_near("override output mean Q", real'(front_sum_im) / real'(front_samples),
                real'(dc_q) + 4321.0 / 16.0, 1.5);

    // released, the loop continues from the override value to the new offset
    front_cfg.dc_override = 1'b0;
    front_cfg.dc_freeze   = 1'b0;
    wait_cycles(3000);
    average_dc(2000, mean_re, mean_im);
    expect_near("dc_re after release", mean_re, 16.0 * dc_i, 16.0);
    expect_near("dc_im after release", mean_im, 16.0 * dc_q, 16.0);
  endtask

  // front end: iq imbalance correction
  task automatic test_front_iq();
    real gain_expected;
    real phase_expected;
    real mean_gain;
    real mean_phase;
    set_defaults();
    front_cfg.dc_freeze = 1'b1;
    front_cfg.agc_override = 1'b1;
    front_cfg.iq_shift = LANES == 16 ? 4'd2 : 4'd1;
    front_gen = GEN_IQ_SKEW;
    tone_freq = 0.2317;
    noise_amp = 900;
    skew_gain = 1.1;
    skew_phase = 5.0 * TWO_PI / 360.0;
    apply_reset();
    wait_cycles(6000);
    gain_expected = (1.0 / (skew_gain * $cos(skew_phase)) - 1.0) * 32768.0;
    phase_expected = -$sin(skew_phase) / $cos(skew_phase) * 32768.0;
    mean_gain = 0.0;
    mean_phase = 0.0;
    for (int i = 0; i < 2000; i++) begin
      wait_cycles(1);
      mean_gain += real'(front_stat.iq_gain) / 2000.0;
      mean_phase += real'(front_stat.iq_phase) / 2000.0;
    end
    expect_near("iq_gain after convergence", mean_gain, gain_expected, 60.0);
    expect_near("iq_phase after convergence", mean_phase, phase_expected, 60.0);
    clear_observed();
    wait_cycles(2000);
    expect_near("output I/Q power ratio", front_sum_im2 / front_sum_re2, 1.0, 0.01);
    expect_near("output I/Q correlation", front_sum_cross / front_sum_re2, 0.0, 0.01);
  endtask

  // front end: a qpsk signal at a carrier phase and without imbalance leaves the iq loops at zero
  task automatic test_front_iq_qpsk();
    real mean_gain;
    real mean_phase;
    set_defaults();
    front_cfg.dc_freeze = 1'b1;
    front_cfg.agc_override = 1'b1;
    front_cfg.iq_shift = LANES == 16 ? 4'd2 : 4'd1;
    front_gen = GEN_QPSK;
    noise_amp = 900;
    foreach (PSK_PHASES[k]) begin
      carrier_phase = PSK_PHASES[k];
      apply_reset();
      wait_cycles(6000);
      mean_gain  = 0.0;
      mean_phase = 0.0;
      for (int i = 0; i < 2000; i++) begin
        wait_cycles(1);
        mean_gain += real'(front_stat.iq_gain) / 2000.0;
        mean_phase += real'(front_stat.iq_phase) / 2000.0;
      end
      expect_near($sformatf("iq_gain at carrier phase %.2f", carrier_phase), mean_gain, 0.0, 60.0);
      expect_near($sformatf("iq_phase at carrier phase %.2f", carrier_phase), mean_phase, 0.0,
                  60.0);
      clear_observed();
      wait_cycles(2000);
      expect_near("output I/Q power ratio", front_sum_im2 / front_sum_re2, 1.0, 0.01);
      expect_near("output I/Q correlation", front_sum_cross / front_sum_re2, 0.0, 0.01);
    end
  endtask

  // front end: the gear acquires at its fast shift and steps down to the tracking shift
  task automatic std_dc(int count, output real mean, output real deviation);
    real sum;
    real sum_sq;
    sum = 0.0;
    sum_sq = 0.0;
    for (int i = 0; i < count; i++) begin
      wait_cycles(1);
      sum += real'(front_stat.dc_re);
      sum_sq += real'(front_stat.dc_re) * real'(front_stat.dc_re);
    end
    mean = sum / real'(count);
    deviation = $sqrt(sum_sq / real'(count) - mean * mean);
  endtask

  task automatic test_front_gear();
    int  acq;
    int  track;
    int  waited;
    real mean_re;
    real mean_im;
    real mean;
    real deviation;
    set_defaults();
    // one acquisition time constant of 64 vectors and a tracking one of 4,096 in both builds
    acq = LANES == 16 ? 2 : 0;
    track = LANES == 16 ? 8 : 6;
    front_cfg.dc_acq_shift = 4'(acq);
    front_cfg.dc_shift = 4'(track);
    front_cfg.iq_acq_shift = 4'(acq);
    front_cfg.iq_shift = 4'(track);
    front_cfg.gear_dwell = 4'd6;
    front_cfg.agc_override = 1'b1;
    front_gen = GEN_DC_NOISE;
    dc_i = 300;
    dc_q = -200;
    noise_amp = 50;
    apply_reset();
    wait_cycles(2);
    if (int'(front_stat.dc_shift) != acq || front_stat.gear_step != 0 || front_stat.gear_tracking)
      fail("gear not at its first step after reset");

    // steps of 64, 128, ... 2,048 vectors reach tracking after 4,032 vectors
    waited = 0;
    while (!front_stat.gear_tracking && waited < 8000) begin
      wait_cycles(1);
      waited++;
    end
    if (!front_stat.gear_tracking) fail("gear not tracking after 8,000 clocks");
    if (int'(front_stat.dc_shift) != track || int'(front_stat.iq_shift) != track)
      fail("tracking shifts not in use");
    expect_near("clocks to tracking at 75% valid", real'(waited), 4032.0 / 0.75, 500.0);

    // converged at the end of acquisition, where one tracking time constant would not have
    average_dc(200, mean_re, mean_im);
    expect_near("dc_re at the end of acquisition", mean_re, 16.0 * dc_i, 16.0);
    expect_near("dc_im at the end of acquisition", mean_im, 16.0 * dc_q, 16.0);
    std_dc(3000, mean, deviation);
    expect_near("dc_re deviation while tracking", deviation, 0.0, 5.0);

    // restart holds the first step, and the gear steps again once released
    front_cfg.gear_restart = 1'b1;
    wait_cycles(100);
    if (int'(front_stat.dc_shift) != acq || front_stat.gear_step != 0 || front_stat.gear_tracking)
      fail("gear restart not holding the first step");
    std_dc(3000, mean, deviation);
    if (deviation < 5.0) fail($sformatf("dc_re deviation %f at the acquisition shift", deviation));
    front_cfg.gear_restart = 1'b0;
    wait_cycles(200);
    if (front_stat.gear_step != 1) fail("gear not at its second step 200 clocks after restart");

    // a dropout restarts the gear from tracking, and it steps again at once
    waited = 0;
    while (!front_stat.gear_tracking && waited < 8000) begin
      wait_cycles(1);
      waited++;
    end
    if (!front_stat.gear_tracking) fail("gear not tracking again after 8,000 clocks");
    front_restart = 1'b1;
    wait_cycles(1);
    front_restart = 1'b0;
    if (int'(front_stat.dc_shift) != acq || front_stat.gear_step != 0 || front_stat.gear_tracking)
      fail("gear not at its first step after a dropout");
    wait_cycles(200);
    if (front_stat.gear_step != 1) fail("gear not at its second step 200 clocks after a dropout");
  endtask

  // front end: a fade seen by the running agc holds the dc and iq loops and the gear
  task automatic test_front_fade_hold();
    longint held      [4];
    longint now       [4];
    int     held_step;
    int     moved;
    set_defaults();
    front_cfg.dc_shift = LANES == 16 ? 4'd4 : 4'd2;
    front_cfg.iq_shift = LANES == 16 ? 4'd2 : 4'd1;
    front_cfg.dc_acq_shift = 4'd0;
    front_cfg.iq_acq_shift = 4'd0;
    front_cfg.gear_dwell = 4'd8;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_gen = GEN_DC_NOISE;
    dc_i = 300;
    dc_q = -200;
    noise_amp = 1000;
    apply_reset();
    wait_cycles(3000);

    // the offset stays and the signal drops 40 dB
    noise_amp = 10;
    wait_cycles(60);
    held = '{
        longint'(front_stat.dc_re),
        longint'(front_stat.dc_im),
        longint'(front_stat.iq_gain),
        longint'(front_stat.iq_phase)
    };
    held_step = int'(front_stat.gear_step);
    wait_cycles(2000);
    now = '{
        longint'(front_stat.dc_re),
        longint'(front_stat.dc_im),
        longint'(front_stat.iq_gain),
        longint'(front_stat.iq_phase)
    };
    moved = 0;
    foreach (now[i]) moved += int'(now[i] != held[i]);
    if (moved != 0) fail("dc or iq estimate moved during a fade");
    if (int'(front_stat.gear_step) != held_step) fail("gear stepped during a fade");

    // an overridden agc does not hold the loops, so the same input moves them
    front_cfg.agc_override = 1'b1;
    wait_cycles(2000);
    now = '{
        longint'(front_stat.dc_re),
        longint'(front_stat.dc_im),
        longint'(front_stat.iq_gain),
        longint'(front_stat.iq_phase)
    };
    moved = 0;
    foreach (now[i]) moved += int'(now[i] != held[i]);
    if (moved == 0) fail("dc and iq estimates held with the agc overridden");
    front_cfg.agc_override = 1'b0;
    noise_amp = 1000;
    wait_cycles(500);
  endtask

  // front end: agc settles to the target
  task automatic test_front_agc();
    longint held;
    set_defaults();
    front_cfg.dc_freeze = 1'b1;
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_cfg.agc_target = 16'd2048;
    front_gen = GEN_DC_NOISE;
    noise_amp = 1000;
    apply_reset();
    wait_cycles(4000);
    clear_observed();
    wait_cycles(2000);
    expect_near("agc output power / target",
                real'(front_sum_power) / real'(front_samples) / (2048.0 * 128.0), 1.0, 0.03);
    expect_near("agc gain", real'(front_stat.agc_gain), 4096.0 * $sqrt(
                2048.0 * 128.0 * 3.0 / (2.0 * 1000.0 * 1001.0)), 60.0);
    front_cfg.agc_target = 16'd8192;
    wait_cycles(4000);
    clear_observed();
    wait_cycles(2000);
    expect_near("agc output power / new target",
                real'(front_sum_power) / real'(front_samples) / (8192.0 * 128.0), 1.0, 0.03);

    // a fade with valid high leaves the gain where it was, once the pipeline has drained
    front_gen = GEN_ZERO;
    wait_cycles(50);
    held = longint'(front_stat.agc_gain);
    wait_cycles(1000);
    if (longint'(front_stat.agc_gain) != held) fail("agc gain moved during a fade");
    front_gen = GEN_DC_NOISE;
    wait_cycles(100);
    front_cfg.agc_freeze = 1'b1;
    held = longint'(front_stat.agc_gain);
    noise_amp = 300;
    wait_cycles(500);
    if (longint'(front_stat.agc_gain) != held) fail("agc gain moved while frozen");
    front_cfg.agc_override = 1'b1;
    front_cfg.agc_gain = 16'd12345;
    wait_cycles(2);
    if (front_stat.agc_gain != 16'd12345) fail("agc override not applied");
    wait_cycles(50);
  endtask

  // output power over a window, relative to the target
  task automatic front_level(int count, int target, output real ratio);
    clear_observed();
    wait_cycles(count);
    ratio = real'(front_sum_power) / real'(front_samples) / (real'(target) * 128.0);
  endtask

  // front end: the weakest stated level (16 LSB rms) is acquired from reset without software
  task automatic test_front_agc_weak();
    real ratio;
    set_defaults();
    front_cfg.dc_freeze = 1'b1;
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_gen = GEN_DC_NOISE;
    noise_amp = 19;
    front_fades = 0;
    apply_reset();
    wait_cycles(500);
    if (front_stat.agc_gain <= 16'd4096) fail("agc gain not rising from reset on a weak input");

    // the loop has not settled until its output comes within 12 dB of the target
    wait_cycles(3000);
    if (front_fades != 0) fail($sformatf("%0d fade clocks on a weak input from reset", front_fades));
    wait_cycles(9000);
    if (front_stat.agc_gain != 16'hffff) fail("agc gain not at its limit on the weakest input");
    front_level(2000, 2048, ratio);
    expect_near("output power / target at 16 LSB rms in", ratio, 0.24, 0.03);

    // a weak input 20 dB below the target reaches it
    noise_amp = 60;
    wait_cycles(12000);
    front_level(2000, 2048, ratio);
    expect_near("output power / target at 49 LSB rms in", ratio, 1.0, 0.03);
    if (front_stat.agc_gain == 16'hffff) fail("agc gain still at its limit 20 dB below the target");
  endtask

  // front end: a real fade holds the gain, and a level step of -30 dB is acquired once the
  // bounded hold has ended, then the step back
  task automatic test_front_level_step();
    real    ratio;
    longint held;
    set_defaults();
    front_cfg.dc_freeze = 1'b1;
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_gen = GEN_DC_NOISE;
    noise_amp = 2000;
    apply_reset();
    wait_cycles(4000);
    front_level(2000, 2048, ratio);
    expect_near("output power / target before the fade", ratio, 1.0, 0.03);

    // a fade with valid high, shorter than the hold, once the pipeline has drained
    front_gen = GEN_ZERO;
    front_fades = 0;
    wait_cycles(50);
    held = longint'(front_stat.agc_gain);
    wait_cycles(2950);
    if (longint'(front_stat.agc_gain) != held) fail("agc gain moved during a fade");
    if (front_fades < 2900) fail($sformatf("only %0d fade clocks in a fade of 3,000", front_fades));
    front_gen = GEN_DC_NOISE;
    wait_cycles(30);
    front_level(1000, 2048, ratio);
    expect_near("output power / target at once after the fade", ratio, 1.0, 0.03);

    // level step of -30 dB: held while it looks like a fade, then acquired
    noise_amp = 63;
    front_fades = 0;
    wait_cycles(50);
    held = longint'(front_stat.agc_gain);
    wait_cycles(7950);
    if (longint'(front_stat.agc_gain) != held) fail("agc gain moved inside the fade hold");
    wait_cycles(8000);
    if (front_fades != 8192)
      fail($sformatf("fade flag set for %0d clocks, 8,192 expected", front_fades));
    wait_cycles(20000);
    front_level(2000, 2048, ratio);
    expect_near("output power / target 30 dB down", ratio, 1.0, 0.03);

    // and back
    noise_amp = 2000;
    front_fades = 0;
    wait_cycles(2000);
    front_level(2000, 2048, ratio);
    expect_near("output power / target back at the first level", ratio, 1.0, 0.03);
    if (front_fades != 0) fail("fade flag set on the step back");
  endtask

  // front end: after a level step of -30 dB the dc estimate takes the new input mean when the
  // hold runs out, and not during the hold
  task automatic test_front_dc_step();
    real    ratio;
    longint held_re;
    longint held_im;
    longint error_re;
    longint error_im;
    set_defaults();
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_cfg.dc_override = 1'b1;
    front_cfg.dc_re = 16'(30 * 16);
    front_cfg.dc_im = 16'(-20 * 16);
    front_gen = GEN_DC_NOISE;
    dc_i = 30;
    dc_q = -20;
    noise_amp = 2000;
    apply_reset();
    wait_cycles(4000);
    front_cfg.dc_override = 1'b0;
    wait_cycles(2000);
    front_level(2000, 2048, ratio);
    expect_near("output power / target before the step", ratio, 1.0, 0.03);

    // the offset falls with the level, as the line of a unique word does
    dc_i = 3;
    dc_q = -1;
    noise_amp = 63;
    front_fades = 0;
    wait_cycles(50);
    held_re = longint'($signed(front_stat.dc_re));
    held_im = longint'($signed(front_stat.dc_im));
    wait_cycles(8000);
    if (longint'($signed(front_stat.dc_re)) != held_re
        || longint'($signed(front_stat.dc_im)) != held_im)
      fail($sformatf("dc estimate moved inside the fade hold: %0d %0d to %0d %0d, %0d fade clocks",
                     held_re, held_im, longint'($signed(front_stat.dc_re)),
                     longint'($signed(front_stat.dc_im)),
                     front_fades));
    wait_cycles(300);
    if (front_fades != 8192)
      fail($sformatf("fade flag set for %0d clocks, 8,192 expected", front_fades));
    error_re = longint'($signed(front_stat.dc_re)) - 3 * 16;
    error_im = longint'($signed(front_stat.dc_im)) + 1 * 16;
    $display("dc estimate after the hold: %0d %0d against %0d %0d (x16)",
             longint'($signed(front_stat.dc_re)), longint'($signed(front_stat.dc_im)), 3 * 16,
             -1 * 16);
    if (error_re > 16 || error_re < -16 || error_im > 16 || error_im < -16)
      fail("dc estimate not at the input mean once the hold has run out");
  endtask

  // front end: after a level step of -30 dB on a narrowband input, whose vectors now and then
  // rise above the faint level, the hold still runs out and the dc estimate takes the new mean
  task automatic test_front_narrow_step();
    real    ratio;
    longint error_re;
    longint error_im;
    int     first;
    int     ended;
    set_defaults();
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    front_cfg.dc_override = 1'b1;
    front_cfg.dc_re = 16'(30 * 16);
    front_cfg.dc_im = 16'(-20 * 16);
    front_gen = GEN_NARROW;
    dc_i = 30;
    dc_q = -20;
    noise_amp = 1000;
    apply_reset();
    wait_cycles(4000);
    front_cfg.dc_override = 1'b0;
    wait_cycles(2000);
    front_level(4000, 2048, ratio);
    expect_near("output power / target before the step", ratio, 1.0, 0.15);

    // the offset falls with the level
    dc_i = 3;
    dc_q = -1;
    noise_amp = 32;
    first = -1;
    ended = -1;
    for (int c = 0; c < 12000; c++) begin
      wait_cycles(1);
      if (u_front.u_agc.o_fade && first < 0) first = c;
      if (!u_front.u_agc.o_fade && first >= 0 && ended < 0) begin
        ended = c;
        front_fades = 0;
      end
    end
    $display("L=%0d fade from clock %0d to %0d after the step, then %0d fade clocks", LANES, first,
             ended, front_fades);
    if (first < 0 || first > 40) fail("level step not taken as a fade");
    if (ended - first != 8192)
      fail($sformatf("first fade lasted %0d clocks, 8,192 expected", ended - first));
    error_re = longint'($signed(front_stat.dc_re)) - 3 * 16;
    error_im = longint'($signed(front_stat.dc_im)) + 1 * 16;
    $display("dc estimate after the hold: %0d %0d against %0d %0d (x16)",
             longint'($signed(front_stat.dc_re)), longint'($signed(front_stat.dc_im)), 3 * 16,
             -1 * 16);
    if (error_re > 80 || error_re < -80 || error_im > 80 || error_im < -80)
      fail("dc estimate not near the input mean once the hold has run out");
    wait_cycles(20000);
    if (front_stat.agc_gain <= 16'd40000) fail("agc gain not wound up after the hold");
  endtask

  // front end: every saturation site counts
  task automatic test_front_sat();
    set_defaults();
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_override = 1'b1;
    front_cfg.dc_override = 1'b1;
    front_cfg.dc_re = -16'sd32768;
    front_cfg.dc_im = 16'sd32767;
    front_gen = GEN_FULL_SCALE;
    apply_reset();
    wait_cycles(200);
    front_cfg.dc_override = 1'b0;
    front_cfg.dc_freeze = 1'b1;
    front_cfg.iq_override = 1'b1;
    front_cfg.iq_gain = 16'sd32767;
    front_cfg.iq_phase = 16'sd20000;
    wait_cycles(200);
    front_cfg.iq_gain  = 16'sd0;
    front_cfg.iq_phase = 16'sd0;
    front_cfg.agc_gain = 16'd20000;
    wait_cycles(200);

    // a zero q rail drives the gain loop to its limit, and silence drives the agc to its own
    front_cfg.iq_override = 1'b0;
    front_cfg.iq_freeze = 1'b0;
    front_cfg.iq_shift = 4'd0;
    front_gen = GEN_I_ONLY;
    noise_amp = 2000;
    wait_cycles(600);
    front_cfg.iq_freeze = 1'b1;
    front_cfg.agc_override = 1'b0;
    front_cfg.agc_shift = 4'd0;
    front_cfg.agc_target = 16'hffff;
    front_gen = GEN_ZERO;
    wait_cycles(600);
    if (front_sat_seen[0] == 0) fail("no dc_sat counted");
    if (front_sat_seen[1] == 0) fail("no iq_sat counted");
    if (front_sat_seen[2] == 0) fail("no agc_sat counted");
    if (front_sat_seen[3] == 0) fail("no loop_sat counted");
    $display("L=%0d front saturations: dc %0d, iq %0d, agc %0d, loop %0d", LANES,
             front_sat_seen[0], front_sat_seen[1], front_sat_seen[2], front_sat_seen[3]);
  endtask

  // one accumulator step, with the estimate and the saturation flag it must give
  task automatic acc_step(input int stat, input bit want_sat, input int want_estimate,
                          input string what);
    @(negedge i_clk);
    acc_valid = 1'b1;
    acc_stat  = ACC_STAT_W'(stat);
    @(negedge i_clk);
    acc_valid = 1'b0;
    if (acc_sat !== want_sat || int'(acc_estimate) != want_estimate) begin
      fail($sformatf("accumulator, %s: estimate %0d saturation %0b, expected %0d and %0b", what,
                     acc_estimate, acc_sat, want_estimate, want_sat));
    end
  endtask

  task automatic acc_load_top(input logic signed [EST_W-1:0] top);
    @(negedge i_clk);
    acc_override = 1'b1;
    acc_load     = top;
    @(negedge i_clk);
    acc_override = 1'b0;
  endtask

  // A sum that reaches a limit of the 32-bit accumulator exactly is kept and is no saturation.
  // One step beyond it is clamped and counted.
  task automatic test_front_acc_limits();
    set_defaults();
    apply_reset();
    acc_shift = 4'd8;
    acc_load_top(16'sh7fff);
    acc_step(65534, 1'b0, 32767, "one below the upper limit");
    acc_step(1, 1'b0, 32767, "at the upper limit");
    acc_step(0, 1'b0, 32767, "held at the upper limit");
    acc_step(1, 1'b1, 32767, "one beyond the upper limit");
    acc_step(-65536, 1'b0, 32766, "back inside");
    acc_load_top(-16'sh8000);
    acc_step(0, 1'b0, -32768, "at the lower limit");
    acc_step(-1, 1'b1, -32768, "one beyond the lower limit");
    acc_step(1, 1'b0, -32768, "one above the lower limit");
    acc_step(-1, 1'b0, -32768, "back at the lower limit");
    acc_shift = 4'd12;
    acc_step(-16, 1'b1, -32768, "beyond the lower limit at a shift of 12");
  endtask

  // derotator against a real-valued rotation of a constant
  task automatic check_rotation(longint freq_first, longint ramp_step);
    longint base;
    longint freq;
    longint ramp;
    real    worst;
    worst = 0.0;
    base  = 0;
    ramp  = 0;
    freq  = freq_first;
    if (derot_seen.size() < 100) fail("too few derotator vectors");
    foreach (derot_seen[v]) begin
      if (derot_seen[v].tag != freq) begin
        fail($sformatf("vector %0d tag %0d, expected %0d", v, derot_seen[v].tag, freq));
      end
      for (int l = 0; l < LANES; l++) begin
        longint theta;
        real    angle;
        real    want_re;
        real    want_im;
        real    err;
        theta = (base + l * freq) & 64'hffff_ffff;
        angle = TWO_PI * real'(theta) / 4294967296.0;
        want_re = real'(const_re) * $cos(angle) + real'(const_im) * $sin(angle);
        want_im = real'(const_im) * $cos(angle) - real'(const_re) * $sin(angle);
        err = $sqrt((real'(derot_seen[v].re[l]) - want_re) ** 2
                    + (real'(derot_seen[v].im[l]) - want_im) ** 2);
        if (err > worst) worst = err;
      end
      base = (base + LANES * freq) & 64'hffff_ffff;
      ramp = ramp + ramp_step;
      freq = freq_first + (ramp >>> 24);
    end
    expect_near("worst rotation error in LSB", worst, 0.0, 1.5);
  endtask

  task automatic test_derot_rotate();
    set_defaults();
    derot_gen = GEN_CONST;
    const_re = 1500;
    const_im = -700;
    derot_cfg.freq = 32'sd53024817;
    derot_fll = -32'sd1234567;
    apply_reset();
    clear_observed();
    wait_cycles(2000);
    check_rotation(53024817 - 1234567, 0);
  endtask

  task automatic test_derot_ramp();
    set_defaults();
    derot_gen = GEN_CONST;
    const_re = -1800;
    const_im = 900;
    derot_cfg.freq = -32'sd400000000;
    derot_cfg.ramp = -32'sd233876224;
    derot_cfg.ramp_en = 1'b1;
    derot_fll = 32'sd777;
    apply_reset();
    clear_observed();
    wait_cycles(2000);
    check_rotation(-400000000 + 777, -233876224);

    // clear restarts the ramp from zero
    derot_cfg.ramp_clear = 1'b1;
    derot_cfg.ramp_en = 1'b0;
    wait_cycles(20);
    derot_cfg.ramp_clear = 1'b0;
    wait_cycles(20);
    if (longint'(derot_stat.freq) != -400000000 + 777) fail("ramp not cleared");
  endtask

  task automatic test_derot_sat();
    set_defaults();
    derot_gen = GEN_FULL_SCALE;
    derot_cfg.freq = 32'sd2147000000;
    derot_fll = 32'sd1000000;
    apply_reset();
    wait_cycles(300);
    derot_fll = '0;
    derot_cfg.freq = -32'sd100000000;
    derot_cfg.ramp = -32'sd300000000;
    derot_cfg.ramp_en = 1'b1;
    wait_cycles(300);
    if (derot_sat_seen[0] == 0) fail("no freq_sat counted");
    if (derot_sat_seen[1] == 0) fail("no mult_sat counted");
    $display("L=%0d derotator saturations: freq %0d, mult %0d", LANES, derot_sat_seen[0],
             derot_sat_seen[1]);
  endtask

  // rescale of the ramp accumulator on a change of decimation
  task automatic rescale(int shift);
    derot_shift   = 4'(shift);
    derot_rescale = 1'b1;
    wait_cycles(1);
    derot_rescale = 1'b0;
  endtask

  task automatic test_derot_rescale();
    longint ramp_before;
    longint ramp_after;
    longint want;
    set_defaults();
    derot_gen = GEN_DC_NOISE;
    noise_amp = 1500;
    derot_cfg.ramp = 32'sd7654321;
    derot_cfg.ramp_en = 1'b1;
    apply_reset();
    wait_cycles(200);

    // directed: R read from the accumulator, and with only the ramp in F the status shows
    // its whole part
    for (int shift = -8; shift <= 7; shift++) begin
      derot_cfg.ramp_en = 1'b0;
      wait_cycles(30);
      ramp_before = longint'(u_derot.ramp_r);
      if (longint'(derot_stat.freq) != (ramp_before >>> 24)) begin
        fail($sformatf("F %0d with R %0d", derot_stat.freq, ramp_before));
      end
      rescale(shift);
      wait_cycles(30);
      ramp_after = longint'(u_derot.ramp_r);
      if (shift >= 0) want = ramp_before <<< shift;
      else want = (ramp_before + (64'sd1 <<< (-shift - 1))) >>> (-shift);
      if (want > (64'sd1 <<< 55) - 1) want = (64'sd1 <<< 55) - 1;
      if (want < -(64'sd1 <<< 55)) want = -(64'sd1 <<< 55);
      if (ramp_after != want) begin
        fail($sformatf(
             "rescale by 2^%0d: R %0d, expected %0d from %0d", shift, ramp_after, want, ramp_before
             ));
      end else begin
        notes++;
      end
      derot_cfg.ramp = (shift % 2 == 0) ? -32'sd3456789 : 32'sd2345678;
      derot_cfg.ramp_en = 1'b1;
      wait_cycles(40);
    end

    // random rescales against the model, some of them saturating or meeting a clear
    valid_percent = 60;
    derot_sat_seen[0] = 0;
    for (int i = 0; i < 60; i++) begin
      derot_cfg.ramp = 32'($urandom_range(0, 40000000)) - 32'sd20000000;
      derot_cfg.freq = 32'($urandom_range(0, 2000000000)) - 32'sd1000000000;
      derot_fll = 32'($urandom_range(0, 2000000)) - 32'sd1000000;
      derot_cfg.ramp_clear = ($urandom_range(0, 9) == 0);
      wait_cycles($urandom_range(1, 30));
      rescale($urandom_range(0, 8) - 3);
      derot_cfg.ramp_clear = 1'b0;
    end
    // R saturates only after repeated rescales upward
    derot_cfg.freq = '0;
    derot_cfg.ramp = 32'sd2147483647;
    derot_fll = '0;
    wait_cycles(50);
    derot_cfg.ramp_en = 1'b0;
    for (int i = 0; i < 3; i++) begin
      wait_cycles(4);
      rescale(7);
    end
    wait_cycles(20);
    if (longint'(u_derot.ramp_r) != (64'sd1 <<< 55) - 1) fail("R not saturated by rescales");
    if (derot_sat_seen[0] == 0) fail("no freq_sat counted for a rescale");
  endtask

  // matched filter: impulse response against the coefficients
  task automatic test_mfilt_impulse();
    int taps[25];
    int first;
    int checked;
    set_defaults();
    for (int k = 0; k < 25; k++) begin
      taps[k] = rand_range(-(1 << (MFILT_COEF_W[k] - 4)), (1 << (MFILT_COEF_W[k] - 4)) - 1);
      mfilt_cfg.coef[k] = COEF_W'(8 * taps[k]);
    end
    mfilt_cfg.agc_override = 1'b1;
    mfilt_cfg.agc_gain = 16'd16384;
    mfilt_gen = GEN_IMPULSE;
    impulse_vector = 48 / LANES + 3;
    impulse_lane = LANES - 3;
    impulse_value = 1024;
    apply_reset();
    clear_observed();
    wait_cycles(60 + 100 / LANES * 4);
    first   = impulse_vector * LANES + impulse_lane;
    checked = 0;
    if (mfilt_seen.size() * LANES < first + 60) fail("too few matched-filter vectors");
    foreach (mfilt_seen[v]) begin
      for (int l = 0; l < LANES; l++) begin
        int n;
        int want;
        n = v * LANES + l - first;
        want = (n >= 0 && n <= 48) ? taps[n<=24?n : 48-n] : 0;
        if (mfilt_seen[v].re[l] != want || mfilt_seen[v].im[l] != -want) begin
          fail($sformatf(
               "impulse response at %0d is (%0d,%0d), expected (%0d,%0d)",
               n,
               mfilt_seen[v].re[l],
               mfilt_seen[v].im[l],
               want,
               -want
               ));
        end
        checked++;
      end
    end
    $display("L=%0d impulse response checked on %0d samples", LANES, checked);
    mfilt_gen = GEN_ZERO;
  endtask

  // matched filter: in-band gain settles to the target
  task automatic set_mfilt_lowpass();
    for (int k = 0; k < 25; k++) begin
      real x;
      real h;
      x = real'(k - 24) / 3.0;
      h = (k == 24) ? 1.0 : $sin(3.14159265358979 * x) / (3.14159265358979 * x);
      h = h * (0.54 + 0.46 * $cos(3.14159265358979 * real'(k - 24) / 25.0)) * 0.33;
      mfilt_cfg.coef[k] = COEF_W'(int'(h * 32768.0));
    end
  endtask

  // matched filter settled on noise at the target
  task automatic settle_mfilt_noise();
    set_defaults();
    set_mfilt_lowpass();
    mfilt_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    mfilt_cfg.agc_target = 16'd2048;
    mfilt_gen = GEN_DC_NOISE;
    noise_amp = 600;
    apply_reset();
    wait_cycles(4000);
  endtask

  task automatic test_mfilt_agc();
    longint held;
    settle_mfilt_noise();
    clear_observed();
    wait_cycles(2000);
    expect_near("in-band output power / target",
                real'(mfilt_sum_power) / real'(mfilt_samples) / (2048.0 * 128.0), 1.0, 0.03);

    // a fade holds the gain and is reported, a level 10 dB down is not a fade
    mfilt_gen = GEN_ZERO;
    wait_cycles(100);
    held = longint'(mfilt_stat.gain);
    mfilt_fades = 0;
    wait_cycles(1000);
    if (longint'(mfilt_stat.gain) != held) fail("in-band gain moved during a fade");
    if (mfilt_fades < 900) fail("fade not reported");
    mfilt_gen = GEN_DC_NOISE;
    noise_amp = 190;
    wait_cycles(50);
    mfilt_fades = 0;
    wait_cycles(1000);
    if (mfilt_fades != 0) fail("a level 10 dB down reported as a fade");
    if (longint'(mfilt_stat.gain) <= held) fail("in-band gain did not rise 10 dB down");
    noise_amp = 600;
    wait_cycles(100);
    mfilt_cfg.agc_freeze = 1'b1;
    held = longint'(mfilt_stat.gain);
    noise_amp = 100;
    wait_cycles(500);
    if (longint'(mfilt_stat.gain) != held) fail("in-band gain moved while frozen");
    mfilt_cfg.agc_override = 1'b1;
    mfilt_cfg.agc_gain = 16'd777;
    wait_cycles(2);
    if (mfilt_stat.gain != 16'd777) fail("in-band gain override not applied");
    wait_cycles(50);
  endtask

  // matched filter: a level step of -28 dB is held as a fade and then wound up, and the level
  // flags cover every clock from the level average's fall (200 clocks) until the output is back
  // within 6 dB of the target
  task automatic test_mfilt_level_mark();
    real ratio;
    int  unsteady;
    int  held;
    int  first;
    int  cleared;
    settle_mfilt_noise();
    noise_amp = 1800;
    wait_cycles(4000);
    $display("L=%0d settled in-band gain %0d", LANES, mfilt_stat.gain);
    unsteady = 0;
    for (int c = 0; c < 2000; c++) begin
      wait_cycles(1);
      if (mfilt_fade_hold || mfilt_loud || mfilt_low) unsteady++;
    end
    if (unsteady != 0) fail($sformatf("%0d clocks with a level flag on a settled input", unsteady));

    noise_amp = 72;
    first = -1;
    cleared = -1;
    held = 0;
    for (int c = 0; c < 60000 && cleared < 0; c++) begin
      wait_cycles(1);
      if (mfilt_fade_hold) held++;
      if (mfilt_fade_hold || mfilt_loud || mfilt_low) begin
        if (first < 0) first = c;
      end else if (c >= 200) begin
        cleared = c;
      end
    end
    $display(
        "L=%0d level flags from clock %0d to %0d after the step, fade hold %0d clocks, gain %0d",
        LANES, first, cleared, held, mfilt_stat.gain);
    if (first < 0 || first > 40) fail("level step not flagged");
    if (cleared < 0) fail("level flags still set 60,000 clocks after the step");
    clear_observed();
    wait_cycles(500);
    ratio = real'(mfilt_sum_power) / real'(mfilt_samples) / (2048.0 * 128.0);
    $display("L=%0d in-band output power / target %.3f after the flags cleared", LANES, ratio);
    // The average over 16 vectors of four lanes of filtered noise spreads by about 1 dB, so the
    // flag can clear that much early.
    if (ratio < 0.18 || ratio > 4.0) fail("flags cleared more than 7.4 dB from the target");

    // The flag may still toggle near the threshold while the gain winds, never once it has. The
    // in-band power of four lanes of filtered noise spreads by about 3% over 2,000 clocks, so it
    // is taken over 8,000.
    wait_cycles(30000);
    clear_observed();
    unsteady = 0;
    for (int c = 0; c < 8000; c++) begin
      wait_cycles(1);
      if (mfilt_fade_hold || mfilt_loud || mfilt_low) unsteady++;
    end
    ratio = real'(mfilt_sum_power) / real'(mfilt_samples) / (2048.0 * 128.0);
    expect_near("in-band output power / target 28 dB down", ratio, 1.0, 0.03);
    if (unsteady != 0) fail($sformatf("%0d clocks with a level flag at the new level", unsteady));

    // a gain set by software raises no flag
    mfilt_cfg.agc_override = 1'b1;
    mfilt_cfg.agc_gain = 16'd64;
    unsteady = 0;
    for (int c = 0; c < 2000; c++) begin
      wait_cycles(1);
      if (mfilt_fade_hold || mfilt_loud || mfilt_low) unsteady++;
    end
    if (unsteady != 0)
      fail($sformatf("%0d clocks with a level flag on an overridden gain", unsteady));
  endtask

  // matched filter: a fade longer than the hold winds the gain up, and the input that comes back
  // is reported loud until the gain has come down; a settled, frozen or overridden gain is not
  task automatic test_mfilt_loud();
    longint settled;
    int first;
    int last;
    settle_mfilt_noise();
    mfilt_louds = 0;
    wait_cycles(2000);
    if (mfilt_louds != 0) fail($sformatf("%0d loud clocks on a settled input", mfilt_louds));
    settled = longint'(mfilt_stat.gain);

    // silence for longer than the fade hold of 8,192 clocks
    mfilt_gen = GEN_ZERO;
    wait_cycles(20000);
    if (longint'(mfilt_stat.gain) < 4 * settled)
      fail($sformatf("in-band gain %0d after a long fade, not four times %0d", mfilt_stat.gain, settled));
    mfilt_louds = 0;
    first = -1;
    last = -1;
    mfilt_gen = GEN_DC_NOISE;
    for (int c = 0; c < 6000; c++) begin
      wait_cycles(1);
      if (mfilt_loud) begin
        if (first < 0) first = c;
        last = c;
      end
    end
    $display("L=%0d loud from clock %0d to %0d after the input came back, %0d clocks", LANES, first,
             last, mfilt_louds);
    if (first < 0 || first > 60) fail("input above a wound-up gain not reported loud");
    if (last < 0 || last > 5000) fail("loud flag not cleared once the gain came down");
    if (mfilt_loud) fail("loud at the end");

    // a gain overridden far above the settled one is the user's, and raises no flag
    mfilt_cfg.agc_override = 1'b1;
    mfilt_cfg.agc_gain = 16'hffff;
    mfilt_louds = 0;
    wait_cycles(500);
    if (mfilt_louds != 0) fail("loud reported with the gain overridden");
    mfilt_cfg.agc_override = 1'b0;
    mfilt_cfg.agc_freeze = 1'b1;
    wait_cycles(500);
    if (mfilt_louds != 0) fail("loud reported with the gain frozen");
  endtask

  // matched filter: a weak input from reset is acquired, where a faint first vector once held
  // the gain at unity for good
  task automatic test_mfilt_agc_weak();
    real ratio;
    real first;
    set_defaults();
    set_mfilt_lowpass();
    mfilt_cfg.agc_shift = LANES == 16 ? 4'd3 : 4'd1;
    mfilt_gen = GEN_DC_NOISE;
    noise_amp = 40;
    mfilt_fades = 0;
    apply_reset();
    wait_cycles(60);
    clear_observed();
    wait_cycles(20);
    first = real'(mfilt_sum_power) / real'(mfilt_samples) / (2048.0 * 128.0);
    if (first > 1.0 / 256.0)
      fail($sformatf("first outputs %f of the target, not more than 24 dB below it", first));

    // the loop settles only once its level average comes within 12 dB of the target
    wait_cycles(3000);
    if (mfilt_stat.gain < 16'd16384) fail("in-band gain below 4 after 3,000 clocks on a faint input");
    wait_cycles(9000);
    if (mfilt_stat.gain != 16'hffff) fail("in-band gain not at its limit on a faint input");
    clear_observed();
    wait_cycles(2000);
    ratio = real'(mfilt_sum_power) / real'(mfilt_samples) / (2048.0 * 128.0);
    expect_near("in-band output power gain from a faint start, dB", 10.0 * $log10(ratio / first),
                20.0 * $log10(65535.0 / 4096.0), 1.0);
    $display("L=%0d in-band fade clocks while acquiring: %0d", LANES, mfilt_fades);
  endtask

  task automatic test_mfilt_sat();
    set_defaults();
    // only a full-scale input in step with every coefficient at its limit reaches the clamp
    for (int k = 0; k < 25; k++) mfilt_cfg.coef[k] = COEF_W'((1 << (MFILT_COEF_W[k] - 1)) - 1);
    mfilt_cfg.agc_override = 1'b1;
    mfilt_cfg.agc_gain = 16'd4096;
    mfilt_gen = GEN_CONST;
    const_re = -2048;
    const_im = 2047;
    apply_reset();
    wait_cycles(300);
    mfilt_gen = GEN_FULL_SCALE;
    for (int k = 0; k < 25; k++) mfilt_cfg.coef[k] = COEF_W'(k == 24 ? 8000 : 0);
    mfilt_cfg.agc_gain = 16'd40000;
    wait_cycles(300);
    // a weak input, not a fade, drives the gain to its clamp
    mfilt_cfg.agc_override = 1'b0;
    mfilt_cfg.agc_shift = 4'd0;
    mfilt_cfg.agc_target = 16'hffff;
    mfilt_gen = GEN_DC_NOISE;
    noise_amp = 300;
    wait_cycles(600);
    if (mfilt_sat_seen[0] == 0) fail("no out_sat counted");
    if (mfilt_sat_seen[1] == 0) fail("no gain_sat counted");
    if (mfilt_sat_seen[2] == 0) fail("no loop_sat counted");
    $display("L=%0d matched-filter saturations: out %0d, gain %0d, loop %0d", LANES,
             mfilt_sat_seen[0], mfilt_sat_seen[1], mfilt_sat_seen[2]);
  endtask

  // random configuration, gaps and resets, checked against the models only
  task automatic test_random(int rounds);
    set_defaults();
    apply_reset();
    for (int r = 0; r < rounds; r++) begin
      valid_percent = rand_range(20, 100);
      front_gen = gen_e'(rand_range(0, 4));
      derot_gen = $urandom % 2 ? GEN_FULL_SCALE : GEN_DC_NOISE;
      mfilt_gen = $urandom % 2 ? GEN_FULL_SCALE : GEN_DC_NOISE;
      noise_amp = rand_range(0, 2047);
      dc_i = rand_range(-1000, 1000);
      dc_q = rand_range(-1000, 1000);
      skew_gain = 1.05;
      skew_phase = 0.05;
      tone_freq = 0.0371;
      front_cfg = front_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      front_cfg.dc_override = ($urandom % 4) == 0;
      front_cfg.iq_override = ($urandom % 4) == 0;
      front_cfg.agc_override = ($urandom % 4) == 0;
      front_cfg.dc_freeze = ($urandom % 4) == 0;
      front_cfg.iq_freeze = ($urandom % 4) == 0;
      front_cfg.agc_freeze = ($urandom % 4) == 0;
      front_cfg.gear_restart = ($urandom % 4) == 0;
      front_cfg.gear_dwell = 4'($urandom % 4);
      derot_cfg = derot_cfg_t'({$urandom, $urandom, $urandom});
      derot_cfg.ramp_clear = ($urandom % 8) == 0;
      derot_fll = FREQ_W'($urandom);
      mfilt_cfg = mfilt_cfg_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      // the register file keeps every coefficient inside its tap's range
      for (int k = 0; k < 25; k++) begin
        int shift;
        shift = COEF_W - MFILT_COEF_W[k];
        mfilt_cfg.coef[k] = COEF_W'($signed(mfilt_cfg.coef[k] << shift) >>> shift);
      end
      mfilt_cfg.agc_override = ($urandom % 4) == 0;
      mfilt_cfg.agc_freeze = ($urandom % 4) == 0;
      if (($urandom % 6) == 0) begin
        // reset in mid-traffic
        rst_n = 1'b0;
        wait_cycles(rand_range(1, 3));
        rst_n = 1'b1;
        mfilt_sent = 0;
      end
      wait_cycles(rand_range(1, 120));
    end
  endtask

  task automatic run(string name);
    case (name)
      "front_dc": test_front_dc();
      "front_iq": test_front_iq();
      "front_iq_qpsk": test_front_iq_qpsk();
      "front_agc": test_front_agc();
      "front_sat": test_front_sat();
      "front_gear": test_front_gear();
      "front_fade_hold": test_front_fade_hold();
      "front_agc_weak": test_front_agc_weak();
      "front_level_step": test_front_level_step();
      "front_dc_step": test_front_dc_step();
      "front_narrow_step": test_front_narrow_step();
      "mfilt_agc_weak": test_mfilt_agc_weak();
      "derot_rotate": test_derot_rotate();
      "derot_ramp": test_derot_ramp();
      "derot_sat": test_derot_sat();
      "derot_rescale": test_derot_rescale();
      "mfilt_impulse": test_mfilt_impulse();
      "mfilt_agc": test_mfilt_agc();
      "mfilt_loud": test_mfilt_loud();
      "mfilt_level_mark": test_mfilt_level_mark();
      "mfilt_sat": test_mfilt_sat();
      "random": test_random(400);
      "front_acc_limits": test_front_acc_limits();
      default: fail($sformatf("unknown test %s", name));
    endcase
    // drain the pipelines so that every pending model value is compared
    front_gen = GEN_ZERO;
    valid_percent = 0;
    wait_cycles(40);
  endtask

endmodule
