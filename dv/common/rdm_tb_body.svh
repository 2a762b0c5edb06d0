// included by the top of each build, which declares LANES, BUILD_VALUE, the clock,
// the reset, the interfaces and the instance u_dut

import rdm_pkg::*;
import rdm_tb_regs_pkg::*;
import rdm_tb_pkg::*;

rdm_apb_driver apb;
rdm_smp_driver smp;
rdm_axis_sink llr_sink;

string test_name;
string run_name;
longint unsigned cycle;
longint unsigned max_cycles;
bit probes_on;
bit timing_on;
bit obuf_check_on;
int unsigned seed;

// clock and watchdog
initial begin
  clk = 1'b0;
  forever #1 clk = ~clk;
end

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > max_cycles) begin
    $display("watchdog: no completion within %0d cycles", max_cycles);
    $fatal(1, "TEST FAILED (watchdog)");
  end
end

// port rules during reset
property p_reset_quiet;
  @(posedge clk) !rst_n |-> !u_dut.o_pready && !u_dut.o_llr_tvalid;
endproperty
a_reset_quiet :
assert property (p_reset_quiet)
else fail("PREADY or tvalid high during reset");

// PREADY stays low in the first cycle after reset rises
property p_first_cycle_not_ready;
  @(posedge clk) $rose(
      rst_n
  ) |-> !u_dut.o_pready;
endproperty
a_first_cycle_not_ready :
assert property (p_first_cycle_not_ready)
else fail("PREADY high in the first cycle after reset");

// a pending axi4-stream beat holds
property p_axis_hold;
  @(posedge clk) disable iff (!rst_n) llr_if.tvalid && !llr_if.tready |=> llr_if.tvalid && $stable(
      llr_if.tdata
  ) && $stable(
      llr_if.tuser
  ) && $stable(
      llr_if.tlast
  );
endproperty
a_axis_hold :
assert property (p_axis_hold)
else fail("LLR stream changed a pending beat");

property p_axis_known;
  @(posedge clk) disable iff (!rst_n) !$isunknown(
      llr_if.tvalid
  );
endproperty
a_axis_known :
assert property (p_axis_known)
else fail("LLR tvalid unknown after reset");

// channel sample index of the first vector taken after reset
longint first_sample;
bit first_pending;
always @(posedge clk) begin
  if (!rst_n) first_pending <= 1'b1;
  else if (first_pending && smp_if.valid) begin
    first_sample  <= smp_if.index;
    first_pending <= 1'b0;
  end
end

// vectors placed since the controller's reset
longint place_seq;
always @(posedge clk) begin
  if (!u_dut.u_top.u_ictl.i_rst_n) place_seq <= 0;
  else if (u_dut.u_top.u_ictl.o_place_valid) place_seq <= place_seq + 1;
end

// mean on-time energy at the detector input during the timing measurement
real es_sum;
longint es_count;
always @(posedge clk) begin
  if (timing_on && u_dut.u_top.u_ted.i_valid) begin
    for (int j = 0; j < LANES; j++) begin
      if (j < int'(u_dut.u_top.u_ted.i_count) && ((j & 1) ^ int'(u_dut.u_top.u_ted.i_parity)) == 0) begin
        es_sum += real'(u_dut.u_top.u_ted.i_pts[j].re) ** 2 + real'(u_dut.u_top.u_ted.i_pts[j].im) ** 2;
        es_count++;
      end
    end
  end
end

// interpolation instants against the channel's true delay
longint unsigned place_index;
always @(posedge clk) begin
  if (!rst_n) begin
    place_index <= 0;
  end else if (probes_on && u_dut.u_top.u_ictl.o_place_valid) begin
    if (timing_on) begin
      for (int j = 0; j < LANES; j++) begin
        if (j < int'(u_dut.u_top.u_ictl.o_count)) begin
          if (((j & 1) ^ int'(u_dut.u_top.u_ictl.o_parity)) == 0)
            rdm_dpi_instant(
                real'(first_sample) + real'(place_seq) * LANES
                              + real'(u_dut.u_top.u_ictl.o_base[j])
                              + real'(u_dut.u_top.u_ictl.o_mu[j]) / 65536.0 - 24.0);
        end
      end
    end
    place_index <= place_index + 1;
  end
end

// unit boundaries against the fixed-point models, each fed with the unit's own inputs
localparam int WORD_PTS_TB = (LANES == GW_LANES) ? GW_WORD_PTS : TM_WORD_PTS;
rdm_boundary b_front = new("front");
rdm_boundary b_derot = new("derot");
rdm_boundary b_mfilt = new("mfilt");
rdm_boundary b_ictl = new("ictl");
rdm_boundary b_wsum = new("wsum");
rdm_boundary b_interp = new("interp");
rdm_boundary b_ted = new("ted");
rdm_boundary b_compact = new("compact");
rdm_boundary b_demap = new("demap");
bit units_on;
longint sync_accepted;
longint sync_dropped;
int sync_search = 'h9000;
int sync_check = 'h8000;
int sync_short;

function automatic bit [383:0] pack_vec(cplx_t [LANES-1:0] v);
  return 384'(v);
endfunction

// tags of a word as the models take them, symbol s at [13 s +: 13]
function automatic bit [127:0] pack_tags(sym_tag_t [WORD_SYMS-1:0] t);
  return 128'(t);
endfunction

function automatic bit [511:0] pack_pts(sym_t [LANES-1:0] p, int count);
  bit [511:0] r;
  r = '0;
  for (int j = 0; j < LANES; j++) if (j < count) r[32*j+:32] = p[j];
  return r;
endfunction

always @(posedge clk) begin
  if (units_on) begin
    bit [383:0] vec;
    bit [511:0] pts;
    bit [63:0] base, wsum;
    bit [255:0] mu;
    int ev, count, parity, freq, vec_seq, strobe_cnt, clamp, switch_done;
    longint corr;

    // front end
    ev = rdm_dpi_front(
      LANES,
      int'(rst_n),
      128'(u_dut.u_top.u_front.i_cfg),
      int'(u_dut.u_top.u_front.i_restart),
      int'(u_dut.u_top.u_front.i_valid),
      pack_vec(
        u_dut.u_top.u_front.i_vec
      ),
      vec
    );
    if (rst_n && (ev != 0 || u_dut.u_top.u_front.o_valid))
      b_front.compare(ev == int'(u_dut.u_top.u_front.o_valid) && (ev == 0 || vec == pack_vec(
                      u_dut.u_top.u_front.o_vec)), $sformatf(
                      "cycle %0d valid %0d/%0d vec %h model %h",
                      cycle,
                      u_dut.u_top.u_front.o_valid,
                      ev,
                      pack_vec(
                          u_dut.u_top.u_front.o_vec
                      ),
                      vec
                      ));

    // derotator
    ev = rdm_dpi_derot(
      LANES,
      int'(rst_n),
      128'(u_dut.u_top.u_derot.i_cfg),
      int'(u_dut.u_top.u_derot.i_fll_freq),
      int'(u_dut.u_top.u_derot.i_rescale),
      int'(u_dut.u_top.u_derot.i_rescale_shift),
      int'(u_dut.u_top.u_derot.i_valid),
      pack_vec(
        u_dut.u_top.u_derot.i_vec
      ),
      vec,
      freq
    );
    if (rst_n && (ev != 0 || u_dut.u_top.u_derot.o_valid))
      b_derot.compare(ev == int'(u_dut.u_top.u_derot.o_valid) && (ev == 0 || (vec == pack_vec(
                      u_dut.u_top.u_derot.o_vec) && freq == int'(u_dut.u_top.u_derot.o_freq))),
                      $sformatf(
                      "cycle %0d valid %0d/%0d vec %h model %h",
                      cycle,
                      u_dut.u_top.u_derot.o_valid,
                      ev,
                      pack_vec(
                          u_dut.u_top.u_derot.o_vec
                      ),
                      vec
                      ));

    // matched filter
    ev = rdm_dpi_mfilt(
      LANES,
      int'(rst_n),
      448'(u_dut.u_top.u_mfilt.i_cfg),
      int'(u_dut.u_top.u_mfilt.i_valid),
      pack_vec(
        u_dut.u_top.u_mfilt.i_vec
      ),
      int'(u_dut.u_top.u_mfilt.i_freq),
      vec,
      freq
    );
    if (rst_n && (ev != 0 || u_dut.u_top.u_mfilt.o_valid))
      b_mfilt.compare(ev == int'(u_dut.u_top.u_mfilt.o_valid) && (ev == 0 || (vec == pack_vec(
                      u_dut.u_top.u_mfilt.o_vec) && freq == int'(u_dut.u_top.u_mfilt.o_freq))),
                      $sformatf(
                      "cycle %0d valid %0d/%0d gain %0d/%0d vec %h model %h",
                      cycle,
                      u_dut.u_top.u_mfilt.o_valid,
                      ev,
                      u_dut.u_top.u_mfilt.o_stat.gain,
                      rdm_dpi_mfilt_gain(),
                      pack_vec(
                          u_dut.u_top.u_mfilt.o_vec
                      ),
                      vec
                      ));

    // interpolation controller and its window sum
    ev = rdm_dpi_ictl(
      LANES,
      LOOP_DELAY - 2,
      int'(rst_n),
      64'(u_dut.u_top.u_ictl.i_cfg.step),
      int'(u_dut.u_top.u_ictl.i_valid),
      64'(signed'(u_dut.u_top.u_ictl.i_corr)),
      int'(u_dut.u_top.u_ictl.i_dropout.active),
      int'(u_dut.u_top.u_ictl.i_switch),
      64'(u_dut.u_top.u_ictl.i_switch_step),
      int'(u_dut.u_top.u_ictl.i_switch_strobe),
      count,
      parity,
      base,
      mu,
      vec_seq,
      strobe_cnt,
      clamp,
      wsum,
      switch_done
    );
    if (rst_n) begin
      bit ok;
      ok = ev == int'(u_dut.u_top.u_ictl.o_place_valid);
      if (ok && ev != 0) begin
        ok = count == int'(u_dut.u_top.u_ictl.o_count)
            && parity == int'(u_dut.u_top.u_ictl.o_parity)
            && base == 64'(u_dut.u_top.u_ictl.o_base) && mu == 256'(u_dut.u_top.u_ictl.o_mu)
            && strobe_cnt == int'(u_dut.u_top.u_ictl.o_strobe_cnt)
            && clamp == int'(u_dut.u_top.u_ictl.o_evt.clamp)
            && switch_done == int'(u_dut.u_top.u_ictl.o_switch_done);
      end
      if (ev != 0 || u_dut.u_top.u_ictl.o_place_valid)
        b_ictl.compare(ok, $sformatf(
                       "cycle %0d seq %0d/%0d count %0d/%0d parity %0d/%0d base %h/%h mu %h/%h",
                       cycle,
                       place_seq,
                       vec_seq,
                       u_dut.u_top.u_ictl.o_count,
                       count,
                       u_dut.u_top.u_ictl.o_parity,
                       parity,
                       64'(u_dut.u_top.u_ictl.o_base),
                       base,
                       256'(u_dut.u_top.u_ictl.o_mu),
                       mu
                       ));
      b_wsum.compare(wsum == 64'(signed'(u_dut.u_top.u_ictl.o_wsum)), $sformatf(
                     "cycle %0d wsum %0d model %0d", cycle, u_dut.u_top.u_ictl.o_wsum, signed'(wsum)
                     ));
    end

    // interpolator
    ev = rdm_dpi_interp(
      LANES,
      int'(rst_n),
      int'(u_dut.u_top.u_interp.i_valid),
      pack_vec(
        u_dut.u_top.u_interp.i_vec
      ),
      int'(u_dut.u_top.u_interp.i_freq),
      int'(u_dut.u_top.u_interp.i_place_valid),
      int'(u_dut.u_top.u_interp.i_count),
      int'(u_dut.u_top.u_interp.i_parity),
      64'(u_dut.u_top.u_interp.i_base),
      256'(u_dut.u_top.u_interp.i_mu),
      count,
      parity,
      pts,
      freq
    );
    if (rst_n && (ev != 0 || u_dut.u_top.u_interp.o_valid))
      b_interp.compare(
          ev == int'(u_dut.u_top.u_interp.o_valid)
                         && (ev == 0 || (count == int'(u_dut.u_top.u_interp.o_count)
                                         && parity == int'(u_dut.u_top.u_interp.o_parity)
                                         && freq == int'(u_dut.u_top.u_interp.o_freq)
                                         && pts == pack_pts(
          u_dut.u_top.u_interp.o_pts, count))), $sformatf(
          "cycle %0d count %0d/%0d pts %h model %h",
          cycle,
          u_dut.u_top.u_interp.o_count,
          count,
          pack_pts(
              u_dut.u_top.u_interp.o_pts, count
          ),
          pts
          ));

    // timing detector and loop filter
    corr = rdm_dpi_ted(
      LANES,
      int'(rst_n),
      192'({
        u_dut.u_top.u_ted.i_cfg.kp_mant,
        u_dut.u_top.u_ted.i_cfg.kp_exp,
        u_dut.u_top.u_ted.i_cfg.ki_mant,
        u_dut.u_top.u_ted.i_cfg.ki_exp,
        15'h0,
        u_dut.u_top.u_ted.i_cfg.average,
        u_dut.u_top.u_ted.i_cfg.comp_sd,
        u_dut.u_top.u_ted.i_cfg.hold,
        u_dut.u_top.u_ted.i_cfg.clear,
        36'h0
      }),
      int'(u_dut.u_top.u_ted.i_hold),
      int'(u_dut.u_top.u_ted.i_dropout.start),
      int'(u_dut.u_top.u_ted.i_dropout.active),
      int'(u_dut.u_top.u_ted.i_valid),
      int'(u_dut.u_top.u_ted.i_count),
      int'(u_dut.u_top.u_ted.i_parity),
      pack_pts(
        u_dut.u_top.u_ted.i_pts, int'(u_dut.u_top.u_ted.i_count)
      ),
      64'(signed'(u_dut.u_top.u_ted.i_wsum))
    );
    if (rst_n)
      b_ted.compare(corr == longint'(signed'(u_dut.u_top.u_ted.o_corr)), $sformatf(
                    "cycle %0d corr %0d model %0d", cycle, u_dut.u_top.u_ted.o_corr, corr));

    // compactor
    ev = rdm_dpi_compact(
      WORD_PTS_TB,
      int'(rst_n),
      int'(u_dut.u_top.u_compact.i_dropout.start),
      int'(u_dut.u_top.u_compact.i_valid),
      int'(u_dut.u_top.u_compact.i_count),
      int'(u_dut.u_top.u_compact.i_parity),
      pack_pts(
        u_dut.u_top.u_compact.i_pts, int'(u_dut.u_top.u_compact.i_count)
      ),
      int'(u_dut.u_top.u_compact.i_freq),
      pts,
      freq
    );
    if (rst_n && (ev != 0 || u_dut.u_top.u_compact.o_valid))
      b_compact.compare(
          ev == int'(u_dut.u_top.u_compact.o_valid)
                          && (ev == 0 || (pts == 512'(u_dut.u_top.u_compact.o_pts)
                                          && freq == int'(u_dut.u_top.u_compact.o_freq))),
          $sformatf(
          "cycle %0d valid %0d/%0d pts %h model %h",
          cycle,
          u_dut.u_top.u_compact.o_valid,
          ev,
          512'(u_dut.u_top.u_compact.o_pts),
          pts
          ));
  end
end

function automatic void report_boundaries();
  rdm_boundary all[$];
  if (!units_on) $display("unit boundary models switched off in this run");
`ifndef RDM_TB_EQ_PROBE
  $display("equalizer boundary not probed in this build");
`endif
`ifndef RDM_TB_TRACK_PROBE
  $display("tracking section boundary not probed in this build");
`endif
  all = '{
      b_front,
      b_derot,
      b_mfilt,
      b_ictl,
      b_wsum,
      b_interp,
      b_ted,
      b_compact,
      b_sync_delay,
      b_sync_tags,
      b_carrier_tags,
      b_mark,
      b_ff,
      b_eq,
      b_track,
      b_demap,
      m_obuf.check,
      m_soft.check
  };
  carrier_tags_drain();
  if (carrier_out_words.size() != 0)
    b_carrier_tags.compare(1'b0, $sformatf("%0d words at the demapper input never checked",
                                           carrier_out_words.size()));
  foreach (all[i]) begin
    all[i].report();
    if (all[i].mismatches != 0) fail($sformatf("%s boundary differs from its model", all[i].name));
  end
  u_sync_check.report();
  if (u_sync_check.mismatches != 0) fail("synchronizer boundary differs from its model");
  $display("frames cut short by the next frame start at the synchronizer: %0d", sync_short);
  $display("frames closed as aborted by the carrier tracking section: %0d", carrier_aborts);
