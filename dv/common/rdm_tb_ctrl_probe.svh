// probes of the control tests at unit boundaries, all with the units' own inputs

// decimator against its model, from the first clock so the model sees every reset
always @(posedge clk) begin
  bit [383:0] vec;
  int ev, sat;
  ev = rdm_ctrl_decim(
    LANES,
    int'(rst_n),
    int'(u_dut.u_top.u_decim.i_cfg.stages),
    int'(u_dut.u_top.u_decim.i_flush),
    int'(u_dut.u_top.u_decim.i_valid),
    pack_vec(
      u_dut.u_top.u_decim.i_vec
    ),
    vec,
    sat
  );
  if (rst_n) begin
    if (ev != 0 || u_dut.u_top.u_decim.o_valid)
      b_decim.compare(ev == int'(u_dut.u_top.u_decim.o_valid) && (ev == 0 || vec == pack_vec(
                      u_dut.u_top.u_decim.o_vec)), $sformatf(
                      "cycle %0d valid %0d/%0d vec %h model %h",
                      cycle,
                      u_dut.u_top.u_decim.o_valid,
                      ev,
                      pack_vec(
                          u_dut.u_top.u_decim.o_vec
                      ),
                      vec
                      ));
    if (sat != 0 || u_dut.u_top.u_decim.o_evt.sat != 0)
      b_decim.compare(sat == int'(u_dut.u_top.u_decim.o_evt.sat), $sformatf(
                      "cycle %0d saturations %0d, model %0d", cycle, u_dut.u_top.u_decim.o_evt.sat, sat
                      ));
  end
end

// saturation and clamp events as the register file receives them
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (ctl_sat_events[i]) ctl_sat_events[i] = 0;
  end else begin
    ctl_sat_events[0] += longint'(u_dut.u_top.u_regs.i_front_evt.dc_sat);
    ctl_sat_events[1] += longint'(u_dut.u_top.u_regs.i_front_evt.iq_sat);
    ctl_sat_events[2] += longint'(u_dut.u_top.u_regs.i_front_evt.agc_sat);
    ctl_sat_events[3] += longint'(u_dut.u_top.u_regs.i_front_evt.loop_sat);
    ctl_sat_events[4] += longint'(u_dut.u_top.u_regs.i_derot_evt.freq_sat);
    ctl_sat_events[5] += longint'(u_dut.u_top.u_regs.i_derot_evt.mult_sat);
    ctl_sat_events[6] += longint'(u_dut.u_top.u_regs.i_mfilt_evt.out_sat);
    ctl_sat_events[7] += longint'(u_dut.u_top.u_regs.i_mfilt_evt.gain_sat);
    ctl_sat_events[8] += longint'(u_dut.u_top.u_regs.i_mfilt_evt.loop_sat);
    ctl_sat_events[9] += longint'(u_dut.u_top.u_regs.i_ictl_evt.clamp);
    ctl_sat_events[10] += longint'(u_dut.u_top.u_regs.i_ted_evt.int_sat);
    ctl_sat_events[21] += longint'(u_dut.u_top.u_regs.i_carrier_evt.rot_sat);
    ctl_sat_events[23] += longint'(u_dut.u_top.u_regs.i_demap_evt.llr_sat);
    ctl_sat_events[31] += longint'(u_dut.u_top.u_regs.i_decim_evt.sat);
    ctl_sat_events[32] += longint'(u_dut.u_top.u_regs.i_fll_evt.freq_sat);
    ctl_sat_events[33] += longint'(u_dut.u_top.u_regs.i_fll_evt.est_sat);
    ctl_sat_events[37] += longint'(u_dut.u_top.u_regs.i_track_evt.int_sat);
    ctl_sat_events[40] += longint'(u_dut.u_top.u_regs.i_eq_evt.tap_sat);
    ctl_sat_events[41] += longint'(u_dut.u_top.u_regs.i_eq_evt.acc_sat);
    ctl_sat_events[42] += longint'(u_dut.u_top.u_regs.i_demap_evt.nvar_sat);
  end
end

// instants for the loop bandwidth, in converter samples: decimated sample m is input sample
// 2^k m - 8 (2^k - 1) and matched-filter output n is decimated sample n - 24
bit ctl_bw_on;
bit ctl_bw_pending;
real ctl_bw_drop_at;
real ctl_bw_at;
real ctl_bw_total;
real ctl_bw_total_before;
real ctl_bw_delta;

