package tb_frontend_pkg;
  import rdm_pkg::*;

  localparam int MAX_LANES = 16;

  typedef int lane_vec_t[MAX_LANES];

  function automatic longint clamp(input longint value, input longint low, input longint high,
                                   inout bit clamped);
    if (value > high) begin
      clamped = 1'b1;
      return high;
    end
    if (value < low) begin
      clamped = 1'b1;
      return low;
    end
    return value;
  endfunction

  function automatic longint clamp_signed(input longint value, input int bits, inout bit clamped);
    return clamp(value, -(64'sd1 <<< (bits - 1)), (64'sd1 <<< (bits - 1)) - 1, clamped);
  endfunction

  function automatic longint top16(input longint acc);
    longint value;
    value = (acc >>> 16) & 64'hffff;
    return value;
  endfunction

  function automatic longint signed16(input longint value);
    return (value & 64'h8000) != 0 ? value - 65536 : value;
  endfunction

  // one vector of samples with its cycle bookkeeping
  class vec_item;
    lane_vec_t re;
    lane_vec_t im;
    longint    tag;
  endclass

  // power loop shared by the wideband and in-band gain controls
  class agc_model;
    localparam int HOLD_LAST = 8191;
    int     lanes;
    int     log_lanes;
    longint acc;
    bit     sat_now;
    longint power_at[longint];
    longint error_at[longint];
    bit     fade;
    bit     settled;
    int     hold;
    longint level;
    bit     loud;
    bit     low;

    function new(int lanes);
      this.lanes = lanes;
      log_lanes  = $clog2(lanes);
      reset();
    endfunction

    function void reset();
      acc = 64'd1 << 28;
      sat_now = 1'b0;
      fade = 1'b0;
      settled = 1'b0;
      hold = 0;
      level = 0;
      loud = 1'b0;
      low = 1'b0;
      power_at.delete();
      error_at.delete();
    endfunction

    function int gain();
      return int'(acc >> 16);
    endfunction

    function void add_output(longint t_out, vec_item y);
      longint power;
      power = 0;
      for (int l = 0; l < lanes; l++)
      power += longint'(y.re[l]) * y.re[l] + longint'(y.im[l]) * y.im[l];
      power_at[t_out+2+log_lanes] = power;
    endfunction

    function void end_cycle(longint t, bit override_en, bit freeze, int load, int shift,
                            int target);
      bit     sat_next;
      bit     fade_next;
      bit     settled_next;
      int     hold_next;
      longint wanted;
      sat_next = 1'b0;
      // loud: the level average of the clock before, against four times the target
      loud = level > (longint'(target) << (9 + log_lanes));
      // low: the same average, more than 6 dB below the target
      low = (level << 2) < (longint'(target) << (7 + log_lanes));
      if (override_en) begin
        acc = longint'(load) << 16;
      end else if (!freeze && error_at.exists(t) && !fade) begin
        acc = clamp(acc + (error_at[t] >>> shift), 0, (64'd1 << 32) - 1, sat_next);
      end
      error_at.delete(t);

      // a faint vector holds the gain only from a loop settled by its level average, only a
      // near vector ends the hold early, and the hold is bounded
      fade_next = fade;
      settled_next = settled;
      hold_next = hold;
      if (fade) begin
        if (hold == HOLD_LAST) begin
          fade_next = 1'b0;
          settled_next = 1'b0;
          hold_next = 0;
        end else begin
          hold_next = hold + 1;
        end
      end
      if (power_at.exists(t)) begin
        wanted = longint'(target) << (7 + log_lanes);
        error_at[t+1] = wanted - power_at[t];
        if ((power_at[t] << 8) < wanted) begin
          fade_next = settled_next;
        end else if (!fade || (power_at[t] << 4) >= wanted) begin
          fade_next = 1'b0;
          settled_next = settled_next || (level << 4) >= wanted;
          hold_next = 0;
        end
        level = level + ((power_at[t] - level) >>> 4);
        power_at.delete(t);
      end
      fade = fade_next;
      settled = settled_next;
      hold = hold_next;
      sat_now = sat_next;
    endfunction
  endclass

  // signed 32-bit loop accumulator of the front end
  class loop_model;
    longint acc;
    longint stat_at[longint];

    function void reset();
      acc = 0;
      stat_at.delete();
    endfunction

    function new();
      reset();
    endfunction

    function longint estimate();
      return signed16(top16(acc));
    endfunction

    function bit end_cycle(longint t, bit override_en, bit freeze, int load, int shift,
                           bit jump = 1'b0, longint jump_value = 0);
      bit clamped;
      clamped = 1'b0;
      if (override_en) begin
        acc = longint'(load) <<< 16;
      end else if (jump) begin
        acc = clamp_signed(acc + (jump_value <<< 16), 32, clamped);
      end else if (!freeze && stat_at.exists(t)) begin
        acc = clamp_signed(acc + ((stat_at[t] <<< 8) >>> shift), 32, clamped);
      end
      stat_at.delete(t);
      return clamped;
    endfunction
  endclass

  class front_model;
    localparam int MEAN_LOG = 12;
    localparam int MEAN_VECTORS = 1 << MEAN_LOG;
    int        lanes;
    int        log_lanes;
    loop_model dc_re;
    loop_model dc_im;
    loop_model iq_gain;
    loop_model iq_phase;
    agc_model  agc;
    bit        loop_sat_now;
    vec_item   iq_due[longint];
    vec_item   agc_due[longint];
    vec_item   out_due[longint];
    int        dc_evt[longint];
    int        iq_evt[longint];
    int        agc_evt[longint];
    int        gear_step;
    longint    gear_count;
    bit        gear_tracking;
    int        mean_count;
    longint    mean_re;
    longint    mean_im;

    function new(int lanes);
      this.lanes = lanes;
      log_lanes = $clog2(lanes);
      dc_re = new();
      dc_im = new();
      iq_gain = new();
      iq_phase = new();
      agc = new(lanes);
      reset();
    endfunction

    function void reset();
      dc_re.reset();
      dc_im.reset();
      iq_gain.reset();
      iq_phase.reset();
      agc.reset();
      loop_sat_now = 1'b0;
      iq_due.delete();
      agc_due.delete();
      out_due.delete();
      dc_evt.delete();
      iq_evt.delete();
      agc_evt.delete();
      gear_step = 0;
      gear_count = 0;
      gear_tracking = 1'b0;
      mean_count = 0;
      mean_re = 0;
      mean_im = 0;
    endfunction

    // loop shifts of the current gear step, each rising from its acquisition value by the step
    // done is set when both shifts have reached their tracking values at this step
    function void gear_shifts(front_cfg_t cfg, output int dc_shift, output int iq_shift,
                              output bit done);
      bit dc_done;
      bit iq_done;
      dc_done = int'(cfg.dc_acq_shift) + gear_step >= int'(cfg.dc_shift);
      iq_done = int'(cfg.iq_acq_shift) + gear_step >= int'(cfg.iq_shift);
      dc_shift = gear_tracking || dc_done ? int'(cfg.dc_shift) : int'(cfg.dc_acq_shift) + gear_step;
      iq_shift = gear_tracking || iq_done ? int'(cfg.iq_shift) : int'(cfg.iq_acq_shift) + gear_step;
      done = dc_done && iq_done;
    endfunction

    function int evt_at(ref int table_in[longint], input longint t);
      return table_in.exists(t) ? table_in[t] : 0;
    endfunction

    // everything that happens in cycle t, after the outputs of cycle t were compared
    function void step(longint t, bit valid, cplx_t vec[MAX_LANES], front_cfg_t cfg,
                       bit restart);
      bit sat_any;
      bit hold;
      bit jump;
      longint jump_re;
      longint jump_im;
      bit update;
      bit done;
      int dc_shift;
      int iq_shift;
      if (valid) begin
        vec_item u;
        longint sum_re;
        longint sum_im;
        int flags;
        u = new();
        sum_re = 0;
        sum_im = 0;
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          bit c_re;
          bit c_im;
          c_re = 0;
          c_im = 0;
          u.re[l] = int'(clamp_signed(16 * longint'(vec[l].re) - dc_re.estimate(), 16, c_re));
          u.im[l] = int'(clamp_signed(16 * longint'(vec[l].im) - dc_im.estimate(), 16, c_im));
          flags += int'(c_re | c_im);
          sum_re += u.re[l];
          sum_im += u.im[l];
        end
        iq_due[t+1] = u;
        dc_evt[t+2] = flags;
        dc_re.stat_at[t+1+log_lanes] = sum_re;
        dc_im.stat_at[t+1+log_lanes] = sum_im;
      end

      if (iq_due.exists(t)) begin
        vec_item u;
        vec_item v;
        longint gain_sum;
        longint phase_sum;
        int flags;
        u = iq_due[t];
        iq_due.delete(t);
        v = new();
        gain_sum = 0;
        phase_sum = 0;
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          bit c_q;
          longint corr;
          c_q = 0;
          corr = (iq_gain.estimate() * u.im[l] + iq_phase.estimate() * u.re[l] + (1 << 14)) >>> 15;
          v.re[l] = u.re[l];
          v.im[l] = int'(clamp_signed(u.im[l] + corr, 16, c_q));
          flags += int'(c_q);
          gain_sum += (v.re[l] < 0 ? -v.re[l] : v.re[l]) - (v.im[l] < 0 ? -v.im[l] : v.im[l]);
          phase_sum += v.re[l] >= 0 ? -v.im[l] : v.im[l];
          phase_sum += v.im[l] >= 0 ? -v.re[l] : v.re[l];
        end
        agc_due[t+3] = v;
        iq_evt[t+4] = flags;
        iq_gain.stat_at[t+4+log_lanes] = gain_sum;
        iq_phase.stat_at[t+4+log_lanes] = phase_sum;
      end

      if (agc_due.exists(t)) begin
        vec_item v;
        vec_item y;
        int flags;
        v = agc_due[t];
        agc_due.delete(t);
        y = new();
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          bit c_re;
          bit c_im;
          c_re = 0;
          c_im = 0;
          y.re[l] =
              int'(clamp_signed((longint'(v.re[l]) * agc.gain() + (1 << 15)) >>> 16, 12, c_re));
          y.im[l] =
              int'(clamp_signed((longint'(v.im[l]) * agc.gain() + (1 << 15)) >>> 16, 12, c_im));
          flags += int'(c_re | c_im);
        end
        out_due[t+2] = y;
        agc_evt[t+3] = flags;
        agc.add_output(t + 2, y);
      end

      // gear and fade hold, from the state of this cycle
      hold = agc.fade && !cfg.agc_override && !cfg.agc_freeze;
      gear_shifts(cfg, dc_shift, iq_shift, done);
      update  = dc_re.stat_at.exists(t) && !hold;

      // a hold that runs out adds the mean residual of its first 4,096 vectors to the dc estimate
      jump = hold && agc.hold == agc_model::HOLD_LAST && mean_count == MEAN_VECTORS
          && !cfg.dc_freeze;
      jump_re = (mean_re + (64'sd1 <<< (MEAN_LOG + log_lanes - 1))) >>> (MEAN_LOG + log_lanes);
      jump_im = (mean_im + (64'sd1 <<< (MEAN_LOG + log_lanes - 1))) >>> (MEAN_LOG + log_lanes);
      if (!hold) begin
        mean_count = 0;
        mean_re = 0;
        mean_im = 0;
      end else if (dc_re.stat_at.exists(t) && mean_count < MEAN_VECTORS) begin
        mean_count++;
        mean_re += dc_re.stat_at[t];
        mean_im += dc_im.stat_at[t];
      end

      // accumulators at the end of the cycle
      sat_any = 1'b0;
      sat_any |= dc_re.end_cycle(t, cfg.dc_override, cfg.dc_freeze || hold, cfg.dc_re, dc_shift,
                                 jump, jump_re);
      sat_any |= dc_im.end_cycle(t, cfg.dc_override, cfg.dc_freeze || hold, cfg.dc_im, dc_shift,
                                 jump, jump_im);
      sat_any |= iq_gain.end_cycle(
          t, cfg.iq_override, cfg.iq_freeze || hold, cfg.iq_gain, iq_shift
      );
      sat_any |= iq_phase.end_cycle(
          t, cfg.iq_override, cfg.iq_freeze || hold, cfg.iq_phase, iq_shift
      );
      if (cfg.gear_restart || restart) begin
        gear_step = 0;
        gear_count = 0;
        gear_tracking = 1'b0;
      end else if (!gear_tracking && done) begin
        gear_tracking = 1'b1;
      end else if (update && !gear_tracking) begin
        if (gear_count >= (64'd1 << (int'(cfg.gear_dwell) + gear_step)) - 1) begin
          gear_step++;
          gear_count = 0;
        end else begin
          gear_count++;
        end
      end
      agc.end_cycle(t, cfg.agc_override, cfg.agc_freeze, cfg.agc_gain, cfg.agc_shift,
                    cfg.agc_target);
      loop_sat_now = sat_any | agc.sat_now;
    endfunction
  endclass

  class derot_model;
    int      lanes;
    longint  ramp;
    longint  phase;
    longint  stat_freq;
    int      cos_table             [64];
    int      sin_table             [64];
    vec_item out_due[longint];
    bit      freq_sat_due[longint];
    int      mult_evt[longint];
    longint  stat_due[longint];

    function new(int lanes);
      real angle;
      this.lanes = lanes;
      for (int c = 0; c < 64; c++) begin
        angle = 2.0 * 3.14159265358979323846 * (real'(c) + 0.5) / 256.0;
        cos_table[c] = int'($floor(16384.0 * $cos(angle) + 0.5));
        sin_table[c] = int'($floor(16384.0 * $sin(angle) + 0.5));
      end
      reset();
    endfunction

    function void reset();
      ramp = 0;
      phase = 0;
      stat_freq = 0;
      out_due.delete();
      freq_sat_due.delete();
      mult_evt.delete();
      stat_due.delete();
    endfunction

    function void phasor(longint theta, output longint p_re, output longint p_im);
      int     quadrant;
      int     index;
      longint delta;
      longint eps;
      longint c_q;
      longint s_q;
      quadrant = int'((theta >> 30) & 3);
      index = int'((theta >> 24) & 63);
      delta = ((theta >> 16) & 255) - 128;
      case (quadrant)
        0: begin
          c_q = cos_table[index];
          s_q = sin_table[index];
        end
        1: begin
          c_q = -sin_table[index];
          s_q = cos_table[index];
        end
        2: begin
          c_q = -cos_table[index];
          s_q = -sin_table[index];
        end
        default: begin
          c_q = sin_table[index];
          s_q = -cos_table[index];
        end
      endcase
      eps  = (12868 * delta + 128) >>> 8;
      p_re = c_q - ((s_q * eps + (1 << 18)) >>> 19);
      p_im = s_q + ((c_q * eps + (1 << 18)) >>> 19);
    endfunction

    function void step(longint t, bit valid, cplx_t vec[MAX_LANES], derot_cfg_t cfg, int fll,
                       bit rescale, int shift);
      bit     freq_clamped;
      bit     ramp_clamped;
      longint freq;
      freq_clamped = 0;
      ramp_clamped = 0;
      freq = 0;
      if (valid)
        freq = clamp_signed(longint'(cfg.freq) + (ramp >>> 24) + longint'(fll), 32, freq_clamped);
      if (cfg.ramp_clear) begin
        ramp = 0;
      end else if (rescale) begin
        longint scaled;
        if (shift >= 0) scaled = ramp <<< shift;
        else scaled = (ramp + (64'sd1 <<< (-shift - 1))) >>> (-shift);
        ramp = clamp_signed(scaled, 56, ramp_clamped);
      end else if (valid && cfg.ramp_en) begin
        ramp = clamp_signed(ramp + longint'(cfg.ramp), 56, ramp_clamped);
      end
      if (valid) begin
        vec_item y;
        longint  base;
        int      flags;
        y = new();
        base = phase;
        phase = (phase + lanes * freq) & 64'hffff_ffff;
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          longint theta;
          longint p_re;
          longint p_im;
          bit     c_re;
          bit     c_im;
          c_re  = 0;
          c_im  = 0;
          theta = (base + l * freq) & 64'hffff_ffff;
          phasor(theta, p_re, p_im);
          y.re[l] = int
              '(clamp_signed((vec[l].re * p_re + vec[l].im * p_im + (1 << 13)) >>> 14, 12, c_re));
          y.im[l] = int
              '(clamp_signed((vec[l].im * p_re - vec[l].re * p_im + (1 << 13)) >>> 14, 12, c_im));
          flags += int'(c_re | c_im);
        end
        y.tag = freq;
        out_due[t+11] = y;
        freq_sat_due[t+2] = freq_clamped | ramp_clamped;
        mult_evt[t+12] = flags;
        stat_due[t+12] = freq;
      end else if (ramp_clamped) begin
        freq_sat_due[t+2] = 1'b1;
      end
    endfunction

    function void begin_cycle(longint t);
      if (stat_due.exists(t)) begin
        stat_freq = stat_due[t];
        stat_due.delete(t);
      end
    endfunction
  endclass

  class window_item;
    int     re  [48 + MAX_LANES];
    int     im  [48 + MAX_LANES];
    longint tag;
  endclass

  class mfilt_model;
    int         lanes;
    int         hist_re             [$];
    int         hist_im             [$];
    agc_model   agc;
    window_item window_due[longint];
    vec_item    gain_due[longint];
    vec_item    out_due[longint];
    int         out_evt[longint];
    int         gain_evt[longint];

    function new(int lanes);
      this.lanes = lanes;
      agc = new(lanes);
      reset();
    endfunction

    function void reset();
      hist_re.delete();
      hist_im.delete();
      for (int j = 0; j < 48; j++) begin
        hist_re.push_back(0);
        hist_im.push_back(0);
      end
      agc.reset();
      window_due.delete();
      gain_due.delete();
      out_due.delete();
      out_evt.delete();
      gain_evt.delete();
    endfunction

    function void step(longint t, bit valid, cplx_t vec[MAX_LANES], longint tag, mfilt_cfg_t cfg);
      // coefficients are read one cycle after the vector
      if (window_due.exists(t)) begin
        window_item window;
        vec_item    z;
        int         flags;
        window = window_due[t];
        window_due.delete(t);
        z = new();
        z.tag = window.tag;
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          longint s_re;
          longint s_im;
          bit     c_re;
          bit     c_im;
          s_re = 0;
          s_im = 0;
          c_re = 0;
          c_im = 0;
          for (int k = 0; k <= 48; k++) begin
            longint coef;
            coef = longint'($signed(cfg.coef[k<=24?k : 48-k]));
            s_re += coef * window.re[l+48-k];
            s_im += coef * window.im[l+48-k];
          end
          z.re[l] = int'(clamp_signed((s_re + (1 << 12)) >>> 13, 16, c_re));
          z.im[l] = int'(clamp_signed((s_im + (1 << 12)) >>> 13, 16, c_im));
          flags += int'(c_re | c_im);
        end
        gain_due[t+7] = z;
        out_evt[t+8]  = flags;
      end

      if (gain_due.exists(t)) begin
        vec_item z;
        vec_item y;
        int      flags;
        z = gain_due[t];
        gain_due.delete(t);
        y = new();
        y.tag = z.tag;
        flags = 0;
        for (int l = 0; l < lanes; l++) begin
          bit c_re;
          bit c_im;
          c_re = 0;
          c_im = 0;
          y.re[l] =
              int'(clamp_signed((longint'(z.re[l]) * agc.gain() + (1 << 13)) >>> 14, 12, c_re));
          y.im[l] =
              int'(clamp_signed((longint'(z.im[l]) * agc.gain() + (1 << 13)) >>> 14, 12, c_im));
          flags += int'(c_re | c_im);
        end
        out_due[t+2]  = y;
        gain_evt[t+3] = flags;
        agc.add_output(t + 2, y);
      end

      if (valid) begin
        window_item window;
        window = new();
        window.tag = tag;
        for (int j = 0; j < 48; j++) begin
          window.re[j] = hist_re[j];
          window.im[j] = hist_im[j];
        end
        for (int l = 0; l < lanes; l++) begin
          window.re[48+l] = vec[l].re;
          window.im[48+l] = vec[l].im;
          void'(hist_re.pop_front());
          void'(hist_im.pop_front());
          hist_re.push_back(vec[l].re);
          hist_im.push_back(vec[l].im);
        end
        window_due[t+1] = window;
      end
    endfunction

    function void end_cycle(longint t, mfilt_cfg_t cfg);
      agc.end_cycle(t, cfg.agc_override, cfg.agc_freeze, cfg.agc_gain, cfg.agc_shift,
                    cfg.agc_target);
    endfunction
  endclass

endpackage