endfunction

// demapper boundary against its model
typedef struct {
  longint unsigned due;
  logic [BEAT_LLRS*LLR_W-1:0] llr;
  logic [255:0] soft_syms;
  beat_info_t info;
} dm_beat_t;
dm_beat_t dm_queue[$];
// soft symbols of the model's beats, in the order the output buffers take them
logic [255:0] soft_payload[$];
rdm_obuf_model m_soft = new("soft", LANES == GW_LANES ? GW_OBUF_ROWS : TM_OBUF_ROWS);
longint dm_checked;
localparam int DEMAP_LAT_TB = 17;

// events and status of the models since reset, for the counters and status registers
typedef struct {
  longint llr_sat, mer_done, nvar_sat;
  longint mer_sig, mer_err;
  longint track_slip, track_slip_abort, track_int_sat;
  longint eq_restart, eq_uw_restart, eq_tap_sat, eq_acc_sat;
} model_events_t;
model_events_t model_events;
// CNT_TRACK_SLIP counts the clocks in which the tracking section or the feedforward section
// found a slip (carrier chapter), so the two models' slip clocks are merged here
bit track_slip_clocks[longint];
longint ff_slips_seen;

always @(posedge clk) begin
  if (!rst_n) begin
    dm_queue.delete();
    soft_payload.delete();
    m_soft.reset();
    rdm_dpi_dm_reset();
    model_events = '{default: 0};
    track_slip_clocks.delete();
  end else if (probes_on) begin
    if (u_dut.u_top.u_demap.i_valid) begin
      dm_beat_t b;
      int valid;
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_tag_t tag;
        tag = u_dut.u_top.u_demap.i_tags[s];
        rdm_dpi_dm_sym(s, int'(u_dut.u_top.u_demap.i_syms[s].re),
                       int'(u_dut.u_top.u_demap.i_syms[s].im), int'(tag.field), int'(tag.eof),
                       int'(tag.aborted), int'(tag.frame_id),
                       int'(u_dut.u_top.u_demap.i_frame_cfg[tag.bank].modulation));
      end
      valid = rdm_dpi_dm_word(
          int'(u_dut.u_top.u_demap.i_beats),
          int'(u_dut.u_top.u_demap.i_cfg.mer_win),
          int'(u_dut.u_top.u_demap.i_cfg.nvar_override),
          int'(u_dut.u_top.u_demap.i_cfg.nvar),
          int'(u_dut.u_top.u_demap.i_cfg.ring1),
          int'(u_dut.u_top.u_demap.i_cfg.ring2),
          int'(LANES == GW_LANES ? GW_HAS_APSK : TM_HAS_APSK)
      );
      model_events.llr_sat += rdm_dpi_dm_get("llr_sat");
      model_events.nvar_sat += rdm_dpi_dm_get("nvar_sat");
      if (rdm_dpi_dm_get("mer_done") != 0) begin
        model_events.mer_done++;
        model_events.mer_sig = longint'(unsigned'(rdm_dpi_dm_get("mer_sig")));
        model_events.mer_err = longint'(unsigned'(rdm_dpi_dm_get("mer_err")));
      end
      if (valid != 0) begin
        b.due = cycle + DEMAP_LAT_TB;
        b.llr = '0;
        for (int j = 0; j < rdm_dpi_dm_get("count"); j++)
        for (int k = 0; k < LLR_PER_SYM; k++) b.llr[30*j+6*k+:6] = 6'(rdm_dpi_dm_llr(j, k));
        b.soft_syms = '0;
        for (int j = 0; j < rdm_dpi_dm_get("count"); j++)
          b.soft_syms[32*j+:32] = {16'(rdm_dpi_dm_soft(j, 1)), 16'(rdm_dpi_dm_soft(j, 0))};
        b.info.count = SYM_CNT_W'(rdm_dpi_dm_get("count"));
        b.info.first = 1'(rdm_dpi_dm_get("first"));
        b.info.last = 1'(rdm_dpi_dm_get("last"));
        b.info.aborted = 1'(rdm_dpi_dm_get("aborted"));
        b.info.frame_id = FRAME_ID_W'(rdm_dpi_dm_get("frame_id"));
        b.info.beats = BEATS_W'(rdm_dpi_dm_get("beats"));
        dm_queue.push_back(b);
      end
    end
    if (u_dut.u_top.u_demap.o_valid) begin
      if (dm_queue.size() == 0) begin
        b_demap.compare(1'b0, $sformatf("cycle %0d beat out with none expected", cycle));
      end else begin
        dm_beat_t b;
        b = dm_queue.pop_front();
        if (LANES == TM_LANES) soft_payload.push_back(b.soft_syms);
        dm_checked++;
        b_demap.compare(
            b.due == cycle && u_dut.u_top.u_demap.o_llr === b.llr
                          && u_dut.u_top.u_demap.o_soft === b.soft_syms
                          && u_dut.u_top.u_demap.o_info === b.info,
            $sformatf(
            "cycle %0d (due %0d) llr %h model %h info %h model %h",
            cycle,
            b.due,
            u_dut.u_top.u_demap.o_llr,
            b.llr,
            u_dut.u_top.u_demap.o_info,
            b.info
            ));
      end
    end
    soft_clock();
  end
end

// frame synchronizer, word delay and tag structure against the frame format
typedef struct {
  logic [WORD_PTS_TB*2*SYM_W-1:0] pts;
  logic [FREQ_W-1:0] freq;
  logic loud;
} word_t;
word_t sync_words[$];
int sync_q;
int sync_cut_end;
int sync_len;
int sync_data_seen;
int sync_open;
field_e sync_data_field;
logic [FRAME_ID_W-1:0] sync_id;
rdm_boundary b_sync_delay = new("sync-dly");
rdm_boundary b_sync_tags = new("sync-tag");

function automatic field_e frame_field(frame_cfg_t f, int q, output bit last_data);
  int n, spacing, pilots, data_q;
  n = int'(f.data_len);
  spacing = 32 * (int'(f.pilot_code) + 1);
  pilots = f.pilot_en ? 32 * ((n - 1) / spacing) : 0;
  last_data = 1'b0;
  if (q < int'(f.uw_len)) return FLD_UW;
  if (q < int'(f.uw_len) + HDR_SYMS) return FLD_HDR;
  data_q = q - int'(f.uw_len) - HDR_SYMS;
  last_data = data_q == n + pilots - 1;
  if (f.pilot_en && (data_q % (spacing + 32)) >= spacing) return FLD_PILOT;
  return FLD_DATA;
endfunction

function automatic int expected_beats(frame_cfg_t f, int lane);
  int n, spacing, blocks, total;
  n = int'(f.data_len);
  spacing = 32 * (int'(f.pilot_code) + 1);
  blocks = f.pilot_en ? (n - 1) / spacing : 0;
  total = n + 32 * blocks;
  return (lane + total - 1) / 8 + 1 - blocks * (lane == 0 ? 4 : 3);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    sync_words.delete();
    sync_open = 0;
  end else if (units_on) begin
    if (u_dut.u_top.u_compact.o_valid) begin
      word_t w;
      w.pts  = u_dut.u_top.u_compact.o_pts;
      w.freq = u_dut.u_top.u_compact.o_freq;
      w.loud = u_dut.u_top.u_sync.i_loud;
      sync_words.push_back(w);
    end
    if (u_dut.u_top.u_sync.o_valid) begin
      word_t w;
      bit first_data_word;
      int first_lane;
      if (sync_words.size() == 0) begin
        b_sync_delay.compare(1'b0, $sformatf("cycle %0d word out with none in", cycle));
      end else begin
        w = sync_words.pop_front();
        b_sync_delay.compare(
            w.pts == u_dut.u_top.u_sync.o_pts && w.freq == u_dut.u_top.u_sync.o_freq
            && w.loud == u_dut.u_top.u_sync.o_loud_mark, $sformatf(
            "cycle %0d word differs from its input", cycle));
      end
      first_data_word = 1'b0;
      first_lane = 0;
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_tag_t tag;
        frame_cfg_t f;
        field_e want;
        bit last_data;
        tag = u_dut.u_top.u_sync.o_tags[s];
        if (tag.sof) begin
          sync_open = 1;
          sync_q = 0;
          sync_id = tag.frame_id;
          sync_data_seen = 0;
          sync_cut_end = -1;
        end
        if (!sync_open) begin
          b_sync_tags.compare(tag.field == FLD_NONE && !tag.eof, $sformatf(
                              "cycle %0d lane %0d field %0d outside a frame", cycle, s, tag.field));
          continue;
        end
        f = u_dut.u_top.u_sync.i_frame_cfg[tag.bank];
        want = frame_field(f, sync_q, last_data);
        if (want == FLD_DATA && sync_data_seen == 0) begin
          sync_data_field = tag.field;
          if (tag.field == FLD_DATA) sync_accepted++;
          else sync_dropped++;
          first_data_word = 1'b1;
          first_lane = s;
        end
        // a pilot block that does not end before the frame's last symbol is tagged as data,
        // so the frame must then end inside that block
        if (want == FLD_PILOT && sync_data_seen != 0 && tag.field == sync_data_field) begin
          int spacing;
          spacing = 32 * (int'(f.pilot_code) + 1);
          if (sync_cut_end < 0) begin
            sync_cut_end = sync_q + spacing + 31
                - ((sync_q - int'(f.uw_len) - HDR_SYMS) % (spacing + 32));
          end
          want = tag.field;
        end
        if (sync_cut_end >= 0 && (sync_q > sync_cut_end || tag.field == FLD_PILOT)) begin
          want = FLD_NONE;
        end
        if (want == FLD_DATA) sync_data_seen++;
        // a frame cut short by the next start ends with eof on a data-type symbol, and a
        // dropout closes the open frame with an aborted eof on any symbol
        if (tag.eof && !last_data && ((sync_q >= int'(f.uw_len) + HDR_SYMS
            && (tag.field == FLD_DATA || tag.field == FLD_DROP)) || tag.aborted)) begin
          want = tag.field;
          last_data = 1'b1;
          sync_short++;
        end
        // data symbols are all data or all dropped within one frame
        b_sync_tags.compare(
            ((want == FLD_DATA) ? (tag.field == sync_data_field
                            && (tag.field == FLD_DATA || tag.field == FLD_DROP))
                            : (tag.field == want)) && tag.frame_id == sync_id
                            && tag.eof == last_data && tag.sof == (sync_q == 0),
            $sformatf(
            "cycle %0d lane %0d q %0d field %0d want %0d eof %0d",
            cycle,
            s,
            sync_q,
            tag.field,
            want,
            tag.eof
            ));
        sync_q++;
        if (last_data) sync_open = 0;
      end
      if (first_data_word) begin
        int want_beats;
        want_beats = sync_data_field == FLD_DATA ? expected_beats(
            u_dut.u_top.u_sync.i_frame_cfg[u_dut.u_top.u_sync.o_tags[first_lane].bank],
                first_lane) : 0;
        b_sync_tags.compare(
            int'(u_dut.u_top.u_sync.o_beats) == want_beats, $sformatf(
            "cycle %0d beats %0d, %0d expected", cycle, u_dut.u_top.u_sync.o_beats, want_beats));
      end else begin
        b_sync_tags.compare(u_dut.u_top.u_sync.o_beats == 0, $sformatf(
                            "cycle %0d beats %0d on a word without a first data symbol",
                            cycle,
                            u_dut.u_top.u_sync.o_beats
                            ));
      end
    end
  end
end

// frame synchronizer against its model at its own ports, in every run
rdm_tb_sync_check #(
    .WORD_PTS(WORD_PTS_TB)
) u_sync_check (
    .i_clk      (clk),
    .i_rst_n    (u_dut.u_top.u_sync.i_rst_n),
    .i_cfg      (u_dut.u_top.u_sync.i_cfg),
    .i_frame_cfg(u_dut.u_top.u_sync.i_frame_cfg),
    .i_bank     (u_dut.u_top.u_sync.i_bank),
    .i_dropout  (u_dut.u_top.u_sync.i_dropout),
    .i_cut      (u_dut.u_top.u_sync.i_cut),
    .i_arm_hold (u_dut.u_top.u_sync.i_arm_hold),
    .i_timing_lock(u_dut.u_top.u_sync.i_timing_lock),
    .i_valid    (u_dut.u_top.u_sync.i_valid),
    .i_pts      (u_dut.u_top.u_sync.i_pts),
    .i_flush    (u_dut.u_top.u_sync.i_flush),
    .i_freq     (u_dut.u_top.u_sync.i_freq),
    .i_step     (u_dut.u_top.u_sync.i_step),
    .i_out_valid(u_dut.u_top.u_sync.o_valid),
    .i_out_pts  (u_dut.u_top.u_sync.o_pts),
    .i_out_freq (u_dut.u_top.u_sync.o_freq),
    .i_out_step (u_dut.u_top.u_sync.o_step),
    .i_out_tags (u_dut.u_top.u_sync.o_tags),
    .i_out_beats(u_dut.u_top.u_sync.o_beats),
    .i_out_flush(u_dut.u_top.u_sync.o_flush),
    .i_out_loss_mark(u_dut.u_top.u_sync.o_loss_mark),
    .i_out_cut_mark(u_dut.u_top.u_sync.o_cut_mark),
    .i_out_sym  (u_dut.u_top.u_sync.o_out_sym),
    .i_next_valid(u_dut.u_top.u_sync.o_next_valid),
    .i_next_sym (u_dut.u_top.u_sync.o_next_sym),
    .i_frame_len(u_dut.u_top.u_sync.o_frame_len),
    .i_arm      (u_dut.u_top.u_sync.o_arm),
    .i_arm_sym  (u_dut.u_top.u_sync.o_arm_sym),
    .i_stat     (u_dut.u_top.u_sync.o_stat),
    .i_w_hat    (u_dut.u_top.u_sync.u_issue.o_omega),
    .i_header_valid(u_dut.u_top.u_sync.header_valid),
    .i_header_code(u_dut.u_top.u_sync.header_code),
    .i_evt      (u_dut.u_top.u_sync.o_evt)
);

// carrier recovery (and the equalizer in the gateway), tags and beats unchanged and in
// order from the synchronizer output to the demapper input
typedef struct {
  sym_tag_t [WORD_SYMS-1:0] tags;
  logic [BEATS_W-1:0] beats;
} tag_word_t;
tag_word_t carrier_words[$];
tag_word_t carrier_out_words[$];
rdm_boundary b_carrier_tags = new("car-tag");
longint carrier_aborts;
// aborted flag of every end of frame that the tracking model puts out, in order
bit carrier_eof_model[$];

// The carrier may close a frame as aborted on its eof, on a slip or before its loop confirmed
// the frequency. Every end of frame must carry the flag exactly as the tracking model put it
// out, and the mark and feedforward models check the input of that model.
function automatic void carrier_tags_check(tag_word_t w, tag_word_t out);
  bit model_ok;
  model_ok = 1'b1;
  for (int s = 0; s < WORD_SYMS; s++)
  if (w.tags[s].eof) begin
    if (carrier_eof_model.size() == 0 || out.tags[s].aborted != carrier_eof_model.pop_front())
      model_ok = 1'b0;
    if (out.tags[s].aborted && !w.tags[s].aborted) begin
      out.tags[s].aborted = 1'b0;
      carrier_aborts++;
    end
  end
  b_carrier_tags.compare(model_ok && w.tags == out.tags && w.beats == out.beats,
                         $sformatf("cycle %0d tags or beats changed, or an abort flag differs from the model",
                                   cycle));
endfunction

function automatic int carrier_eofs(tag_word_t w);
  int n;
  n = 0;
  for (int s = 0; s < WORD_SYMS; s++) n += int'(w.tags[s].eof);
  return n;
endfunction

// the tracking model's words of a clock are in from the next one, so the words wait
function automatic void carrier_tags_drain();
  while (carrier_out_words.size() != 0 && carrier_words.size() != 0
         && carrier_eofs(carrier_words[0]) <= carrier_eof_model.size())
    carrier_tags_check(carrier_words.pop_front(), carrier_out_words.pop_front());
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    carrier_words.delete();
    carrier_out_words.delete();
    carrier_eof_model.delete();
  end else if (units_on) begin
    carrier_tags_drain();
    if (u_dut.u_top.u_sync.o_valid) begin
      tag_word_t w;
      w.tags  = u_dut.u_top.u_sync.o_tags;
      w.beats = u_dut.u_top.u_sync.o_beats;
      carrier_words.push_back(w);
    end
    if (u_dut.u_top.u_demap.i_valid) begin
      tag_word_t out;
      out.tags  = u_dut.u_top.u_demap.i_tags;
      out.beats = u_dut.u_top.u_demap.i_beats;
      if (carrier_words.size() <= carrier_out_words.size())
        b_carrier_tags.compare(1'b0, $sformatf("cycle %0d word out with none in", cycle));
      else carrier_out_words.push_back(out);
    end
  end
end

// equalizer boundary against its model, built where the top defines RDM_TB_EQ_PROBE with the
// instance path of rdm_eq
rdm_boundary b_eq = new("eq");
`ifdef RDM_TB_EQ_PROBE
always @(posedge clk) begin
  if (units_on) begin
    bit [255:0] syms;
    bit [127:0] tags_in, tags_out, tags_dut;
    int ev;
    tags_in  = pack_tags(`RDM_TB_EQ_PROBE.i_tags);
    tags_dut = pack_tags(`RDM_TB_EQ_PROBE.o_tags);
    ev = rdm_dpi_eq(
      int'(rst_n),
      int'(`RDM_TB_EQ_PROBE.i_valid),
      512'(`RDM_TB_EQ_PROBE.i_pts),
      tags_in,
      int'(`RDM_TB_EQ_PROBE.i_beats),
      64'(`RDM_TB_EQ_PROBE.i_cfg),
      int'(`RDM_TB_EQ_PROBE.i_frame_cfg[0].modulation),
      int'(`RDM_TB_EQ_PROBE.i_frame_cfg[1].modulation),
      int'(`RDM_TB_EQ_PROBE.i_frame_cfg[0].uw_len),
      int'(`RDM_TB_EQ_PROBE.i_frame_cfg[1].uw_len),
      longint'(`RDM_TB_EQ_PROBE.i_frame_cfg[0].uw),
      longint'(`RDM_TB_EQ_PROBE.i_frame_cfg[1].uw),
      int'(`RDM_TB_EQ_PROBE.i_demap_cfg.ring1),
      int'(`RDM_TB_EQ_PROBE.i_demap_cfg.ring2),
      int'(`RDM_TB_EQ_PROBE.i_timing_lock),
      int'(`RDM_TB_EQ_PROBE.i_frame_lock),
      int'(`RDM_TB_EQ_PROBE.i_level_steady),
      int'(`RDM_TB_EQ_PROBE.i_level_mark),
      longint'(`RDM_TB_EQ_PROBE.i_mer_sig),
      longint'(`RDM_TB_EQ_PROBE.i_mer_err),
      int'(`RDM_TB_EQ_PROBE.i_mer_done),
      int'(`RDM_TB_EQ_PROBE.i_dropout.start),
      int'(`RDM_TB_EQ_PROBE.i_dropout.active),
      int'(`RDM_TB_EQ_PROBE.i_loss_mark),
      int'(`RDM_TB_EQ_PROBE.i_track_phase),
      syms,
      tags_out
    );
    if (rst_n) begin
      bit ok;
      ok = ev == int'(`RDM_TB_EQ_PROBE.o_valid);
      if (ok && ev != 0)
        ok = syms == 256'(`RDM_TB_EQ_PROBE.o_syms) && tags_out == tags_dut
            && rdm_dpi_eq_get("beats") == int'(`RDM_TB_EQ_PROBE.o_beats);
      model_events.eq_restart += rdm_dpi_eq_get("restart");
      model_events.eq_uw_restart += rdm_dpi_eq_get("uw_restart");
      model_events.eq_tap_sat += rdm_dpi_eq_get("tap_sat");
      model_events.eq_acc_sat += rdm_dpi_eq_get("acc_sat");
      ok = ok && rdm_dpi_eq_get("dd") == int'(`RDM_TB_EQ_PROBE.o_stat.dd)
          && rdm_dpi_eq_get("adapting") == int'(`RDM_TB_EQ_PROBE.o_stat.adapting)
          && rdm_dpi_eq_get("frozen") == int'(`RDM_TB_EQ_PROBE.o_stat.frozen)
          && rdm_dpi_eq_get("tap_re") == int'(`RDM_TB_EQ_PROBE.o_stat.tap.re)
          && rdm_dpi_eq_get("tap_im") == int'(`RDM_TB_EQ_PROBE.o_stat.tap.im)
          && rdm_dpi_eq_get("restart") == int'(`RDM_TB_EQ_PROBE.o_evt.restart)
          && rdm_dpi_eq_get("uw_restart") == int'(`RDM_TB_EQ_PROBE.o_evt.uw_restart)
          && rdm_dpi_eq_get("tap_sat") == int'(`RDM_TB_EQ_PROBE.o_evt.tap_sat)
          && rdm_dpi_eq_get("acc_sat") == int'(`RDM_TB_EQ_PROBE.o_evt.acc_sat);
      if (ev != 0 || `RDM_TB_EQ_PROBE.o_valid || !ok)
        b_eq.compare(ok, $sformatf(
                     "cycle %0d valid %0d/%0d dd %0d/%0d syms %h model %h",
                     cycle,
                     `RDM_TB_EQ_PROBE.o_valid,
                     ev,
                     `RDM_TB_EQ_PROBE.o_stat.dd,
                     rdm_dpi_eq_get("dd"),
                     256'(`RDM_TB_EQ_PROBE.o_syms),
                     syms
                     ));
    end
  end
end
`endif

// tracking section boundary against its model, built where the top defines
// RDM_TB_TRACK_PROBE with the instance path of rdm_carrier_track
rdm_boundary b_track = new("track");
// the model's output words by number since reset, for the capture check
localparam int TRACK_KEEP = 2048;
longint track_model_count;
logic [255:0] track_model_syms[longint];
logic [WORD_SYMS-1:0] track_model_sof[longint];
`ifdef RDM_TB_TRACK_PROBE
always @(posedge clk) begin
  if (!rst_n) begin
    track_model_count = 0;
    track_model_syms.delete();
    track_model_sof.delete();
  end
  if (units_on) begin
    bit [255:0] syms;
    bit [127:0] tags_in, tags_out, tags_dut;
    int ev;
    tags_in  = pack_tags(`RDM_TB_TRACK_PROBE.i_tags);
    tags_dut = pack_tags(`RDM_TB_TRACK_PROBE.o_tags);
    ev = rdm_dpi_track(
      int'(rst_n),
      int'(`RDM_TB_TRACK_PROBE.i_valid),
      256'(`RDM_TB_TRACK_PROBE.i_syms),
      tags_in,
      int'(`RDM_TB_TRACK_PROBE.i_beats),
      32'(`RDM_TB_TRACK_PROBE.i_cfg),
      int'(`RDM_TB_TRACK_PROBE.i_frame_cfg[0].modulation),
      int'(`RDM_TB_TRACK_PROBE.i_frame_cfg[1].modulation),
      int'(`RDM_TB_TRACK_PROBE.i_frame_cfg[0].uw_len),
      int'(`RDM_TB_TRACK_PROBE.i_frame_cfg[1].uw_len),
      longint'(`RDM_TB_TRACK_PROBE.i_frame_cfg[0].uw),
      longint'(`RDM_TB_TRACK_PROBE.i_frame_cfg[1].uw),
      int'(`RDM_TB_TRACK_PROBE.i_demap_cfg.ring1),
      int'(`RDM_TB_TRACK_PROBE.i_demap_cfg.ring2),
      int'(LANES == GW_LANES ? GW_HAS_APSK : TM_HAS_APSK),
      int'(`RDM_TB_TRACK_PROBE.i_dropout.start),
      int'(`RDM_TB_TRACK_PROBE.i_dropout.active),
      syms,
      tags_out
    );
    if (rst_n) begin
      bit ok;
      if (ev != 0) begin
        for (int s = 0; s < WORD_SYMS; s++)
        if (tags_out[13*s+8]) carrier_eof_model.push_back(tags_out[13*s+7]);
        track_model_syms[track_model_count] = syms;
        for (int s = 0; s < WORD_SYMS; s++) track_model_sof[track_model_count][s] = tags_out[13*s+9];
        if (track_model_syms.exists(track_model_count - TRACK_KEEP)) begin
          track_model_syms.delete(track_model_count - TRACK_KEEP);
          track_model_sof.delete(track_model_count - TRACK_KEEP);
        end
        track_model_count++;
      end
      ok = ev == int'(`RDM_TB_TRACK_PROBE.o_valid);
      if (ok && ev != 0)
        ok = syms == 256'(`RDM_TB_TRACK_PROBE.o_syms) && tags_out == tags_dut
            && rdm_dpi_track_get("beats") == int'(`RDM_TB_TRACK_PROBE.o_beats);
      if (rdm_dpi_track_get("slip") != 0) track_slip_clocks[cycle] = 1'b1;
      model_events.track_slip_abort += rdm_dpi_track_get("slip_abort");
      model_events.track_int_sat += longint'(rdm_dpi_track_get("int_sat"));
      ok = ok && rdm_dpi_track_get("phase") == int'(`RDM_TB_TRACK_PROBE.o_phase)
          && rdm_dpi_track_get("freq") == int'(`RDM_TB_TRACK_PROBE.o_stat.freq)
          && rdm_dpi_track_get("uw_error") == int'(`RDM_TB_TRACK_PROBE.o_stat.uw_error)
          && rdm_dpi_track_get("slip") == int'(`RDM_TB_TRACK_PROBE.o_evt.slip)
          && rdm_dpi_track_get("slip_abort") == int'(`RDM_TB_TRACK_PROBE.o_evt.slip_abort)
          && rdm_dpi_track_get("int_sat") == int'(`RDM_TB_TRACK_PROBE.o_evt.int_sat);
      if (ev != 0 || `RDM_TB_TRACK_PROBE.o_valid || !ok)
        b_track.compare(ok, $sformatf(
                        "cycle %0d valid %0d/%0d phase %0d/%0d syms %h model %h",
                        cycle,
                        `RDM_TB_TRACK_PROBE.o_valid,
                        ev,
                        `RDM_TB_TRACK_PROBE.o_phase,
                        rdm_dpi_track_get("phase"),
                        256'(`RDM_TB_TRACK_PROBE.o_syms),
                        syms
                        ));
    end
  end
end
`endif

// frames closed before the carrier loop confirmed its frequency or for a loud input word,
// against the mark model fed with the feedforward model's words and the loop's confirmed and
// recheck state
`define RDM_TB_CAR u_dut.u_top.u_carrier
rdm_boundary b_mark = new("car-mark");
function automatic void carrier_mark_check(bit ff_mark_valid, bit [127:0] ff_mark_tags);
  int in_sof, in_ids, in_framed, out_eof, out_ids, added;
  bit [127:0] want;
  in_sof = 0;
  in_framed = 0;
  in_ids = 0;
  out_eof = 0;
  out_ids = 0;
  for (int s = 0; s < WORD_SYMS; s++) begin
    in_sof |= int'(`RDM_TB_CAR.i_tags[s].sof) << s;
    in_ids |= int'(`RDM_TB_CAR.i_tags[s].frame_id) << (4 * s);
    in_framed |= int'(`RDM_TB_CAR.i_tags[s].field != FLD_NONE) << s;
    out_eof |= int'(ff_mark_tags[13*s+8]) << s;
    out_ids |= int'(ff_mark_tags[13*s+3+:4]) << (4 * s);
  end
  added = rdm_dpi_carrier_mark(int'(rst_n), int'(`RDM_TB_CAR.i_valid), in_sof, in_ids,
                               int'(`RDM_TB_CAR.i_loud_mark), in_framed,
                               int'(`RDM_TB_CAR.i_fll_cfg.enable),
                               int'(`RDM_TB_CAR.i_fll_cfg.clear),
                               int'(`RDM_TB_CAR.u_fll.o_confirmed),
                               int'(`RDM_TB_CAR.u_fll.o_recheck),
                               int'(`RDM_TB_CAR.u_fll.o_recheck_pass),
                               int'(`RDM_TB_CAR.u_fll.o_recheck_fail), int'(ff_mark_valid),
                               out_eof, out_ids);
  if (rst_n && ff_mark_valid) begin
    want = ff_mark_tags;
    for (int s = 0; s < WORD_SYMS; s++) if (added >> s & 1) want[13*s+7] = 1'b1;
    b_mark.compare(`RDM_TB_CAR.o_ff_valid && pack_tags(`RDM_TB_CAR.o_ff_tags) == want,
                   $sformatf("cycle %0d tags %h, model %h", cycle,
                             pack_tags(`RDM_TB_CAR.o_ff_tags), want));
  end
endfunction

// carrier feedforward section against its model, fed with the section's own inputs, and its
// output words compared in order and at a fixed latency
`define RDM_TB_FF u_dut.u_top.u_carrier.u_ff
rdm_boundary b_ff = new("carrier");
longint ff_latency;
always @(posedge clk) begin
  if (units_on) begin
    bit mark_valid;
    bit [127:0] mark_tags;
    longint banks[10];
    bit [127:0] tags_in;
    bit out_valid;
    bit [511:0] out_pts;
    bit [127:0] out_tags;
    int out_beats;
    tags_in = pack_tags(`RDM_TB_FF.i_tags);
    for (int k = 0; k < 2; k++) begin
      banks[5*k] = longint'(`RDM_TB_FF.i_frame_cfg[k].uw_len);
      banks[5*k+1] = longint'(`RDM_TB_FF.i_frame_cfg[k].uw);
      banks[5*k+2] = longint'(`RDM_TB_FF.i_frame_cfg[k].data_len);
      banks[5*k+3] = longint'(`RDM_TB_FF.i_frame_cfg[k].pilot_en);
      banks[5*k+4] = longint'(`RDM_TB_FF.i_frame_cfg[k].pilot_code);
    end
    void'(rdm_dpi_ff(
        int'(rst_n),
        int'(`RDM_TB_FF.i_valid),
        512'(`RDM_TB_FF.i_pts),
        WORD_PTS_TB,
        int'(`RDM_TB_FF.i_freq),
        longint'(`RDM_TB_FF.i_step),
        tags_in,
        int'(`RDM_TB_FF.i_beats),
        banks,
        int'(`RDM_TB_FF.i_cfg.ff_enable),
        int'(`RDM_TB_FF.i_cfg.amp_enable),
        int'(`RDM_TB_FF.i_cfg.amp_target),
        int'(`RDM_TB_FF.i_interp_en),
        int'(`RDM_TB_FF.i_slip_en),
        int'(`RDM_TB_FF.i_slip_limit)
    ));
    if (rst_n && rdm_dpi_ff_get("slips") != ff_slips_seen) track_slip_clocks[cycle] = 1'b1;
    ff_slips_seen = rdm_dpi_ff_get("slips");
    out_valid = `RDM_TB_FF.o_valid;
    out_pts = 512'(`RDM_TB_FF.o_pts);
    out_tags = pack_tags(`RDM_TB_FF.o_tags);
    out_beats = int'(`RDM_TB_FF.o_beats);
    mark_valid = 1'b0;
    if (!rst_n) ff_latency = -1;
    if (rst_n && out_valid) begin
      bit [511:0] want_pts;
      bit [127:0] want_tags;
      if (rdm_dpi_ff_pop(want_pts, want_tags) == 0) begin
        b_ff.compare(1'b0, $sformatf("cycle %0d word out with none from the model", cycle));
      end else begin
        longint latency;
        bit [511:0] mask;
        mask = WORD_PTS_TB == 16 ? '1 : {256'h0, {256{1'b1}}};
        latency = longint'(cycle) - rdm_dpi_ff_get("due");
        if (ff_latency < 0) ff_latency = latency;
        mark_valid = 1'b1;
        mark_tags = want_tags;
        // rot_sat also counts a gain saturation in the clock before, which the model does
        // not place in time, so the counts are compared until the first gain saturation
        b_ff.compare((out_pts & mask) == (want_pts & mask) && out_tags == want_tags
                     && out_beats == int'(rdm_dpi_ff_get("beats")) && latency == ff_latency
                     && `RDM_TB_FF.o_evt.ref_miss == 1'(rdm_dpi_ff_get("ref_miss"))
                     && (rdm_dpi_ff_get("gain_sat") != 0
                         || longint'(`RDM_TB_FF.o_evt.rot_sat) == rdm_dpi_ff_get("rot_sat")),
                     $sformatf("cycle %0d latency %0d/%0d tags %h/%h ref_miss %0d/%0d rot_sat %0d/%0d pts %h model %h",
                               cycle, latency, ff_latency, out_tags, want_tags,
                               `RDM_TB_FF.o_evt.ref_miss, rdm_dpi_ff_get("ref_miss"),
                               `RDM_TB_FF.o_evt.rot_sat, rdm_dpi_ff_get("rot_sat"),
                               out_pts & mask, want_pts & mask));
      end
    end
    carrier_mark_check(mark_valid, mark_tags);
  end
end

// final soft symbols against the channel's symbols
bit mer_on;
always @(posedge clk) begin
  if (rst_n && mer_on && u_dut.u_top.u_demap.i_valid) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      sym_tag_t tag;
      tag = u_dut.u_top.u_demap.i_tags[s];
      rdm_dpi_mer_sym(int'(u_dut.u_top.u_demap.i_syms[s].re),
                      int'(u_dut.u_top.u_demap.i_syms[s].im), int'(tag.field), int'(tag.eof));
    end
  end
end

// output buffer against its admission model, fed with the buffer's own input beats
rdm_obuf_model m_obuf = new("obuf", LANES == GW_LANES ? GW_OBUF_ROWS : TM_OBUF_ROWS);

always @(posedge clk) begin
  if (!rst_n) begin
    m_obuf.reset();
  end else if (probes_on && obuf_check_on) begin
    m_obuf.clock_start();
    if (llr_if.tvalid && llr_if.tready) m_obuf.port(llr_if.tdata, llr_if.tuser, llr_if.tlast, cycle);
    m_obuf.input_clock(u_dut.u_top.u_obuf.i_valid, 256'(u_dut.u_top.u_obuf.i_data),
                       u_dut.u_top.u_obuf.i_info, u_dut.u_top.u_obuf.i_layout,
                       u_dut.u_top.u_obuf.i_dropout.start,
                       u_dut.u_top.u_obuf.i_dropout.active);
  end
end

// telemetry soft stream against the same admission model, with the model's soft symbols as
// payload and the beat timing of the LLR buffer, which sees the same beats. It is clocked
// from the demapper check so that a beat's payload is queued before the buffers take it.
function automatic void soft_clock();
  logic [255:0] payload;
  if (LANES != TM_LANES || !obuf_check_on) return;
  payload = '0;
  if (u_dut.u_top.u_obuf.i_valid) begin
    if (soft_payload.size() == 0)
      m_soft.check.compare(1'b0, $sformatf("cycle %0d beat at the buffers with no model beat", cycle));
    else payload = soft_payload.pop_front();
  end
  m_soft.clock_start();
  if (u_dut.u_top.o_soft_tvalid && u_dut.u_top.i_soft_tready)
    m_soft.port(u_dut.u_top.o_soft_tdata, u_dut.u_top.o_soft_tuser, u_dut.u_top.o_soft_tlast, cycle);
  m_soft.input_clock(u_dut.u_top.u_obuf.i_valid, payload, u_dut.u_top.u_obuf.i_info,
                     u_dut.u_top.u_obuf.i_layout, u_dut.u_top.u_obuf.i_dropout.start, u_dut.u_top.u_obuf.i_dropout.active);
endfunction

task automatic reset_block(int cycles);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// frame format and loop settings of the run
int modulation;
logic [15:0] ring1;
logic [15:0] ring2;
logic [31:0] eq_ctrl;
int uw_len;
longint unsigned uw;
int data_len;
int pilot_en;
int pilot_code;
real esn0_db;
int unsigned coef[MFILT_COEFS];

// loop registers from b_l*t, as software derives them
real loop_bnt = 1e-3;
bit loop_bnt_set;
real loop_sps = 2.4;
real rolloff = 0.2;

// Gardner S-curve slope per T at unit energy, linear between the roll-offs of the timing chapter
function automatic real gardner_slope(real alpha);
  real a[4] = '{0.05, 0.10, 0.20, 0.35};
  real s[4] = '{0.157, 0.314, 0.624, 1.078};
  if (alpha <= a[0]) return s[0] * alpha / a[0];
  for (int i = 1; i < 4; i++)
  if (alpha <= a[i]) return s[i-1] + (s[i] - s[i-1]) * (alpha - a[i-1]) / (a[i] - a[i-1]);
  return s[3];
endfunction

// b_l*t of the timing chapter's table by modulation and roll-off, unless the run sets one
// rows 0.05 to 0.12 in steps of 0.01, a roll-off between two rows takes the row below
real bnt_table[4][8] = '{
    '{1e-3, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3},
    '{5e-4, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3},
    '{2e-4, 5e-4, 5e-4, 1e-3, 1e-3, 1e-3, 1e-3, 1e-3},
    '{1e-4, 1e-4, 2e-4, 2e-4, 5e-4, 5e-4, 5e-4, 1e-3}
};

function automatic real program_bnt(int mod, real alpha);
  int row;
  if (loop_bnt_set) return loop_bnt;
  row = int'($floor((alpha - 0.05) * 100.0 + 1e-6));
  if (row < 0) row = 0;
  if (row > 7) row = 7;
  return bnt_table[mod&3][row];
endfunction

function automatic void mant_exp(real gain, output int mant, output int exponent);
  exponent = 0;
  while (gain * (2.0 ** exponent) < 32768.0 && exponent < 63) exponent++;
  mant = int'(gain * (2.0 ** exponent) + 0.5);
  if (mant > 65535) mant = 65535;
endfunction

function automatic logic [31:0] signed_digits(real g);
  logic [31:0] sd;
  real rest;
  sd   = '0;
  rest = g;
  for (int d = 0; d < 3; d++) begin
    int  shift;
    real mag;
    mag = rest < 0 ? -rest : rest;
    if (mag < 2.0 ** -15.5) break;
    shift = int'(-$ln(mag) / $ln(2.0) + 0.5);
    if (shift < 1) shift = 1;
    if (shift > 15) shift = 15;
    sd[5*d+:5] = {rest < 0 ? 1'b1 : 1'b0, 4'(shift)};
    rest = rest - (rest < 0 ? -1.0 : 1.0) * 2.0 ** (-shift);
  end
  return sd;
endfunction

// detector gain per vector in units of K in the reset (average) form, the share of vectors that
// complete a symbol; the sum form's is v
function automatic real ted_vector_gain(real v);
  return v < 1.0 ? v : 1.0;
endfunction

task automatic program_loop();
  real sps, bnt, v, n, es, kappa, k, b, zeta, theta, den, gp, gi, kp, ki;
  int kp_mant, kp_exp, ki_mant, ki_exp;
  sps = loop_sps;
  bnt = program_bnt(modulation, rolloff);
  v = real'(LANES) / sps;
  n = 2.0 * v;
  // on-time energy from the agc target, 3 fraction bits and the raised-cosine peak
  es = 2048.0 * 128.0 * 64.0 / (1.0 - rolloff / 4.0);
  kappa = gardner_slope(rolloff);
  k = kappa * es / (1024.0 * sps);
  zeta = 2.0;
  b = bnt * v / (1.0 + 5.5 * bnt * v);
  theta = b / (zeta + 1.0 / (4.0 * zeta));
  den = 1.0 + 2.0 * zeta * theta + theta * theta;
  gp = 4.0 * zeta * theta / den;
  gi = 4.0 * theta * theta / den;
  kp = gp * 65536.0 / (k * n * ted_vector_gain(v));
  ki = gi * 65536.0 / (k * n * ted_vector_gain(v));
  mant_exp(kp, kp_mant, kp_exp);
  mant_exp(ki, ki_mant, ki_exp);
  apb.write(REG_TED_KP, {10'h0, 6'(kp_exp), 16'(kp_mant)});
  apb.write(REG_TED_KI, {10'h0, 6'(ki_exp), 16'(ki_mant)});
  apb.write(REG_TED_COMP, {
            signed_digits(
                real'(kp_mant) * 2.0 ** (-16 - kp_exp) * k * ted_vector_gain(v)
            ) [15:0],
            16'(int'(k + 0.5))
            });
  // lock detector thresholds from the roll-off, on at 2^16 roll-off / 16, off at half that
  apb.write(REG_TED_LOCK, {16'(int'(65536.0 * rolloff / 32.0)), 16'(int'(65536.0 * rolloff / 16.0))});
  $display("loop b_l*t %.1e at sps %.4f, roll-off %.2f: K %.1f, kp 0x%04h/%0d, ki 0x%04h/%0d", bnt,
           sps, rolloff, k, kp_mant, kp_exp, ki_mant, ki_exp);
endtask

// carrier loops as software sets them from the samples per symbol and the pilot spacing
task automatic program_carrier();
  logic [31:0] track_gain;
  real sps, wrap;
  int pull_shift, track_shift, limit, slip_limit;
  sps = 2.4;
  // pull-in gain sps 2^(3 - pull_shift) near 0.8, tracking gain sps 2^(4 - track_shift) near 0.2
  pull_shift = 3 + int'($ln(sps / 0.8) / $ln(2.0));
  track_shift = 4 + int'($ln(sps / 0.2) / $ln(2.0));
  void'($value$plusargs("pull_shift=%d", pull_shift));
  void'($value$plusargs("track_shift=%d", track_shift));
  // below 2^22 / (6 D) over the distance D from the unique word across the header to the
  // first pilot block
  wrap = 4194304.0 / (6.0 * (real'(uw_len) / 2.0 + 112.0 + real'(32 * (pilot_code + 1))));
  limit = pilot_en ? int'($ceil(wrap)) - 1 : 512;
  void'($value$plusargs("interp_limit=%d", limit));
  apb.write(REG_FLL_GAIN, {19'h0, 5'(track_shift), 3'h0, 5'(pull_shift)});
  apb.write(REG_FLL_LIMIT, 32'(limit));
  // tracking loop at a noise bandwidth of 1e-3 per symbol (kp_shift 0, ki_shift 7)
  track_gain = {19'h0, 5'd7, 3'h0, 5'd0};
  void'($value$plusargs("track_gain=%h", track_gain));
  apb.write(REG_TRACK_GAIN, track_gain);
  // cycle-slip limit at half the outer ring's point spacing of the modulation
  case (modulation)
    0: slip_limit = 8192;
    1: slip_limit = 4096;
    2: slip_limit = 2730;
    default: slip_limit = 2048;
  endcase
  void'($value$plusargs("slip_limit=%d", slip_limit));
  apb.write(REG_TRACK_CTRL, {16'(slip_limit), 15'h0, 1'b1});
  $display("carrier loops: pull_shift %0d, track_shift %0d, interp_limit %0d", pull_shift,
           track_shift, limit);
endtask

task automatic program_block();
  program_loop();
  apb.write(REG_SYNC_THRESH, {16'(sync_check), 16'(sync_search)});
  apb.write(REG_FRAME_UW_LO, uw[31:0]);
  apb.write(REG_FRAME_UW_HI, uw[63:32]);
  apb.write(REG_FRAME_LEN, {4'h0, 12'(data_len), 9'h0, 7'(uw_len)});
  apb.write(REG_FRAME_MODE, {11'h0, 5'(pilot_code), 7'h0, 1'(pilot_en), 6'h0, 2'(modulation)});
  for (int k = 0; k < MFILT_COEFS; k++) apb.write(REG_MFILT_COEF_0 + 16'(4 * k), coef[k]);
  apb.write(REG_DEMAP_RING, {ring2, ring1});
  apb.write(REG_EQ_CTRL, eq_ctrl);
  apb.write(REG_EQ_RADIUS, 32'(rdm_dpi_cma_radius(modulation, int'(ring1), int'(ring2))));
  begin
    logic [31:0] carrier_ctrl;
    if ($value$plusargs("carrier_ctrl=%h", carrier_ctrl)) apb.write(REG_CARRIER_CTRL, carrier_ctrl);
  end
  program_carrier();
  apb.write(REG_CTRL, CTRL_COMMIT);
  wait_commit();
endtask

// the commit applies on a later edge while the synchronizer is out of lock
task automatic wait_commit();
  logic [31:0] status;
  for (int i = 0; i < 8; i++) begin
    apb.read(REG_COMMIT_STATUS, status);
    if (status[1:0] == 2'b10) return;
  end
  fail($sformatf("commit not applied, COMMIT_STATUS 0x%08h", status));
endtask

task automatic load_coefficients();
  string path;
  int fd;
  if (!$value$plusargs("coef=%s", path))
    path = $sformatf("dv/tests/cases/mfilt_rrc_r%02d_sps2p4.txt", int'(rolloff * 100.0));
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "TEST FAILED: coefficient file %s not found", path);
  end
  for (int k = 0; k < MFILT_COEFS; k++) begin
    string line;
    int n;
    do begin
      line = "";
      n = $fgets(line, fd);
    end while (n > 0 && (line.len() < 2 || line[0] == "#"));
    if (n <= 0 || $sscanf(line, "%h", coef[k]) != 1)
      $fatal(1, "TEST FAILED: coefficient file %s ends before tap %0d", path, k);
  end
  $fclose(fd);
endtask

task automatic wait_frames(int frames, int per_frame_cycles);
  longint target;
  longint limit;
  target = llr_sink.frames + frames;
  limit  = longint'(frames) * per_frame_cycles + 20000;
  while (llr_sink.frames < target && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  if (llr_sink.frames < target) begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    $display("LOCK register 0x%08h, synchronizer frames %0d accepted, %0d dropped", lock,
             sync_accepted, sync_dropped);
  end
  if (llr_sink.frames < target)
    fail(
        $sformatf(
        "%0d frames expected at the LLR port, %0d seen", frames, llr_sink.frames - (target - frames)
        ));
endtask

function automatic int frame_cycles();
  real symbols_per_clock;
  symbols_per_clock = real'(LANES) / 2.4;
  return int'(real'(rdm_dpi_frame_length()) / symbols_per_clock) + 8;
endfunction

function automatic void check_clean(string what, longint min_frames);
  longint frames, structure, unmatched, bit_errors, lost;
  frames = rdm_dpi_sb_get("frames");
  structure = rdm_dpi_sb_get("structure_errors");
  unmatched = rdm_dpi_sb_get("unmatched");
  bit_errors = rdm_dpi_sb_get("bit_errors");
  lost = rdm_dpi_sb_get("lost");
  $display("%s: %0d frames, %0d bit errors, %0d lost, %0d structure errors, %0d unmatched", what,
           frames, bit_errors, lost, structure, unmatched);
  if (frames < min_frames)
    fail($sformatf("%s: %0d frames, at least %0d expected", what, frames, min_frames));
  if (structure != 0 || unmatched != 0 || bit_errors != 0 || lost != 0)
    fail($sformatf("%s: frames not clean", what));
endfunction

task automatic read_counter(int n, output logic [31:0] value);
  apb.read(cnt_addr(n), value);
endtask

task automatic model_check(logic [15:0] addr, int lsb, int width, longint expected, string what);
  logic [31:0] value;
  longint mask;
  mask = (longint'(1) << width) - 1;
  apb.read(addr, value);
  if ((longint'(value >> lsb) & mask) != (expected & mask))
    fail($sformatf("%s reads 0x%0h, model 0x%0h", what, (longint'(value >> lsb) & mask), expected & mask));
endtask

// counters and status registers against the models' events since reset, with the chain drained
task automatic check_model_counters();
  int checked;
  checked = 0;
  if (probes_on) begin
    model_check(cnt_addr(CNT_DEMAP_LLR_SAT), 0, 32, model_events.llr_sat, "CNT_DEMAP_LLR_SAT");
    model_check(cnt_addr(24), 0, 32, model_events.mer_done, "CNT_DEMAP_MER_DONE");
    model_check(cnt_addr(42), 0, 32, model_events.nvar_sat, "CNT_DEMAP_NVAR_SAT");
    model_check(REG_MER_SIG, 0, 32, model_events.mer_sig, "MER_SIG");
    model_check(REG_MER_ERR, 0, 32, model_events.mer_err, "MER_ERR");
    model_check(REG_NVAR_EST, 0, 16,
                u_dut.u_top.u_demap.i_cfg.nvar_override ? longint'(u_dut.u_top.u_demap.i_cfg.nvar)
                : longint'(rdm_dpi_dm_get("estimate")), "NVAR_EST");
    checked += 6;
  end
  if (probes_on && obuf_check_on) begin
    model_check(cnt_addr(CNT_OBUF_FRAME_OUT), 0, 32, m_obuf.frames_out, "CNT_OBUF_FRAME_OUT");
    model_check(cnt_addr(CNT_OBUF_FRAME_DROP), 0, 32, m_obuf.dropped, "CNT_OBUF_FRAME_DROP");
    model_check(cnt_addr(CNT_OBUF_FRAME_ABORT), 0, 32, m_obuf.frames_aborted, "CNT_OBUF_FRAME_ABORT");
    model_check(REG_OBUF_LEVEL, 0, 10, 2 * m_obuf.used, "OBUF_LEVEL.LLR_LEVEL");
    checked += 4;
    if (LANES == TM_LANES) begin
      model_check(cnt_addr(CNT_SOFT_FRAME_OUT), 0, 32, m_soft.frames_out, "CNT_SOFT_FRAME_OUT");
      model_check(cnt_addr(CNT_SOFT_FRAME_DROP), 0, 32, m_soft.dropped, "CNT_SOFT_FRAME_DROP");
      model_check(cnt_addr(30), 0, 32, m_soft.frames_aborted, "CNT_SOFT_FRAME_ABORT");
      model_check(REG_OBUF_LEVEL, 16, 10, 2 * m_soft.used, "OBUF_LEVEL.SOFT_LEVEL");
      checked += 4;
    end
  end
`ifdef RDM_TB_TRACK_PROBE
  if (units_on) begin
    model_events.track_slip = longint'(track_slip_clocks.num());
    model_check(cnt_addr(CNT_TRACK_SLIP), 0, 32, model_events.track_slip, "CNT_TRACK_SLIP");
    model_check(cnt_addr(CNT_TRACK_SLIP_ABORT), 0, 32, model_events.track_slip_abort,
                "CNT_TRACK_SLIP_ABORT");
    model_check(cnt_addr(37), 0, 32, model_events.track_int_sat, "CNT_TRACK_INT_SAT");
    model_check(REG_TRACK_EST, 0, 16, longint'(rdm_dpi_track_get("phase")), "TRACK_EST.PHASE");
    model_check(REG_TRACK_EST, 16, 16, longint'(rdm_dpi_track_get("freq")), "TRACK_EST.FREQ");
    model_check(REG_TRACK_UW_ERR, 0, 16, longint'(rdm_dpi_track_get("uw_error")), "TRACK_UW_ERR");
    checked += 6;
  end
`endif
`ifdef RDM_TB_EQ_PROBE
  if (units_on) begin
    model_check(cnt_addr(CNT_EQ_RESTART), 0, 32, model_events.eq_restart, "CNT_EQ_RESTART");
    model_check(cnt_addr(CNT_EQ_UW_RESTART), 0, 32, model_events.eq_uw_restart, "CNT_EQ_UW_RESTART");
    model_check(cnt_addr(40), 0, 32, model_events.eq_tap_sat, "CNT_EQ_TAP_SAT");
    model_check(cnt_addr(41), 0, 32, model_events.eq_acc_sat, "CNT_EQ_ACC_SAT");
    model_check(REG_EQ_STATE, 0, 3, longint'({rdm_dpi_eq_get("frozen") != 0,
                rdm_dpi_eq_get("adapting") != 0, rdm_dpi_eq_get("dd") != 0}), "EQ_STATE");
    model_check(REG_EQ_TAP, 16, 16, longint'(rdm_dpi_eq_get("tap_re")), "EQ_TAP.TAP_RE");
    model_check(REG_EQ_TAP, 0, 16, longint'(rdm_dpi_eq_get("tap_im")), "EQ_TAP.TAP_IM");
    checked += 7;
  end
`endif
  $display("counters and status registers checked against the models: %0d", checked);
endtask

// test 1, access in the first cycle after reset and reset in mid-traffic
task automatic test_reset();
  logic [31:0] data;
  bit err;

  // setup phase and a sample vector in the first cycle after reset
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  smp.enable = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  fork
    apb.access(1'b0, REG_ID, '0, 4'h0, data, err);
    begin
      @(posedge clk);
      if (!smp_if.valid) fail("no sample vector in the first cycle after reset");
    end
  join
  if (err || data !== ID_VALUE)
    fail($sformatf("ID read in the first cycle after reset: 0x%08h err %0d", data, err));
  apb.check(REG_BUILD, BUILD_VALUE);
  program_block();

  wait_frames(6, frame_cycles());
  check_clean("before reset", 3);

  // reset in mid-traffic, then the block must re-acquire on its own
  repeat (frame_cycles() / 3) @(posedge clk);
  reset_block(7);
  rdm_dpi_sb_cut();
  fork
    apb.access(1'b0, REG_ID, '0, 4'h0, data, err);
  join
  if (err || data !== ID_VALUE)
    fail($sformatf("ID read after the mid-traffic reset: 0x%08h err %0d", data, err));
  program_block();
  rdm_dpi_sb_clear();
  wait_frames(6, frame_cycles());
  check_clean("after reset", 3);
endtask

// test 2, qpsk at one rate with llr beats against the model
task automatic test_qpsk();
  longint frames;
  wait_frames(3, frame_cycles());
  rdm_dpi_sb_clear();
  frames = 8;
  void'($value$plusargs("frames=%d", frames));
  wait_frames(int'(frames), frame_cycles());
  check_clean("qpsk", frames - 1);
  $display("demapper beats checked against the model: %0d", dm_checked);
  $display("output buffer beats checked against the model: %0d", m_obuf.checked);
  if (dm_checked == 0) fail("no demapper beat checked");
endtask

// test 3, stalls at the buffer limit and beyond
task automatic test_backpressure();
  logic [31:0] drops_before, drops_after;
  longint lost;
  wait_frames(3, frame_cycles());
  rdm_dpi_sb_clear();

  // 256-beat stalls, each drained at full ready before the next one
  for (int i = 0; i < 6; i++) begin
    llr_sink.stall(256);
    repeat (256 + 5 * frame_cycles()) @(posedge clk);
  end

  // random ready a little above the beat rate of the input
  llr_sink.ready_percent = 95;
  repeat (4 * frame_cycles()) @(posedge clk);
  llr_sink.ready_percent = 100;
  wait_frames(2, frame_cycles());
  check_clean("256-beat stalls", 4);
  read_counter(CNT_OBUF_FRAME_DROP, drops_before);
  if (drops_before != 0) fail($sformatf("%0d frames dropped with 256-beat stalls", drops_before));

  // a stall far past the buffer drops whole frames and counts them
  rdm_dpi_sb_clear();
  llr_sink.stall(6 * frame_cycles());
  repeat (6 * frame_cycles()) @(posedge clk);
  wait_frames(4, frame_cycles());
  read_counter(CNT_OBUF_FRAME_DROP, drops_after);
  lost = rdm_dpi_sb_get("lost");
  $display("long stall: %0d frames dropped, %0d frames missing at the port",
           drops_after - drops_before, lost);
  if (rdm_dpi_sb_get("structure_errors") != 0 || rdm_dpi_sb_get("unmatched") != 0)
    fail("partial or damaged frame after a long stall");
  if (drops_after == drops_before) fail("long stall dropped no frame");
  if (longint'(drops_after - drops_before) != lost)
    fail("dropped frames differ from the frames missing at the port");
endtask

// test 4, rms timing error after lock
task automatic test_timing();
  real rms;
  longint vectors;
  vectors = 60000;
  void'($value$plusargs("lock_vectors=%d", vectors));
  repeat (vectors) @(posedge clk);
  rdm_dpi_timing_clear();
  timing_on = 1'b1;
  vectors   = 30000;
  void'($value$plusargs("measure_vectors=%d", vectors));
  repeat (vectors) @(posedge clk);
  timing_on = 1'b0;
  rms = rdm_dpi_timing_get("rms");
  $display("%s: timing error after lock against the true delay: rms %.5f T (deviation %.5f T, mean %.5f T) over %0d symbols (target rms 0.01 T)",
           run_name, rms, rdm_dpi_timing_get("deviation"), rdm_dpi_timing_get("mean"),
           longint'(rdm_dpi_timing_get("count")));
  $display("floating-point receiver: deviation %.5f T, mean %.5f T", rdm_dpi_frx_get("timing_rms"),
           rdm_dpi_frx_get("timing_mean"));
  $display("on-time energy at the detector %.4g, %.4g assumed for the loop registers",
           es_sum / real'(es_count > 0 ? es_count : 1),
           2048.0 * 128.0 * 64.0 / (1.0 - rolloff / 4.0));
  if (rdm_dpi_timing_get("count") < 1000) fail("too few interpolation instants measured");
  else if (rms > 0.01) fail($sformatf("rms timing error %.5f T above 0.01 T", rms));
endtask

// test 5, qpsk ber against theory
task automatic test_ber();
  bit no_loss;
  real points[$];
  longint symbols;
  string list;
  symbols = 20000;
  void'($value$plusargs("symbols=%d", symbols));
  if ($value$plusargs("points=%s", list)) begin
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        points.push_back(list.substr(start, i - 1).atoreal());
        start = i + 1;
      end
    end
  end else begin
    points = '{1.0, 2.0, 3.0, 4.0, 5.0, 6.0, 7.0, 8.0};
  end

  no_loss = $test$plusargs("no_loss");
  wait_frames(4, frame_cycles());
  foreach (points[p]) begin
    real ber, theory, loss;
    longint bits, bit_errors, frames, lost, unmatched;
    int sync_counters[5] = '{
        CNT_SYNC_UW_MISS,
        CNT_SYNC_SLIP,
        CNT_SYNC_HDR_FAIL,
        CNT_SYNC_HDR_MISM,
        CNT_SYNC_LOCK_LOSS
    };
    logic [31:0] sync_before[5], sync_after[5];
    rdm_dpi_set_esn0(points[p], 1);
    wait_frames(3, frame_cycles());
    rdm_dpi_sb_clear();
    rdm_dpi_frx_clear();
    foreach (sync_counters[i]) read_counter(sync_counters[i], sync_before[i]);
    wait_frames(int'((2 * symbols + 2 * data_len - 1) / (2 * data_len)), frame_cycles());
    foreach (sync_counters[i]) read_counter(sync_counters[i], sync_after[i]);
    bits = rdm_dpi_sb_get("bits");
    bit_errors = rdm_dpi_sb_get("bit_errors");
    frames = rdm_dpi_sb_get("frames");
    lost = rdm_dpi_sb_get("lost");
    unmatched = rdm_dpi_sb_get("unmatched");
    $display("frames at %4.1f dB, unique word %0d: %0d out, %0d lost, %0d unmatched", points[p],
             uw_len, frames, lost, unmatched);
    $display("synchronizer at %4.1f dB: %0d unique-word misses, %0d slips, %0d lock losses",
             points[p], sync_after[0] - sync_before[0], sync_after[1] - sync_before[1],
             sync_after[4] - sync_before[4]);
    $display("headers at %4.1f dB: %0d failed, %0d mismatched", points[p],
             sync_after[2] - sync_before[2], sync_after[3] - sync_before[3]);
    if (no_loss && (lost != 0 || unmatched != 0))
      fail($sformatf(
           "%0d frames lost and %0d unmatched at %.1f dB in lock", lost, unmatched, points[p]));
    ber = real'(bit_errors) / real'(bits);
    theory = rdm_dpi_theory_ber(points[p]);
    loss = points[p] - rdm_dpi_esn0_for_ber(ber);
    $display("%s: ber es/n0 %4.1f dB: %0d bits, ber %.4e, theory %.4e, loss %.3f dB", run_name, points[p], bits,
             ber, theory, loss);
    $display("floating-point receiver at %4.1f dB: ber %.4e, zero llrs %0d", points[p],
             rdm_dpi_frx_get("ber"), rdm_dpi_sb_get("zero_llrs"));
    if (rdm_dpi_sb_get("structure_errors") != 0) fail("ber: frame structure errors");
    if (loss > 0.2 || loss < -0.2)
      fail($sformatf("ber at %.1f dB is %.3f dB from theory", points[p], loss));
  end
endtask

// channel symbols consumed by the sample input so far
function automatic real input_symbols();
  return rdm_dpi_symbols_at(real'(rdm_dpi_samples()));
endfunction

// until the input has reached a fraction of transmitted frame n
task automatic wait_input_frame(longint n, real fraction);
  longint limit;
  limit = 64 * longint'(frame_cycles());
  while (rdm_dpi_tx_frames() <= n && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  while (input_symbols() < real'(rdm_dpi_frame_first_symbol(n))
         + fraction * real'(rdm_dpi_frame_length()) && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  if (limit == 0) fail($sformatf("input never reached frame %0d", n));
endtask

task automatic commit_now();
  apb.write(REG_CTRL, CTRL_COMMIT);
endtask

// lock points in channel symbols, from LOCK and FLL_STATE polled over APB
real timing_lock_at;
real carrier_lock_at;

task automatic watch_lock(real until_symbols);
  logic [31:0] lock, fll;
  bit timing_was, carrier_was;
  timing_lock_at = -1.0;
  carrier_lock_at = -1.0;
  timing_was = 1'b0;
  carrier_was = 1'b0;
  while (input_symbols() < until_symbols) begin
    bit timing_now, carrier_now;
    apb.read(REG_LOCK, lock);
    apb.read(REG_FLL_STATE, fll);
    timing_now  = lock[0];
    carrier_now = lock[1] && fll[1];
    if (timing_now && !timing_was) timing_lock_at = input_symbols();
    if (!timing_now) timing_lock_at = -1.0;
    if (carrier_now && !carrier_was) carrier_lock_at = input_symbols();
    if (!carrier_now) carrier_lock_at = -1.0;
    timing_was  = timing_now;
    carrier_was = carrier_now;
    repeat (32) @(posedge clk);
  end
endtask

function automatic void check_lock_points(string what, real limit);
  $display("%s %s: timing lock at %.0f symbols, carrier lock at %.0f symbols (target %.0f)", run_name, what,
           timing_lock_at, carrier_lock_at, limit);
  $display("carrier lock is frame lock with pilot interpolation enabled (FLL_STATE.INTERP_EN)");
  if (timing_lock_at < 0.0) fail($sformatf("%s: timing not locked", what));
  else if (timing_lock_at > limit)
    fail($sformatf("%s: timing lock after %.0f symbols", what, timing_lock_at));
  if (carrier_lock_at < 0.0) fail($sformatf("%s: carrier not locked", what));
  else if (carrier_lock_at > limit)
    fail($sformatf("%s: carrier lock after %.0f symbols", what, carrier_lock_at));
endfunction

// frames delivered, none lost, damaged or malformed, bit errors allowed with noise
function automatic void check_delivered(string what, longint min_frames);
  longint frames, structure, unmatched, lost, bits, bit_errors;
  frames = rdm_dpi_sb_get("frames");
  structure = rdm_dpi_sb_get("structure_errors");
  unmatched = rdm_dpi_sb_get("unmatched");
  lost = rdm_dpi_sb_get("lost");
  bits = rdm_dpi_sb_get("bits");
  bit_errors = rdm_dpi_sb_get("bit_errors");
  $display("%s: %0d frames, %0d lost, %0d unmatched, %0d structure errors, ber %.3e", what, frames,
           lost, unmatched, structure, bits > 0 ? real'(bit_errors) / real'(bits) : 0.0);
  if (frames < min_frames)
    fail($sformatf("%s: %0d frames, at least %0d expected", what, frames, min_frames));
  if (structure != 0 || unmatched != 0 || lost != 0) fail($sformatf("%s: frames lost or damaged", what));
endfunction

function automatic real report_mer(string what);
  real mer;
  mer = rdm_dpi_mer_get("mer");
  $display("%s %s: mer %.2f dB over %0d frames (worst frame %.2f dB, after a gain fit %.2f dB, last segments %.2f dB)",
           run_name, what, mer, longint'(rdm_dpi_mer_get("frames")), rdm_dpi_mer_get("mer_worst_frame"),
           rdm_dpi_mer_get("mer_fit"), rdm_dpi_mer_get("mer_last_segment"));
  $display("%s %s: after a complex gain fit %.2f dB, mean phase offset %.3f degrees", run_name,
           what, rdm_dpi_mer_get("mer_phase_fit"), rdm_dpi_mer_get("phase_deg"));
  if (rdm_dpi_mer_get("frames") < 1) fail($sformatf("%s: no frame measured for mer", what));
  return mer;
endfunction

// timing error of a mer window against the channel's true delay
function automatic void report_window_timing(string what);
  $display("%s %s: timing error rms %.5f T, mean %.5f T over %0d symbols", run_name, what,
           rdm_dpi_timing_get("rms"), rdm_dpi_timing_get("mean"),
           longint'(rdm_dpi_timing_get("count")));
endfunction

// mer and timing error of consecutive windows, to tell a drift of the chain from a change
task automatic mer_windows(int windows, int frames);
  real lo, hi;
  lo = 1e9;
  hi = -1e9;
  for (int w = 0; w < windows; w++) begin
    real mer;
    rdm_dpi_mer_clear();
    rdm_dpi_timing_clear();
    wait_frames(frames, frame_cycles());
    mer = rdm_dpi_mer_get("mer");
    $display("%s window %0d of %0d frames: mer %.2f dB (gain fit %.2f, complex fit %.2f, phase %.3f degrees, worst frame %.2f), timing error rms %.5f T, mean %.5f T",
             run_name, w, frames, mer, rdm_dpi_mer_get("mer_fit"), rdm_dpi_mer_get("mer_phase_fit"),
             rdm_dpi_mer_get("phase_deg"), rdm_dpi_mer_get("mer_worst_frame"),
             rdm_dpi_timing_get("rms"), rdm_dpi_timing_get("mean"));
    if (mer < lo) lo = mer;
    if (mer > hi) hi = mer;
  end
  $display("%s: %0d windows of %0d frames, mer %.2f to %.2f dB", run_name, windows, frames, lo, hi);
endtask

// acquisition from 200 ppm and 1% carrier offset at 6 dB, qpsk, pilots every 1,024
task automatic test_acquire();
  real limit;
  longint after;
  logic [31:0] fails_before, fails_after, slips_before, slips_after;
  limit = 20000.0;
  watch_lock(2.0 * limit);
  check_lock_points("acquisition", limit);
  after = 6;
  void'($value$plusargs("after_frames=%d", after));
  rdm_dpi_sb_restart();
  read_counter(CNT_SYNC_HDR_FAIL, fails_before);
  read_counter(CNT_TRACK_SLIP, slips_before);
  wait_frames(after, frame_cycles());
  read_counter(CNT_SYNC_HDR_FAIL, fails_after);
  read_counter(CNT_TRACK_SLIP, slips_after);
  check_delivered("after lock", after - 1);
  $display("after lock: %0d header failures, %0d cycle slips over %0d frames",
           fails_after - fails_before, slips_after - slips_before, after);
  if (fails_after != fails_before) fail("header failure after lock");
  if (slips_after != slips_before) fail("cycle slip after lock");
  $display("%s: ber after lock at %.1f dB: %.4e, theory %.4e", run_name, esn0_db,
           real'(rdm_dpi_sb_get("bit_errors")) / real'(rdm_dpi_sb_get("bits") + 1),
           rdm_dpi_theory_ber(esn0_db));
endtask

// pull-in from the carrier offset of the run, then clean frames
task automatic test_pullin();
  real limit;
  limit = 60000.0;
  void'($value$plusargs("lock_limit=%f", limit));
  watch_lock(limit);
  if (carrier_lock_at < 0.0) fail("pull-in: carrier not locked");
  $display("%s: timing lock at %.0f symbols, carrier lock at %.0f symbols (run limit %.0f)",
           run_name, timing_lock_at, carrier_lock_at, limit);
  rdm_dpi_sb_restart();
  wait_frames(4, frame_cycles());
  check_clean("after pull-in", 3);
endtask

// frames of the run's modulation end to end, llrs checked against the model at the demapper
task automatic test_frames();
  longint frames, warm;
  frames = 6;
  warm = 8;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("warm_frames=%d", warm));
  wait_frames(int'(warm), frame_cycles());
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  mer_on = 1'b1;
  wait_frames(int'(frames), frame_cycles());
  mer_on = 1'b0;
  if ($test$plusargs("allow_errors")) check_delivered("frames", frames - 1);
  else check_clean("frames", frames - 1);
  void'(report_mer("frames"));
  $display("demapper beats checked against the model: %0d", dm_checked);
  if (dm_checked == 0) fail("no demapper beat checked");
  if (rdm_dpi_sb_get("pad_errors") != 0) fail("unused llr slots not zero");
endtask

// a mer bound on the final soft symbols, after lock (noiseless target 38 dB)
task automatic test_mer();
  real bound, mer;
  longint frames;
  bound = 38.0;
  frames = 4;
  void'($value$plusargs("mer_bound=%f", bound));
  void'($value$plusargs("frames=%d", frames));
  wait_frames(10, frame_cycles());
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  rdm_dpi_timing_clear();
  mer_on = 1'b1;
  timing_on = 1'b1;
  wait_frames(int'(frames), frame_cycles());
  mer_on = 1'b0;
  timing_on = 1'b0;
  if ($test$plusargs("allow_errors")) check_delivered("mer run", frames - 1);
  else check_clean("mer run", frames - 1);
  mer = report_mer("mer");
  report_window_timing("mer");
  begin
    int windows, window_frames;
    windows = 0;
    window_frames = 4;
    void'($value$plusargs("window_frames=%d", window_frames));
    if ($value$plusargs("mer_windows=%d", windows) && windows > 0) begin
      mer_on = 1'b1;
      timing_on = 1'b1;
      mer_windows(windows, window_frames);
      mer_on = 1'b0;
      timing_on = 1'b0;
    end
  end
  begin
    logic [31:0] sats[6];
    int sites[6] = '{5, 6, 7, 21, 37, 41};
    foreach (sites[i]) read_counter(sites[i], sats[i]);
    $display("%s: saturations derot %0d, mfilt out %0d, mfilt gain %0d, carrier %0d, track %0d, eq %0d",
             run_name, sats[0], sats[1], sats[2], sats[3], sats[4], sats[5]);
  end
  if ($test$plusargs("last_segment")) mer = rdm_dpi_mer_get("mer_last_segment");
  $display("%s: mer %.2f dB against a bound of %.1f dB", run_name, mer, bound);
  if (mer < bound) fail($sformatf("mer %.2f dB below %.1f dB", mer, bound));
endtask

// dr11, pilots off with a residual frequency offset, no cycle slip
task automatic test_dr11();
  logic [31:0] slips_before, slips_after;
  real mer;
  longint frames;
  frames = 8;
  void'($value$plusargs("frames=%d", frames));
  wait_frames(8, frame_cycles());
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  read_counter(CNT_TRACK_SLIP, slips_before);
  mer_on = 1'b1;
  wait_frames(int'(frames), frame_cycles());
  mer_on = 1'b0;
  read_counter(CNT_TRACK_SLIP, slips_after);
  check_delivered("dr11", frames - 1);
  mer = report_mer("dr11");
  $display("%s: %0d cycle slips over %0d frames", run_name, slips_after - slips_before, frames);
  if (slips_after != slips_before) fail("dr11: cycle slip counted");
  // the mer is bounded by the channel's es/n0, less 1 dB of implementation loss
  if (mer < esn0_db - 1.0) fail($sformatf("dr11: mer %.2f dB at es/n0 %.1f dB", mer, esn0_db));
endtask

// dr7, a modulation change between frames with data length 4 mod 8
task automatic test_dr7();
  longint n0;
  int ahead;
  real at;
  int next_mod;
  int pre;
  int second_mod;
  bit second;
  logic [15:0] next_ring1, next_ring2;
  logic [31:0] next_eq_ctrl;
  bit eq_change;
  string next_key;
  longint waited, errors_before;
  logic [31:0] status, first_status;
  next_mod = int'(MOD_8PSK);
  pre = 4;
  void'($value$plusargs("next_modulation=%d", next_mod));
  void'($value$plusargs("pre_frames=%d", pre));
  second = $value$plusargs("second_mod=%d", second_mod);
  wait_frames(pre, frame_cycles());
  rdm_dpi_sb_restart();

  // the channel switches at frame n0. The block takes the first frame start that the
  // synchronizer has not armed yet, and it arms one frame ahead, so the request is made
  // while the synchronizer is in frame n0 - 2, about 670 symbols behind the input.
  n0 = rdm_dpi_tx_frames() + 2;
  ahead = 2;
  at = 0.8;
  void'($value$plusargs("commit_ahead=%d", ahead));
  void'($value$plusargs("commit_at=%f", at));
  wait_input_frame(n0 - 1, 0.0);
  rdm_dpi_frame_set("modulation", next_mod);
  next_ring1 = ring1;
  next_ring2 = ring2;
  void'($value$plusargs("next_ring1=%h", next_ring1));
  void'($value$plusargs("next_ring2=%h", next_ring2));
  rdm_dpi_frame_set("ring1", longint'(next_ring1));
  rdm_dpi_frame_set("ring2", longint'(next_ring2));
  ring1 = next_ring1;
  ring2 = next_ring2;
  rdm_dpi_frame_apply();
  wait_input_frame(n0 - ahead, at);
  apb.write(REG_FRAME_MODE, {11'h0, 5'(pilot_code), 7'h0, 1'(pilot_en), 6'h0, 2'(next_mod)});
  // settings of the other group committed with the frame set
  eq_change = $value$plusargs("next_eq_ctrl=%h", next_eq_ctrl);
  if (eq_change) apb.write(REG_EQ_CTRL, next_eq_ctrl);
  if ($test$plusargs("next_ring1") || $test$plusargs("next_ring2")) begin
    apb.write(REG_DEMAP_RING, {ring2, ring1});
    apb.write(REG_EQ_RADIUS, 32'(rdm_dpi_cma_radius(next_mod, int'(ring1), int'(ring2))));
  end
  commit_now();

  // A second commit of the frame set, requested as soon as the first has flipped the bank,
  // must wait until the frames before n0 have left the demapper with the old bank.
  if (second) begin
    apb.read(REG_COMMIT_STATUS, first_status);
    status = first_status;
    while (status[2] == first_status[2]) apb.read(REG_COMMIT_STATUS, status);
    apb.write(REG_FRAME_MODE, {11'h0, 5'(pilot_code), 7'h0, 1'(pilot_en), 6'h0, 2'(second_mod)});
    commit_now();
    $display("dr7: second commit to modulation %0d requested at cycle %0d, COMMIT_STATUS 0x%08h",
             second_mod, cycle, status);
  end

  // An equalizer change restarts the adaptation at n0, so only the frames before n0 must be
  // clean. They are counted once the scoreboard has matched frame n0 - 1.
  if (eq_change) begin
    waited = 0;
    while (rdm_dpi_sb_get("last_number") < n0 - 1 && waited < 20 * longint'(frame_cycles())) begin
      @(posedge clk);
      waited++;
    end
    errors_before = rdm_dpi_sb_get("bit_errors") + rdm_dpi_sb_get("structure_errors")
        + rdm_dpi_sb_get("unmatched") + rdm_dpi_sb_get("lost");
    $display("dr7: equalizer change at frame %0d, %0d frames up to frame %0d, %0d errors in them",
             n0, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("last_number"), errors_before);
    if (rdm_dpi_sb_get("last_number") < n0 - 1) fail("dr7: frame before the change not delivered");
    if (errors_before != 0) fail("dr7: frames before the equalizer change not clean");
  end
  wait_frames(5, frame_cycles());
  apb.read(REG_COMMIT_STATUS, status);
  for (int k = 0; k < 20 && (status[0] || status[3] || !status[1]); k++) begin
    wait_frames(1, frame_cycles());
    apb.read(REG_COMMIT_STATUS, status);
  end
  // short frames need more than five frames for the new modulation to reach the port
  next_key = next_mod == 1 ? "frames_8psk" : next_mod == 2 ? "frames_16apsk" : "frames_32apsk";
  for (int k = 0; k < 20 && rdm_dpi_sb_get(next_key) == 0; k++) wait_frames(1, frame_cycles());
  $display("dr7: channel switched to modulation %0d at frame %0d, COMMIT_STATUS 0x%08h", next_mod,
           n0, status);
  $display("dr7: %0d qpsk frames and %0d frames of the new modulation", rdm_dpi_sb_get("frames_qpsk"),
           rdm_dpi_sb_get(next_key));
  if (status[0] || status[3] || !status[1])
    fail($sformatf("dr7: commits not done, COMMIT_STATUS 0x%08h", status));
  if (!eq_change) check_clean("dr7", 4);
  if (!eq_change && (rdm_dpi_sb_get("frames_qpsk") == 0
      || rdm_dpi_sb_get("frames") == rdm_dpi_sb_get("frames_qpsk")))
    fail("dr7: frames of both modulations expected");
  if (dm_checked == 0) fail("no demapper beat checked");
endtask

// apsk cycle slip, the channel turns the phase by a quarter turn in mid-frame
task automatic test_slip();
  logic [31:0] slips_before, slips_after, aborts_before, aborts_after;
  longint n0, lost, aborted;
  real step;
  step = 90.0;
  void'($value$plusargs("step_deg=%f", step));
  wait_frames(6, frame_cycles());
  rdm_dpi_sb_restart();
  read_counter(CNT_TRACK_SLIP, slips_before);
  read_counter(CNT_OBUF_FRAME_ABORT, aborts_before);
  n0 = rdm_dpi_tx_frames() + 1;
  rdm_dpi_phase_step(n0, uw_len + HDR_SYMS + data_len / 2, step * 3.14159265358979 / 180.0);
  wait_frames(6, frame_cycles());
  read_counter(CNT_TRACK_SLIP, slips_after);
  read_counter(CNT_OBUF_FRAME_ABORT, aborts_after);
  lost = rdm_dpi_sb_get("lost");
  aborted = rdm_dpi_sb_get("aborted");
  $display("%s: step of %.1f degrees in frame %0d, %0d slips counted, %0d frames lost, %0d aborted",
           run_name, step, n0, slips_after - slips_before, lost, aborted);
  $display("slip: %0d frames delivered, %0d bit errors, %0d unmatched", rdm_dpi_sb_get("frames"),
           rdm_dpi_sb_get("bit_errors"), rdm_dpi_sb_get("unmatched"));
  if (!rdm_dpi_phase_step_done()) fail("slip: the channel never reached the phase step");
  if (slips_after == slips_before) fail("slip: no cycle slip counted");
  // a flagged frame matches no transmitted frame, so it is also one of the lost
  if (lost != 1 || aborted > 1) fail("slip: the damaged frame was neither dropped nor flagged alone");
  if (rdm_dpi_sb_get("bit_errors") != 0 || rdm_dpi_sb_get("unmatched") != 0
      || rdm_dpi_sb_get("structure_errors") != 0)
    fail("slip: a damaged frame was delivered as good");
  if (rdm_dpi_sb_get("frames") < 4) fail("slip: too few clean frames after the slip");
endtask

// equalizer taps through EQ_TAP_SEL and EQ_TAP
task automatic read_taps(output logic [31:0] taps[EQ_TAPS]);
  for (int k = 0; k < EQ_TAPS; k++) begin
    apb.write(REG_EQ_TAP_SEL, 32'(k));
    apb.read(REG_EQ_TAP, taps[k]);
  end
endtask

function automatic int main_tap(logic [31:0] taps[EQ_TAPS]);
  int best;
  longint best_power;
  best = 0;
  best_power = -1;
  for (int k = 0; k < EQ_TAPS; k++) begin
    longint p;
    p = longint'(signed'(taps[k][31:16])) ** 2 + longint'(signed'(taps[k][15:0])) ** 2;
    if (p > best_power) begin
      best_power = p;
      best = k;
    end
  end
  return best;
endfunction

// equalizer convergence from centred taps, cma then decision-directed
task automatic test_eq_converge();
  logic [31:0] state;
  logic [31:0] taps[EQ_TAPS];
  real bound, mer;
  longint limit;
  bound = 30.0;
  void'($value$plusargs("mer_bound=%f", bound));
  limit = 60;
  void'($value$plusargs("converge_frames=%d", limit));
  read_taps(taps);
  $display("eq: main tap %0d at the start", main_tap(taps));
  state = 0;
  for (int i = 0; i < limit && !state[0]; i++) begin
    wait_frames(1, frame_cycles());
    apb.read(REG_EQ_STATE, state);
  end
  $display("eq: EQ_STATE 0x%08h after %0d frames", state, llr_sink.frames);
  if (!state[0]) fail("eq: no switch to decision-directed");
  wait_frames(4, frame_cycles());
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  mer_on = 1'b1;
  wait_frames(4, frame_cycles());
  mer_on = 1'b0;
  check_clean("eq converged", 3);
  mer = report_mer("eq converged");
  read_taps(taps);
  $display("eq: main tap %0d after convergence", main_tap(taps));
  if (mer < bound) fail($sformatf("eq: mer %.2f dB below %.1f dB", mer, bound));
endtask

// one pass of the fade run, the fade replaced by full gain in the reference pass
task automatic fade_pass(longint fade, int window, bit faded, output real mer_before,
                         output real mer_after, output int main_before, output int main_after);
  logic [31:0] taps[EQ_TAPS];
  string tag;
  tag = faded ? "" : "reference, ";
  wait_frames(12, frame_cycles());
  rdm_dpi_mer_clear();
  mer_on = 1'b1;
  wait_frames(window, frame_cycles());
  mer_before = report_mer({tag, "before the fade"});
  read_taps(taps);
  main_before = main_tap(taps);
  rdm_dpi_fade(faded ? 0.0 : 1.0);
  repeat (fade) @(posedge clk);
  rdm_dpi_fade(1.0);
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  wait_frames(12, frame_cycles());

  // frames may be lost while the loops settle again, but none is delivered damaged
  $display("fade: %srecovery, %0d frames delivered, %0d lost, %0d bit errors, %0d unmatched", tag,
           rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("lost"), rdm_dpi_sb_get("bit_errors"),
           rdm_dpi_sb_get("unmatched"));
  if (rdm_dpi_sb_get("bit_errors") != 0 || rdm_dpi_sb_get("unmatched") != 0
      || rdm_dpi_sb_get("structure_errors") != 0)
    fail("fade: a damaged frame was delivered as good during recovery");
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  wait_frames(window, frame_cycles());
  mer_on = 1'b0;
  check_clean({tag, "after the fade"}, window - 1);
  mer_after = report_mer({tag, "after the fade"});
  read_taps(taps);
  main_after = main_tap(taps);
endtask

// r2, the signal fades with valid high and returns
// The noiseless MER drifts by about a decibel over the frames of the run without any fade, so
// the MER after the fade is compared with that of the same frames in a reference pass, which
// restarts the channel and the block and runs the same symbols without the fade.
task automatic test_fade();
  int main_before, main_after, ref_main_before, ref_main_after;
  real mer_before, mer_after, ref_before, ref_after;
  longint fade;
  int window;
  fade = 3000;
  window = 16;
  void'($value$plusargs("fade_cycles=%d", fade));
  void'($value$plusargs("window_frames=%d", window));
  fade_pass(fade, window, 1'b0, ref_before, ref_after, ref_main_before, ref_main_after);
  smp.enable = 1'b0;
  @(posedge clk);
  rdm_dpi_start();
  reset_block(10);
  @(posedge clk);
  program_block();
  smp.enable = 1'b1;
  fade_pass(fade, window, 1'b1, mer_before, mer_after, main_before, main_after);
  $display("%s: main tap %0d before and %0d after, mer %.2f and %.2f dB", run_name, main_before,
           main_after, mer_before, mer_after);
  $display("%s: reference without the fade, main tap %0d and %0d, mer %.2f and %.2f dB", run_name,
           ref_main_before, ref_main_after, ref_before, ref_after);
  $display("%s: mer after the fade %.2f dB against %.2f dB on the same frames without it", run_name,
           mer_after, ref_after);
  if (ref_before != mer_before)
    fail("fade: the passes differ before the fade, so the reference does not apply");
  if (main_after != main_before) fail("fade: the equalizer settled on another main tap");
  if (mer_after < ref_after - 1.0) fail("fade: mer more than 1 dB below the reference after the fade");
endtask

// mode switch and tap freeze under traffic
task automatic test_eq_modes();
  logic [31:0] taps_a[EQ_TAPS], taps_b[EQ_TAPS];
  logic [31:0] state;
  wait_frames(12, frame_cycles());
  rdm_dpi_sb_restart();

  // forced cma, forced decision-directed, then auto again
  foreach (eq_mode_list[i]) begin
    apb.write(REG_EQ_CTRL, {eq_ctrl[31:2], 2'(eq_mode_list[i])});
    commit_now();
    wait_frames(3, frame_cycles());
    apb.read(REG_EQ_STATE, state);
    $display("eq mode %0d: EQ_STATE 0x%08h", eq_mode_list[i], state);
    if (eq_mode_list[i] == int'(EQ_CMA) && state[0]) fail("eq: decision-directed in forced cma");
    if (eq_mode_list[i] == int'(EQ_DD) && !state[0]) fail("eq: cma in forced decision-directed");
  end

  // frozen taps stay put
  apb.write(REG_EQ_CTRL, {eq_ctrl[31:3], 1'b1, eq_ctrl[1:0]});
  commit_now();
  // in lock the freeze applies at a frame boundary, so the first read waits for it
  for (int i = 0; i < 64; i++) begin
    apb.read(REG_EQ_STATE, state);
    if (state[2]) break;
    repeat (frame_cycles() / 8) @(posedge clk);
  end
  if (!state[2]) fail($sformatf("eq: freeze not applied, EQ_STATE 0x%08h", state));
  read_taps(taps_a);
  wait_frames(3, frame_cycles());
  read_taps(taps_b);
  apb.read(REG_EQ_STATE, state);
  if (!state[2]) fail($sformatf("eq: EQ_STATE 0x%08h not frozen", state));
  foreach (taps_a[k])
  if (taps_a[k] != taps_b[k])
    fail($sformatf("eq: tap %0d moved while frozen, 0x%08h to 0x%08h", k, taps_a[k], taps_b[k]));
  apb.write(REG_EQ_CTRL, eq_ctrl);
  commit_now();
  wait_frames(3, frame_cycles());
  check_clean("eq modes", 12);
endtask
int eq_mode_list[3] = '{int'(EQ_CMA), int'(EQ_DD), int'(EQ_AUTO)};

// reset in mid-adaptation, then the block acquires again
task automatic test_eq_reset();
  logic [31:0] state;
  wait_frames(2, frame_cycles());
  repeat (frame_cycles() / 2) @(posedge clk);
  reset_block(5);
  rdm_dpi_sb_cut();
  apb.read(REG_EQ_STATE, state);
  $display("eq: EQ_STATE 0x%08h after the reset", state);
  if (state[0] || state[2]) fail("eq: state not cleared by the reset");
  program_block();
  wait_frames(16, frame_cycles());
  rdm_dpi_sb_restart();
  wait_frames(4, frame_cycles());
  check_clean("after the reset", 3);
endtask

`include "rdm_tb_ctrl.svh"

initial begin
  bit found;
  longint unsigned frames;
  real ppm;
  real phase;
  cycle = 0;
  rst_n = 1'b0;
  probes_on = 1'b1;
  timing_on = 1'b0;
  obuf_check_on = 1'b1;
  units_on = !$test$plusargs("no_units");
  if (!$value$plusargs("test=%s", test_name)) test_name = "qpsk";
  if (!$value$plusargs("run=%s", run_name)) run_name = test_name;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;

  check_register_map();
  apb = new(apb_if);
  smp = new(smp_if, LANES, seed);
  llr_sink = new(llr_if, "llr", 1'b1, seed + 17);
  apb.idle();
  smp.idle();

  // frame format and channel
  uw_len = 32;
  uw = 64'h1ACFFC1D;
  data_len = 2048;
  pilot_en = 0;
  pilot_code = 31;
  void'($value$plusargs("uw_len=%d", uw_len));
  void'($value$plusargs("uw=%h", uw));
  void'($value$plusargs("data_len=%d", data_len));
  void'($value$plusargs("pilot_en=%d", pilot_en));
  void'($value$plusargs("pilot_code=%d", pilot_code));
  modulation = int'(MOD_QPSK);
  ring1 = DEMAP_RING_RESET[15:0];
  ring2 = DEMAP_RING_RESET[31:16];
  eq_ctrl = EQ_CTRL_RESET;
  void'($value$plusargs("modulation=%d", modulation));
  void'($value$plusargs("ring1=%h", ring1));
  void'($value$plusargs("ring2=%h", ring2));
  void'($value$plusargs("eq_ctrl=%h", eq_ctrl));
  rdm_dpi_frame_set("modulation", modulation);
  // the channel builds its constellation from the register values themselves
  rdm_dpi_frame_set("ring1", longint'(ring1));
  rdm_dpi_frame_set("ring2", longint'(ring2));
  loop_bnt_set = $value$plusargs("bnt=%f", loop_bnt);
  void'($value$plusargs("sync_search=%h", sync_search));
  void'($value$plusargs("sync_check=%h", sync_check));
  rdm_dpi_frame_set("uw_len", uw_len);
  rdm_dpi_frame_set("uw", longint'(uw));
  rdm_dpi_frame_set("data_len", data_len);
  rdm_dpi_frame_set("pilot_en", pilot_en);
  rdm_dpi_frame_set("pilot_code", pilot_code);
  rdm_dpi_frame_set("seed", seed);
  rdm_dpi_chan_set("sps", 2.4);
  void'($value$plusargs("rolloff=%f", rolloff));
  rdm_dpi_chan_set("rolloff", rolloff);
  rdm_dpi_chan_set("seed", seed);
  rdm_dpi_chan_set("level", 512.0);
  esn0_db = 20.0;
  void'($value$plusargs("esn0=%f", esn0_db));
  rdm_dpi_chan_set("esn0_db", esn0_db);
  rdm_dpi_chan_set("noise_en", $test$plusargs("noiseless") ? 0.0 : 1.0);
  begin
    real value;
    if ($value$plusargs("cfo=%f", value)) rdm_dpi_chan_set("cfo", value);
    if ($value$plusargs("allpass=%f", value)) rdm_dpi_chan_set("allpass", value);
    if ($value$plusargs("echo_gain=%f", value)) rdm_dpi_chan_set("echo_gain", value);
    if ($value$plusargs("echo_phase=%f", value)) rdm_dpi_chan_set("echo_phase", value);
    if ($value$plusargs("echo_delay=%f", value)) rdm_dpi_chan_set("echo_delay", value);
  end
  ppm = 0.0;
  if ($value$plusargs("ppm=%f", ppm)) rdm_dpi_chan_set("ppm", ppm);
  phase = 0.3;
  void'($value$plusargs("phase=%f", phase));
  rdm_dpi_chan_set("phase", phase);
  rdm_dpi_chan_set("frx", (test_name == "timing" || test_name == "ber") ? 1.0 : 0.0);
  rdm_dpi_start();
  load_coefficients();

  fork
    smp.run();
    llr_sink.run();
  join_none

  // the block is configured before the converter starts, except in the reset test
  if (test_name != "reset") begin
    reset_block(10);
    @(posedge clk);
    if (test_name == "ber") rdm_dpi_set_esn0(10.0, 1);
    program_block();
    smp.enable = 1'b1;
  end

  case (test_name)
    "reset": test_reset();
    "qpsk": test_qpsk();
    "backpressure": test_backpressure();
    "timing": test_timing();
    "ber": test_ber();
    "acquire": test_acquire();
    "pullin": test_pullin();
    "frames": test_frames();
    "mer": test_mer();
    "dr11": test_dr11();
    "dr7": test_dr7();
    "slip": test_slip();
    "eq_converge": test_eq_converge();
    "fade": test_fade();
    "eq_modes": test_eq_modes();
    "eq_reset": test_eq_reset();
    default: begin
      ctrl_run(test_name, found);
      if (!found) fail($sformatf("unknown test %s", test_name));
    end
  endcase

  // also the frames of the acquisition, which the tests leave out of their scoreboard windows
  $display("frames without the abort flag that match no transmitted frame since the start: %0d",
           rdm_dpi_sb_get("unmatched_run"));
  if ($test$plusargs("no_unmatched") && rdm_dpi_sb_get("unmatched_run") != 0)
    fail("a frame without the abort flag matches no transmitted frame");

  report_boundaries();
  $display("%s: %0d cycles, %0d sample vectors, %0d LLR beats, %0d frames", test_name, cycle,
           smp.vectors, llr_sink.beats, llr_sink.frames);
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $fatal(1, "TEST FAILED (%0d errors)", errors);
  end
end