function automatic void ctl_bw_instant(real p);
  real n, span, scale;
  scale = real'(1 << ctl_stages);
  n = scale * (p - 24.0) - 8.0 * (scale - 1.0);
  span = 45.0 * scale;
  if (ctl_bw_pending && n >= ctl_bw_drop_at - span) begin
    rdm_ctrl_bw_step(ctl_bw_delta);
    ctl_bw_pending = 1'b0;
    ctl_bw_at = ctl_bw_drop_at;
  end
  rdm_ctrl_bw_instant(n + (n >= ctl_bw_at ? ctl_bw_total : ctl_bw_total_before),
                      (n - ctl_bw_at) ** 2 < span ** 2 ? 1 : 0);
endfunction

// converter sample of the decimator's first input after its last flush, and the matched-filter
// input samples before its first output, so that instants are taken against the true delay
longint ctl_input_index[$];
longint ctl_flush_sample;
longint ctl_flush_outputs;
longint ctl_decim_outputs;
int ctl_flush_stages;
int ctl_stages_before;
bit ctl_flush_open;
bit ctl_flush_known;

always @(posedge clk) begin
  if (!rst_n || !u_dut.u_top.u_decim.i_rst_n) begin
    ctl_input_index.delete();
    ctl_decim_outputs = 0;
    ctl_flush_outputs = 0;
    ctl_flush_open = 1'b1;
    ctl_flush_known = 1'b0;
    ctl_flush_stages = int'(u_dut.u_top.u_decim.i_cfg.stages);
    ctl_stages_before = ctl_flush_stages;
  end else begin
    bit flush;
    flush = u_dut.u_top.u_decim.i_flush || int'(u_dut.u_top.u_decim.i_cfg.stages) != ctl_stages_before;
    if (smp_if.valid) ctl_input_index.push_back(smp_if.index);
    if (u_dut.u_top.u_decim.o_valid) ctl_decim_outputs++;
    if (u_dut.u_top.u_decim.i_valid) begin
      longint index;
      index = ctl_input_index.size() != 0 ? ctl_input_index.pop_front() : -1;
      if (!flush && ctl_flush_open) begin
        ctl_flush_sample = index;
        ctl_flush_known = index >= 0;
        ctl_flush_open = 1'b0;
      end
    end

    // the decimator's numbering runs on over a gap while the converter's does not
    if (u_dut.u_top.u_regs.i_dropout.start) ctl_flush_known = 1'b0;

    // the output of a flush cycle is kept and the input of that cycle is discarded
    if (flush) begin
      ctl_flush_open = 1'b1;
      ctl_flush_known = 1'b0;
      ctl_flush_outputs = ctl_decim_outputs;
      ctl_flush_stages = int'(u_dut.u_top.u_decim.i_cfg.stages);
    end
    ctl_stages_before = int'(u_dut.u_top.u_decim.i_cfg.stages);
  end
end

