// port-level frame check of the LLR stream, written for cut and dropped frames
typedef struct {
  logic [FRAME_ID_W-1:0] id;
  int beats;
  logic [255:0] data[$];
} ctl_in_frame_t;
ctl_in_frame_t ctl_in_frames[$];
int ctl_port_frame;
int ctl_port_beat;
int ctl_port_fill;
longint ctl_port_frames;
longint ctl_port_aborts;
longint ctl_port_cut_beats;

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_in_frames.delete();
    ctl_port_frame = -1;
    ctl_port_beat  = 0;
  end else begin
    // a frame refused at the buffer leaves nothing on the port
    if (u_dut.u_top.u_obuf.o_evt.frame_drop && ctl_in_frames.size() != 0) begin
      void'(ctl_in_frames.pop_back());
      if (ctl_port_frame >= ctl_in_frames.size()) ctl_port_frame = -1;
    end
    if (u_dut.u_top.u_obuf.i_valid) begin
      beat_info_t info;
      info = u_dut.u_top.u_obuf.i_info;
      if (info.first) begin
        ctl_in_frame_t f;
        f.data.delete();
        f.id = info.frame_id;
        f.beats = info.beats == 0 ? 1 : int'(info.beats);
        f.data.push_back(256'(u_dut.u_top.u_obuf.i_data));
        ctl_in_frames.push_back(f);
        // the buffer can hold hundreds of frames of a few symbols each
        if (ctl_in_frames.size() > 600) begin
          void'(ctl_in_frames.pop_front());
          if (ctl_port_frame >= 0) ctl_port_frame--;
        end
      end else if (ctl_in_frames.size() != 0 && ctl_in_frames[$].id == info.frame_id) begin
        // an aborted end marker becomes padding unless it is the last reserved beat
        if (!(info.last && info.aborted)
            || (ctl_in_frames[$].data.size() + 1 == ctl_in_frames[$].beats && info.count != 0))
          ctl_in_frames[$].data.push_back(256'(u_dut.u_top.u_obuf.i_data));
      end
    end

    if (llr_if.tvalid && llr_if.tready) begin
      bit ok;
      ok = 1'b1;
      if (ctl_port_beat == 0) begin
        // a frame on the port starts with the first beat of a recent frame
        ctl_port_frame = -1;
        ctl_port_fill  = 0;
        foreach (ctl_in_frames[i])
          if (ctl_port_frame < 0 && ctl_in_frames[i].data[0] == llr_if.tdata) ctl_port_frame = i;
        ok = ctl_port_frame >= 0;
        if (ok) begin
          // frames before it are gone
          repeat (ctl_port_frame) void'(ctl_in_frames.pop_front());
          ctl_port_frame = 0;
        end
      end else if (ctl_port_frame >= 0) begin
        if (ctl_port_beat < ctl_in_frames[ctl_port_frame].data.size() && ctl_port_fill == 0) begin
          ok = ctl_in_frames[ctl_port_frame].data[ctl_port_beat] == llr_if.tdata;
        end else begin
          ok = llr_if.tdata == '0;
          ctl_port_fill++;
        end
      end
      if (ctl_port_frame >= 0 && !llr_if.tlast && llr_if.tuser[4]) ok = 1'b0;
      ctl_port_beat++;
      if (llr_if.tlast) begin
        ctl_port_frames++;
        if (ctl_port_frame >= 0) begin
          ok = ok && ctl_port_beat == ctl_in_frames[ctl_port_frame].beats;
          ok = ok && (ctl_port_fill == 0 || llr_if.tuser[4]);
          if (llr_if.tuser[4]) begin
            ctl_port_aborts++;
            ctl_port_cut_beats += ctl_port_fill;
          end
          void'(ctl_in_frames.pop_front());
        end
        b_port.compare(ok, $sformatf(
                       "cycle %0d frame ends after %0d beats (%0d zero), abort %0d, %0d reserved",
                       cycle,
                       ctl_port_beat,
                       ctl_port_fill,
                       llr_if.tuser[4],
                       ctl_port_frame >= 0 ? ctl_in_frames.size() : -1
                       ));
        ctl_port_beat  = 0;
        ctl_port_frame = -1;
      end else if (!ok) begin
        b_port.compare(1'b0, $sformatf(
                       "cycle %0d beat %0d of a frame (user %h) differs from its input, %0d input beats, port data %h",
                       cycle,
                       ctl_port_beat - 1,
                       llr_if.tuser,
                       ctl_port_frame >= 0 ? ctl_in_frames[ctl_port_frame].data.size() : -1,
                       llr_if.tdata[63:0]
                       ));
      end
    end
  end
end

task automatic ctl_defaults();
  ctl_bnt = program_bnt(modulation, rolloff);
  // long enough that the drain before the counter check is no dropout
  ctl_dropout_limit = 65535;
  ctl_zero_gain = 1'b0;
  ctl_delay = 40.0;
  ctl_measure = 1'b0;
  ctl_soft_on = LANES == TM_LANES;
  ctl_front_ctrl = -1;
  void'($value$plusargs("front_ctrl=%h", ctl_front_ctrl));
  ctl_ramp = 0;
  if (test_name inside {"ctrl_dropout", "ctrl_irq", "ctrl_irq_rare", "ctrl_random", "ctrl_reset",
                        "ctrl_r1_sweep", "ctrl_first_check", "ctrl_dropout_jump"})
    ctl_dropout_limit = 1000;
  void'($value$plusargs("dropout_limit=%d", ctl_dropout_limit));
  if ($test$plusargs("no_probes")) probes_on = 1'b0;
endtask

// frames at the port, with room for the timing loop to lock first
task automatic ctl_frames(int frames, real lock_symbols);
  longint target, limit;
  target = llr_sink.frames + frames;
  limit = longint'(frames) * ctl_frame_clocks + longint'(lock_symbols * ctl_sps_in / real'(LANES))
      + 5000;
  while (llr_sink.frames < target && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  if (llr_sink.frames < target) begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    fail($sformatf("%0d frames expected at the LLR port, %0d seen, LOCK 0x%08h", frames,
                   llr_sink.frames - (target - frames), lock));
  end
endtask

// clean frames at the port that the channel began after a gap
// The frames still in the chain at the gap leave without a new acquisition, and at low word rates
// the two delay lines can hold three short frames, so only frames matched to a transmitted frame
// begun after the input returned are counted.
task automatic ctl_frames_after_gap(int frames, real lock_symbols);
  longint first, limit, clean;
  int seen;
  first = rdm_dpi_tx_frames();
  limit = longint'(frames) * ctl_frame_clocks + longint'(lock_symbols * ctl_sps_in / real'(LANES))
      + 5000;
  clean = rdm_dpi_sb_get("frames");
  seen = 0;
  while (seen < frames && limit > 0) begin
    @(posedge clk);
    limit--;
    if (rdm_dpi_sb_get("frames") != clean) begin
      clean = rdm_dpi_sb_get("frames");
      if (rdm_dpi_sb_get("last_number") >= first) seen++;
    end
  end
  if (seen < frames) begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    fail($sformatf("%0d clean frames begun after the gap expected at the LLR port, %0d seen, LOCK 0x%08h",
                   frames, seen, lock));
  end
endtask

// frames at the port after a stall beyond the buffer, counted from the end of the stall
// Each frame dropped whole at the buffer adds a frame to wait for, with one frame of room,
// because the frames behind it reach the port a frame later.
task automatic ctl_frames_after_stall(int frames);
  longint target, limit;
  int drops;
  target = llr_sink.frames + frames;
  limit = longint'(frames) * ctl_frame_clocks + 5000;
  drops = 0;
  while (llr_sink.frames < target && limit > 0) begin
    @(posedge clk);
    if (u_dut.u_top.u_obuf.o_evt.frame_drop) begin
      target++;
      limit += ctl_frame_clocks;
      drops++;
    end
    if (llr_sink.stall_left == 0) limit--;
  end
  if (llr_sink.frames < target) begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    fail($sformatf("%0d frames expected at the LLR port after the stall (%0d dropped at the buffer), %0d seen, LOCK 0x%08h",
                   frames + drops, drops, llr_sink.frames - (target - frames - drops), lock));
  end
endtask

task automatic ctl_irq_check(int bit_index, bit expected, string what);
  logic [31:0] status;
  apb.read(REG_IRQ_STATUS, status);
  if (status[bit_index] !== expected)
    fail($sformatf("IRQ_STATUS bit %0d is %0d after %s, %0d expected", bit_index,
                   status[bit_index], what, expected));
endtask

// rate of the run from +baud (Mbaud) and +stages, frames clean and timing error measured
task automatic ctl_test_rate();
  real baud;
  int stages, frames;
  real limit;
  real mer, mer_bound;
  baud   = 2400.0;
  stages = 0;
  frames = 6;
  limit  = 0.01;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("timing_limit=%f", limit));
  ctl_start(baud * 1e6, stages, esn0_db, ctl_bnt);
  ctl_frames(3, 20000.0);
  // the loop settles for 20 / B_L*T symbols before the measurement
  while (real'(ctl_ontime) < 20.0 / ctl_bnt) @(posedge clk);
  rdm_dpi_sb_clear();
  rdm_dpi_mer_clear();
  mer_on = 1'b1;
  ctl_measure_timing(frames, limit);
  mer_on = 1'b0;
  mer = report_mer("rate");
  if ($value$plusargs("mer_bound=%f", mer_bound) && mer < mer_bound)
    fail($sformatf("%.4g Mbaud: mer %.2f dB below %.2f dB", baud, mer, mer_bound));
  $display("%.4g Mbaud: %0d frames aborted at the port", baud, rdm_dpi_sb_get("aborted"));
  check_clean($sformatf("%.4g Mbaud", baud), frames - 1);
  begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    if (lock[1:0] != 2'b11 || lock[5:4] != 2'd2)
      fail($sformatf("LOCK reads 0x%08h with clean frames flowing", lock));
  end
  ctl_check_counters();
endtask

// instants exactly on lane boundaries and at the vector edge, with the loop correction at zero
task automatic ctl_test_corner();
  real sps_list[2] = '{2.5, 4.0};
  ctl_zero_gain = 1'b1;
  foreach (sps_list[i]) begin
    longint boundary_before;
    real r;
    // on-time instants at L + 2Hi in matched-filter samples, which are converter samples
    // 24 earlier, so the channel delay puts the symbol peaks on them
    r = real'(LANES - 24);
    r = r - sps_list[i] * $floor(r / sps_list[i]);
    ctl_delay = 40.0 + r;
    boundary_before = ctl_boundary_instants;
    ctl_start(CTL_CLOCK_HZ * real'(LANES) / sps_list[i], 0, 100.0, ctl_bnt);
    ctl_frames(3, 2000.0);
    rdm_dpi_sb_clear();
    // enough words for the synchronizer's position counter to wrap
    ctl_frames(i == 0 ? 32 : 4, 0.0);
    check_clean($sformatf("step %.2f", sps_list[i] / 2.0), i == 0 ? 31 : 3);
    $display("step %.2f: %0d instants exactly on a lane boundary", sps_list[i] / 2.0,
             ctl_boundary_instants - boundary_before);
    if (ctl_boundary_instants == boundary_before) fail("no instant landed exactly on a lane boundary");
  end
  if (ctl_last_lane_instants == 0) fail("no instant in the last lane");
endtask

// sample index at which symbol pos of the first frame after the given sample starts
function automatic real ctl_frame_sample(real after, int pos);
  longint frame;
  real period, start;
  period = rdm_ctrl_symbol_period();
  frame = longint'((after - rdm_ctrl_symbol_time(0)) / (period * rdm_dpi_frame_length())) + 1;
  return rdm_ctrl_symbol_time(frame * rdm_dpi_frame_length() + pos);
endfunction

// the converter stops for the given number of clocks from the vector that holds sample t,
// and the samples of that time are lost as on a real link
task automatic ctl_dropout_at(real t, int clocks);
  while (real'(rdm_dpi_samples()) + real'(LANES) < t) @(posedge clk);
  smp.hold_low = 1'b1;
  repeat (clocks) begin
    @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      int re, im;
      rdm_dpi_sample(re, im);
    end
  end
  smp.hold_low = 1'b0;
endtask

function automatic int ctl_field_pos(string where);
  int spacing;
  spacing = 32 * (pilot_code + 1);
  case (where)
    "uw": return uw_len - 2;
    "hdr": return uw_len + 48;
    "pilot": return uw_len + 96 + spacing + 16;
    "data_end": return uw_len + 96 + data_len + (pilot_en ? 32 * ((data_len - 1) / spacing) : 0) - 4;
    default: return uw_len + 96 + spacing / 2;
  endcase
endfunction

// dropouts in each field, during a stall, and after a frame received whole (R1)
task automatic ctl_test_dropout();
  string list[$];
  string where;
  logic [31:0] cnt_before, cnt_after, abort_before, abort_after, status, gear;
  real baud;
  int stages, gap;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  stages = 0;
  gap = 3000;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("gap=%d", gap));
  if ($value$plusargs("where=%s", where)) list.push_back(where);
  else list = '{"uw", "hdr", "data", "pilot", "stall", "data_end"};
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, stages, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_DROPOUT);
  foreach (list[i]) begin
    real t;
    longint frames_before;
    if (list[i] == "pilot" && !pilot_en) begin
      fail("dropout in a pilot block needs +pilot_en=1");
      continue;
    end
    rdm_dpi_sb_clear();
    read_counter(CNT_DROPOUT, cnt_before);
    read_counter(CNT_OBUF_FRAME_ABORT, abort_before);
    apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
    t = ctl_frame_sample(real'(rdm_dpi_samples()), ctl_field_pos(list[i]));
    frames_before = llr_sink.frames;
    if (list[i] == "stall") begin
      // output held through the dropout and past the buffer limit
      fork
        begin
          while (real'(rdm_dpi_samples()) + 4 * ctl_frame_clocks * LANES < t) @(posedge clk);
          llr_sink.stall(gap + 2 * int'(ctl_frame_clocks));
        end
      join_none
    end
    ctl_dropout_at(t, gap);
    @(negedge clk);
    if (u_dut.o_irq !== 1'b1) fail($sformatf("dropout in %s raised no interrupt", list[i]));
    @(posedge clk);
    // the front-end gear restarts on the dropout and is back at its first step
    apb.read(REG_FRONT_GEAR_STATE, gear);
    if (gear[16] || gear[11:8] != 4'd0)
      fail($sformatf("dropout in %s: front-end gear at step %0d, tracking %b", list[i], gear[11:8],
                     gear[16]));
    ctl_frames(4, 20000.0);
    read_counter(CNT_DROPOUT, cnt_after);
    read_counter(CNT_OBUF_FRAME_ABORT, abort_after);
    apb.read(REG_IRQ_STATUS, status);
    $display("dropout in %s: %0d frames out, %0d aborted at the port (counter %0d), %0d matched with %0d bit errors, %0d unmatched, %0d structure errors",
             list[i], llr_sink.frames - frames_before, rdm_dpi_sb_get("aborted"),
             abort_after - abort_before, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("bit_errors"),
             rdm_dpi_sb_get("unmatched"), rdm_dpi_sb_get("structure_errors"));
    if (cnt_after - cnt_before != 1)
      fail($sformatf("dropout in %s counted %0d times", list[i], cnt_after - cnt_before));
    if (!status[IRQ_DROPOUT]) fail($sformatf("dropout in %s left IRQ_STATUS.DROPOUT clear", list[i]));
    if (longint'(abort_after - abort_before) != rdm_dpi_sb_get("aborted"))
      fail($sformatf("dropout in %s: %0d aborted frames at the port, counter %0d", list[i],
                     rdm_dpi_sb_get("aborted"), abort_after - abort_before));
    // before its data the frame in reception is not admitted, and the frame before it ended
    // whole ahead of the gap
    if (rdm_dpi_sb_get("aborted") > ((list[i] == "uw" || list[i] == "hdr") ? 0 : 1))
      fail($sformatf("dropout in %s aborted %0d frames, %0d zero beats added", list[i],
                     rdm_dpi_sb_get("aborted"), ctl_port_cut_beats));
    if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
        || rdm_dpi_sb_get("bit_errors") != 0)
      fail($sformatf("dropout in %s: a frame after it is spliced, damaged or partial", list[i]));
    if (rdm_dpi_sb_get("frames") < 3) fail($sformatf("no re-acquisition after the dropout in %s", list[i]));
    // Restart the count without dropping the beats already taken. A frame may be on its way
    // through the port here, and a cut would score its rest as a partial frame.
    rdm_dpi_sb_restart();
  end
  ctl_r1();
endtask

// A dropout during which the carrier moves beyond the FLL's pull-in range, made by a step of
// the derotator frequency committed in the gap. The loop keeps its frequency over the gap, so
// the first pull-in estimate after it must withdraw the confirmed frequency, and every frame of
// the new pull-in must leave clean or aborted.
task automatic ctl_test_dropout_jump();
  real baud, jump, t;
  int gap, after;
  logic [31:0] freq;
  logic [31:0] abort_before, abort_after;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  jump = 0.015;
  gap = 3000;
  after = 3;
  void'($value$plusargs("jump=%f", jump));
  void'($value$plusargs("gap=%d", gap));
  void'($value$plusargs("after_frames=%d", after));
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  rdm_dpi_sb_clear();
  read_counter(CNT_OBUF_FRAME_ABORT, abort_before);
  apb.read(REG_DEROT_FREQ, freq);
  freq = freq + 32'($rtoi(jump / ctl_sps * 4294967296.0));
  apb.write(REG_DEROT_FREQ, freq);
  t = ctl_frame_sample(real'(rdm_dpi_samples()), uw_len + 96 + data_len / 2);
  fork
    ctl_dropout_at(t, gap);
    begin
      // out of frame lock in the gap, so the commit loads the frequency at once
      while (!smp.hold_low) @(posedge clk);
      repeat (gap / 2) @(posedge clk);
      apb.write(REG_CTRL, CTRL_COMMIT);
    end
  join
  ctl_frames_after_gap(after, 60000.0);
  read_counter(CNT_OBUF_FRAME_ABORT, abort_after);
  $display("carrier step of %.4f of the symbol rate in the gap: %0d frames clean, %0d aborted (counter %0d), %0d unmatched, %0d structure errors, %0d bit errors",
           jump, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("aborted"), abort_after - abort_before,
           rdm_dpi_sb_get("unmatched"), rdm_dpi_sb_get("structure_errors"),
           rdm_dpi_sb_get("bit_errors"));
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
      || rdm_dpi_sb_get("bit_errors") != 0)
    fail("a frame after the carrier step is spliced, damaged or partial");
  if (rdm_dpi_sb_get("aborted") == 0)
    fail("no frame of the new pull-in was closed as aborted");
endtask

// R1: frame E ends before the dropout and leaves whole, frame F is cut, nothing is spliced
task automatic ctl_r1();
  real t;
  longint frame_e, clean_at_gap, clean_after_gap;
  logic [31:0] abort_before, abort_after, drop_before, drop_after;
  rdm_dpi_sb_clear();
  ctl_frames(2, 0.0);
  read_counter(CNT_OBUF_FRAME_ABORT, abort_before);
  read_counter(CNT_OBUF_FRAME_DROP, drop_before);
  t = ctl_frame_sample(real'(rdm_dpi_samples()), uw_len + 96 + data_len / 3);
  frame_e = longint'((t - rdm_ctrl_symbol_time(0)) / (rdm_ctrl_symbol_period() * rdm_dpi_frame_length())) - 1;
  // frame E is still in the chain when the gap starts, and the flush pushes it out whole
  while (real'(rdm_dpi_samples()) + real'(LANES) < t) @(posedge clk);
  clean_at_gap = rdm_dpi_sb_get("frames");
  ctl_dropout_at(t, 3000);
  clean_after_gap = rdm_dpi_sb_get("frames");
  ctl_frames(4, 20000.0);
  read_counter(CNT_OBUF_FRAME_ABORT, abort_after);
  read_counter(CNT_OBUF_FRAME_DROP, drop_after);
  $display("R1: frame E %0d, %0d clean frames left during the gap, %0d matched in all with %0d bit errors, %0d unmatched, %0d structure errors, %0d aborted, abort counter %0d, drop counter %0d",
           frame_e, clean_after_gap - clean_at_gap, rdm_dpi_sb_get("frames"),
           rdm_dpi_sb_get("bit_errors"), rdm_dpi_sb_get("unmatched"),
           rdm_dpi_sb_get("structure_errors"), rdm_dpi_sb_get("aborted"),
           abort_after - abort_before, drop_after - drop_before);
  if (clean_after_gap == clean_at_gap) fail("R1: frame E did not leave whole during the gap");
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
      || rdm_dpi_sb_get("bit_errors") != 0)
    fail("R1: a frame around the dropout is spliced, damaged or partial");
  if (rdm_dpi_sb_get("aborted") + longint'(drop_after - drop_before) > 1)
    fail("R1: more than frame F was cut");
endtask

// R1 once for every DD step of the documented range, each with the equalizer in DD when the
// input stops, and with the output buffer model on, so the zero beats of frame F are checked
task automatic ctl_test_r1_sweep();
  int first, last;
  logic [31:0] state;
  first = EQ_DD_SHIFT_MIN;
  last = 15;
  void'($value$plusargs("dd_first=%d", first));
  void'($value$plusargs("dd_last=%d", last));
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  for (int d = first; d <= last; d++) begin
    bit ok;
    apb.write(REG_EQ_CTRL, {eq_ctrl[31:16], 4'(d), eq_ctrl[11:0]});
    ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
    if (!ok) fail($sformatf("dd_shift %0d: commit not done", d));
    ctl_frames(3, 20000.0);
    apb.read(REG_EQ_STATE, state);
    $display("R1 with dd_shift %0d, EQ_STATE 0x%08h", d, state);
    if (LANES == GW_LANES && !state[0]) fail($sformatf("dd_shift %0d: equalizer not in DD", d));
    ctl_r1();
  end
endtask

// the soft stream's ready is forced between edges, so that no flop and no assertion sees it
// change on an edge
task automatic ctl_soft_ready(bit ready);
  if (LANES != TM_LANES) return;
  @(negedge clk);
  if (!ready) force u_dut.u_top.i_soft_tready = 1'b0;
  else release u_dut.u_top.i_soft_tready;
  @(posedge clk);
endtask

// beats of a frame whose first data symbol is in lane a, by the layout rule of the interface
function automatic int ctl_layout_beats(int a);
  int spacing, blocks, total;
  spacing = 32 * (pilot_code + 1);
  blocks = pilot_en != 0 ? (data_len - 1) / spacing : 0;
  total = data_len + 32 * blocks;
  return (a + total - 1) / 8 + 1 - blocks * (a == 0 ? 4 : 3);
endfunction

function automatic int ctl_worst_beats();
  int worst;
  worst = 0;
  for (int a = 0; a < 8; a++) if (ctl_layout_beats(a) > worst) worst = ctl_layout_beats(a);
  return worst;
endfunction

// beats per frame at the LLR port
int ctl_stall_beats;
int ctl_stall_worst;
longint ctl_stall_worst_frames;

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_stall_beats = 0;
  end else if (llr_if.tvalid && llr_if.tready) begin
    ctl_stall_beats++;
    if (llr_if.tlast) begin
      if (ctl_stall_worst != 0 && ctl_stall_beats == ctl_stall_worst) ctl_stall_worst_frames++;
      ctl_stall_beats = 0;
    end
  end
end

// waits for the first beat of a frame at the output buffer's input, of the given beat count
// when it is not zero
task automatic ctl_wait_first_beat(int beats);
  longint limit;
  limit = 20 * ctl_frame_clocks;
  while (!(u_dut.u_top.u_obuf.i_valid && u_dut.u_top.u_obuf.i_info.first
           && (beats == 0 || int'(u_dut.u_top.u_obuf.i_info.beats) == beats)) && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  if (limit == 0) fail($sformatf("no frame of %0d beats reached the output buffer", beats));
endtask

// ready low on exactly the given number of edges in both streams
task automatic ctl_stall_both(int len);
  logic [31:0] drops;
  longint start;
  start = longint'(cycle);
  llr_sink.stall(len);
  ctl_soft_ready(1'b0);
  repeat (LANES == TM_LANES ? len - 1 : len) @(posedge clk);
  ctl_soft_ready(1'b1);
  read_counter(CNT_OBUF_FRAME_DROP, drops);
  $display("cycle %0d: ready low for %0d clocks, %0d LLR frames dropped by its end", start, len, drops);
endtask

// stalls at the buffer limit at the top beat rate, then stalls that must drop whole frames
task automatic ctl_test_stall();
  logic [31:0] drops_before, drops_after, soft_before, soft_after;
  longint lost, worst_before;
  real baud, period;
  bit soft_stream, stall_end;
  int stall_len, first_long, stalls, target, wait_clocks;
  int long_stalls[$];
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  stall_len = 256;
  first_long = 512;
  stalls = 8;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stall=%d", stall_len));
  void'($value$plusargs("first_long=%d", first_long));
  void'($value$plusargs("stalls=%d", stalls));
  soft_stream = LANES == TM_LANES;
  ctl_stall_worst = ctl_worst_beats();
  // with +worst the aligned stalls take only frames of the largest beat count
  target = $test$plusargs("worst") ? ctl_stall_worst : 0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  period = real'(rdm_dpi_frame_length()) * ctl_sps_in / real'(LANES);
  $display("frame layout: %0d beats with the first data symbol in lane 0, %0d at most", ctl_layout_beats(0),
           ctl_stall_worst);
  ctl_frames(4, 20000.0);
  rdm_dpi_sb_clear();
  read_counter(CNT_OBUF_FRAME_DROP, drops_before);
  read_counter(CNT_SOFT_DROP, soft_before);
  worst_before = ctl_stall_worst_frames;

  // stalls from a frame's first beat and at random points, and with +stall_end also stalls
  // that end as the next frame arrives, which leave the most beats stored when it is admitted
  stall_end = $test$plusargs("stall_end");
  for (int i = 0; i < stalls; i++) begin
    if (stall_end && i % 4 != 2) begin
      ctl_wait_first_beat(target);
      if (i % 2 == 1) begin
        wait_clocks = int'(period) - stall_len + (i % 4 == 1 ? -4 : 2);
        repeat (wait_clocks > 0 ? wait_clocks : 0) @(posedge clk);
      end
    end else if (i % 2 == 0) begin
      ctl_wait_first_beat(target);
    end else begin
      repeat ($urandom_range(1, int'(ctl_frame_clocks))) @(posedge clk);
    end
    ctl_stall_both(stall_len);
    repeat (stall_end ? int'(2 * ctl_frame_clocks) : 1600) @(posedge clk);
  end
  ctl_frames(2, 0.0);
  read_counter(CNT_OBUF_FRAME_DROP, drops_after);
  read_counter(CNT_SOFT_DROP, soft_after);
  $display("%0d-clock stalls: %0d LLR frames dropped, %0d soft frames dropped, %0d frames of %0d beats out",
           stall_len, drops_after - drops_before, soft_after - soft_before,
           ctl_stall_worst_frames - worst_before, ctl_stall_worst);
  if (drops_after != drops_before) fail($sformatf("a %0d-clock stall dropped an LLR frame", stall_len));
  if (soft_stream && soft_after != soft_before)
    fail($sformatf("a %0d-clock stall dropped a soft frame", stall_len));
  if (target != 0 && ctl_stall_worst_frames == worst_before)
    fail($sformatf("no frame of %0d beats left the port", ctl_stall_worst));
  check_clean($sformatf("%0d-clock stalls", stall_len), 4);

  // stalls past the buffer drop whole frames and count them
  long_stalls = '{first_long, 512, 512 + int'(2 * ctl_frame_clocks), 512 + int'(4 * ctl_frame_clocks)};
  if (first_long == 512) void'(long_stalls.pop_front());
  foreach (long_stalls[i]) begin
    int len;
    len = long_stalls[i];
    rdm_dpi_sb_clear();
    read_counter(CNT_OBUF_FRAME_DROP, drops_before);
    read_counter(CNT_SOFT_DROP, soft_before);
    // the first one ends as a frame arrives, like the stalls above
    if (stall_end && i == 0) begin
      ctl_wait_first_beat(target);
      wait_clocks = int'(period) - len + 2;
      repeat (wait_clocks > 0 ? wait_clocks : 0) @(posedge clk);
    end
    ctl_stall_both(len);
    ctl_frames(4, 0.0);
    read_counter(CNT_OBUF_FRAME_DROP, drops_after);
    read_counter(CNT_SOFT_DROP, soft_after);
    lost = rdm_dpi_sb_get("lost");
    $display("stall of %0d clocks: %0d LLR frames dropped (%0d missing at the port), %0d soft frames dropped",
             len, drops_after - drops_before, lost, soft_after - soft_before);
    if (rdm_dpi_sb_get("structure_errors") != 0) fail("partial frame after a long stall");
    if (longint'(drops_after - drops_before) != lost)
      fail("dropped frames differ from the frames missing at the port");
    if (len > 2 * ctl_frame_clocks && drops_after == drops_before) fail("a stall of two frames dropped nothing");
    if (soft_stream && len > 2 * ctl_frame_clocks && soft_after == soft_before)
      fail("a stall of two frames dropped no soft frame");
  end
  $display("soft stream: %0d beats, %0d frames checked, %0d aborted", ctl_soft_beats,
           ctl_soft_frames, ctl_soft_aborts);
  if (soft_stream && ctl_soft_frames == 0) fail("no soft frame checked");
  ctl_check_counters();
endtask

// the check of the frame after the one found by the search, with the carrier offset of the
// channel still there at the decision, counts no unique-word miss
task automatic ctl_test_first_check();
  logic [31:0] lock, misses_at, misses_after;
  longint limit, wait_clocks, found;
  real baud, period;
  int decisions;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  decisions = 1;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("decisions=%d", decisions));
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  period = real'(rdm_dpi_frame_length()) * ctl_sps_in / real'(LANES);
  wait_clocks = longint'(1.5 * period);

  for (int d = 0; d < decisions; d++) begin
    // search decision, seen as the state leaving search
    limit = 40 * ctl_frame_clocks;
    do begin
      apb.read(REG_LOCK, lock);
      limit--;
    end while (lock[5:4] == 2'd0 && limit > 0);
    if (limit == 0) begin
      fail("the synchronizer never left search");
      return;
    end
    read_counter(CNT_SYNC_UW_MISS, misses_at);
    found = longint'(cycle);

    // the first check ends about a frame after the decision, the second one half a frame later
    while (longint'(cycle) - found < wait_clocks) @(posedge clk);
    read_counter(CNT_SYNC_UW_MISS, misses_after);
    apb.read(REG_LOCK, lock);
    $display("search decision %0d at cycle %0d: %0d unique-word misses by then, %0d at the first check, state %0d",
             d, found, misses_at, misses_after - misses_at, lock[5:4]);
    if (misses_after != misses_at)
      fail($sformatf("%0d unique-word misses counted at the first check after the search decision",
                     misses_after - misses_at));
    if (lock[5:4] == 2'd0) fail("the synchronizer is back in search after the first check");

    // a dropout sends the synchronizer back to search for the next decision
    if (d + 1 < decisions) begin
      ctl_dropout_at(-1.0, ctl_dropout_limit + 200);
      limit = 4 * ctl_frame_clocks;
      do begin
        apb.read(REG_LOCK, lock);
        limit--;
      end while (lock[5:4] != 2'd0 && limit > 0);
    end
  end
  ctl_frames(4, 0.0);
endtask

// capture words as the register file receives them, each replaced by the tracking model's
// word of the same number since reset, and the edge of each arming write
typedef struct {
  longint index;
  bit resolved;
  sym_t [WORD_SYMS-1:0] syms;
  logic [WORD_SYMS-1:0] sof;
} ctl_cap_word_t;
ctl_cap_word_t ctl_cap_log[$];
bit ctl_cap_logging;
longint ctl_cap_words;
int ctl_cap_next;

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_cap_logging = 1'b0;
    ctl_cap_words = 0;
  end else begin
    if (ctl_cap_logging && u_dut.u_top.u_regs.i_cap_valid && ctl_cap_log.size() < 2 * CAP_SYMS) begin
      ctl_cap_word_t w;
      w.index = ctl_cap_words;
      w.resolved = 1'b0;
      w.syms = '0;
      w.sof = '0;
      ctl_cap_log.push_back(w);
    end
    if (u_dut.u_top.u_regs.i_cap_valid) ctl_cap_words++;
    // the model's word of the same number is there within a clock
    while (ctl_cap_next < ctl_cap_log.size()
           && track_model_syms.exists(ctl_cap_log[ctl_cap_next].index)) begin
      ctl_cap_log[ctl_cap_next].syms = track_model_syms[ctl_cap_log[ctl_cap_next].index];
      ctl_cap_log[ctl_cap_next].sof = track_model_sof[ctl_cap_log[ctl_cap_next].index];
      ctl_cap_log[ctl_cap_next].resolved = 1'b1;
      ctl_cap_next++;
    end
    // the write that completes on this edge arms the capture, words from the next edge on count
    if (apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pwrite
        && apb_if.paddr == ADDR_CAP_CTRL && apb_if.pwdata[0] && apb_if.pstrb[0]) begin
      ctl_cap_log.delete();
      ctl_cap_next = 0;
      ctl_cap_logging = 1'b1;
    end
  end
end

// one APB access, with its length in clocks from the setup phase to completion
task automatic ctl_access(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                          output bit err, output int clocks);
  longint start;
  start = cycle;
  apb.access(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
  clocks = int'(cycle - start);
endtask

// capture against the logged words, from word first and lane offset
task automatic ctl_capture_compare(int first, string what);
  logic [31:0] data;
  bit err;
  int clocks, bad, wait_bad;
  bad = 0;
  wait_bad = 0;
  if (ctl_cap_log.size() < first + CAP_SYMS / WORD_SYMS) begin
    fail($sformatf("%s: %0d words logged, %0d needed", what, ctl_cap_log.size(),
                   first + CAP_SYMS / WORD_SYMS));
    return;
  end
  for (int n = 0; n < CAP_SYMS; n++) begin
    sym_t want;
    ctl_access(1'b0, ADDR_CAP_DATA + 16'(4 * n), '0, data, err, clocks);
    want = ctl_cap_log[first+n/WORD_SYMS].syms[n%WORD_SYMS];
    if (!ctl_cap_log[first+n/WORD_SYMS].resolved) begin
      bad++;
      if (bad <= 4) $display("%s: symbol %0d has no model word", what, n);
    end else if (err || data !== {want.re, want.im}) begin
      bad++;
      if (bad <= 4)
        $display("%s: symbol %0d reads 0x%08h err %0d, 0x%04h%04h expected", what, n, data, err,
                 want.re, want.im);
    end
    if (clocks != 3) wait_bad++;
  end
  b_capture.compare(bad == 0, $sformatf("%s: %0d of %0d symbols differ", what, bad, CAP_SYMS));
  b_capture.compare(wait_bad == 0, $sformatf("%s: %0d reads without exactly one wait state",
                                             what, wait_bad));
  $display("%s: %0d symbols read back, %0d differ", what, CAP_SYMS, bad);
endtask

task automatic ctl_capture_wait(string what, output logic [31:0] status);
  int rows_prev, clocks;
  logic [31:0] data;
  bit err;
  bit seen_error;
  rows_prev = 0;
  seen_error = 1'b0;
  for (int i = 0; i < 4000; i++) begin
    apb.read(ADDR_CAP_STATUS, status);
    if (status[1]) break;
    if (int'(status[24:16]) < rows_prev) fail($sformatf("%s: ROWS went back", what));
    rows_prev = int'(status[24:16]);
    // the window is closed while the capture fills
    if (!seen_error && status[0] && !status[2] && rows_prev > 10) begin
      ctl_access(1'b0, ADDR_CAP_DATA + 16'h40, '0, data, err, clocks);
      if (!err || data !== '0 || clocks != 2)
        fail($sformatf("%s: read while filling gave err %0d data 0x%08h in %0d clocks", what, err,
                       data, clocks));
      seen_error = 1'b1;
    end
    repeat (8) @(posedge clk);
  end
  if (!status[1]) fail($sformatf("%s: capture not available, CAP_STATUS 0x%08h", what, status));
  if (!seen_error) fail($sformatf("%s: no read made while the capture filled", what));
  if (status[0] || status[2] || status[24:16] != 0)
    fail($sformatf("%s: CAP_STATUS 0x%08h once done", what, status));
endtask

task automatic ctl_test_capture();
  logic [31:0] status, data;
  bit err;
  int clocks, first;
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  ctl_frames(3, 20000.0);

  // nothing to read before a capture
  apb.check(ADDR_CAP_STATUS, 32'h0);
  ctl_access(1'b0, ADDR_CAP_DATA, '0, data, err, clocks);
  if (!err || data !== '0 || clocks != 2)
    fail($sformatf("capture read before any capture: err %0d data 0x%08h, %0d clocks", err, data,
                   clocks));
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  apb.write(REG_IRQ_ENABLE, 32'h0);

  // armed at once
  apb.write(ADDR_CAP_CTRL, 32'h1);
  ctl_capture_wait("capture at once", status);
  ctl_irq_check(IRQ_CAPTURE_DONE, 1'b1, "a capture");
  ctl_cap_logging = 1'b0;
  ctl_capture_compare(0, "capture at once");

  // armed at a frame start
  apb.write(ADDR_CAP_CTRL, 32'h3);
  apb.read(ADDR_CAP_STATUS, status);
  if (!status[0]) fail($sformatf("CAP_STATUS 0x%08h after arming at a frame start", status));
  ctl_capture_wait("capture at a frame start", status);
  ctl_cap_logging = 1'b0;
  first = -1;
  foreach (ctl_cap_log[i]) if (first < 0 && ctl_cap_log[i].sof != 0) first = i;
  if (first < 0) begin
    fail("no frame start in the logged words");
  end else begin
    int lane;
    lane = 0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) if (ctl_cap_log[first].sof[s]) lane = s;
    if (int'(status[6:4]) != lane)
      fail($sformatf("SOF_LANE %0d, frame start in lane %0d", status[6:4], lane));
    ctl_capture_compare(first, "capture at a frame start");
  end

  // a new arming discards the capture, and a reset in mid-capture leaves it idle
  apb.write(ADDR_CAP_CTRL, 32'h1);
  ctl_access(1'b0, ADDR_CAP_DATA, '0, data, err, clocks);
  if (!err) fail("capture window readable after a new arming");
  repeat (200) @(posedge clk);
  ctl_reset_first_cycle("capture filling", ADDR_CAP_STATUS, 32'h0);
  ctl_access(1'b0, ADDR_CAP_DATA, '0, data, err, clocks);
  if (!err) fail("capture window readable after a reset in mid-capture");
  ctl_program();
  rdm_dpi_sb_clear();
  // the frames that start before the carrier loop confirms its frequency leave aborted
  ctl_frames(5, 20000.0);
  check_clean("after the capture reset", 2);
endtask

// reset in mid-traffic, then an APB read and a sample vector in the first cycle after it
task automatic ctl_reset_first_cycle(string what, logic [15:0] addr, logic [31:0] expected);
  logic [31:0] data;
  bit err;
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  // the converter runs again from the last reset cycle, so a vector is there in the first
  smp.enable = 1'b1;
  smp.hold_low = 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  rdm_dpi_sb_cut();
  fork
    apb.access(1'b0, addr, '0, 4'h0, data, err);
    begin
      @(posedge clk);
      if (!smp_if.valid) fail($sformatf("%s: no sample vector in the first cycle after reset", what));
    end
  join
  if (err || data !== expected)
    fail($sformatf("%s: read of 0x%04h in the first cycle after reset gave 0x%08h err %0d", what,
                   addr, data, err));
endtask

// each interrupt source raised while masked, then enabled and cleared
task automatic ctl_irq_source(int bit_index, string what, bit recurring);
  logic [31:0] status;
  apb.read(REG_IRQ_STATUS, status);
  if (!status[bit_index]) begin
    fail($sformatf("interrupt %s: IRQ_STATUS bit %0d not set (0x%08h)", what, bit_index, status));
    return;
  end
  // o_irq is sampled between edges, after the edge that wrote a register
  @(negedge clk);
  if (u_dut.o_irq !== 1'b0) fail($sformatf("interrupt %s: o_irq high while masked", what));
  apb.write(REG_IRQ_ENABLE, 32'h1 << bit_index);
  @(negedge clk);
  if (u_dut.o_irq !== 1'b1) fail($sformatf("interrupt %s: o_irq low once enabled", what));
  apb.write(REG_IRQ_STATUS, 32'h1 << bit_index);
  apb.read(REG_IRQ_STATUS, status);
  @(negedge clk);
  if (!recurring && status[bit_index]) fail($sformatf("interrupt %s: bit not cleared", what));
  if (!recurring && u_dut.o_irq !== 1'b0) fail($sformatf("interrupt %s: o_irq high after the clear", what));
  apb.write(REG_IRQ_ENABLE, 32'h0);
  @(negedge clk);
  if (u_dut.o_irq !== 1'b0) fail($sformatf("interrupt %s: o_irq high once masked again", what));
  @(posedge clk);
  $display("interrupt %s (bit %0d): set, masked, enabled and cleared", what, bit_index);
endtask

task automatic ctl_test_irq();
  logic [31:0] status;
  bit ok;
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  apb.write(REG_IRQ_ENABLE, 32'h0);
  ctl_frames(4, 20000.0);
  ctl_irq_source(IRQ_TIMING_LOCK, "timing lock", 1'b0);
  ctl_irq_source(IRQ_FRAME_LOCK, "frame lock", 1'b0);
  ctl_irq_source(14, "MER done", 1'b1);

  // commit done
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  ctl_commit_wait(4 * ctl_frame_clocks + 5000, ok);
  if (!ok) fail("commit in lock did not complete");
  ctl_irq_source(IRQ_COMMIT_DONE, "commit done", 1'b0);

  // dropout, frame loss and the aborted frame, cut at its end so that it was admitted
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  ctl_dropout_at(ctl_frame_sample(real'(rdm_dpi_samples()), ctl_field_pos("data_end")), 3000);
  ctl_frames(3, 20000.0);
  ctl_irq_source(IRQ_DROPOUT, "dropout", 1'b0);
  ctl_irq_source(IRQ_FRAME_LOSS, "frame loss", 1'b0);
  ctl_irq_source(IRQ_OBUF_ABORT, "aborted frame", 1'b0);

  // a stall past the buffer
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  llr_sink.stall(int'(3 * ctl_frame_clocks));
  ctl_frames(3, 0.0);
  ctl_irq_source(IRQ_OBUF_DROP, "frame dropped at the buffer", 1'b0);
  ctl_irq_source(IRQ_FRAME_DROP, "frame dropped", 1'b0);

  // capture done
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  apb.write(ADDR_CAP_CTRL, 32'h1);
  begin
    logic [31:0] cap;
    int polls;
    polls = 0;
    do begin
      repeat (64) @(posedge clk);
      apb.read(ADDR_CAP_STATUS, cap);
      polls++;
    end while (!cap[1] && polls < 4000);
  end
  ctl_irq_source(IRQ_CAPTURE_DONE, "capture done", 1'b0);

  // a header that disagrees with the committed modulation
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  apb.write(REG_FRAME_MODE, {11'h0, 5'(pilot_code), 7'h0, 1'(pilot_en), 6'h0, 2'(MOD_8PSK)});
  ctl_commit_wait(4 * ctl_frame_clocks + 5000, ok);
  repeat (4 * ctl_frame_clocks) @(posedge clk);
  ctl_irq_source(5, "header mismatch", 1'b1);

  // saturation from a converter level far above full scale
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  smp.enable = 1'b0;
  rdm_dpi_chan_set("level", 4096.0);
  rdm_dpi_start();
  smp.enable = 1'b1;
  repeat (2000) @(posedge clk);
  ctl_irq_source(IRQ_SATURATION, "saturation", 1'b1);
  $display("not raised here: HDR_FAIL, TIMING_SLIP, SLIP_DROP, CYCLE_SLIP, UW_MISS, TIMING_LOSS");
  apb.read(REG_IRQ_STATUS, status);
  if (status[31:IRQ_BITS] != 0) fail($sformatf("IRQ_STATUS 0x%08h has bits above %0d", status, IRQ_BITS - 1));
endtask

// a carrier phase step of the channel at a symbol of the next frame, and its frames
task automatic ctl_phase_step(int position, real degrees, int frames);
  longint n0;
  n0 = rdm_dpi_tx_frames() + 1;
  rdm_dpi_phase_step(n0, position, degrees * 3.14159265358979 / 180.0);
  ctl_frames(frames, 20000.0);
  if (!rdm_dpi_phase_step_done()) fail($sformatf("the channel never reached the step at %0d", position));
endtask

// the interrupt sources that ctrl_irq leaves out, each from a channel event
task automatic ctl_test_irq_rare();
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  apb.write(REG_IRQ_ENABLE, 32'h0);
  ctl_frames(4, 20000.0);

  // half a turn over the last 16 header symbols, four code bits inverted, which the
  // extended Golay code detects and cannot correct
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  ctl_phase_step(uw_len + 80, 180.0, 4);
  ctl_irq_source(4, "header failure", 1'b1);
  ctl_irq_source(16, "cycle slip", 1'b1);

  // half a turn in the middle of a unique word, so that its coherent sum vanishes
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  ctl_phase_step(uw_len / 2, 180.0, 4);
  ctl_irq_source(15, "unique-word miss", 1'b1);

  // two converter samples lost without a valid gap, so the loop settles one symbol on
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  repeat (2) begin
    int re, im;
    rdm_dpi_sample(re, im);
  end
  ctl_frames(6, 20000.0);
  ctl_irq_source(6, "timing slip", 1'b1);
  ctl_irq_source(7, "frame dropped around a timing slip", 1'b1);

  // the soft stream held past its buffer, and a dropout at a frame's end
  if (LANES == TM_LANES) begin
    apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
    ctl_soft_ready(1'b0);
    repeat (3 * ctl_frame_clocks) @(posedge clk);
    ctl_soft_ready(1'b1);
    ctl_frames(3, 0.0);
    ctl_irq_source(IRQ_SOFT_DROP, "soft frame dropped", 1'b0);
    apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
    ctl_dropout_at(ctl_frame_sample(real'(rdm_dpi_samples()), ctl_field_pos("data_end")), 3000);
    ctl_frames(3, 20000.0);
    ctl_irq_source(IRQ_SOFT_ABORT, "soft frame aborted", 1'b0);
  end

  // a fade with valid high takes the timing lock away
  apb.write(REG_IRQ_STATUS, 32'hFFFFFFFF);
  rdm_dpi_fade(0.0);
  repeat (20000) @(posedge clk);
  rdm_dpi_fade(1.0);
  ctl_frames(3, 20000.0);
  ctl_irq_source(1, "timing lock loss", 1'b1);
endtask

// resets while a capture fills, a commit is in flight, a dropout is under way and the output
// is stalled
task automatic ctl_test_reset();
  string cases[4] = '{"capture", "commit", "dropout", "stall"};
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  foreach (cases[i]) begin
    logic [31:0] status;
    ctl_frames(4, 20000.0);
    case (cases[i])
      "capture": begin
        apb.write(ADDR_CAP_CTRL, 32'h1);
        repeat (300) @(posedge clk);
        ctl_reset_first_cycle("reset while a capture fills", ADDR_CAP_STATUS, 32'h0);
      end
      "commit": begin
        apb.write(REG_ICTL_STEP_LO, 32'h3333_3334);
        apb.write(REG_CTRL, CTRL_COMMIT);
        repeat (2) @(posedge clk);
        apb.read(REG_COMMIT_STATUS, status);
        if (status[0] == 1'b0 && status[COMMIT_IN_FLIGHT_BIT] == 1'b0)
          fail($sformatf("commit in lock shows neither pending nor in flight (0x%08h)", status));
        ctl_reset_first_cycle("reset while a commit is in flight", REG_COMMIT_STATUS, 32'h0);
        apb.check(REG_ICTL_STEP_LO, 32'h3333_3333);
      end
      "dropout": begin
        // the converter stays silent past the limit, and the reset comes during the dropout
        smp.hold_low = 1'b1;
        repeat (2500) begin
          @(posedge clk);
          for (int l = 0; l < LANES; l++) begin
            int re, im;
            rdm_dpi_sample(re, im);
          end
        end
        ctl_reset_first_cycle("reset during a dropout", ADDR_DROPOUT, 32'd4096);
      end
      "stall": begin
        llr_sink.stall(3000);
        repeat (1000) @(posedge clk);
        ctl_reset_first_cycle("reset while the output is stalled", REG_OBUF_LEVEL, 32'h0);
        llr_sink.stall(0);
      end
    endcase
    ctl_program();
    rdm_dpi_sb_clear();
    // the frames that start before the carrier loop confirms its frequency leave aborted
    ctl_frames(6, 20000.0);
    check_clean($sformatf("after the reset with %s", cases[i]), 3);
  end
endtask

// random segments on a fixed seed
// Every segment draws from its own generator, seeded by the run seed and the segment number,
// so +segment replays one segment alone and a plusarg of the same name pins any one draw.
longint unsigned ctl_rng;
bit ctl_frame_log;
longint ctl_log_frames;
longint ctl_log_errors;
longint ctl_log_unmatched;

function automatic void ctl_seed(int unsigned run_seed, int unsigned segment);
  longint unsigned z;
  z = {32'(run_seed), 32'(segment)} + 64'h9E3779B97F4A7C15;
  z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
  z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
  ctl_rng = z ^ (z >> 31);
  if (ctl_rng == 0) ctl_rng = 64'h1;
endfunction

function automatic int ctl_draw(int lo, int hi);
  if (hi < lo) hi = lo;
  ctl_rng ^= ctl_rng << 13;
  ctl_rng ^= ctl_rng >> 7;
  ctl_rng ^= ctl_rng << 17;
  return lo + int'(ctl_rng % 64'(hi - lo + 1));
endfunction

function automatic void ctl_log_mark();
  ctl_log_frames = llr_sink.frames;
  ctl_log_errors = rdm_dpi_sb_get("bit_errors");
  ctl_log_unmatched = rdm_dpi_sb_get("unmatched");
endfunction

// damaged frames as they leave, with the clock and the input position
always @(posedge clk) begin
  if (ctl_frame_log && llr_sink.frames != ctl_log_frames) begin
    longint errors, unmatched;
    errors = rdm_dpi_sb_get("bit_errors");
    unmatched = rdm_dpi_sb_get("unmatched");
    if (errors != ctl_log_errors || unmatched != ctl_log_unmatched || $test$plusargs("frame_log"))
      $display("cycle %0d: frame %0d at the port, %0d bit errors, %0d unmatched, %0d lost, input at symbol %.0f",
               cycle, llr_sink.frames, errors - ctl_log_errors, unmatched - ctl_log_unmatched,
               rdm_dpi_sb_get("lost"), rdm_dpi_symbols_at(real'(rdm_dpi_samples())));
    ctl_log_mark();
  end
end

task automatic ctl_test_random();
  int segments, first, max_stages, max_events, max_data, after_frames;
  bit after_check;
  longint unsigned uw_table[5] = '{64'hEB90, 64'h1ACFFC1D, 64'h7272895B0, 64'h76C7272895B0,
                                   64'h034776C7272895B0};
  int uw_len_table[5] = '{16, 32, 36, 48, 64};
  segments = 4;
  first = 0;
  max_stages = 3;
  max_events = 4;
  max_data = 2048;
  void'($value$plusargs("segments=%d", segments));
  void'($value$plusargs("max_data=%d", max_data));
  void'($value$plusargs("max_stages=%d", max_stages));
  void'($value$plusargs("max_events=%d", max_events));
  // frames that must leave whole after the last event
  after_frames = 3;
  after_check = $value$plusargs("after_frames=%d", after_frames);
  if ($value$plusargs("segment=%d", first)) segments = 1;
  // the search threshold at its reset value, because below it a short unique word spends most
  // of a search on false frames (synchronizer chapter)
  if (!$test$plusargs("sync_search=")) sync_search = 'hCC00;
  obuf_check_on = 1'b0;
  for (int g = first; g < first + segments; g++) begin
    int u, stages, events, value, warm;
    string kinds;
    longint clean_at_event;
    bit dropped;
    real baud, sps, esn0, value_real;
    logic [31:0] drops_before, drops_after;

    // format, rate and constellation
    ctl_seed(seed, g);
    modulation = ctl_draw(0, LANES == TM_LANES ? int'(MOD_8PSK) : int'(MOD_32APSK));
    u = ctl_draw(0, 4);
    uw = uw_table[u];
    uw_len = uw_len_table[u];
    data_len = ctl_draw(0, 7) == 0 ? ctl_draw(1, 64) : ctl_draw(200, max_data);
    pilot_en = ctl_draw(0, 1);
    pilot_code = ctl_draw(0, 31);
    stages = ctl_draw(0, max_stages);
    sps = real'(ctl_draw(2400, 4800)) / 1000.0;
    rolloff = real'(ctl_draw(5, 35)) / 100.0;
    ring1 = DEMAP_RING_RESET[15:0];
    ring2 = DEMAP_RING_RESET[31:16];
    if (modulation == int'(MOD_16APSK)) ring1 = 16'(ctl_draw(16'h291F, 16'h3266));
    if (modulation == int'(MOD_32APSK)) begin
      ring1 = 16'(ctl_draw(16'h287B, 16'h2D71));
      ring2 = 16'(ctl_draw(16'h44CD, 16'h5452));
    end
    events = ctl_draw(2, max_events);

    // pinned draws
    if ($value$plusargs("modulation=%d", value)) modulation = value;
    if ($value$plusargs("uw_len=%d", value)) begin
      uw_len = value;
      foreach (uw_len_table[i]) if (uw_len_table[i] == value) uw = uw_table[i];
    end
    void'($value$plusargs("uw=%h", uw));
    void'($value$plusargs("data_len=%d", data_len));
    void'($value$plusargs("pilot_en=%d", pilot_en));
    void'($value$plusargs("pilot_code=%d", pilot_code));
    void'($value$plusargs("stages=%d", stages));
    void'($value$plusargs("sps=%f", sps));
    void'($value$plusargs("rolloff=%f", rolloff));
    if ($value$plusargs("ring1=%h", value)) ring1 = 16'(value);
    if ($value$plusargs("ring2=%h", value)) ring2 = 16'(value);
    void'($value$plusargs("events=%d", events));
    baud = CTL_CLOCK_HZ * real'(LANES) / (sps * real'(1 << stages));
    if ($value$plusargs("baud=%f", value_real)) begin
      baud = value_real * 1e6;
      sps = CTL_CLOCK_HZ * real'(LANES) / baud;
      stages = 0;
      while (sps / real'(1 << stages) > 4.8) stages++;
      if (stages > 0 && sps / real'(1 << stages) < 2.4) stages--;
    end

    // APSK frames run without noise and after the equalizer has converged, so that a
    // clean frame has no bit error
    esn0 = modulation >= int'(MOD_16APSK) ? 100.0 : esn0_db;
    rdm_dpi_chan_set("rolloff", rolloff);
    rdm_dpi_frame_set("ring1", longint'(ring1));
    rdm_dpi_frame_set("ring2", longint'(ring2));
    $display("segment %0d: uw %0d, data %0d, pilots %0d code %0d, modulation %0d, rings %h %h, %.3f Mbaud, decimation %0d, roll-off %.2f, %0d events",
             g, uw_len, data_len, pilot_en, pilot_code, modulation, ring1, ring2, baud / 1e6,
             1 << stages, rolloff, events);
    ctl_start(baud, stages, esn0, program_bnt(modulation, rolloff));
    ctl_frame_log = 1'b1;
    ctl_log_mark();
    // the equalizer converges over a number of symbols, so short frames need more of them
    warm = modulation >= int'(MOD_16APSK) ? 10 : 3;
    if (warm * rdm_dpi_frame_length() < (modulation >= int'(MOD_16APSK) ? 25000 : 8000))
      warm = (modulation >= int'(MOD_16APSK) ? 25000 : 8000) / rdm_dpi_frame_length() + 1;
    ctl_frames(warm, 20000.0);
    rdm_dpi_sb_clear();
    ctl_log_mark();
    ctl_h_old = ctl_sps / 2.0;
    dropped = 1'b0;
    read_counter(CNT_OBUF_FRAME_DROP, drops_before);
    clean_at_event = 0;

    // stalls, dropouts and commits in lock
    for (int e = 0; e < events; e++) begin
      int kind;
      kind = ctl_draw(0, 3);
      void'($value$plusargs("event_kind=%d", kind));
      // one digit per event pins the kinds in order
      if ($value$plusargs("event_list=%s", kinds) && e < kinds.len()) kind = kinds[e] - "0";
      if (kind == 0) begin
        value = ctl_draw(16, 256);
        $display("cycle %0d: event %0d, stall of %0d clocks", cycle, e, value);
        llr_sink.stall(value);
        repeat (ctl_draw(1500, 3000)) @(posedge clk);
      end else if (kind == 1) begin
        value = ctl_draw(300, 3 * int'(ctl_frame_clocks));
        $display("cycle %0d: event %0d, stall of %0d clocks", cycle, e, value);
        llr_sink.stall(value);
        ctl_frames_after_stall(2);
      end else if (kind == 2) begin
        real t;
        int pos;
        pos = ctl_draw(0, rdm_dpi_frame_length() - 1);
        value = ctl_draw(ctl_dropout_limit + 10, 3 * ctl_dropout_limit);
        void'($value$plusargs("dropout_pos=%d", pos));
        void'($value$plusargs("dropout_clocks=%d", value));
        t = ctl_frame_sample(real'(rdm_dpi_samples()), pos);
        $display("cycle %0d: event %0d, dropout of %0d clocks at symbol %0d of a frame", cycle, e,
                 value, pos);
        ctl_dropout_at(t, value);
        dropped = 1'b1;
        clean_at_event = rdm_dpi_sb_get("frames");
        ctl_frames_after_gap(3, 20000.0);
      end else begin
        bit in_vector, ok;
        int lead;
        real h;
        lead = ctl_draw(4, rdm_dpi_frame_length());
        h = ctl_h_old == ctl_sps / 2.0 ? ctl_sps / 2.0 + 2.0 ** -13 : ctl_sps / 2.0;
        $display("cycle %0d: event %0d, step commit in lock %0d symbols ahead", cycle, e, lead);
        // APSK segments commit their own step again, because the timing transient of a step
        // that differs from the channel's can cost a noiseless APSK frame a bit.
        if (modulation >= int'(MOD_16APSK)) h = ctl_h_old;
        if (modulation >= int'(MOD_16APSK)) begin
          logic [33:0] step;
          step = ctl_step_value(2.0 * h);
          apb.write(REG_ICTL_STEP_LO, step[31:0]);
          apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});
          ctl_commit_wait(6 * ctl_frame_clocks + ctl_drain_clocks() + 5000, ok);
          if (!ok) fail($sformatf("segment %0d: commit in lock not done within six frames", g));
          ctl_h_old = h;
        end else begin
          ctl_commit_step(h, lead, $sformatf("segment %0d commit", g), in_vector);
        end
        ctl_frames(2, 0.0);
      end
    end
    ctl_frames(after_frames, 0.0);
    repeat (2) @(posedge clk);
    ctl_frame_log = 1'b0;
    read_counter(CNT_OBUF_FRAME_DROP, drops_after);
    $display("segment %0d: %0d frames clean (%0d after the last dropout), %0d aborted (%0d off the frame layout), %0d dropped at the buffer, %0d unmatched, %0d structure errors, %0d bit errors (%0d on symbols that an ideal receiver also decides wrongly)",
             g, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("frames") - clean_at_event,
             rdm_dpi_sb_get("aborted"), rdm_dpi_sb_get("abort_layout_errors"), drops_after - drops_before,
             rdm_dpi_sb_get("unmatched"), rdm_dpi_sb_get("structure_errors"),
             rdm_dpi_sb_get("bit_errors"), rdm_dpi_sb_get("channel_bit_errors"));
    // A bit is allowed to differ only on a symbol that the noise of the channel alone takes
    // across a decision boundary at the true instant, as the model's ideal receiver decides it.
    if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
        || rdm_dpi_sb_get("bit_errors") != rdm_dpi_sb_get("channel_bit_errors"))
      fail($sformatf("segment %0d: damaged, spliced or partial frame", g));
    if (rdm_dpi_sb_get("abort_layout_errors") != 0)
      fail($sformatf("segment %0d: aborted frame whose beats do not follow the frame layout", g));
    if (after_check && dropped && rdm_dpi_sb_get("frames") - clean_at_event < longint'(after_frames))
      fail($sformatf("segment %0d: %0d clean frames after the dropout, %0d expected", g,
                     rdm_dpi_sb_get("frames") - clean_at_event, after_frames));
    ctl_check_counters();
  end
endtask

// instant number of the frame start that a committed switch must hit, by its distance from
// the request in symbols
function automatic longint ctl_frame_instant(longint symbol);
  if (symbol < 0 || symbol >= ctl_ontime || ctl_ontime - symbol >= CTL_RING) return -1;
  return ctl_ontime_global[symbol%CTL_RING];
endfunction

// one committed step change in lock, requested lead symbols before a frame start
task automatic ctl_commit_step(real h_new, int lead, string what, output bit in_vector);
  logic [33:0] step;
  longint request_symbol, target, frame_start, limit;
  int distance;
  bit ok;
  real t;
  step = ctl_step_value(2.0 * h_new);
  apb.write(REG_ICTL_STEP_LO, step[31:0]);
  apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});
  ctl_switch_seen = 1'b0;
  ctl_switch_armed = 1'b1;
  ctl_h_new = h_new;

  // request timed against a frame start in symbols at the controller, predicted from the
  // last start seen at the synchronizer
  if (ctl_frame_starts.size() == 0) begin
    fail($sformatf("%s: no frame start seen", what));
    return;
  end
  target = ctl_frame_starts[$];
  while (target - lead < ctl_ontime + 8) target += rdm_dpi_frame_length();
  while (ctl_ontime < target - lead) @(posedge clk);
  request_symbol = ctl_ontime;
  ctl_commit_wait(6 * ctl_frame_clocks + ctl_drain_clocks() + 5000, ok);
  if (!ok) fail($sformatf("%s: commit in lock not done within six frames", what));
  limit = 4 * ctl_frame_clocks;
  while (!ctl_switch_seen && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  ctl_switch_armed = 1'b0;
  if (!ctl_switch_seen) begin
    fail($sformatf("%s: the step never changed", what));
    return;
  end

  // the switch instant against the frame starts seen at the synchronizer
  target = -1;
  frame_start = -1;
  repeat (2 * ctl_frame_clocks) @(posedge clk);
  foreach (ctl_frame_starts[i]) begin
    longint g;
    g = ctl_frame_instant(ctl_frame_starts[i]);
    if (g >= 0 && g - ctl_switch_at <= 1 && ctl_switch_at - g <= 1) begin
      target = g;
      frame_start = ctl_frame_starts[i];
    end
  end
  distance = frame_start < 0 ? -1 : int'(frame_start - request_symbol);
  in_vector = ctl_switch_lane > 0 && ctl_switch_lane < LANES - 1;
  $display("%s: switch after instant %0d (lane %0d), frame start at instant %0d, %0d symbols after the request, %0d steps back",
           what, ctl_switch_at, ctl_switch_lane, target, distance, ctl_switch_flicker);
  if (target < 0) fail($sformatf("%s: the step changed away from every frame start", what));
  else if (ctl_switch_at != target + CTL_SWITCH_OFFSET)
    fail($sformatf("%s: switch after instant %0d, frame start at %0d", what, ctl_switch_at, target));
  if (ctl_switch_flicker != 0) fail($sformatf("%s: the old step came back", what));
  // the synchronizer may have armed the next frames already, so up to two later starts
  if (frame_start >= 0 && (distance < CTL_MIN_LEAD - 24
                           || distance >= CTL_MIN_LEAD + 3 * rdm_dpi_frame_length()))
    fail($sformatf("%s: switched %0d symbols after the request, lead %0d symbols", what,
                   distance, CTL_MIN_LEAD));
  ctl_switch_flicker = 0;
  ctl_h_old = h_new;
endtask

// A step commit in lock, a fade over the next unique word that takes frame lock away
// before the commit's target, then a second step commit out of lock. The step of the
// first commit must never come back at its old target.
task automatic ctl_commit_lost();
  logic [33:0] step;
  logic [31:0] lock, status;
  longint target, limit, switch_rise, lock_fall;
  real h, h_first, h_second, t;
  bit ok;
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  apb.write(REG_SYNC_CTRL, 32'h1);
  ctl_commit_now();
  ctl_frames(4, 20000.0);
  h = ctl_sps / 2.0;
  h_first = h + 2.0 ** -13;
  h_second = h;
  step = ctl_step_value(2.0 * h_first);
  apb.write(REG_ICTL_STEP_LO, step[31:0]);
  apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});

  // the fade starts 8 symbols before the next frame at the converter
  t = ctl_frame_sample(real'(rdm_dpi_samples()), 0);
  while (real'(rdm_dpi_samples()) < t - 8.0 * ctl_sps_in) @(posedge clk);
  rdm_dpi_fade(0.0);

  // the request comes 24 symbols before that frame at the controller, inside the lead, so
  // the target is the frame start after it
  target = ctl_frame_starts[$];
  while (target <= ctl_ontime) target += rdm_dpi_frame_length();
  while (ctl_ontime < target - 24) @(posedge clk);
  apb.write(REG_CTRL, CTRL_COMMIT);
  switch_rise = -1;
  lock_fall = -1;
  limit = 3 * ctl_frame_clocks;
  while (lock_fall < 0 && limit > 0) begin
    @(posedge clk);
    limit--;
    if (switch_rise < 0 && u_dut.u_top.u_ictl.i_switch) switch_rise = cycle;
    if ((limit % 8) == 0) begin
      apb.read(REG_LOCK, lock);
      if (!lock[1]) lock_fall = cycle;
    end
  end
  $display("lost: switch requested at cycle %0d, frame lock lost by cycle %0d, target symbol %0d",
           switch_rise, lock_fall, target + rdm_dpi_frame_length());
  if (lock_fall < 0) fail("lost: frame lock stayed through the fade");
  if (switch_rise < 0) fail("lost: the commit never requested its switch before the lock loss");

  // second commit, out of lock, while the fade still holds the synchronizer in search
  step = ctl_step_value(2.0 * h_second);
  apb.write(REG_ICTL_STEP_LO, step[31:0]);
  apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});
  ctl_commit_wait(4000, ok);
  if (!ok) fail("lost: the commit after the lock loss did not complete");
  apb.read(REG_LOCK, lock);
  if (lock[1]) fail("lost: frame lock came back before the second commit");
  ctl_h_old = h_second;
  ctl_h_new = h_first;
  ctl_switch_seen = 1'b0;
  ctl_switch_flicker = 0;
  ctl_switch_armed = 1'b1;
  rdm_dpi_fade(1.0);

  // well past the old target, then frames after the relock
  repeat (3 * ctl_frame_clocks) @(posedge clk);
  ctl_switch_armed = 1'b0;
  if (ctl_switch_seen)
    fail($sformatf("lost: the step of the first commit came back after instant %0d",
                   ctl_switch_at));
  ctl_frames(3, 20000.0);
  rdm_dpi_sb_restart();
  ctl_frames(4, 0.0);
  check_clean("after the lock loss and the second commit", 3);
  ctl_h_old = h_second;
endtask

// rate changes committed in lock, with and without a change of decimation
task automatic ctl_test_commit();
  real h;
  bit in_vector, any_inside;
  logic [31:0] status, drops;
  string cases[$];
  string only;
  if ($value$plusargs("case=%s", only)) cases.push_back(only);
  else cases = '{"rate", "decim"};
  foreach (cases[c]) begin
    if (cases[c] == "rate") begin
      ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
      ctl_frames(4, 20000.0);
      rdm_dpi_sb_clear();
      h = ctl_sps / 2.0;
      ctl_h_old = h;
      any_inside = 1'b0;
      // steps 2^-13 apart, far enough to tell apart through the truncated mu
      for (int i = 0; i < 6; i++) begin
        int lead;
        lead = i < 3 ? 3 * rdm_dpi_frame_length() / 4 : $urandom_range(4, CTL_MIN_LEAD - 1);
        // a different number of frames between the short-lead targets, so that their frame
        // starts fall on different lanes
        if (i >= 3) repeat ((i - 2) * ctl_frame_clocks) @(posedge clk);
        ctl_commit_step(i % 2 == 0 ? h + 2.0 ** -13 : h, lead,
                        $sformatf("commit %0d, requested %0d symbols ahead", i, lead), in_vector);
        any_inside |= in_vector;
      end
      if (!any_inside) fail("no switch instant fell inside a vector");

      // back-to-back requests, the second waits for the first
      apb.write(REG_CTRL, CTRL_COMMIT);
      repeat (2) @(posedge clk);
      apb.read(REG_COMMIT_STATUS, status);
      if (status[COMMIT_IN_FLIGHT_BIT] !== 1'b1 || status[1] !== 1'b0)
        fail($sformatf("commit in lock: COMMIT_STATUS 0x%08h, in flight expected", status));
      apb.write(REG_CTRL, CTRL_COMMIT);
      apb.write(REG_CTRL, CTRL_COMMIT);
      apb.read(REG_COMMIT_STATUS, status);
      $display("back-to-back requests: COMMIT_STATUS 0x%08h", status);
      if (status[0] !== 1'b1 || status[COMMIT_IN_FLIGHT_BIT] !== 1'b1)
        fail($sformatf("second request in lock: COMMIT_STATUS 0x%08h, pending and in flight expected",
                       status));
      begin
        bit ok;
        ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
        if (!ok) fail("back-to-back commits never completed");
      end
      ctl_frames(3, 0.0);
      check_clean("rate commits in lock", 10);
    end else if (cases[c] == "lost") begin
      ctl_commit_lost();
    end else begin
      // 600 Mbaud in the gateway, 150 Mbaud in the telemetry build, decimation one step up and back
      real baud;
      int k;
      baud = LANES == TM_LANES ? 150.0e6 : 600.0e6;
      k = 1;
      ctl_start(baud, k, esn0_db, ctl_bnt);
      ctl_frames(4, 20000.0);
      for (int i = 0; i < 2; i++) begin
        bit ok;
        longint frames_before;
        k = i == 0 ? 2 : 1;
        ctl_stages = k;
        ctl_sps = ctl_sps_in / real'(1 << k);
        rdm_dpi_sb_clear();
        ctl_program_rate(ctl_sps, k, ctl_bnt);
        frames_before = llr_sink.frames;
        ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
        if (!ok) fail($sformatf("commit to decimation %0d not done", 1 << k));
        ctl_frames(6, 20000.0);
        read_counter(CNT_OBUF_FRAME_DROP, drops);
        $display("commit to decimation %0d: %0d clean frames, %0d aborted, %0d lost, %0d unmatched, %0d structure errors",
                 1 << k, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("aborted"), rdm_dpi_sb_get("lost"),
                 rdm_dpi_sb_get("unmatched"), rdm_dpi_sb_get("structure_errors"));
        if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
            || rdm_dpi_sb_get("bit_errors") != 0)
          fail($sformatf("commit to decimation %0d: a damaged or partial frame left the block", 1 << k));
        if (rdm_dpi_sb_get("frames") < 3)
          fail($sformatf("commit to decimation %0d: no clean frames after it", 1 << k));
      end
    end
  end
endtask

// loop noise bandwidth from the response to timing steps made by dropping converter samples
task automatic ctl_test_bandwidth();
  real baud, delta, blt, floor_blt, settled;
  int stages, steps, len, drop;
  longint vectors0, mark;
  baud = 37.5;
  stages = 5;
  steps = 20;
  len = 16000;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("steps=%d", steps));
  void'($value$plusargs("response=%d", len));
  ctl_start(baud * 1e6, stages, esn0_db, ctl_bnt);
  vectors0 = smp.vectors;
  ctl_frames(3, 20000.0);
  drop = int'(0.2 * ctl_sps_in + 0.5);
  delta = real'(drop) / rdm_ctrl_symbol_period();
  rdm_ctrl_bw_reset(len);
  ctl_bw_total = 0.0;
  ctl_bw_total_before = 0.0;
  ctl_bw_at = 1e18;
  ctl_bw_on = 1'b1;
  for (int m = 0; m < steps; m++) begin
    mark = ctl_ontime;
    while (ctl_ontime < mark + (m == 0 ? 4000 : len + 2000)) @(posedge clk);
    // the next vector starts drop samples later in the channel
    ctl_bw_drop_at = real'((smp.vectors - vectors0) * LANES);
    ctl_bw_total_before = ctl_bw_total;
    repeat (drop) begin
      int re, im;
      rdm_dpi_sample(re, im);
    end
    ctl_bw_total += real'(drop);
    ctl_bw_delta = delta;
    ctl_bw_pending = 1'b1;
  end
  mark = ctl_ontime;
  while (ctl_ontime < mark + len + 100) @(posedge clk);
  ctl_bw_on = 1'b0;
  blt = rdm_ctrl_bw_result(4, 0);
  floor_blt = rdm_ctrl_bw_result(4, 1);
  settled = rdm_ctrl_bw_result(4, 3);
  $display("loop bandwidth at %.4g Mbaud, Es/N0 %.1f dB: programmed B_L*T %.3g, measured %.4g (%.1f%%), noise floor %.3g, %0d steps of %.3f T, response %.3f after %0d symbols",
           baud, esn0_db, ctl_bnt, blt, 100.0 * (blt / ctl_bnt - 1.0), floor_blt,
           int'(rdm_ctrl_bw_result(4, 2)), delta, settled, len * 6 / 10);
  if (blt < 0.8 * ctl_bnt || blt > 1.2 * ctl_bnt)
    fail("measured B_L*T outside 20% of the programmed value");
  if (settled < 0.9 || settled > 1.1) fail("timing step response has not settled");
endtask

// converter DC offset and IQ imbalance, a Doppler ramp and group delay at the top rate, with
// the lock points, the front-end estimates and the noiseless MER after lock
task automatic ctl_test_impair();
  real dc_re, dc_im, gain_db, phase_deg, sps, baud, ramp_hz, rate, limit, bound, mer, g_expect,
      p_expect;
  int ramp, frames, track_ctrl, settle;
  string gears;
  logic [31:0] dc_est, iq_est, freq_est, slips_before, slips_after;
  logic signed [15:0] dc_i, dc_q, iq_g, iq_p;
  dc_re = 0.0;
  dc_im = 0.0;
  gain_db = 0.0;
  phase_deg = 0.0;
  ramp = 0;
  ramp_hz = 0.0;
  limit = 60000.0;
  bound = 38.0;
  frames = 6;
  settle = 4;
  void'($value$plusargs("dc_re=%f", dc_re));
  void'($value$plusargs("dc_im=%f", dc_im));
  void'($value$plusargs("iq_gain_db=%f", gain_db));
  void'($value$plusargs("iq_phase_deg=%f", phase_deg));
  void'($value$plusargs("ramp=%d", ramp));
  void'($value$plusargs("ramp_hz=%f", ramp_hz));
  void'($value$plusargs("front_ctrl=%h", ctl_front_ctrl));
  void'($value$plusargs("lock_limit=%f", limit));
  void'($value$plusargs("mer_bound=%f", bound));
  void'($value$plusargs("frames=%d", frames));

  // A ramp given in Hz/s takes the register value that software would program. A ramp given
  // in register steps per vector is a stress run in which the channel ramp equals the register
  // exactly.
  baud = LANES == TM_LANES ? 600.0e6 : 2400.0e6;
  sps = CTL_CLOCK_HZ * real'(LANES) / baud;
  if (ramp != 0) begin
    rate = real'(ramp) * sps * sps / (real'(LANES) * 2.0 ** 56);
    ramp_hz = rate * baud * baud;
  end else begin
    rate = ramp_hz / (baud * baud);
    ramp = int'(ramp_hz * real'(LANES) * 2.0 ** 56 / (sps * sps * baud * baud));
  end
  rdm_dpi_chan_set("dc_re", dc_re);
  rdm_dpi_chan_set("dc_im", dc_im);
  rdm_dpi_chan_set("iq_gain_db", gain_db);
  rdm_dpi_chan_set("iq_phase_deg", phase_deg);
  rdm_dpi_chan_set("cfo_rate", rate);
  if ($test$plusargs("ramp_reg")) ctl_ramp = ramp;
  $display("impairments: dc %.1f %.1f LSB, iq gain %.2f dB, phase %.2f degrees, ramp %.4g Hz/s (%.3e cycles per symbol squared, register %0d, %0s)",
           dc_re, dc_im, gain_db, phase_deg, ramp_hz, rate, ramp,
           $test$plusargs("ramp_reg") ? "programmed" : "off");
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);

  // lock points in channel symbols
  watch_lock(limit);
  $display("%s: timing lock at %.0f symbols, carrier lock at %.0f symbols", run_name,
           timing_lock_at, carrier_lock_at);
  if (timing_lock_at < 0.0) fail("timing not locked");
  if (carrier_lock_at < 0.0) fail("carrier not locked");

  // The IQ estimators are sign-based and noisy, so software acquires with a small shift and
  // steps up to a larger one for tracking (front end chapter, loop gains), each step committed
  // and given settle_frames frames.
  void'($value$plusargs("settle_frames=%d", settle));
  if ($value$plusargs("front_track=%s", gears)) begin
    int start;
    start = 0;
    for (int i = 0; i <= gears.len(); i++) begin
      if (i == gears.len() || gears[i] == ",") begin
        bit ok;
        if ($sscanf(gears.substr(start, i - 1), "%h", track_ctrl) != 1)
          fail($sformatf("front_track %s not understood", gears));
        apb.write(REG_FRONT_CTRL, 32'(track_ctrl));
        ctl_commit_wait(6 * ctl_frame_clocks + ctl_drain_clocks() + 5000, ok);
        if (!ok) fail("front-end tracking shifts not committed");
        ctl_frames(settle, 0.0);
        start = i + 1;
      end
    end
  end else begin
    ctl_frames(settle, 0.0);
  end
  rdm_dpi_sb_restart();
  rdm_dpi_mer_clear();
  read_counter(CNT_TRACK_SLIP, slips_before);
  rdm_dpi_timing_clear();
  mer_on = 1'b1;
  ctl_measure = 1'b1;
  ctl_frames(frames, 0.0);
  mer_on = 1'b0;
  ctl_measure = 1'b0;
  read_counter(CNT_TRACK_SLIP, slips_after);
  check_clean("after lock", frames - 1);
  mer = report_mer("impairments");
  report_window_timing("impairments");
  begin
    int windows, window_frames;
    windows = 0;
    window_frames = 4;
    void'($value$plusargs("window_frames=%d", window_frames));
    if ($value$plusargs("mer_windows=%d", windows) && windows > 0) begin
      mer_on = 1'b1;
      ctl_measure = 1'b1;
      mer_windows(windows, window_frames);
      mer_on = 1'b0;
      ctl_measure = 1'b0;
    end
  end

  // the front end's estimates against the correction that the channel needs
  apb.read(ADDR_FRONT_DC_EST, dc_est);
  apb.read(ADDR_FRONT_IQ_EST, iq_est);
  apb.read(ADDR_DEROT_FREQ_EST, freq_est);
  g_expect = 1.0 / (10.0 ** (gain_db / 20.0) * $cos(phase_deg * 3.14159265358979 / 180.0)) - 1.0;
  p_expect = -$tan(phase_deg * 3.14159265358979 / 180.0);
  dc_i = dc_est[15:0];
  dc_q = dc_est[31:16];
  iq_g = iq_est[15:0];
  iq_p = iq_est[31:16];
  $display("front end: dc %0d %0d (offset x16 %.0f %.0f), iq gain %.4f (%.4f), iq phase %.4f (%.4f)",
           dc_i, dc_q, 16.0 * dc_re, 16.0 * dc_im, real'(iq_g) / 32768.0, g_expect,
           real'(iq_p) / 32768.0, p_expect);
  $display("derotator frequency %.4e cycles per sample, channel %.4e at the input now",
           real'(int'(freq_est)) / 4294967296.0, rate * (rdm_dpi_symbols_at(real'(rdm_dpi_samples()))) / sps);
  $display("%s: %0d cycle slips after lock, mer %.2f dB against a bound of %.1f dB", run_name,
           slips_after - slips_before, mer, bound);
  if (slips_after != slips_before) fail("cycle slip after lock");
  if (mer < bound) fail($sformatf("mer %.2f dB below %.1f dB", mer, bound));
  ctl_check_counters();
endtask

import "DPI-C" function int rdm_dpi_level_step(
  input longint sample,
  input real db
);
import "DPI-C" function void rdm_dpi_level_clear();
import "DPI-C" function real rdm_dpi_level_db();
import "DPI-C" function longint rdm_dpi_chan_saturations();

// input level steps from +level_step=sample:dB,..., each a gain in dB on signal and noise
// against the level of the run (the AGC target), from that converter sample on
// A step at sample 0 sets the level from reset. A later step is moved to the middle of the
// header of the next frame, so that no data symbol has its pulse across the step, because
// the channel would distort such a symbol itself.
longint ctl_level_sample[$];
real ctl_level_db[$];

function automatic void ctl_level_steps();
  string list;
  int start;
  ctl_level_sample.delete();
  ctl_level_db.delete();
  rdm_dpi_level_clear();
  if (!$value$plusargs("level_step=%s", list)) return;
  start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ",") begin
      longint sample;
      real db;
      if ($sscanf(list.substr(start, i - 1), "%d:%f", sample, db) != 2
          || (sample == 0 && rdm_dpi_level_step(sample, db) != 0))
        fail($sformatf("run setup: level step %s not understood", list.substr(start, i - 1)));
      ctl_level_sample.push_back(sample);
      ctl_level_db.push_back(db);
      start = i + 1;
    end
  end
endfunction

task automatic ctl_level_gains(string what);
  logic [31:0] front, mfilt, lock, fll;
  apb.read(ADDR_FRONT_AGC_EST, front);
  apb.read(ADDR_MFILT_GAIN_EST, mfilt);
  apb.read(REG_LOCK, lock);
  apb.read(REG_FLL_STATE, fll);
  $display("%s: input %.1f dB, front gain %.4f, in-band gain %.4f, LOCK 0x%08h, FLL_STATE 0x%08h",
           what, rdm_dpi_level_db(), real'(front[15:0]) / 4096.0, real'(mfilt[15:0]) / 4096.0,
           lock, fll);
endtask

// timing lock, and carrier lock (frame lock with pilot interpolation), both held at once,
// polled for the given number of clocks from a start given in channel symbols
real ctl_level_timing_at;
real ctl_level_carrier_at;
real ctl_level_lost_at;

task automatic ctl_level_watch(real from, longint clocks, bit stop_at_lock);
  logic [31:0] lock, fll;
  longint start;
  ctl_level_timing_at = -1.0;
  ctl_level_carrier_at = -1.0;
  ctl_level_lost_at = -1.0;
  start = cycle;
  while (longint'(cycle) - start < clocks) begin
    apb.read(REG_LOCK, lock);
    apb.read(REG_FLL_STATE, fll);
    if (!lock[0] || !(lock[1] && (fll[1] || !pilot_en))) begin
      if (ctl_level_lost_at < 0.0) ctl_level_lost_at = input_symbols() - from;
      ctl_level_timing_at = -1.0;
      ctl_level_carrier_at = -1.0;
    end
    if (lock[0] && ctl_level_timing_at < 0.0) ctl_level_timing_at = input_symbols() - from;
    if (lock[1] && (fll[1] || !pilot_en) && ctl_level_carrier_at < 0.0)
      ctl_level_carrier_at = input_symbols() - from;
    if (stop_at_lock && ctl_level_timing_at >= 0.0 && ctl_level_carrier_at >= 0.0) return;
    repeat (32) @(posedge clk);
  end
endtask

// frames delivered during a settling window may be aborted or dropped, never wrong
// An aborted frame off the frame layout is printed and not failed here, because a slip may
// take the last symbol off a frame (synchronizer chapter).
function automatic void ctl_level_not_wrong(string what);
  $display("%s: %0d frames matched, %0d aborted (%0d off the frame layout), %0d bit errors, %0d unmatched, %0d structure errors",
           what, rdm_dpi_sb_get("frames"), rdm_dpi_sb_get("aborted"),
           rdm_dpi_sb_get("abort_layout_errors"), rdm_dpi_sb_get("bit_errors"),
           rdm_dpi_sb_get("unmatched"), rdm_dpi_sb_get("structure_errors"));
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0
      || rdm_dpi_sb_get("bit_errors") != 0)
    fail($sformatf("%s: a frame was delivered wrong", what));
endfunction

// rms timing error against the channel's true delay, after the loop has run 20 / B_L*T symbols
task automatic ctl_level_timing(int frames);
  real limit;
  if (!$value$plusargs("timing_limit=%f", limit)) return;
  while (real'(ctl_ontime) < 20.0 / ctl_bnt) @(posedge clk);
  ctl_measure_timing(frames, limit);
endtask

// Acquisition from reset at the input level of the run, then each later level step. After a
// step the block has settle_frames frame lengths to lock again, with nothing delivered wrong in
// that time, and then every frame must be clean until the next step.
task automatic ctl_test_level();
  real baud, limit, from;
  int stages, frames, settle;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  stages = 0;
  limit = 200000.0;
  frames = 6;
  settle = 60;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("lock_limit=%f", limit));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("settle_frames=%d", settle));
  if ($test$plusargs("sb_verbose")) rdm_dpi_sb_verbose(1);
  ctl_level_steps();
  ctl_start(baud * 1e6, stages, esn0_db, ctl_bnt);
  rdm_dpi_sb_restart();

  // from reset
  ctl_level_watch(0.0, longint'(limit * ctl_sps_in / real'(LANES)), 1'b1);
  $display("%s acquisition at %.1f dB: timing lock at %.0f symbols, carrier lock at %.0f symbols (limit %.0f)",
           run_name, rdm_dpi_level_db(), ctl_level_timing_at, ctl_level_carrier_at, limit);
  ctl_level_gains("at lock");
  if (ctl_level_timing_at < 0.0 || ctl_level_carrier_at < 0.0)
    fail($sformatf("no timing and carrier lock within %.0f symbols at %.1f dB", limit,
                   rdm_dpi_level_db()));
  ctl_level_not_wrong("acquisition");

  // frames that the channel began before the lock may still be aborted, later ones are clean
  rdm_dpi_sb_restart();
  ctl_frames_after_gap(frames, 0.0);
  check_clean($sformatf("after lock at %.1f dB", rdm_dpi_level_db()), frames);
  ctl_level_timing(frames);

  foreach (ctl_level_sample[i]) begin
    string what;
    if (ctl_level_sample[i] == 0) continue;
    what = $sformatf("step %0d to %.1f dB", i, ctl_level_db[i]);
    if (rdm_dpi_samples() >= ctl_level_sample[i])
      fail($sformatf("run setup: %s at sample %0d, the checks before it ran to sample %0d", what,
                     ctl_level_sample[i], rdm_dpi_samples()));
    begin
      longint at;
      at = longint'($ceil(ctl_frame_sample(real'(ctl_level_sample[i]), uw_len + 48)));
      if (rdm_dpi_level_step(at, ctl_level_db[i]) != 0)
        fail($sformatf("run setup: %s at sample %0d refused by the channel", what, at));
      while (rdm_dpi_samples() < at) @(posedge clk);
    end
    from = input_symbols();
    $display("%s at channel symbol %.0f", what, from);
    rdm_dpi_sb_restart();
    ctl_level_watch(from, longint'(settle) * ctl_frame_clocks, 1'b0);
    $display("%s at sample %0d: lock lost at %.0f symbols, timing lock at %.0f, carrier lock at %.0f symbols after the step",
             what, ctl_level_sample[i], ctl_level_lost_at, ctl_level_timing_at,
             ctl_level_carrier_at);
    ctl_level_gains($sformatf("%s, settled", what));
    ctl_level_not_wrong($sformatf("%s, settling", what));
    if (ctl_level_timing_at < 0.0 || ctl_level_carrier_at < 0.0)
      fail($sformatf("%s: not locked again within %0d frames", what, settle));
    rdm_dpi_sb_restart();
    ctl_frames(frames, 0.0);
    check_clean($sformatf("%s, after settling", what), frames - 1);
    ctl_level_timing(frames);
  end
  $display("converter saturations in the channel: %0d", rdm_dpi_chan_saturations());
  if ($test$plusargs("no_clip") && rdm_dpi_chan_saturations() != 0)
    fail("the channel clipped at the converter");
  ctl_check_counters();
endtask

// one APB transfer driven by hand, whose access phase is cut by a reset of the given number of
// clocks and kept on the bus until it completes
task automatic ctl_reset_in_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                   logic [3:0] strb, int clocks, output logic [31:0] rdata,
                                   output bit err, output int after);
  @(posedge clk);
  apb_if.psel <= 1'b1;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= write;
  apb_if.paddr <= addr;
  apb_if.pwdata <= wdata;
  apb_if.pstrb <= write ? strb : 4'h0;
  @(posedge clk);
  apb_if.penable <= 1'b1;
  rst_n <= 1'b0;
  repeat (clocks) @(posedge clk);
  rst_n <= 1'b1;
  rdm_dpi_sb_cut();
  after = 0;
  do begin
    @(posedge clk);
    after++;
  end while (apb_if.pready !== 1'b1 && after < 16);
  rdata = apb_if.prdata;
  err = apb_if.pslverr;
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
endtask

// The block has one reset (interface specification, reset). Each case below resets it in
// mid-traffic for three clocks, the shortest reset that the timing controller chapter allows:
// while a frame is leaving the LLR port, with a write in the first cycle after it, and during
// the access phase of a read and of a byte write, which complete after the reset against the
// reset register values.
task automatic ctl_test_reset_access();
  string cases[$] = '{"port", "read", "write"};
  string only;
  int reset_clocks;
  reset_clocks = 3;
  void'($value$plusargs("reset_clocks=%d", reset_clocks));
  if ($value$plusargs("case=%s", only)) cases = '{only};
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  foreach (cases[i]) begin
    logic [31:0] data;
    bit err;
    int clocks;
    ctl_frames(4, 20000.0);
    apb.write(REG_IRQ_ENABLE, 32'h000F_FF00);
    case (cases[i])
      "port": begin
        while (!(llr_if.tvalid && llr_if.tready && !llr_if.tlast && ctl_port_beat >= 2))
          @(posedge clk);
        rst_n <= 1'b0;
        repeat (reset_clocks) @(posedge clk);
        rst_n <= 1'b1;
        rdm_dpi_sb_cut();
        ctl_access(1'b1, REG_IRQ_ENABLE, 32'hFFFF_FF03, data, err, clocks);
        if (err || clocks != 2)
          fail($sformatf("reset of %0d clocks: write in the first cycle after it gave err %0d in %0d clocks",
                         reset_clocks, err, clocks));
        apb.check(REG_IRQ_ENABLE, 32'h000F_FF03);
      end
      "read": begin
        ctl_reset_in_access(1'b0, REG_IRQ_ENABLE, '0, 4'h0, reset_clocks, data, err, clocks);
        $display("read held through a reset: 0x%08h err %0d, done %0d clocks after it", data, err,
                 clocks);
        if (err || data !== 32'h0 || clocks != 2)
          fail($sformatf("read of IRQ_ENABLE held through a reset gave 0x%08h err %0d, done %0d clocks after it",
                         data, err, clocks));
      end
      "write": begin
        ctl_reset_in_access(1'b1, REG_IRQ_ENABLE, 32'hFFFF_FF55, 4'h1, reset_clocks, data, err, clocks);
        $display("byte write held through a reset: err %0d, done %0d clocks after it", err, clocks);
        if (err || clocks != 2)
          fail($sformatf("write of IRQ_ENABLE held through a reset gave err %0d, done %0d clocks after it",
                         err, clocks));
        apb.check(REG_IRQ_ENABLE, 32'h0000_0055);
      end
    endcase
    apb.write(REG_IRQ_ENABLE, 32'h0);
    ctl_program();
    rdm_dpi_sb_clear();
    // the frames that start before the carrier loop confirms its frequency leave aborted
    ctl_frames(6, 20000.0);
    check_clean($sformatf("after the reset in case %s", cases[i]), 3);
  end
endtask

// Input level: a start at the level of +level_db from reset, and a step of the whole input by
// +level_step_db in mid-stream and back. The gains hold through the first 2^13 clocks of the
// step as through a fade, then acquire, and clean frames follow each level once the gains have
// had 65,536 clocks and +settle_clocks more to wind.
task automatic ctl_test_level_gain();
  real baud, step_db, level_db, before_db, after_db;
  int stages, front_gain, settle;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  stages = 0;
  step_db = -30.0;
  settle = LANES == TM_LANES ? 120000 : 60000;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("level_step_db=%f", step_db));
  void'($value$plusargs("settle_clocks=%d", settle));
  ctl_start(baud * 1e6, stages, esn0_db, ctl_bnt);
  ctl_frames(3, 20000.0);
  repeat (settle) @(posedge clk);
  rdm_dpi_sb_clear();
  ctl_frames(3, 0.0);
  check_clean("first level", 3);
  ctl_gain_readout(before_db, front_gain);
  // an input more than 24 dB below the nominal level takes the whole wideband gain
  if ($value$plusargs("level_db=%f", level_db) && level_db < -24.0 && front_gain != 65535)
    fail($sformatf("front gain %0d at a level of %.1f dB, not at its limit", front_gain, level_db));
  if (step_db != 0.0) begin
    rdm_dpi_level_set(10.0 ** (step_db / 20.0));
    repeat (65536 + settle) @(posedge clk);
    ctl_frames(3, 20000.0);
    rdm_dpi_sb_clear();
    ctl_frames(3, 0.0);
    check_clean("after the level step", 3);
    ctl_gain_readout(after_db, front_gain);
    if (after_db - before_db < -step_db - 1.5 || after_db - before_db > -step_db + 1.5)
      fail($sformatf("gains moved by %.2f dB for a level step of %.1f dB", after_db - before_db,
                     step_db));
    rdm_dpi_level_set(1.0);
    repeat (settle) @(posedge clk);
    ctl_frames(3, 20000.0);
    rdm_dpi_sb_clear();
    ctl_frames(3, 0.0);
    check_clean("after the step back", 3);
    ctl_gain_readout(after_db, front_gain);
    if (after_db - before_db < -1.5 || after_db - before_db > 1.5)
      fail($sformatf("gains %.2f dB off their first value after the step back",
                     after_db - before_db));
  end
  ctl_check_counters();
endtask

// wideband and in-band gain together, in dB
task automatic ctl_gain_readout(output real gain_db, output int front_gain);
  logic [31:0] front, inband;
  apb.read(ADDR_FRONT_AGC_EST, front);
  apb.read(ADDR_MFILT_GAIN_EST, inband);
  front_gain = int'(front[15:0]);
  gain_db = 20.0 * $log10(real'(front[15:0]) / 4096.0 * real'(inband[15:0]) / 4096.0);
  $display("level: front gain %0d, in-band gain %0d, %.2f dB together", front[15:0], inband[15:0],
           gain_db);
endtask
