module tb_carrier;
  import rdm_pkg::*;

  localparam int DELAY_WORDS = 160;
  localparam int OUT_LAT = 27;
  localparam int MAX_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;
  localparam real CORDIC_GAIN = 1.6467602540312922;
  localparam real UNITY = 2487.0 / 4096.0 * CORDIC_GAIN;
  // quarter turns of the pilot symbols from pi/4
  localparam int PILOT_Q[PILOT_SYMS] = '{
      0,
      1,
      3,
      2,
      2,
      0,
      1,
      3,
      1,
      3,
      2,
      0,
      3,
      2,
      0,
      1,
      2,
      3,
      1,
      0,
      0,
      2,
      3,
      1,
      3,
      1,
      0,
      2,
      1,
      0,
      2,
      3
  };

  // clock and reset
  logic i_clk;
  logic i_rst_n;
  int   cycle;

  // the frequency-locked loop scenarios run in their own bench
  string scenario_arg;
  bit    fll_scenario;

  initial begin
    i_clk = 1'b0;
    if (!$value$plusargs("SCENARIO=%s", scenario_arg)) scenario_arg = "";
    fll_scenario = scenario_arg.len() > 4 && scenario_arg.substr(0, 3) == "fll_";
    if (!fll_scenario) begin
      forever #1 i_clk = !i_clk;
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // stimulus
  carrier_cfg_t                    cfg;
  frame_cfg_t    [            1:0] frame_cfg;
  logic                            in_valid;
  sym_t          [GW_WORD_PTS-1:0] in_pts_gw;
  sym_t          [TM_WORD_PTS-1:0] in_pts_tm;
  sym_tag_t      [  WORD_SYMS-1:0] in_tags;
  logic          [    BEATS_W-1:0] in_beats;
  logic          [     FREQ_W-1:0] in_freq;
  logic          [     STEP_W-1:0] in_sym_step;
  logic                            interp_en;

  logic                            gw_valid;
  sym_t          [GW_WORD_PTS-1:0] gw_pts;
  sym_tag_t      [  WORD_SYMS-1:0] gw_tags;
  logic          [    BEATS_W-1:0] gw_beats;
  carrier_stat_t                   gw_stat;
  carrier_evt_t                    gw_evt;
  logic          [            1:0] ff_slip;
  logic                            tm_valid;
  sym_t          [TM_WORD_PTS-1:0] tm_pts;
  sym_tag_t      [  WORD_SYMS-1:0] tm_tags;
  logic          [    BEATS_W-1:0] tm_beats;
  carrier_stat_t                   tm_stat;
  carrier_evt_t                    tm_evt;

  rdm_carrier_ff #(
      .WORD_PTS(GW_WORD_PTS)
  ) u_gw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_frame_cfg  (frame_cfg),
      .i_valid      (in_valid),
      .i_pts        (in_pts_gw),
      .i_freq       (in_freq),
      .i_step       (in_sym_step),
      .i_tags       (in_tags),
      .i_beats      (in_beats),
      .i_interp_en  (interp_en),
      .i_slip_en    (slip_en),
      .i_slip_limit (16'(slip_limit)),
      .o_valid      (gw_valid),
      .o_pts        (gw_pts),
      .o_tags       (gw_tags),
      .o_beats      (gw_beats),
      .o_stat       (gw_stat),
      .o_evt        (gw_evt),
      .o_known_valid(),
      .o_known_re   (),
      .o_known_im   (),
      .o_known      (),
      .o_sof_any    (),
      .o_sof_in_step(),
      .o_sof_at     (),
      .o_adv_valid  (),
      .o_adv_slope  (),
      .o_adv_step   (),
      .o_adv_near   (),
      .o_slip       (ff_slip[0])
  );

  rdm_carrier_ff #(
      .WORD_PTS(TM_WORD_PTS)
  ) u_tm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_frame_cfg  (frame_cfg),
      .i_valid      (in_valid),
      .i_pts        (in_pts_tm),
      .i_freq       (in_freq),
      .i_step       (in_sym_step),
      .i_tags       (in_tags),
      .i_beats      (in_beats),
      .i_interp_en  (interp_en),
      .i_slip_en    (slip_en),
      .i_slip_limit (16'(slip_limit)),
      .o_valid      (tm_valid),
      .o_pts        (tm_pts),
      .o_tags       (tm_tags),
      .o_beats      (tm_beats),
      .o_stat       (tm_stat),
      .o_evt        (tm_evt),
      .o_known_valid(),
      .o_known_re   (),
      .o_known_im   (),
      .o_known      (),
      .o_sof_any    (),
      .o_sof_in_step(),
      .o_sof_at     (),
      .o_adv_valid  (),
      .o_adv_slope  (),
      .o_adv_step   (),
      .o_adv_near   (),
      .o_slip       (ff_slip[1])
  );

  // seeded generator
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic real rng_uniform();
    return (real'(rng_next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real rng_gauss();
    real u1;
    real u2;
    u1 = rng_uniform();
    u2 = rng_uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int rng_bit();
    return int'(rng_next() >> 63);
  endfunction

  // frame list of the scenario
  typedef struct {
    int bank;
    int gap_before;
    int length;
    bit drop;
    bit fake;
  } frame_t;

  frame_t frames         [$];

  // symbol stream
  field_e sym_field      [$];
  bit     sym_sof        [$];
  bit     sym_eof        [$];
  int     sym_bank       [$];
  int     sym_frame      [$];
  int     sym_fid        [$];
  real    tx_re          [$];
  real    tx_im          [$];
  real    mid_re         [$];
  real    mid_im         [$];
  int     frame_start    [$];
  int     frame_seg_start[$];
  int     frame_seg_end  [$];

  function automatic void push_sym(field_e field, bit sof, int bank, int frame, real re, real im);
    sym_field.push_back(field);
    sym_sof.push_back(sof);
    sym_eof.push_back(1'b0);
    sym_bank.push_back(bank);
    sym_frame.push_back(frame);
    sym_fid.push_back(frame < 0 ? 0 : frame % 16);
    tx_re.push_back(re);
    tx_im.push_back(im);
  endfunction

  function automatic void push_none(int count);
    for (int i = 0; i < count; i++) begin
      push_sym(FLD_NONE, 1'b0, 0, -1, (rng_bit() ? 1.0 : -1.0) / $sqrt(2.0),
               (rng_bit() ? 1.0 : -1.0) / $sqrt(2.0));
    end
  endfunction

  function automatic void build_frame(int index, frame_t fr);
    frame_cfg_t c;
    int         pilot_period;
    int         last_pilot;
    real        c45;
    c   = frame_cfg[fr.bank];
    c45 = 1.0 / $sqrt(2.0);
    frame_start.push_back(sym_field.size());
    for (int k = 0; k < int'(c.uw_len) + HDR_SYMS; k++) begin
      int  b;
      real sign;
      real re;
      real im;
      if (k < int'(c.uw_len) && !fr.fake) begin
        b = int'(c.uw[k]);
      end else begin
        b = rng_bit();
      end
      sign = b ? -1.0 : 1.0;
      re   = sign * c45;
      im   = sign * c45;
      if (k % 2 == 1) begin
        real t;
        t  = re;
        re = -im;
        im = t;
      end
      push_sym(k < int'(c.uw_len) ? FLD_UW : FLD_HDR, k == 0, fr.bank, index, re, im);
    end
    pilot_period = 32 * (int'(c.pilot_code) + 1);
    last_pilot   = sym_field.size();
    frame_seg_start.push_back(sym_field.size());
    for (int n = 0; n < int'(c.data_len); n++) begin
      if (c.pilot_en && n > 0 && n % pilot_period == 0) begin
        for (int p = 0; p < PILOT_SYMS; p++) begin
          real angle;
          angle = PI / 4.0 + PI / 2.0 * PILOT_Q[p];
          push_sym(FLD_PILOT, 1'b0, fr.bank, index, $cos(angle), $sin(angle));
        end
        last_pilot = sym_field.size();
      end
      push_sym(fr.drop ? FLD_DROP : FLD_DATA, 1'b0, fr.bank, index, (rng_bit() ? -c45 : c45),
               (rng_bit() ? -c45 : c45));
    end
    // a frame cut short by the next start loses its tail
    if (fr.length > 0) begin
      int start;
      start = frame_start[frame_start.size()-1];
      while (sym_field.size() > start + fr.length) begin
        void'(sym_field.pop_back());
        void'(sym_sof.pop_back());
        void'(sym_eof.pop_back());
        void'(sym_bank.pop_back());
        void'(sym_frame.pop_back());
        void'(sym_fid.pop_back());
        void'(tx_re.pop_back());
        void'(tx_im.pop_back());
      end
      if (last_pilot > sym_field.size()) last_pilot = sym_field.size();
    end
    sym_eof[sym_eof.size()-1] = 1'b1;
    frame_seg_end.push_back(sym_field.size());
    frame_seg_start[frame_seg_start.size()-1] = last_pilot;
  endfunction

  // flywheel frame length
  function automatic int frame_length(frame_cfg_t c);
    int blocks;
    blocks = 0;
    if (c.pilot_en) blocks = (((int'(c.data_len) - 1) & 12'hfff) >> 5) / (int'(c.pilot_code) + 1);
    return (int'(c.uw_len) + HDR_SYMS + int'(c.data_len) + 32 * blocks) & 16'hffff;
  endfunction

  // channel
  real phase0;
  real freq;
  int slip_at;
  real slip_turn;
  int step_at;
  real freq_step;
  int expect_slips;
  int zero_from;
  int zero_to;
  bit slip_en;
  int slip_limit;
  real amplitude;
  real noise_sigma;
  int rx_re[$];
  int rx_im[$];
  int rxm_re[$];
  int rxm_im[$];

  function automatic int quantize(real value);
    int q;
    q = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return q;
  endfunction

  function automatic void run_channel();
    int n;
    n = sym_field.size();
    for (int k = 0; k < n; k++) begin
      real th;
      real mr;
      real mi;
      real thm;
      th = 2.0 * PI * (phase0 + freq * k - real'(applied_at(2 * k)) / 4294967296.0);
      if (slip_at >= 0 && k >= slip_at) th += 2.0 * PI * slip_turn;
      if (step_at >= 0 && k >= step_at) th += 2.0 * PI * freq_step * (k - step_at);
      if (k >= zero_from && k < zero_to) begin
        rx_re.push_back(0);
        rx_im.push_back(0);
        rxm_re.push_back(0);
        rxm_im.push_back(0);
        continue;
      end
      rx_re.push_back(
          quantize(
          amplitude * (tx_re[k] * $cos(th) - tx_im[k] * $sin(th)) + noise_sigma * rng_gauss()));
      rx_im.push_back(
          quantize(
          amplitude * (tx_re[k] * $sin(th) + tx_im[k] * $cos(th)) + noise_sigma * rng_gauss()));
      mr  = 0.5 * (tx_re[k] + tx_re[(k+1)%n]);
      mi  = 0.5 * (tx_im[k] + tx_im[(k+1)%n]);
      thm = 2.0 * PI * (phase0 + freq * (k + 0.5) - real'(applied_at(2 * k + 1)) / 4294967296.0);
      if (slip_at >= 0 && k >= slip_at) thm += 2.0 * PI * slip_turn;
      if (step_at >= 0 && k >= step_at) thm += 2.0 * PI * freq_step * (k + 0.5 - step_at);
      rxm_re.push_back(quantize(
                       amplitude * (mr * $cos(thm) - mi * $sin(thm)) + noise_sigma * rng_gauss()));
      rxm_im.push_back(quantize(
                       amplitude * (mr * $sin(thm) + mi * $cos(thm)) + noise_sigma * rng_gauss()));
    end
  endfunction

  // reference model from the specification, in double precision
  real model_theta[$];
  real model_theta_mid[$];
  real model_gain[$];
  bit model_miss[$];

  function automatic real wrap_cycle(real value);
    real w;
    w = value - $floor(value + 0.5);
    return w;
  endfunction

  // derotator frequency of every word and the applied phase it implies, per the specification
  longint drive_freq  [$];
  longint step_top;
  longint word_fhalf  [$];
  longint word_applied[$];

  // derotator frequency per sample near the carrier, with steps between words
  function automatic longint freq_words(int w);
    real per_symbol;
    per_symbol = freq;
    if (w >= 150) per_symbol += 2.0e-3;
    if (w >= 230) per_symbol -= 3.0e-3;
    if (w >= 377) per_symbol += 1.5e-3;
    if (w >= 561) per_symbol -= 0.7e-3;
    return longint'($rtoi(per_symbol / (2.0 * 1.65) * 4294967296.0));
  endfunction

  function automatic void build_applied();
    longint acc;
    acc = 0;
    for (int w = 0; w < drive_freq.size(); w++) begin
      longint hi;
      longint lo;
      longint f;
      hi = wrap_signed(drive_freq[w] >>> 16, 16);
      lo = drive_freq[w] & 16'hffff;
      f  = ((hi * step_top) + ((lo * step_top) >> 16)) & 32'hffffffff;
      word_fhalf.push_back(f);
      word_applied.push_back(acc);
      acc = (acc + (f << 4)) & 32'hffffffff;
    end
  endfunction

  // applied phase at half-symbol h of the checked stream, 2^-32 cycle
  function automatic longint applied_at(int h);
    return (word_applied[h/16] + (h % 16) * word_fhalf[h/16]) & 32'hffffffff;
  endfunction

  // applied phase at the centre of a block that ends at symbol k
  function automatic longint applied_center(int k, int len);
    return (word_applied[k/8] + (2 * (k % 8) + 1 - len) * word_fhalf[k/8]) & 32'hffffffff;
  endfunction

  // reference of the unique word of each symbol's frame, for lines without pilot interpolation
  int uw_ref_before[$];
  bit uw_line;
  bit word_interp  [$];
  bit frame_uw_line[$];

  // a frame takes the enable of the word that holds its start
  function automatic void build_frame_lines();
    frame_uw_line.delete();
    foreach (frame_start[f]) frame_uw_line.push_back(!word_interp[frame_start[f]/WORD_SYMS]);
  endfunction

  function automatic bit takes_uw_line(int k);
    return sym_frame[k] >= 0 && frame_uw_line[sym_frame[k]] && frame_cfg[sym_bank[k]].pilot_en
           && (sym_field[k] == FLD_DATA || sym_field[k] == FLD_DROP || sym_field[k] == FLD_PILOT);
  endfunction

  // slips found by the models, and the frame ends expected with the aborted tag
  int model_slips;
  int exact_slips;
  int exact_zero_refs;
  bit exp_aborted[$];

  function automatic bit frame_interp_at(int start);
    return word_interp[start/WORD_SYMS];
  endfunction

  function automatic bit slip_on();
    return slip_en && ff_enable && !uw_line;
  endfunction

  function automatic void expect_abort(int k, bit uw, int start);
    int e;
    int fid;
    e = -1;
    if (uw) begin
      fid = sym_fid[start-1];
      for (int i = start - 1; i >= 0 && e < 0; i--) if (sym_eof[i]) e = i;
    end else begin
      fid = sym_fid[k];
      for (int i = k + 1; i < sym_eof.size() && e < 0; i++) if (sym_eof[i]) e = i;
    end
    if (e >= 0 && sym_fid[e] == fid) exp_aborted[e] = 1'b1;
  endfunction

  function automatic void run_model(bit ff_enable, bit amp_enable, int amp_target);
    real base_freq = 0.0;
    int n;
    int last_uw_ref = 0;
    int ends_before[$];
    real ref_phase[$];
    real ref_center[$];
    real ref_back[$];
    bit ref_back_ok[$];
    real ref_fwd[$];
    bit ref_fwd_ok[$];
    real ref_gain[$];
    bit ref_uw[$];
    bit ref_linked[$];
    longint acc_re;
    longint acc_im;
    int kpos;
    int pidx;
    bit gap;
    int count;
    real step_sum;
    bit uw_chain;
    real last_uw_center;
    real last_uw_phase;
    bit prev_zero;
    real last_theta;
    real last_theta_mid;
    real last_gain;
    real filt;
    bit filt_ok;
    bit chain_slip;
    bit slip;
    bit last_uw_interp;
    bit last_uw_skip;
    bit reload;

    int last_start;
    int last_length;
    bit have_start;
    bit in_step;

    have_start     = 1'b0;
    in_step        = 1'b0;
    last_start     = 0;
    last_length    = 0;
    n              = sym_field.size();
    filt           = 0.0;
    filt_ok        = 1'b0;
    chain_slip     = 1'b0;
    last_uw_interp = 1'b0;
    last_uw_skip   = 1'b0;
    acc_re         = 0;
    acc_im         = 0;
    kpos           = 0;
    pidx           = 0;
    gap            = 1'b1;
    count          = 0;
    step_sum       = 0.0;
    uw_chain       = 1'b0;
    last_uw_center = 0.0;
    last_uw_phase  = 0.0;
    prev_zero      = 1'b0;

    // references
    for (int k = 0; k < n; k++) begin
      frame_cfg_t c;
      bit         is_end;
      int         len;
      int         u;
      int         v;
      int         zr;
      int         zi;
      c = frame_cfg[sym_bank[k]];
      if (sym_sof[k]) begin
        in_step     = have_start && ((k - last_start) & 16'hffff) == last_length;
        have_start  = 1'b1;
        last_start  = k;
        last_length = frame_length(c);
        kpos        = 0;
        pidx        = 0;
        acc_re      = 0;
        acc_im      = 0;
      end
      ends_before.push_back(count);
      uw_ref_before.push_back(last_uw_ref);
      if (sym_field[k] == FLD_NONE) gap = 1'b1;
      is_end = 1'b0;
      len    = 32;
      if (sym_field[k] == FLD_UW || sym_field[k] == FLD_PILOT) begin
        u = rx_re[k] + rx_im[k];
        v = rx_im[k] - rx_re[k];
        if (sym_field[k] == FLD_UW) begin
          if (kpos % 2 == 1) begin
            zr = v;
            zi = -u;
          end else begin
            zr = u;
            zi = v;
          end
          if (c.uw[kpos]) begin
            zr = -zr;
            zi = -zi;
          end
          len    = int'(c.uw_len);
          is_end = kpos == len - 1;
        end else begin
          // times (-j)^q
          case (PILOT_Q[pidx])
            0: begin
              zr = u;
              zi = v;
            end
            1: begin
              zr = v;
              zi = -u;
            end
            2: begin
              zr = -u;
              zi = -v;
            end
            default: begin
              zr = -v;
              zi = u;
            end
          endcase
          is_end = pidx == 31;
          pidx   = (pidx + 1) % 32;
        end
        acc_re += zr;
        acc_im += zi;
      end
      if (is_end) begin
        real phi;
        real center;
        real mag;
        bit  linked;
        bit  faint;
        faint = acc_re < len * 32 && acc_re > -len * 32 && acc_im < len * 32 && acc_im > -len * 32;
        phi = (faint ? 0.0 : $atan2(real'(acc_im), real'(acc_re)) / (2.0 * PI)) +
            real'(applied_center(k, len)) / 4294967296.0;
        center = 2.0 * k - len + 1;
        mag = $sqrt(real'(acc_re) * real'(acc_re) + real'(acc_im) * real'(acc_im));
        linked = !gap && !faint && !prev_zero;
        prev_zero = faint;
        ref_phase.push_back(phi);
        ref_center.push_back(center);
        ref_uw.push_back(sym_field[k] == FLD_UW);
        ref_linked.push_back(linked);
        ref_gain.push_back(amp_enable && !faint ? amp_target / 2.0 * $sqrt(2.0) * len / mag : 1.0);
        ref_fwd.push_back(0.0);
        ref_fwd_ok.push_back(1'b0);
        if (count > 0 && linked) begin
          real d;
          real s;
          d = wrap_cycle(phi - ref_phase[count-1] - base_freq * (center - ref_center[count-1]));
          s = d / (center - ref_center[count-1]) + base_freq;
          ref_fwd[count-1] = s;
          ref_fwd_ok[count-1] = 1'b1;
          // a step that the filtered unique-word slope does not predict is a slip
          begin
            real e;
            e = wrap_cycle(d - (filt - base_freq) * (center - ref_center[count-1]));
            slip = slip_on() && filt_ok && last_uw_interp
                   && (e > slip_limit / 65536.0 || -e > slip_limit / 65536.0);
          end
          if (slip) model_slips++;
          if (sym_field[k] == FLD_UW) begin
            reload = (frame_interp_at(last_start) && !last_uw_interp)
                     || ((slip || chain_slip) && last_uw_skip);
            last_uw_interp = frame_interp_at(last_start);
            last_uw_skip = slip || chain_slip;
            if ((slip || chain_slip) && !reload) begin
              ref_back.push_back(filt_ok ? filt : 0.0);
              ref_back_ok.push_back(filt_ok);
            end else begin
              if (uw_chain && in_step) begin
                real w;
                real dev;
                // against the filter, the two anchors alone; otherwise the chain of steps
                dev = wrap_cycle(phi - last_uw_phase - filt * (center - last_uw_center));
                w = (step_sum + d) / (center - last_uw_center) + base_freq;
                filt = filt_ok && !reload ? filt + dev / (center - last_uw_center) / 8.0 : w;
              end
              filt_ok = uw_chain && in_step;
              ref_back.push_back(filt_ok ? filt : 0.0);
              ref_back_ok.push_back(filt_ok);
            end
            chain_slip = 1'b0;
            step_sum = 0.0;
            uw_chain = 1'b1;
          end else begin
            ref_back.push_back(s);
            ref_back_ok.push_back(1'b1);
            chain_slip = chain_slip || slip;
            step_sum += d;
          end
        end else begin
          // a unique word after a gap empties the filter, unless a slip since the last one
          // keeps it
          reload = (frame_interp_at(last_start) && !last_uw_interp) || (chain_slip && last_uw_skip);
          if (sym_field[k] == FLD_UW && chain_slip && !reload) begin
            ref_back.push_back(filt_ok ? filt : 0.0);
            ref_back_ok.push_back(filt_ok);
          end else begin
            ref_back.push_back(0.0);
            ref_back_ok.push_back(1'b0);
            if (sym_field[k] == FLD_UW) filt_ok = 1'b0;
          end
          step_sum = 0.0;
          if (sym_field[k] == FLD_UW) begin
            last_uw_interp = frame_interp_at(last_start);
            last_uw_skip = chain_slip;
          end
          chain_slip = 1'b0;
          uw_chain = sym_field[k] == FLD_UW;
        end
        if (sym_field[k] == FLD_UW) last_uw_center = center;
        if (sym_field[k] == FLD_UW) last_uw_phase = phi;
        if (sym_field[k] == FLD_UW) last_uw_ref = count;
        base_freq = real'(wrap_signed(word_fhalf[k/8], 32)) / 4294967296.0;
        count++;
        gap    = 1'b0;
        acc_re = 0;
        acc_im = 0;
      end
      kpos++;
    end

    // lines
    last_theta     = 0.0;
    last_theta_mid = 0.0;
    last_gain      = 1.0;
    for (int k = 0; k < n; k++) begin
      int  entry;
      bit  forward;
      real slope;
      bit  ok;
      real t;
      if (sym_field[k] == FLD_NONE) begin
        model_theta.push_back(ff_enable ? last_theta : 0.0);
        model_theta_mid.push_back(ff_enable ? last_theta_mid : 0.0);
        model_gain.push_back(ff_enable ? last_gain : 1.0);
        model_miss.push_back(1'b0);
        continue;
      end
      if (takes_uw_line(k)) begin
        entry = uw_ref_before[k];
      end else if (sym_field[k] == FLD_UW || sym_field[k] == FLD_PILOT) begin
        entry = ends_before[k];
      end else begin
        entry = ends_before[k] - 1;
      end
      forward = (sym_field[k] == FLD_DATA || sym_field[k] == FLD_DROP)
                && frame_cfg[sym_bank[k]].pilot_en && !takes_uw_line(k);
      if (entry >= ref_phase.size()) begin
        $fatal(1, "model: symbol %0d has no reference", k);
      end
      ok = forward ? ref_fwd_ok[entry] : ref_back_ok[entry];
      slope = ok ? (forward ? ref_fwd[entry] : ref_back[entry]) :
          real'(wrap_signed(word_fhalf[k/8], 32)) / 4294967296.0;
      t = 2.0 * k - ref_center[entry];
      last_theta = ref_phase[entry] + slope * t - real'(applied_at(2 * k)) / 4294967296.0;
      last_theta_mid = ref_phase[entry] + slope * (t + 1.0) -
          real'(applied_at(2 * k + 1)) / 4294967296.0;
      last_gain = ref_gain[entry];
      model_theta.push_back(ff_enable ? last_theta : 0.0);
      model_theta_mid.push_back(ff_enable ? last_theta_mid : 0.0);
      model_gain.push_back(ff_enable ? last_gain : 1.0);
      model_miss.push_back(!ok && sym_field[k] == FLD_DATA);
    end
  endfunction

  // bit-exact model of the specification
  localparam int ATAN[14] = '{
      32768,
      19344,
      10221,
      5188,
      2604,
      1303,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  function automatic longint wrap_signed(longint value, int width);
    longint m;
    m = value & ((64'sd1 <<< width) - 1);
    if (m >= (64'sd1 <<< (width - 1))) m -= (64'sd1 <<< width);
    return m;
  endfunction

  function automatic int bit_len(longint value);
    int n;
    n = 0;
    for (int b = 0; b < 40; b++) if ((value >> b) & 1) n = b + 1;
    return n;
  endfunction

  function automatic void recip(longint value, output longint r2, output int n);
    longint m;
    longint r0;
    longint r1;
    n  = bit_len(value);
    m  = ((value <<< 16) >> n) & 16'hffff;
    r0 = 46261 - ((30840 * m) >> 16);
    r1 = ((r0 * (32768 - (((m * r0) >> 16) & 16'hffff))) >> 14) & 16'hffff;
    r2 = ((r1 * (32768 - (((m * r1) >> 16) & 16'hffff))) >> 14) & 16'hffff;
  endfunction

  longint exact_raw_angle;

  function automatic void vectoring(longint re, longint im, output longint phase,
                                    output longint mag);
    longint x;
    longint y;
    longint z;
    x = re;
    y = im;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 17;
    end
    for (int i = 0; i < 14; i++) begin
      longint xn;
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN[i];
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN[i];
      end
      x = wrap_signed(xn, 27);
      y = wrap_signed(y, 27);
      z = z & 18'h3ffff;
    end
    phase = ((z + 2) & 18'h3ffff) >> 2;
    mag = x;
    exact_raw_angle = z;
  endfunction

  function automatic longint slope(longint delta, longint distance);
    longint r2;
    int     n;
    recip(distance, r2, n);
    return wrap_signed((delta * r2) >>> (n - 2), 32);
  endfunction

  function automatic void rotate(longint y_re, longint y_im, longint gain, longint theta,
                                 output int out_re, output int out_im, output int sats);
    longint v     [2];
    longint p     [2];
    bit     sat   [2];
    longint alpha;
    longint q;
    longint z;
    longint x;
    longint y;
    p[0] = y_re;
    p[1] = y_im;
    for (int r = 0; r < 2; r++) begin
      v[r]   = (p[r] * gain + 2048) >>> 12;
      sat[r] = 1'b0;
      if (v[r] > 131071) begin
        v[r]   = 131071;
        sat[r] = 1'b1;
      end
      if (v[r] < -131072) begin
        v[r]   = -131072;
        sat[r] = 1'b1;
      end
    end
    alpha = (-theta) & 16'hffff;
    q     = ((alpha + 8192) >> 14) & 3;
    z     = wrap_signed(alpha - q * 16384, 16) * 4;
    case (q)
      0: begin
        x = v[0];
        y = v[1];
      end
      1: begin
        x = -v[1];
        y = v[0];
      end
      2: begin
        x = -v[0];
        y = -v[1];
      end
      default: begin
        x = v[1];
        y = -v[0];
      end
    endcase
    x = x * 4;
    y = y * 4;
    for (int i = 0; i < 14; i++) begin
      longint xn;
      if (z >= 0) begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN[i];
      end else begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN[i];
      end
      x = xn;
    end
    p[0] = (x + 2) >>> 2;
    p[1] = (y + 2) >>> 2;
    for (int r = 0; r < 2; r++) begin
      if (p[r] > 32767) begin
        p[r]   = 32767;
        sat[r] = 1'b1;
      end
      if (p[r] < -32768) begin
        p[r]   = -32768;
        sat[r] = 1'b1;
      end
    end
    out_re = int'(p[0]);
    out_im = int'(p[1]);
    sats   = int'(sat[0]) + int'(sat[1]);
  endfunction

  longint exact_theta[$];
  longint exact_theta_mid[$];
  longint exact_gain[$];
  longint exact_stat_phase;
  longint exact_stat_amp;

  function automatic void run_exact(bit ff_enable, bit amp_enable, longint amp_target);
    int     n;
    int     ends_before    [$];
    longint ref_phase      [$];
    longint ref_center     [$];
    longint ref_back       [$];
    bit     ref_back_ok    [$];
    longint ref_fwd        [$];
    bit     ref_fwd_ok     [$];
    longint ref_gain       [$];
    longint acc_re;
    longint acc_im;
    int     kpos;
    int     pidx;
    bit     gap;
    int     count;
    longint step_sum;
    bit     uw_chain;
    longint last_phase;
    longint last_center;
    longint last_uw_center;
    longint last_uw_phase;
    bit     prev_zero;
    longint hold_theta;
    longint hold_theta_mid;
    longint hold_gain;
    longint exact_filt;
    bit     exact_filt_ok;
    longint base_freq;
    bit     chain_slip;
    bit     last_uw_interp;
    bit     last_uw_skip;
    bit     reload;

    int     last_start;
    int     last_length;
    bit     have_start;
    bit     in_step;

    have_start    = 1'b0;
    in_step       = 1'b0;
    last_start    = 0;
    last_length   = 0;
    n             = sym_field.size();
    exact_filt    = 0;
    exact_filt_ok = 1'b0;
    chain_slip    = 1'b0;
    last_uw_interp = 1'b0;
    last_uw_skip  = 1'b0;
    acc_re        = 0;
    acc_im        = 0;
    kpos          = 0;
    pidx          = 0;
    gap           = 1'b1;
    count         = 0;
    step_sum      = 0;
    uw_chain      = 1'b0;
    last_phase    = 0;
    last_uw_phase = 0;
    last_uw_center = 0;
    prev_zero     = 1'b0;
    base_freq     = 0;
    for (int k = 0; k < n; k++) begin
      frame_cfg_t c;
      bit         is_end;
      int         len;
      longint     u;
      longint     v;
      longint     zr;
      longint     zi;
      c = frame_cfg[sym_bank[k]];
      if (sym_sof[k]) begin
        in_step     = have_start && ((k - last_start) & 16'hffff) == last_length;
        have_start  = 1'b1;
        last_start  = k;
        last_length = frame_length(c);
        kpos        = 0;
        pidx        = 0;
        acc_re      = 0;
        acc_im      = 0;
      end
      ends_before.push_back(count);
      if (sym_field[k] == FLD_NONE) gap = 1'b1;
      is_end = 1'b0;
      len    = 32;
      if (sym_field[k] == FLD_UW || sym_field[k] == FLD_PILOT) begin
        u  = rx_re[k] + rx_im[k];
        v  = rx_im[k] - rx_re[k];
        zr = u;
        zi = v;
        if (sym_field[k] == FLD_UW) begin
          if (kpos % 2 == 1) begin
            zr = v;
            zi = -u;
          end
          if (c.uw[kpos]) begin
            zr = -zr;
            zi = -zi;
          end
          len    = int'(c.uw_len);
          is_end = kpos == len - 1;
        end else begin
          case (PILOT_Q[pidx])
            1: begin
              zr = v;
              zi = -u;
            end
            2: begin
              zr = -u;
              zi = -v;
            end
            3: begin
              zr = -v;
              zi = u;
            end
            default: ;
          endcase
          is_end = pidx == 31;
          pidx   = (pidx + 1) % 32;
        end
        acc_re += zr;
        acc_im += zi;
      end
      if (is_end) begin
        longint phase;
        longint mag;
        longint center;
        longint step;
        longint gain;
        longint r2;
        int     nm;
        bit     linked;
        bit     zero;
        longint distance;
        longint z;
        longint advance;
        bit     slip;
        vectoring(acc_re, acc_im, z, mag);
        // a reference inside the level floor on both rails is unlinked, and so is the one after it
        zero = acc_re < len * 32 && acc_re > -len * 32 && acc_im < len * 32 && acc_im > -len * 32;
        // z back to 18 bits, then the applied phase at the centre added before the rounding
        z        = zero ? 0 : exact_raw_angle;
        phase    = ((z + (applied_center(k, len) >> 14) + 2) & 18'h3ffff) >> 2;
        center   = (2 * k - len + 1) & 16'hffff;
        distance = (center - last_center) & 16'hffff;
        advance  = (base_freq * distance) & 32'hffffffff;
        linked   = !gap && !zero && !prev_zero;
        prev_zero = zero;
        if (zero) exact_zero_refs++;
        step     = wrap_signed(phase - ((last_phase + (advance >> 16)) & 16'hffff), 16);
        ref_phase.push_back(phase);
        ref_center.push_back(center);
        ref_fwd.push_back(0);
        ref_fwd_ok.push_back(1'b0);
        if (linked) begin
          ref_fwd[count-1]    = wrap_signed(slope(step, distance) + base_freq, 32);
          ref_fwd_ok[count-1] = 1'b1;
        end
        slip = 1'b0;
        if (slip_on() && linked && exact_filt_ok && last_uw_interp) begin
          longint pred;
          pred = ((((exact_filt - base_freq) * distance) & 32'hffffffff) >> 16);
          pred = wrap_signed(step - pred, 16);
          slip = pred > slip_limit || -pred > slip_limit;
        end
        if (slip) begin
          exact_slips++;
          expect_abort(k, sym_field[k] == FLD_UW, last_start);
        end
        if (sym_field[k] == FLD_UW) begin
          longint w;
          longint dev;
          w = slope(step_sum + step, (center - last_uw_center) & 16'hffff);
          dev = wrap_signed(phase - last_uw_phase
                            - (((exact_filt & 32'hffffffff) * ((center - last_uw_center) & 16'hffff)
                                & 32'hffffffff) >> 16), 16);
          dev = slope(dev, (center - last_uw_center) & 16'hffff);
          reload = (frame_interp_at(last_start) && !last_uw_interp)
                   || ((slip || chain_slip) && last_uw_skip);
          last_uw_interp = frame_interp_at(last_start);
          last_uw_skip = slip || chain_slip;
          if (!(slip || chain_slip) || reload) begin
            if (linked && uw_chain && in_step) begin
              exact_filt = exact_filt_ok && !reload ?
                  wrap_signed(exact_filt + (dev >>> 3), 32) : wrap_signed(w + base_freq, 32);
            end
            exact_filt_ok = linked && uw_chain && in_step;
          end
          ref_back.push_back(exact_filt);
          ref_back_ok.push_back(exact_filt_ok);
          chain_slip = 1'b0;
          step_sum = 0;
          uw_chain = 1'b1;
          last_uw_center = center;
          last_uw_phase = phase;
        end else begin
          ref_back.push_back(ref_fwd[count-1]);
          ref_back_ok.push_back(linked);
          chain_slip = linked && (chain_slip || slip);
          if (linked) begin
            step_sum += step;
          end else begin
            step_sum = 0;
            uw_chain = 1'b0;
          end
        end
        recip(mag, r2, nm);
        begin
          longint q;
          longint w;
          longint prod;
          q    = (len * 23170) >> 6;
          w    = ((q * r2) >> 14) & 16'hffff;
          prod = (amp_target * w) & 32'hffffffff;
          gain = nm >= 3 ? prod >> (nm - 3) : prod << (3 - nm);
          if (gain > 65535) gain = 65535;
          if (zero) gain = 2487;
        end
        ref_gain.push_back(gain);
        begin
          longint rl;
          int     nl;
          longint mant;
          longint a1;
          longint a2;
          int     shift;
          recip(len, rl, nl);
          mant  = ((mag <<< 16) >> nm) & 16'hffff;
          a1    = (mant * rl) >> 14;
          a2    = (a1 * 28141) >> 16;
          shift = nm - 16 - nl;
          if (!zero) begin
            exact_stat_amp = shift >= 0 ? a2 << shift : a2 >> (-shift);
            if (exact_stat_amp > 65535) exact_stat_amp = 65535;
          end
        end
        if (!zero) exact_stat_phase = phase;
        last_phase = phase;
        last_center = center;
        base_freq = word_fhalf[k/8];
        count++;
        gap    = 1'b0;
        acc_re = 0;
        acc_im = 0;
      end
      kpos = kpos < 127 ? kpos + 1 : 127;
    end

    hold_theta     = 0;
    hold_theta_mid = 0;
    hold_gain      = 2487;
    for (int k = 0; k < n; k++) begin
      if (sym_field[k] != FLD_NONE) begin
        int     entry;
        bit     forward;
        bit     ok;
        longint sigma;
        longint t;
        longint ramp;
        entry = takes_uw_line(k) ?
            uw_ref_before[k] : (sym_field[k] == FLD_UW || sym_field[k] == FLD_PILOT) ?
            ends_before[k] : ends_before[k] - 1;
        forward = (sym_field[k] == FLD_DATA || sym_field[k] == FLD_DROP)
                  && frame_cfg[sym_bank[k]].pilot_en && !takes_uw_line(k);
        ok = forward ? ref_fwd_ok[entry] : ref_back_ok[entry];
        sigma = ok ? (forward ? ref_fwd[entry] : ref_back[entry]) : word_fhalf[k/8];
        t = wrap_signed(2 * k - ref_center[entry], 16);
        ramp = (sigma * t + 32768 - applied_at(2 * k)) & 32'hffffffff;
        hold_theta = (ref_phase[entry] + (ramp >> 16)) & 16'hffff;
        hold_theta_mid = (ref_phase[entry]
                          + (((ramp + sigma - word_fhalf[k/8]) & 32'hffffffff) >> 16)) & 16'hffff;
        hold_gain = amp_enable ? ref_gain[entry] : 2487;
      end
      exact_theta.push_back(ff_enable ? hold_theta : 0);
      exact_theta_mid.push_back(ff_enable ? hold_theta_mid : 0);
      exact_gain.push_back(ff_enable ? hold_gain : 2487);
    end
  endfunction

  int exact_errors;
  int exact_sats[2];

  function automatic void check_exact(string name, int word, int p, int got_re, int got_im,
                                      int y_re, int y_im, longint theta, longint gain);
    int want_re;
    int want_im;
    int sats;
    rotate(y_re, y_im, gain, theta, want_re, want_im, sats);
    exact_sats[name=="gateway"?0 : 1] += sats;
    if (got_re != want_re || got_im != want_im) begin
      exact_errors++;
      if (exact_errors < 20) begin
        $error("%s word %0d point %0d: got (%0d, %0d), bit-exact model (%0d, %0d)", name, word, p,
               got_re, got_im, want_re, want_im);
      end
    end
  endfunction

  // words
  int word_count;
  int word_beats [$];

  function automatic void build_beats();
    word_count = (sym_field.size() + WORD_SYMS - 1) / WORD_SYMS;
    for (int w = 0; w < word_count; w++) word_beats.push_back(0);
    for (int f = 0; f < frame_start.size(); f++) begin
      int first;
      int last;
      first = -1;
      last  = -1;
      for (int k = frame_start[f]; k < frame_seg_end[f]; k++) begin
        if (sym_field[k] == FLD_DATA) begin
          if (first < 0) first = k;
          last = k;
        end
      end
      word_beats[first/WORD_SYMS] = BEATS_W'(last / WORD_SYMS - first / WORD_SYMS + 1);
    end
  endfunction

  // checking
  int    errors;
  int    checked_words;
  int    in_cycle[$];
  int    gw_out_words;
  int    tm_out_words;
  int    gw_miss_words;
  int    tm_miss_words;
  int    model_miss_words;
  real   tol_abs;
  real   tol_rel;
  real   max_err;

  int sat_low[2];
  int sat_high[2];

  function automatic void count_sat(int dut, real value);
    if (value > 32767.5 + 8.0 || value < -32768.5 - 8.0) sat_low[dut]++;
    if (value > 32767.5 - 8.0 || value < -32768.5 + 8.0) sat_high[dut]++;
  endfunction

  function automatic void check_point(string name, int word, int p, int got_re, int got_im,
                                      int y_re, int y_im, real theta, real gain);
    real er;
    real ei;
    real c;
    real s;
    real err;
    real lim;
    int  dut;
    dut = name == "gateway" ? 0 : 1;
    c   = $cos(2.0 * PI * theta);
    s   = $sin(2.0 * PI * theta);
    er  = gain * (y_re * c + y_im * s);
    ei  = gain * (y_im * c - y_re * s);
    if (checking) begin
      count_sat(dut, er);
      count_sat(dut, ei);
    end
    if (er > 32767.0) er = 32767.0;
    if (er < -32768.0) er = -32768.0;
    if (ei > 32767.0) ei = 32767.0;
    if (ei < -32768.0) ei = -32768.0;
    err = $sqrt((got_re - er) * (got_re - er) + (got_im - ei) * (got_im - ei));
    lim = tol_abs + tol_rel * $sqrt(er * er + ei * ei);
    if (err > max_err) max_err = err;
    if (err > lim) begin
      errors++;
      if (errors < 20) begin
        $error("%s word %0d point %0d: got (%0d, %0d), model (%0.1f, %0.1f), error %0.2f", name,
               word, p, got_re, got_im, er, ei, err);
      end
    end
  endfunction

  // phase error of the data symbols against the channel
  int slip_count[2];
  int zero_count[2];
  real seg_err_sum[$];
  real seg_err_sq[$];
  int seg_err_count[$];
  int seg_of_sym[$];

  bit checking;
  int sat_count[2];

  always @(posedge i_clk) begin
    if (i_rst_n && checking) begin
      sat_count[0] += int'(gw_evt.rot_sat);
      sat_count[1] += int'(tm_evt.rot_sat);
      slip_count[0] += int'(ff_slip[0]);
      slip_count[1] += int'(ff_slip[1]);
      zero_count[0] += int'(gw_evt.zero_ref);
      zero_count[1] += int'(tm_evt.zero_ref);
    end
    if (i_rst_n && checking && gw_valid) begin
      int w;
      w = gw_out_words;
      if (cycle != in_cycle[w+DELAY_WORDS] + OUT_LAT) begin
        errors++;
        $error("gateway word %0d left in cycle %0d, expected %0d", w, cycle,
               in_cycle[w+DELAY_WORDS] + OUT_LAT);
      end
      if (gw_beats != BEATS_W'(word_beats[w])) begin
        errors++;
        $error("gateway word %0d beats %0d, expected %0d", w, gw_beats, word_beats[w]);
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        int k;
        k = w * WORD_SYMS + s;
        if (gw_tags[s].field != sym_field[k] || gw_tags[s].sof != sym_sof[k]
            || gw_tags[s].eof != sym_eof[k] || gw_tags[s].aborted != exp_aborted[k]) begin
          errors++;
          $error("gateway word %0d symbol %0d tag mismatch", w, s);
        end
        check_point("gateway", w, 2 * s, gw_pts[2*s].re, gw_pts[2*s].im, rx_re[k], rx_im[k],
                    model_theta[k], model_gain[k]);
        check_point("gateway", w, 2 * s + 1, gw_pts[2*s+1].re, gw_pts[2*s+1].im, rxm_re[k],
                    rxm_im[k], model_theta_mid[k], model_gain[k]);
        check_exact("gateway", w, 2 * s, gw_pts[2*s].re, gw_pts[2*s].im, rx_re[k], rx_im[k],
                    exact_theta[k], exact_gain[k]);
        check_exact("gateway", w, 2 * s + 1, gw_pts[2*s+1].re, gw_pts[2*s+1].im, rxm_re[k],
                    rxm_im[k], exact_theta_mid[k], exact_gain[k]);
        if (sym_field[k] == FLD_DATA && seg_of_sym[k] >= 0) begin
          real pr;
          real pi_;
          real e;
          pr  = gw_pts[2*s].re * tx_re[k] + gw_pts[2*s].im * tx_im[k];
          pi_ = gw_pts[2*s].im * tx_re[k] - gw_pts[2*s].re * tx_im[k];
          e   = $atan2(pi_, pr);
          seg_err_sum[seg_of_sym[k]] += e;
          seg_err_sq[seg_of_sym[k]] += e * e;
          seg_err_count[seg_of_sym[k]]++;
        end
      end
      if (gw_evt.ref_miss) gw_miss_words++;
      gw_out_words++;
    end
    if (i_rst_n && checking && tm_valid) begin
      int w;
      w = tm_out_words;
      if (cycle != in_cycle[w+DELAY_WORDS] + OUT_LAT) begin
        errors++;
        $error("telemetry word %0d left in cycle %0d", w, cycle);
      end
      if (tm_beats != BEATS_W'(word_beats[w]) || tm_tags != gw_tags) begin
        errors++;
        $error("telemetry word %0d sideband mismatch", w);
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        int k;
        k = w * WORD_SYMS + s;
        check_point("telemetry", w, s, tm_pts[s].re, tm_pts[s].im, rx_re[k], rx_im[k],
                    model_theta[k], model_gain[k]);
        check_exact("telemetry", w, s, tm_pts[s].re, tm_pts[s].im, rx_re[k], rx_im[k],
                    exact_theta[k], exact_gain[k]);
      end
      if (tm_evt.ref_miss) tm_miss_words++;
      tm_out_words++;
    end
  end

  // wrapper in both builds, the gateway with its equalizer path looped back
  localparam int EQ_DELAY = 5;

  bit                              wrapper_run;
  logic                            wrap_clk;
  fll_cfg_t                        fll_cfg;
  track_cfg_t                      track_cfg;
  demap_cfg_t                      demap_cfg;
  logic                            wg_ff_valid;
  logic                            wg_ff_loss_mark;
  logic                            wt_ff_loss_mark;
  logic                            wg_ff_level_mark;
  logic                            wt_ff_level_mark;
  // a dropout's loss mark on one input word in 97, and on every clock without a word
  logic                            in_loss_mark;
  // a loud input level on one input word in 151
  logic                            in_loud_mark;
  sym_t          [GW_WORD_PTS-1:0] wg_ff_pts;
  sym_tag_t      [  WORD_SYMS-1:0] wg_ff_tags;
  logic          [    BEATS_W-1:0] wg_ff_beats;
  logic                            wg_eq_valid;
  sym_t          [  WORD_SYMS-1:0] wg_eq_syms;
  sym_tag_t      [  WORD_SYMS-1:0] wg_eq_tags;
  logic          [    BEATS_W-1:0] wg_eq_beats;
  logic signed   [     FREQ_W-1:0] wg_fll_freq;
  logic signed   [           15:0] wg_track_phase;
  logic                            wg_valid;
  sym_t          [  WORD_SYMS-1:0] wg_syms;
  sym_tag_t      [  WORD_SYMS-1:0] wg_tags;
  logic          [    BEATS_W-1:0] wg_beats;
  carrier_stat_t                   wg_stat;
  fll_stat_t                       wg_fll_stat;
  carrier_evt_t                    wg_evt;
  logic                            wt_ff_valid;
  sym_t          [TM_WORD_PTS-1:0] wt_ff_pts;
  sym_tag_t      [  WORD_SYMS-1:0] wt_ff_tags;
  logic          [    BEATS_W-1:0] wt_ff_beats;
  logic signed   [     FREQ_W-1:0] wt_fll_freq;
  logic signed   [           15:0] wt_track_phase;
  logic                            wt_valid;
  sym_t          [  WORD_SYMS-1:0] wt_syms;
  sym_tag_t      [  WORD_SYMS-1:0] wt_tags;
  logic          [    BEATS_W-1:0] wt_beats;
  carrier_stat_t                   wt_stat;
  fll_stat_t                       wt_fll_stat;
  carrier_evt_t                    wt_evt;

  // the wrappers are clocked only in their own runs, to keep the others fast
  assign wrap_clk = wrapper_run ? i_clk : 1'b0;

  rdm_carrier #(
      .WORD_PTS(GW_WORD_PTS),
      .HAS_EQ  (1'b1),
      .HAS_APSK(1'b1)
  ) u_wrap_gw (
      .i_clk          (wrap_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_fll_cfg      (fll_cfg),
      .i_track_cfg    (track_cfg),
      .i_frame_cfg    (frame_cfg),
      .i_demap_cfg    (demap_cfg),
      .i_dropout      ('0),
      .i_rescale      (1'b0),
      .i_rescale_shift(4'sd0),
      .i_lock_loss    (1'b0),
      .i_loss_mark    (in_loss_mark),
      .i_loud_mark    (in_loud_mark),
      .i_valid        (in_valid),
      .i_pts          (in_pts_gw),
      .i_freq         (in_freq),
      .i_step         (in_sym_step),
      .i_tags         (in_tags),
      .i_beats        (in_beats),
      .o_fll_freq     (wg_fll_freq),
      .o_ff_valid     (wg_ff_valid),
      .o_ff_pts       (wg_ff_pts),
      .o_ff_tags      (wg_ff_tags),
      .o_ff_beats     (wg_ff_beats),
      .o_ff_loss_mark (wg_ff_loss_mark),
      .o_ff_level_mark(wg_ff_level_mark),
      .i_eq_valid     (wg_eq_valid),
      .i_eq_syms      (wg_eq_syms),
      .i_eq_tags      (wg_eq_tags),
      .i_eq_beats     (wg_eq_beats),
      .o_track_phase  (wg_track_phase),
      .o_valid        (wg_valid),
      .o_syms         (wg_syms),
      .o_tags         (wg_tags),
      .o_beats        (wg_beats),
      .o_stat         (wg_stat),
      .o_fll_stat     (wg_fll_stat),
      .o_fll_evt      (),
      .o_track_stat   (),
      .o_track_evt    (),
      .o_evt          (wg_evt)
  );

  // the telemetry build must ignore its equalizer inputs, so they carry a wrong word every clock
  sym_t [WORD_SYMS-1:0] wt_eq_junk;

  assign wt_eq_junk = ~wg_eq_syms;

  rdm_carrier #(
      .WORD_PTS(TM_WORD_PTS),
      .HAS_EQ  (1'b0),
      .HAS_APSK(1'b0)
  ) u_wrap_tm (
      .i_clk          (wrap_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_fll_cfg      (fll_cfg),
      .i_track_cfg    (track_cfg),
      .i_frame_cfg    (frame_cfg),
      .i_demap_cfg    (demap_cfg),
      .i_dropout      ('0),
      .i_rescale      (1'b0),
      .i_rescale_shift(4'sd0),
      .i_lock_loss    (1'b0),
      .i_loss_mark    (in_loss_mark),
      .i_loud_mark    (in_loud_mark),
      .i_valid        (in_valid),
      .i_pts          (in_pts_tm),
      .i_freq         (in_freq),
      .i_step         (in_sym_step),
      .i_tags         (in_tags),
      .i_beats        (in_beats),
      .o_fll_freq     (wt_fll_freq),
      .o_ff_valid     (wt_ff_valid),
      .o_ff_pts       (wt_ff_pts),
      .o_ff_tags      (wt_ff_tags),
      .o_ff_beats     (wt_ff_beats),
      .o_ff_loss_mark (wt_ff_loss_mark),
      .o_ff_level_mark(wt_ff_level_mark),
      .i_eq_valid     (1'b1),
      .i_eq_syms      (wt_eq_junk),
      .i_eq_tags      (wg_eq_tags),
      .i_eq_beats     (~wg_eq_beats),
      .o_track_phase  (wt_track_phase),
      .o_valid        (wt_valid),
      .o_syms         (wt_syms),
      .o_tags         (wt_tags),
      .o_beats        (wt_beats),
      .o_stat         (wt_stat),
      .o_fll_stat     (wt_fll_stat),
      .o_fll_evt      (),
      .o_track_stat   (),
      .o_track_evt    (),
      .o_evt          (wt_evt)
  );

  // equalizer stand-in: the on-time points, EQ_DELAY clocks late
  logic                     loop_valid[EQ_DELAY];
  sym_t     [WORD_SYMS-1:0] loop_syms [EQ_DELAY];
  sym_tag_t [WORD_SYMS-1:0] loop_tags [EQ_DELAY];
  logic     [  BEATS_W-1:0] loop_beats[EQ_DELAY];

  always @(posedge wrap_clk) begin
    for (int d = EQ_DELAY - 1; d > 0; d--) begin
      loop_valid[d] <= loop_valid[d-1];
      loop_syms[d]  <= loop_syms[d-1];
      loop_tags[d]  <= loop_tags[d-1];
      loop_beats[d] <= loop_beats[d-1];
    end
    loop_valid[0] <= i_rst_n && wg_ff_valid;
    for (int s = 0; s < WORD_SYMS; s++) loop_syms[0][s] <= wg_ff_pts[2*s];
    loop_tags[0]  <= wg_ff_tags;
    loop_beats[0] <= wg_ff_beats;
  end

  assign wg_eq_valid = loop_valid[EQ_DELAY-1];
  assign wg_eq_syms  = loop_syms[EQ_DELAY-1];
  assign wg_eq_tags  = loop_tags[EQ_DELAY-1];
  assign wg_eq_beats = loop_beats[EQ_DELAY-1];

  // expected pilot interpolation of each frame, from the loop's stage rule
  bit  frame_interp   [$];
  int  wrap_clear_word;
  int  wg_out_words;
  int  wt_out_words;
  int  track_words;
  int  sof_checks;
  // frames that hold a loud input word and must leave each wrapper closed
  bit  [(1<<FRAME_ID_W)-1:0] loud_gw;
  bit  [(1<<FRAME_ID_W)-1:0] loud_tm;
  int  loud_closed;
  int  tm_track_cycle [$];
  int  wrap_reset_cycle;
  sym_t [WORD_SYMS-1:0] tm_track_syms[$];
  sym_tag_t [WORD_SYMS-1:0] tm_track_tags[$];
  logic [BEATS_W-1:0] tm_track_beats[$];
  logic signed [15:0] tm_phase_hist[int];

  function automatic void check_wrap(string name, int word, int p, int got_re, int got_im, int y_re,
                                     int y_im, longint theta, longint gain);
    int want_re;
    int want_im;
    int sats;
    rotate(y_re, y_im, gain, theta, want_re, want_im, sats);
    if (got_re != want_re || got_im != want_im) begin
      exact_errors++;
      if (exact_errors < 20) begin
        $error("%s word %0d point %0d: got (%0d, %0d), bit-exact model (%0d, %0d)", name, word, p,
               got_re, got_im, want_re, want_im);
      end
    end
  endfunction

  // a frame that holds a loud word must leave the wrapper closed, and its mark ends with it
  function automatic bit [(1<<FRAME_ID_W)-1:0] loud_frame_ends(
      string name, logic valid, sym_tag_t [WORD_SYMS-1:0] tags, bit [(1<<FRAME_ID_W)-1:0] marks,
      bit count);
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (valid && tags[s].eof) begin
        if (checking && marks[tags[s].frame_id] && !tags[s].aborted) begin
          errors++;
          $error("%s wrapper frame %0d with a loud word left without aborted", name,
                 tags[s].frame_id);
        end
        if (count && checking && marks[tags[s].frame_id]) loud_closed++;
        marks[tags[s].frame_id] = 1'b0;
      end
    end
    return marks;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_reset_cycle <= cycle;
      tm_track_cycle.delete();
      tm_track_syms.delete();
      tm_track_tags.delete();
      tm_track_beats.delete();
    end
    if (!i_rst_n) begin
      loud_gw = '0;
      loud_tm = '0;
    end
    if (wrapper_run && i_rst_n) begin
      loud_gw = loud_frame_ends("gateway", wg_ff_valid, wg_ff_tags, loud_gw, 1'b1);
      loud_tm = loud_frame_ends("telemetry", wt_ff_valid, wt_ff_tags, loud_tm, 1'b0);
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (in_valid && in_tags[s].sof) begin
          loud_gw[in_tags[s].frame_id] = 1'b0;
          loud_tm[in_tags[s].frame_id] = 1'b0;
        end
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (in_valid && in_loud_mark && in_tags[s].field != FLD_NONE) begin
          loud_gw[in_tags[s].frame_id] = 1'b1;
          loud_tm[in_tags[s].frame_id] = 1'b1;
        end
      end
    end
    if (wrapper_run && i_rst_n && checking) begin
      // the loop state seen by both builds, and the enable at every frame start
      if (wg_fll_freq != wt_fll_freq || wg_fll_stat != wt_fll_stat || wg_stat != wt_stat
          || wg_evt.ref_miss != wt_evt.ref_miss) begin
        errors++;
        $error("wrapper builds disagree on the loop or feedforward status");
      end
      if (in_valid) begin
        for (int s = 0; s < WORD_SYMS; s++) begin
          if (in_tags[s].sof) begin
            int f;
            f = sym_frame[in_word*WORD_SYMS+s];
            sof_checks++;
            if (wg_fll_stat.interp_en != frame_interp[f] || wg_fll_stat.tracking
                != frame_interp[f]) begin
              errors++;
              $error("frame %0d starts with interp_en %0d, tracking %0d, expected %0d", f,
                     wg_fll_stat.interp_en, wg_fll_stat.tracking, frame_interp[f]);
            end
          end
        end
      end
      // feedforward outputs of the wrappers against the bit-exact model
      if (wg_ff_valid) begin
        int w;
        w = wg_out_words;
        if (cycle != in_cycle[w+DELAY_WORDS] + OUT_LAT || wg_ff_beats != BEATS_W'(word_beats[w])) begin
          errors++;
          $error("gateway wrapper word %0d in cycle %0d, beats %0d", w, cycle, wg_ff_beats);
        end
        if (wg_ff_loss_mark != (w % 97 == 50)) begin
          errors++;
          $error("gateway wrapper word %0d with loss mark %0d", w, wg_ff_loss_mark);
        end
        if (wg_ff_level_mark != (w % 151 == 70)) begin
          errors++;
          $error("gateway wrapper word %0d with level mark %0d", w, wg_ff_level_mark);
        end
        for (int s = 0; s < WORD_SYMS; s++) begin
          int k;
          k = w * WORD_SYMS + s;
          if (wg_ff_tags[s].field != sym_field[k] || wg_ff_tags[s].sof != sym_sof[k]) begin
            errors++;
            $error("gateway wrapper word %0d symbol %0d tag mismatch", w, s);
          end
          check_wrap("gateway wrapper", w, 2 * s, wg_ff_pts[2*s].re, wg_ff_pts[2*s].im, rx_re[k],
                     rx_im[k], exact_theta[k], exact_gain[k]);
          check_wrap("gateway wrapper", w, 2 * s + 1, wg_ff_pts[2*s+1].re, wg_ff_pts[2*s+1].im,
                     rxm_re[k], rxm_im[k], exact_theta_mid[k], exact_gain[k]);
        end
        wg_out_words++;
      end
      if (wt_ff_valid) begin
        int w;
        w = wt_out_words;
        if (cycle != in_cycle[w+DELAY_WORDS] + OUT_LAT || wt_ff_beats != BEATS_W'(word_beats[w])) begin
          errors++;
          $error("telemetry wrapper word %0d in cycle %0d, beats %0d", w, cycle, wt_ff_beats);
        end
        if (wt_ff_loss_mark != (w % 97 == 50)) begin
          errors++;
          $error("telemetry wrapper word %0d with loss mark %0d", w, wt_ff_loss_mark);
        end
        if (wt_ff_level_mark != (w % 151 == 70)) begin
          errors++;
          $error("telemetry wrapper word %0d with level mark %0d", w, wt_ff_level_mark);
        end
        for (int s = 0; s < WORD_SYMS; s++) begin
          int k;
          k = w * WORD_SYMS + s;
          if (wt_ff_tags[s].field != sym_field[k] || wt_ff_tags[s].sof != sym_sof[k]) begin
            errors++;
            $error("telemetry wrapper word %0d symbol %0d tag mismatch", w, s);
          end
          check_wrap("telemetry wrapper", w, s, wt_ff_pts[s].re, wt_ff_pts[s].im, rx_re[k],
                     rx_im[k], exact_theta[k], exact_gain[k]);
        end
        wt_out_words++;
      end
    end
    // tracking outputs: the gateway sees the same words EQ_DELAY clocks after the telemetry build
    if (wrapper_run && i_rst_n) begin
      tm_phase_hist[cycle] = wt_track_phase;
      if (cycle >= wrap_reset_cycle + EQ_DELAY + 2 && tm_phase_hist.exists(cycle - EQ_DELAY)) begin
        if (wg_track_phase != tm_phase_hist[cycle-EQ_DELAY]) begin
          errors++;
          $error("gateway tracking phase %0d, telemetry %0d clocks before %0d", wg_track_phase,
                 EQ_DELAY, tm_phase_hist[cycle-EQ_DELAY]);
        end
      end
      if (wt_valid) begin
        tm_track_cycle.push_back(cycle);
        tm_track_syms.push_back(wt_syms);
        tm_track_tags.push_back(wt_tags);
        tm_track_beats.push_back(wt_beats);
      end
      if (wg_valid) begin
        if (tm_track_cycle.size() == 0) begin
          errors++;
          $error("gateway tracking word ahead of the telemetry build");
        end else begin
          int at;
          at = tm_track_cycle.pop_front();
          if (at + EQ_DELAY != cycle || wg_syms != tm_track_syms.pop_front()
              || wg_tags != tm_track_tags.pop_front() || wg_beats != tm_track_beats.pop_front()) begin
            errors++;
            $error(
                "gateway tracking word %0d in cycle %0d differs from the telemetry word of cycle %0d",
                track_words, cycle, at);
          end
        end
        track_words++;
      end
    end
  end

  // scenario
  string scenario;
  int    valid_percent;
  bit    ff_enable;
  bit    amp_enable;
  int    amp_target;
  int    check_frames[$];
  bit    expect_sat;
  int    reset_words;

  function automatic frame_cfg_t make_cfg(int uw_len, int data_len, bit pilot_en, int pilot_code);
    frame_cfg_t c;
    c        = '0;
    c.uw_len = UW_LEN_W'(uw_len);
    for (int k = 0; k < UW_MAX; k++) c.uw[k] = 1'(rng_bit());
    c.data_len   = DATA_LEN_W'(data_len);
    c.pilot_en   = pilot_en;
    c.pilot_code = PILOT_CODE_W'(pilot_code);
    c.modulation = MOD_QPSK;
    return c;
  endfunction

  task automatic setup_scenario();
    valid_percent        = 100;
    ff_enable            = 1'b1;
    amp_enable           = 1'b0;
    amp_target           = 8192;
    phase0               = 0.137;
    freq                 = 1.0e-4;
    amplitude            = 9000.0;
    noise_sigma          = 900.0;
    expect_sat           = 1'b0;
    reset_words          = 0;
    uw_line              = 1'b0;
    step_top             = 0;
    wrapper_run          = 1'b0;
    fll_cfg.enable       = 1'b1;
    fll_cfg.hold         = 1'b0;
    fll_cfg.clear        = 1'b0;
    fll_cfg.track_only   = 1'b0;
    fll_cfg.pull_shift   = 5'd5;
    fll_cfg.track_shift  = 5'd8;
    fll_cfg.interp_limit = 16'd512;
    track_cfg.enable     = 1'b1;
    track_cfg.hold       = 1'b0;
    track_cfg.kp_shift   = 5'd0;
    track_cfg.ki_shift   = 5'd7;
    track_cfg.slip_limit = 16'd4096;
    demap_cfg            = '0;
    demap_cfg.ring1      = 16'h2900;
    demap_cfg.ring2      = 16'h4500;
    wrap_clear_word      = -1;
    slip_at              = -1;
    slip_turn            = 0.0;
    step_at              = -1;
    freq_step            = 0.0;
    expect_slips         = -1;
    zero_from            = -1;
    zero_to              = -1;
    slip_en              = 1'b0;
    slip_limit           = 4096;
    case (scenario)
      "pilots": begin
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 2.0e-4;
        valid_percent = 60;
        amp_enable    = 1'b1;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{1, 2};
      end
      "ref_axis": begin
        // A quarter turn, no offset and no noise, so every reference lies on the imaginary
        // axis. The outputs are checked against the bit-exact model only, because the phase
        // error limits scale with the noise.
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        phase0        = 0.25;
        freq          = 0.0;
        noise_sigma   = 0.0;
        valid_percent = 60;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames.delete();
      end
      "dr12": begin
        frame_cfg[0] = make_cfg(64, 2047, 1'b1, 31);
        frame_cfg[1] = frame_cfg[0];
        freq         = 1.5e-4;
        for (int f = 0; f < 3; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{0, 1};
      end
      "uw_line": begin
        // pilots present, interpolation not enabled, so data follow the unique-word line
        frame_cfg[0]  = make_cfg(32, 1100, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        valid_percent = 80;
        uw_line       = 1'b1;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{1, 2, 3};
      end
      "uw_line_p32": begin
        // as uw_line with a pilot block after every 32 data symbols, 63 per frame, so the
        // frame's unique word must survive more pilot references than the table holds
        frame_cfg[0]  = make_cfg(32, 2048, 1'b1, 0);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        valid_percent = 80;
        uw_line       = 1'b1;
        for (int f = 0; f < 3; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{1, 2};
      end
      "remainder": begin
        // the words carry a derotator frequency with steps, which the lines must not follow
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 0.0123;
        valid_percent = 80;
        step_top      = 108134;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{1, 2};
      end
      "slip": begin
        // a quarter turn between two pilot blocks of frame 2
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 2.0e-4;
        valid_percent = 70;
        slip_en       = 1'b1;
        slip_turn     = 0.25;
        for (int f = 0; f < 5; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{3, 4};
      end
      "slip_no_pilots": begin
        // an eighth of a turn back in the data of frame 2, found at the next unique word
        frame_cfg[0]  = make_cfg(32, 1500, 1'b0, 0);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        slip_en       = 1'b1;
        slip_turn     = -0.125;
        for (int f = 0; f < 5; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{3, 4};
      end
      "zero_ref": begin
        // the second pilot block of frame 1 arrives as exact zeros, so its reference is rejected
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 2.0e-4;
        valid_percent = 70;
        amp_enable    = 1'b1;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{2, 3};
      end
      "slip_steps": begin
        // the slip of slip_no_pilots with the carrier removed by a derotator that steps by up
        // to 3e-3 of the symbol rate between unique words, as loop steps would
        frame_cfg[0]  = make_cfg(32, 1500, 1'b0, 0);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 0.0123;
        step_top      = 108134;
        noise_sigma   = 600.0;
        slip_en       = 1'b1;
        slip_turn     = -0.125;
        expect_slips  = 1;
        for (int f = 0; f < 6; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{4, 5};
      end
      "slip_restart": begin
        // a frequency step in frame 2 that the filtered slope does not follow, so the next two
        // unique words are slips and the filter must restart at the second
        frame_cfg[0]  = make_cfg(32, 1500, 1'b0, 0);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        slip_en       = 1'b1;
        freq_step     = 1.0e-4;
        expect_slips  = 2;
        for (int f = 0; f < 7; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{5, 6};
      end
      "no_pilots": begin
        frame_cfg[0]  = make_cfg(32, 1500, 1'b0, 0);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        valid_percent = 80;
        for (int f = 0; f < 4; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{1, 2, 3};
      end
      "mixed": begin
        frame_cfg[0] = make_cfg(16, 500, 1'b1, 1);
        frame_cfg[1] = make_cfg(48, 1203, 1'b1, 7);
        valid_percent = 70;
        amp_enable   = 1'b1;
        amp_target   = 5000;
        amplitude    = 6000.0;
        noise_sigma  = 400.0;
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 1, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 1, gap_before: 21, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 1, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{0, 1, 3, 4};
      end
      "reset": begin
        frame_cfg[0]  = make_cfg(24, 400, 1'b1, 4);
        frame_cfg[1]  = make_cfg(40, 900, 1'b1, 9);
        valid_percent = 75;
        reset_words   = 230;
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 1, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{0, 1};
      end
      "saturate": begin
        frame_cfg[0] = make_cfg(32, 600, 1'b1, 5);
        frame_cfg[1] = frame_cfg[0];
        amp_enable   = 1'b1;
        amp_target   = 65535;
        noise_sigma  = 3000.0;
        expect_sat   = 1'b1;
        for (int f = 0; f < 3; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
      end
      "interp_switch": begin
        // the enable changes in mid-frame, so each frame must keep the value of its start
        frame_cfg[0]  = make_cfg(32, 700, 1'b1, 3);
        frame_cfg[1]  = make_cfg(16, 300, 1'b1, 1);
        freq          = 4.0e-5;
        noise_sigma   = 600.0;
        valid_percent = 80;
        // every third frame from the second bank
        for (int f = 0; f < 8; f++) begin
          int bank;
          bank = f % 3 == 2;
          frames.push_back('{bank: bank, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        end
        check_frames = '{1, 2, 3, 4, 5, 6};
      end
      "wrapper", "wrapper_full", "wrapper_reset": begin
        // the first estimate arms the switch and a pilot reference of the same frame
        // confirms it, a clear in frame 3 sends the loop back to pull-in, and frame 4 starts
        // before the words steered ahead of the clear have passed, so it opens no run
        frame_cfg[0]  = make_cfg(64, 700, 1'b1, 3);
        frame_cfg[1]  = frame_cfg[0];
        freq          = 2.0e-5;
        noise_sigma   = 300.0;
        valid_percent = scenario == "wrapper_full" ? 100 : 70;
        // a reset in the tracking stage of the traffic before the checked stream
        if (scenario == "wrapper_reset") reset_words = 300;
        amp_enable           = 1'b1;
        wrapper_run          = 1'b1;
        fll_cfg.interp_limit = 16'd4369;
        frame_interp         = '{0, 0, 1, 1, 0, 0, 1, 1};
        for (int f = 0; f < 8; f++)
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        check_frames = '{2, 3, 6};
      end
      "bypass": begin
        frame_cfg[0] = make_cfg(32, 300, 1'b1, 2);
        frame_cfg[1] = frame_cfg[0];
        ff_enable    = 1'b0;
        valid_percent = 50;
        for (int f = 0; f < 3; f++)
        frames.push_back('{bank: 0, gap_before: 5, length: 0, drop: 1'b0, fake: 1'b0});
      end
      "acquire", "acquire_pilots": begin
        // three starts at false peaks, each cut short by the next, ahead of the first frame
        // that is accepted, and a header drop in lock; no FLD_NONE symbol between any of them
        frame_cfg[0] = make_cfg(16, 2048, scenario == "acquire_pilots", 7);
        frame_cfg[1] = frame_cfg[0];
        phase0       = 0.3 / (2.0 * PI);
        freq         = 0.0;
        noise_sigma  = 640.0;
        frames.push_back('{bank: 0, gap_before: 0, length: 590, drop: 1'b1, fake: 1'b1});
        frames.push_back('{bank: 0, gap_before: 0, length: 1030, drop: 1'b1, fake: 1'b1});
        frames.push_back('{bank: 0, gap_before: 0, length: 760, drop: 1'b1, fake: 1'b1});
        for (int f = 0; f < 2; f++) begin
          frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        end
        frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b1, fake: 1'b0});
        for (int f = 0; f < 2; f++) begin
          frames.push_back('{bank: 0, gap_before: 0, length: 0, drop: 1'b0, fake: 1'b0});
        end
        check_frames = '{3, 4, 6, 7};
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
  endtask

  // drive the first count words of the stream, one word per valid clock
  int in_word;

  task automatic drive_words(int count, bit record);
    for (int w = 0; w < count; w++) begin
      while (int'(rng_next() % 100) >= valid_percent) begin
        in_valid     <= 1'b0;
        in_loss_mark <= 1'b1;
        in_loud_mark <= 1'b1;
        @(posedge i_clk);
      end
      in_valid     <= 1'b1;
      in_loss_mark <= w % 97 == 50;
      in_loud_mark <= w % 151 == 70;
      in_beats <= BEATS_W'(word_beats[w]);
      for (int s = 0; s < WORD_SYMS; s++) begin
        int k;
        k = w * WORD_SYMS + s;
        in_tags[s].field    <= sym_field[k];
        in_tags[s].sof      <= sym_sof[k];
        in_tags[s].eof      <= sym_eof[k];
        in_tags[s].aborted  <= 1'b0;
        in_tags[s].frame_id <= FRAME_ID_W'(sym_fid[k]);
        in_tags[s].bank     <= 1'(sym_bank[k]);
        in_pts_gw[2*s].re   <= 16'(rx_re[k]);
        in_pts_gw[2*s].im   <= 16'(rx_im[k]);
        in_pts_gw[2*s+1].re <= 16'(rxm_re[k]);
        in_pts_gw[2*s+1].im <= 16'(rxm_im[k]);
        in_pts_tm[s].re     <= 16'(rx_re[k]);
        in_pts_tm[s].im     <= 16'(rx_im[k]);
      end
      in_freq <= 32'(drive_freq[w]);
      interp_en <= word_interp[w];
      in_word <= w;
      fll_cfg.clear <= w == wrap_clear_word;
      // the word is sampled at the end of the next cycle count
      if (record) in_cycle.push_back(cycle + 1);
      @(posedge i_clk);
    end
  endtask

  // main
  initial begin
    int lead;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "pilots";
    if (scenario.len() > 4 && scenario.substr(0, 3) == "fll_") wait (1'b0);
    checking = 1'b0;
    errors   = 0;
    max_err  = 0.0;
    tol_abs  = 6.0;
    tol_rel  = 2.0e-3;
    cycle    = 0;
    in_valid = 1'b0;
    in_loss_mark = 1'b0;
    in_loud_mark = 1'b0;
    loud_closed = 0;
    in_freq  = '0;
    interp_en = 1'b1;
    in_tags  = '0;
    in_beats = '0;
    in_pts_gw = '0;
    in_pts_tm = '0;
    i_rst_n  = 1'b0;
    setup_scenario();
    interp_en = !uw_line;
    cfg.ff_enable = ff_enable;
    cfg.amp_enable = amp_enable;
    cfg.amp_target = 16'(amp_target);

    lead = 37;
    push_none(lead);
    for (int f = 0; f < frames.size(); f++) begin
      push_none(frames[f].gap_before);
      build_frame(f, frames[f]);
    end
    push_none(DELAY_WORDS * WORD_SYMS + 16);
    while (sym_field.size() % WORD_SYMS != 0) push_none(1);
    for (int k = 0; k < sym_field.size(); k++) seg_of_sym.push_back(-1);
    begin
      int current;
      current = 0;
      for (int w = 0; w < sym_field.size() / WORD_SYMS; w++) begin
        if (wrapper_run) begin
          for (int s = 0; s < WORD_SYMS; s++) begin
            if (sym_sof[w*WORD_SYMS+s]) current = sym_frame[w*WORD_SYMS+s];
          end
          word_interp.push_back(frame_interp[current]);
        end else if (scenario == "interp_switch") begin
          word_interp.push_back(((w / 29) % 2 == 0) != ((w / 71) % 2 == 0));
        end else begin
          word_interp.push_back(!uw_line);
        end
      end
      if (wrapper_run) wrap_clear_word = frame_start[3] / WORD_SYMS + 60;
      build_frame_lines();
      foreach (frame_uw_line[f]) begin
        $display("frame %0d: pilot interpolation %0d", f, !frame_uw_line[f]);
      end
    end
    foreach (check_frames[i]) begin
      int f;
      f = check_frames[i];
      seg_err_sum.push_back(0.0);
      seg_err_sq.push_back(0.0);
      seg_err_count.push_back(0);
      for (int k = frame_seg_start[f]; k < frame_seg_end[f]; k++) seg_of_sym[k] = i;
    end
    for (int w = 0; w < sym_field.size() / WORD_SYMS; w++) begin
      longint f;
      f = w;
      if (step_top != 0) begin
        // a derotator near the carrier with steps of 2e-3 of the symbol rate
        f = freq_words(w);
      end
      drive_freq.push_back(f);
    end
    build_applied();
    in_sym_step = STEP_W'(step_top << 16);
    if (slip_turn != 0.0) slip_at = frame_start[2] + 32 + HDR_SYMS + 200;
    if (freq_step != 0.0) step_at = frame_start[2] + 32 + HDR_SYMS + 200;
    if (scenario == "zero_ref") begin
      zero_from = frame_start[1] + 32 + HDR_SYMS + 2 * 128 + 32;
      zero_to   = zero_from + 32;
    end
    foreach (sym_field[k]) exp_aborted.push_back(1'b0);
    run_channel();
    run_model(ff_enable, amp_enable, amp_target);
    run_exact(ff_enable, amp_enable, amp_target);
    exact_errors = 0;
    build_beats();
    model_miss_words = 0;
    for (int w = 0; w < word_count - DELAY_WORDS; w++) begin
      bit miss;
      miss = 1'b0;
      for (int s = 0; s < WORD_SYMS; s++) miss |= model_miss[w*WORD_SYMS+s];
      if (miss) model_miss_words++;
    end

    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (3) @(posedge i_clk);

    // traffic that a reset cuts off, then the checked stream from its first word
    if (reset_words > 0) begin
      drive_words(reset_words, 1'b0);
      if (wrapper_run && !(wg_fll_stat.tracking && wt_fll_stat.tracking)) begin
        errors++;
        $error("the reset was meant to hit the tracking stage of the loop");
      end
      i_rst_n <= 1'b0;
      drive_words(7, 1'b0);
      i_rst_n <= 1'b1;
    end
    checking = 1'b1;
    drive_words(word_count, 1'b1);
    in_valid <= 1'b0;
    // the gateway tracking words come EQ_DELAY clocks later, after the tracking latency
    repeat (OUT_LAT + 10 + (wrapper_run ? 40 : 0)) @(posedge i_clk);

    // summary
    if (exact_errors != 0) begin
      errors++;
      $error("%0d points differ from the bit-exact model", exact_errors);
    end
    for (int d = 0; d < 2; d++) begin
      if (exact_sats[d] != sat_count[d]) begin
        errors++;
        $error("build %0d: %0d saturated rails, bit-exact model %0d", d, sat_count[d],
               exact_sats[d]);
      end
    end
    if (longint'(unsigned'(gw_stat.phase)) != exact_stat_phase
        || longint'(gw_stat.amp) != exact_stat_amp || gw_stat != tm_stat) begin
      errors++;
      $error("status phase %0d amplitude %0d, model %0d and %0d", unsigned'(gw_stat.phase),
             gw_stat.amp, exact_stat_phase, exact_stat_amp);
    end
    if (gw_out_words != word_count - DELAY_WORDS || tm_out_words != word_count - DELAY_WORDS) begin
      errors++;
      $error("output words %0d and %0d, expected %0d", gw_out_words, tm_out_words,
             word_count - DELAY_WORDS);
    end
    if (gw_miss_words != model_miss_words || tm_miss_words != model_miss_words) begin
      errors++;
      $error("ref_miss words %0d and %0d, model %0d", gw_miss_words, tm_miss_words,
             model_miss_words);
    end
    for (int d = 0; d < 2; d++) begin
      $display("build %0d: %0d saturated rails, model between %0d and %0d", d, sat_count[d],
               sat_low[d], sat_high[d]);
      if (sat_count[d] < sat_low[d] || sat_count[d] > sat_high[d]) begin
        errors++;
        $error("saturation count %0d outside %0d to %0d", sat_count[d], sat_low[d], sat_high[d]);
      end
    end
    if (expect_sat && sat_low[0] == 0) begin
      errors++;
      $error("the scenario was meant to saturate");
    end
    // The limits are four standard deviations of the segment mean, from the per-symbol phase
    // noise, the shortest reference block and the segment length; extrapolation doubles it.
    foreach (check_frames[i]) begin
      real        mean;
      real        rms;
      real        symbol_noise;
      real        spread;
      real        mean_limit;
      real        rms_limit;
      frame_cfg_t c;
      int         shortest;
      c = frame_cfg[frames[check_frames[i]].bank];
      shortest     = c.pilot_en && !frame_uw_line[check_frames[i]] && int'(c.uw_len) > PILOT_SYMS ? PILOT_SYMS
                                                                           : int'(c.uw_len);
      symbol_noise = noise_sigma / amplitude;
      mean = seg_err_sum[i] / seg_err_count[i];
      rms = $sqrt(seg_err_sq[i] / seg_err_count[i]);
      spread = symbol_noise * $sqrt(1.0 / shortest + 1.0 / seg_err_count[i]);
      if (!c.pilot_en || frame_uw_line[check_frames[i]]) spread = 2.0 * spread;
      mean_limit = 4.0 * spread;
      rms_limit  = 1.2 * $sqrt(symbol_noise * symbol_noise + mean_limit * mean_limit);
      $display(
          "frame %0d last segment: %0d symbols, phase error mean %0.4f rad (limit %0.4f), rms %0.4f rad (limit %0.4f)",
          check_frames[i], seg_err_count[i], mean, mean_limit, rms, rms_limit);
      if (rms > rms_limit || mean > mean_limit || mean < -mean_limit) begin
        errors++;
        $error("frame %0d last segment phase error above limit", check_frames[i]);
      end
    end
    $display("slips: %0d and %0d, bit-exact model %0d, double-precision model %0d", slip_count[0],
             slip_count[1], exact_slips, model_slips);
    $display("zero references: %0d and %0d, bit-exact model %0d", zero_count[0], zero_count[1],
             exact_zero_refs);
    if (zero_count[0] != exact_zero_refs || zero_count[1] != exact_zero_refs
        || (scenario == "zero_ref" && exact_zero_refs != 1)) begin
      errors++;
      $error("zero reference count mismatch");
    end
    if (slip_count[0] != exact_slips || slip_count[1] != exact_slips || model_slips != exact_slips
        || (slip_turn != 0.0 && exact_slips == 0)
        || (expect_slips >= 0 && exact_slips != expect_slips)) begin
      errors++;
      $error("slip count mismatch");
    end
    if (wrapper_run) begin
      $display("wrappers: %0d and %0d feedforward words, %0d tracking words, %0d frame starts, %0d frames closed for a loud word",
               wg_out_words, wt_out_words, track_words, sof_checks, loud_closed);
      if (wg_out_words != word_count - DELAY_WORDS || wt_out_words != word_count - DELAY_WORDS
          || track_words == 0 || tm_track_cycle.size() != 0 || sof_checks != frames.size()
          || loud_closed == 0) begin
        errors++;
        $error("wrapper word counts: %0d, %0d feedforward, %0d tracking (%0d left), %0d starts",
               wg_out_words, wt_out_words, track_words, tm_track_cycle.size(), sof_checks);
      end
    end
    $display("scenario %s: %0d words, %0d ref_miss words, largest point error %0.2f", scenario,
             gw_out_words, gw_miss_words, max_err);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