// matched-filter output n is decimator output n - 24, and decimator output s after the flush
// is converter sample 2^k s - 8 (2^k - 1) after the first one taken
function automatic void ctl_true_instant(real t);
  real scale, s;
  if (!ctl_flush_known) begin
    b_place.compare(1'b0, $sformatf(
                    "cycle %0d instant with no decimator input since the flush, or after a dropout",
                    cycle));
    return;
  end
  scale = real'(1 << ctl_flush_stages);
  s = t - 24.0 - real'(ctl_flush_outputs * LANES);
  rdm_dpi_instant(real'(ctl_flush_sample) + scale * s - 8.0 * (scale - 1.0));
endfunction

// placements: steps between instants, exact lane boundaries, timing error
real ctl_prev_instant;
bit ctl_prev_valid;
typedef struct {
  int count;
  int parity;
} ctl_place_t;
ctl_place_t ctl_places[$];

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_prev_valid = 1'b0;
    ctl_places.delete();
  end else begin
    if (u_dut.u_top.u_regs.i_dropout.start || u_dut.u_top.u_regs.i_dropout.active)
      ctl_prev_valid = 1'b0;
    if (u_dut.u_top.u_ictl.o_place_valid && u_dut.u_top.u_ictl.o_count != 0) begin
      ctl_place_t p;
      p.count  = int'(u_dut.u_top.u_ictl.o_count);
      p.parity = int'(u_dut.u_top.u_ictl.o_parity);
      ctl_places.push_back(p);
      for (int j = 0; j < LANES; j++) begin
        if (j < p.count) begin
          real t, gap;
          t = real'(place_seq) * LANES + real'(u_dut.u_top.u_ictl.o_base[j])
              + real'(u_dut.u_top.u_ictl.o_mu[j]) / 65536.0;
          if (ctl_prev_valid) begin
            gap = t - ctl_prev_instant;
            b_place.compare(gap > 1.0 - 2.0 ** -15 && gap < 2.5 + 2.0 ** -15, $sformatf(
                            "cycle %0d instant %0d of vector %0d is %.6f samples after the one before",
                            cycle,
                            j,
                            place_seq,
                            gap
                            ));
          end
          ctl_prev_instant = t;
          ctl_prev_valid = 1'b1;
          if (u_dut.u_top.u_ictl.o_base[j] == 0 && u_dut.u_top.u_ictl.o_mu[j] == 0)
            ctl_boundary_instants++;
          if (int'(u_dut.u_top.u_ictl.o_base[j]) == LANES - 1) ctl_last_lane_instants++;
          if (((j & 1) ^ p.parity) == 0) begin
            ctl_onetime_strobes++;
            if (ctl_measure) ctl_true_instant(t);
            if (ctl_bw_on) ctl_bw_instant(t);
          end
        end
      end
    end
  end
end

// interpolants against placements, and compactor symbols against interpolants, in order
typedef struct {
  sym_t   pt;
  bit     mid;
  longint index;
} ctl_point_t;
ctl_point_t ctl_points[$];
bit ctl_resync;
bit ctl_skip_zero;

// On-time strobes and compactor symbols are both numbered from reset, and a dropout discards
// strobes between the two, so every resync records the distance between the numbers from the
// compactor symbol on. Synchronizer words are the compactor's words in order.
typedef struct {
  longint from;
  longint delta;
} ctl_offset_t;
ctl_offset_t ctl_offsets[$];
longint ctl_interp_ontime;
longint ctl_compact_syms;

function automatic longint ctl_symbol_to_ontime(longint symbol);
  longint delta;
  delta = 0;
  foreach (ctl_offsets[i]) if (ctl_offsets[i].from <= symbol) delta = ctl_offsets[i].delta;
  return symbol + delta;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_points.delete();
    ctl_resync = 1'b1;
    ctl_skip_zero = 1'b0;
    ctl_in_dropout = 1'b0;
    ctl_offsets.delete();
    ctl_interp_ontime = 0;
    ctl_compact_syms = 0;
  end else begin
    if (u_dut.u_top.u_regs.i_dropout.start) begin
      ctl_dropouts_seen++;
      ctl_in_dropout = 1'b1;
    end

    // interpolator output
    if (u_dut.u_top.u_interp.o_valid && u_dut.u_top.u_interp.o_count != 0) begin
      int count, parity;
      count  = int'(u_dut.u_top.u_interp.o_count);
      parity = int'(u_dut.u_top.u_interp.o_parity);
      if (ctl_places.size() == 0) begin
        b_strobe.compare(1'b0, $sformatf("cycle %0d %0d interpolants with no placement", cycle,
                                         count));
      end else begin
        ctl_place_t p;
        p = ctl_places.pop_front();
        b_strobe.compare(p.count == count && p.parity == parity, $sformatf(
                         "cycle %0d interpolants %0d parity %0d, placed %0d parity %0d",
                         cycle,
                         count,
                         parity,
                         p.count,
                         p.parity
                         ));
      end
      if (ctl_in_dropout && !u_dut.u_top.u_regs.i_dropout.active) begin
        // first real interpolants after a dropout, earlier words were the flush
        ctl_in_dropout = 1'b0;
        ctl_resync = 1'b1;
        ctl_skip_zero = 1'b1;
        ctl_points.delete();
      end
      for (int j = 0; j < LANES; j++) begin
        if (j < count) begin
          ctl_point_t q;
          q.pt  = u_dut.u_top.u_interp.o_pts[j];
          q.mid = 1'((j & 1) ^ parity);
          q.index = ctl_interp_ontime;
          if (!q.mid) ctl_interp_ontime++;
          ctl_points.push_back(q);
        end
      end
    end

    // compactor output
    if (u_dut.u_top.u_compact.o_valid) begin
      bit zero;
      zero = u_dut.u_top.u_compact.o_pts == '0;
      if (ctl_in_dropout) begin
        ctl_points.delete();
      end else if (ctl_skip_zero && zero) begin
      end else begin
        ctl_skip_zero = 1'b0;
        for (int s = 0; s < WORD_SYMS; s++) begin
          sym_t on, mid;
          bit ok;
          // a leading mid-symbol point has no on-time partner
          while (ctl_resync && ctl_points.size() != 0 && ctl_points[0].mid) void'(ctl_points.pop_front());
          if (ctl_resync && ctl_points.size() != 0) begin
            ctl_offset_t o;
            o.from  = ctl_compact_syms + s;
            o.delta = ctl_points[0].index - o.from;
            ctl_offsets.push_back(o);
            if (ctl_offsets.size() > 16) void'(ctl_offsets.pop_front());
          end
          ctl_resync = 1'b0;
          // a symbol is an on-time point and the mid-symbol point after it, in both builds
          ok = ctl_points.size() >= 2 && !ctl_points[0].mid && ctl_points[1].mid;
          if (ok) begin
            on  = ctl_points.pop_front().pt;
            mid = ctl_points.pop_front().pt;
            if (WORD_PTS_TB == 2 * WORD_SYMS)
              ok = on == u_dut.u_top.u_compact.o_pts[2*s] && mid == u_dut.u_top.u_compact.o_pts[2*s+1];
            else ok = on == u_dut.u_top.u_compact.o_pts[s];
          end
          ctl_symbols_out++;
          b_symbol.compare(ok, $sformatf("cycle %0d symbol %0d of a word differs from the strobes",
                                         cycle, s));
        end
      end
      ctl_compact_syms += WORD_SYMS;
    end
  end
end

// telemetry soft stream, each beat against the data symbols that reach the demapper
typedef struct {
  logic [255:0] data;
  int count;
  bit last;
} ctl_soft_beat_t;
ctl_soft_beat_t ctl_soft_in[$];
ctl_soft_beat_t ctl_soft_out[$];
longint ctl_soft_beats;
longint ctl_soft_frames;
longint ctl_soft_aborts;
longint ctl_soft_partial;
int ctl_soft_open;
bit ctl_soft_on;

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_soft_in.delete();
    ctl_soft_open = 0;
  end else if (ctl_soft_on) begin
    if (u_dut.u_top.u_demap.i_valid) begin
      ctl_soft_beat_t b;
      b.data  = '0;
      b.count = 0;
      b.last  = 1'b0;
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (u_dut.u_top.u_demap.i_tags[s].field == FLD_DATA) begin
          b.data[32*b.count+:16] = u_dut.u_top.u_demap.i_syms[s].re;
          b.data[32*b.count+16+:16] = u_dut.u_top.u_demap.i_syms[s].im;
          b.count++;
          if (u_dut.u_top.u_demap.i_tags[s].eof) b.last = 1'b1;
        end
      end
      if (b.count != 0) ctl_soft_in.push_back(b);
      if (ctl_soft_in.size() > 2048) void'(ctl_soft_in.pop_front());
    end
    if (u_dut.u_top.o_soft_tvalid && u_dut.u_top.i_soft_tready) begin
      bit aborted, fill;
      int found;
      ctl_soft_beats++;
      aborted = u_dut.u_top.o_soft_tuser[4];
      fill = u_dut.u_top.o_soft_tdata == '0;
      // whole frames may be missing, so the first beat of a frame may skip words
      found = -1;
      for (int i = 0; i < ctl_soft_in.size() && found < 0; i++) begin
        if (ctl_soft_in[i].data == u_dut.u_top.o_soft_tdata
            && ctl_soft_in[i].count == int'(u_dut.u_top.o_soft_tuser[3:0])
            && ctl_soft_in[i].last == u_dut.u_top.o_soft_tlast)
          found = i;
        if (ctl_soft_open != 0) break;
      end
      if (found >= 0) begin
        repeat (found + 1) void'(ctl_soft_in.pop_front());
        b_soft.compare(1'b1, "");
      end else if (fill && ctl_soft_open != 0) begin
        // zero beats complete a frame cut by a dropout
        ctl_soft_partial++;
        b_soft.compare(1'b1, "");
      end else begin
        b_soft.compare(1'b0, $sformatf("cycle %0d soft beat %0d of a frame matches no data word",
                                       cycle, ctl_soft_open));
      end
      ctl_soft_open++;
      if (u_dut.u_top.o_soft_tlast) begin
        ctl_soft_frames++;
        if (aborted) ctl_soft_aborts++;
        ctl_soft_open = 0;
      end
    end
  end
end

// steps of the placed instants against the two steps of a committed rate switch, with the
// loop correction that each placement used, and frame starts in on-time strobe numbers
localparam int CTL_RING = 65536;
logic signed [CORR_W-1:0] ctl_corr_hist[4];
longint ctl_instants;
longint ctl_ontime;
longint ctl_ontime_global[CTL_RING];
longint ctl_sync_words;
longint ctl_frame_starts[$];
real ctl_h_old;
real ctl_h_new;
bit ctl_switch_armed;
longint ctl_switch_at;
int ctl_switch_lane;
int ctl_switch_count;
longint ctl_switch_flicker;
bit ctl_switch_seen;
real ctl_last_pos;
real ctl_last_old;
real ctl_last_new;
bit ctl_last_ok;
bit ctl_last_armed;

function automatic real ctl_clamp_step(real s);
  if (s < 1.0) return 1.0;
  if (s > 2.5) return 2.5;
  return s;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_instants = 0;
    ctl_ontime = 0;
    ctl_sync_words = 0;
    ctl_frame_starts.delete();
    ctl_last_ok = 1'b0;
    foreach (ctl_corr_hist[i]) ctl_corr_hist[i] = '0;
  end else begin
    // a placement in this cycle used the correction of three cycles ago
    if (u_dut.u_top.u_ictl.o_place_valid && u_dut.u_top.u_ictl.o_count != 0) begin
      real c, s_old, s_new;
      int count, parity;
      c = real'(ctl_corr_hist[2]) / 4294967296.0;
      s_old = ctl_clamp_step(ctl_h_old + c);
      s_new = ctl_clamp_step(ctl_h_new + c);
      count = int'(u_dut.u_top.u_ictl.o_count);
      parity = int'(u_dut.u_top.u_ictl.o_parity);
      for (int j = 0; j < LANES; j++) begin
        if (j < count) begin
          real pos;
          pos = real'(place_seq) * LANES + real'(u_dut.u_top.u_ictl.o_base[j])
              + real'(u_dut.u_top.u_ictl.o_mu[j]) / 65536.0;
          // Judge a gap only when the instant that leads it was placed while armed. An earlier
          // placement formed its candidate steps before the arming (at a high decimation even
          // in the previous segment), and its own step can still be older than the last commit.
          if (ctl_switch_armed && ctl_last_ok && ctl_last_armed) begin
            real gap;
            bit is_new;
            gap = pos - ctl_last_pos;
            is_new = (gap - ctl_last_new) ** 2 < (gap - ctl_last_old) ** 2;
            if (is_new && !ctl_switch_seen) begin
              ctl_switch_seen = 1'b1;
              ctl_switch_at = ctl_instants - 1;
              ctl_switch_lane = j;
              ctl_switch_count++;
            end else if (!is_new && ctl_switch_seen) begin
              ctl_switch_flicker++;
            end
          end
          ctl_last_pos = pos;
          // the step that leads to the next instant is this placement's
          ctl_last_old = s_old;
          ctl_last_new = s_new;
          ctl_last_ok = 1'b1;
          ctl_last_armed = ctl_switch_armed;
          if (((j & 1) ^ parity) == 0) begin
            ctl_ontime_global[ctl_ontime%CTL_RING] = ctl_instants;
            ctl_ontime++;
          end
          ctl_instants++;
        end
      end
    end
    if (u_dut.u_top.u_regs.i_dropout.active) ctl_last_ok = 1'b0;
    ctl_corr_hist[3] = ctl_corr_hist[2];
    ctl_corr_hist[2] = ctl_corr_hist[1];
    ctl_corr_hist[1] = ctl_corr_hist[0];
    ctl_corr_hist[0] = u_dut.u_top.u_ictl.i_corr;

    // frame starts at the synchronizer output, in symbols since reset
    if (u_dut.u_top.u_sync.o_valid) begin
      for (int s = 0; s < WORD_SYMS; s++)
        if (u_dut.u_top.u_sync.o_tags[s].sof)
          ctl_frame_starts.push_back(ctl_symbol_to_ontime(8 * ctl_sync_words + s));
      if (ctl_frame_starts.size() > 64) void'(ctl_frame_starts.pop_front());
      ctl_sync_words++;
    end
  end
end

// data symbols at the demapper and frames at the ports since reset, for the counters
longint ctl_data_syms;
longint ctl_port_frames_rst;
longint ctl_port_aborts_rst;
longint ctl_soft_frames_rst;
longint ctl_dropouts_rst;

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_data_syms = 0;
    ctl_port_frames_rst = 0;
    ctl_port_aborts_rst = 0;
    ctl_soft_frames_rst = 0;
    ctl_dropouts_rst = 0;
  end else begin
    if (u_dut.u_top.u_demap.i_valid)
      for (int s = 0; s < WORD_SYMS; s++)
        if (u_dut.u_top.u_demap.i_tags[s].field == FLD_DATA) ctl_data_syms++;
    if (llr_if.tvalid && llr_if.tready && llr_if.tlast) begin
      ctl_port_frames_rst++;
      if (llr_if.tuser[4]) ctl_port_aborts_rst++;
    end
    if (u_dut.u_top.o_soft_tvalid && u_dut.u_top.i_soft_tready && u_dut.u_top.o_soft_tlast)
      ctl_soft_frames_rst++;
    if (u_dut.u_top.u_regs.i_dropout.start) ctl_dropouts_rst++;
  end
end

// event trace for replaying a failing segment
bit ctl_trace;
initial ctl_trace = $test$plusargs("trace");

always @(posedge clk) begin
  if (ctl_trace && rst_n) begin
    string events;
    events = "";
    if (u_dut.u_top.u_regs.i_dropout.start) events = {events, " dropout"};
    if (u_dut.u_top.u_regs.i_ted_evt.lock_gain != 0) events = {events, " timing-lock"};
    if (u_dut.u_top.u_regs.i_ted_evt.lock_loss != 0) events = {events, " timing-loss"};
    if (u_dut.u_top.u_regs.i_sync_evt.lock_gain != 0) events = {events, " frame-lock"};
    if (u_dut.u_top.u_regs.i_sync_evt.lock_loss != 0) events = {events, " frame-loss"};
    if (u_dut.u_top.u_regs.i_sync_evt.frame_ok != 0) events = {events, " frame-ok"};
    if (u_dut.u_top.u_regs.i_sync_evt.uw_miss != 0) events = {events, " uw-miss"};
    if (u_dut.u_top.u_regs.i_sync_evt.slip != 0) events = {events, " timing-slip"};
    if (u_dut.u_top.u_regs.i_sync_evt.slip_drop != 0) events = {events, " slip-drop"};
    if (u_dut.u_top.u_regs.i_sync_evt.hdr_fail != 0) events = {events, " header-fail"};
    if (u_dut.u_top.u_regs.i_sync_evt.hdr_mismatch != 0) events = {events, " header-mismatch"};
    if (u_dut.u_top.u_regs.i_sync_evt.cut != 0) events = {events, " cut"};
    if (u_dut.u_top.u_regs.i_fll_evt.stage_change != 0) events = {events, " fll-stage"};
    if (u_dut.u_top.u_regs.i_carrier_evt.ref_miss != 0) events = {events, " ref-miss"};
    if (u_dut.u_top.u_regs.i_track_evt.slip != 0) events = {events, " cycle-slip"};
    if (u_dut.u_top.u_regs.i_track_evt.slip_abort != 0) events = {events, " slip-abort"};
    if (u_dut.u_top.u_regs.i_eq_evt.restart != 0) events = {events, " eq-restart"};
    if (u_dut.u_top.u_regs.i_eq_evt.uw_restart != 0) events = {events, " eq-uw-restart"};
    if (u_dut.u_top.u_regs.i_obuf_evt.frame_out != 0) events = {events, " obuf-out"};
    if (u_dut.u_top.u_regs.i_obuf_evt.frame_drop != 0) events = {events, " obuf-drop"};
    if (u_dut.u_top.u_regs.i_obuf_evt.frame_abort != 0) events = {events, " obuf-abort"};
    if (events != "") $display("trace cycle %0d:%s", cycle, events);
  end
end
