// commits in lock against the words and vectors that they reach, included by rdm_tb_ctrl.svh

// upstream switch probes
// Vectors are numbered from reset at the inputs of the derotator and the matched filter, which
// is the numbering of the controller's placements. The matched filter reads its coefficients in
// the clock after its vector, the derotator its frequency in the clock of its vector.
bit cl_watch;
longint cl_mfilt_seq;
longint cl_mfilt_prev;
longint cl_derot_seq;
longint cl_mfilt_switch;
longint cl_derot_switch;
longint cl_target_vector;
logic [31:0] cl_target_strobe;
bit cl_target_known;
logic [MFILT_COEFS-1:0][COEF_W-1:0] cl_mfilt_coef;
logic signed [FREQ_W-1:0] cl_derot_freq;

always @(posedge clk) begin
  if (!u_dut.u_top.u_ictl.i_rst_n) begin
    cl_mfilt_seq = 0;
    cl_mfilt_prev = -1;
    cl_derot_seq = 0;
    cl_mfilt_switch = -1;
    cl_derot_switch = -1;
    cl_target_vector = -1;
    cl_target_known = 1'b0;
    cl_mfilt_coef = u_dut.u_top.u_mfilt.i_cfg.coef;
    cl_derot_freq = u_dut.u_top.u_derot.i_cfg.freq;
  end else begin
    if (cl_mfilt_prev >= 0 && u_dut.u_top.u_mfilt.i_cfg.coef != cl_mfilt_coef) begin
      if (cl_watch && cl_mfilt_switch < 0) cl_mfilt_switch = cl_mfilt_prev;
      cl_mfilt_coef = u_dut.u_top.u_mfilt.i_cfg.coef;
    end
    cl_mfilt_prev = u_dut.u_top.u_mfilt.i_valid ? cl_mfilt_seq : -1;
    if (u_dut.u_top.u_mfilt.i_valid) cl_mfilt_seq++;

    if (u_dut.u_top.u_derot.i_valid) begin
      if (u_dut.u_top.u_derot.i_cfg.freq != cl_derot_freq) begin
        if (cl_watch && cl_derot_switch < 0) cl_derot_switch = cl_derot_seq;
        cl_derot_freq = u_dut.u_top.u_derot.i_cfg.freq;
      end
      cl_derot_seq++;
    end

    // placement that holds the target instant, whose number is valid once the request is held
    if (cl_watch && u_dut.u_top.u_commit.switch_r) begin
      cl_target_strobe = u_dut.u_top.u_commit.o_switch_strobe;
      cl_target_known = 1'b1;
    end
    if (cl_watch && cl_target_known && cl_target_vector < 0 && u_dut.u_top.u_ictl.o_place_valid)
    begin
      logic [31:0] offset;
      offset = cl_target_strobe - u_dut.u_top.u_ictl.o_strobe_cnt;
      if (offset < 32'(u_dut.u_top.u_ictl.o_count)) cl_target_vector = place_seq;
    end
  end
end

// One commit in lock of a new step, matched-filter set and derotator frequency, requested
// offset clocks after the first sample of a frame start enters the sample port. The derotator
// and the matched filter must take the new setting from the vector that holds the target
// instant or the one after it.
task automatic cl_commit_vector(int index, real h_new, real rolloff_new, real gain,
                                logic [31:0] freq, int offset);
  logic [33:0] step;
  logic [31:0] lock;
  real t;
  bit ok;
  string what;
  what = $sformatf("commit %0d at %0d clocks", index, offset);
  step = ctl_step_value(2.0 * h_new);
  apb.write(REG_ICTL_STEP_LO, step[31:0]);
  apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});
  for (int i = 0; i < MFILT_COEFS; i++) begin
    logic signed [15:0] coef;
    coef = 16'(rdm_ctrl_rrc_coef(rolloff_new, 2.0 * h_new, i));
    apb.write(REG_MFILT_COEF_0 + 16'(4 * i), 32'(16'(int'(gain * real'(coef)))));
  end
  apb.write(REG_DEROT_FREQ, freq);
  apb.read(REG_LOCK, lock);
  if (!lock[1]) fail($sformatf("%s: no frame lock before the request", what));

  t = ctl_frame_sample(real'(rdm_dpi_samples()), 0) + real'(offset * LANES);
  while (real'(rdm_dpi_samples()) < t) @(posedge clk);
  cl_mfilt_switch = -1;
  cl_derot_switch = -1;
  cl_target_vector = -1;
  cl_target_known = 1'b0;
  cl_watch = 1'b1;
  ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
  cl_watch = 1'b0;
  if (!ok) fail($sformatf("%s: not done within eight frames", what));
  $display("%s: target instant %0d in vector %0d, derotator from vector %0d, matched filter from vector %0d",
           what, cl_target_strobe, cl_target_vector, cl_derot_switch, cl_mfilt_switch);
  if (cl_target_vector < 0) begin
    fail($sformatf("%s: no placement held the target instant", what));
  end else begin
    if (cl_mfilt_switch < cl_target_vector - 1 || cl_mfilt_switch > cl_target_vector + 1)
      fail($sformatf("%s: matched filter switched at vector %0d, target in vector %0d", what,
                     cl_mfilt_switch, cl_target_vector));
    if (cl_derot_switch < cl_target_vector - 1 || cl_derot_switch > cl_target_vector + 1)
      fail($sformatf("%s: derotator switched at vector %0d, target in vector %0d", what,
                     cl_derot_switch, cl_target_vector));
  end
endtask

task automatic ctl_test_commit_vector();
  real h, baud;
  int commits, stages;
  if (!$value$plusargs("commits=%d", commits)) commits = 8;
  if (!$value$plusargs("baud=%f", baud)) baud = LANES == TM_LANES ? 600.0 : 2400.0;
  if (!$value$plusargs("stages=%d", stages)) stages = 0;
  ctl_start(baud * 1.0e6, stages, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  h = ctl_sps / 2.0;
  ctl_h_old = h;
  for (int i = 0; i < commits; i++) begin
    int offset;
    offset = $urandom_range(0, 180) - 150;
    cl_commit_vector(i, i % 2 == 0 ? h + 2.0 ** -13 : h, i % 2 == 0 ? rolloff + 0.05 : rolloff,
                     i % 4 < 2 ? 0.96875 : 1.0, i % 2 == 0 ? 32'h0000_1000 : 32'h0, offset);
  end
  rdm_dpi_sb_clear();
  ctl_frames(3, 0.0);
  check_clean("after the commits", 2);
endtask

// frames at the port against the transmitted frames since the last clear of the scoreboard
task automatic cl_check_frames(string what, longint min_frames);
  longint frames, aborted, unmatched, structure, bit_errors;
  frames = rdm_dpi_sb_get("frames");
  aborted = rdm_dpi_sb_get("aborted");
  unmatched = rdm_dpi_sb_get("unmatched");
  structure = rdm_dpi_sb_get("structure_errors");
  bit_errors = rdm_dpi_sb_get("bit_errors");
  $display("%s: %0d clean frames, %0d aborted, %0d lost, %0d unmatched, %0d structure errors, %0d bit errors",
           what, frames, aborted, rdm_dpi_sb_get("lost"), unmatched, structure, bit_errors);
  if (unmatched != 0 || structure != 0 || bit_errors != 0)
    fail($sformatf("%s: a damaged frame left the block without the abort flag", what));
  if (frames < min_frames) fail($sformatf("%s: %0d clean frames, %0d expected", what, frames, min_frames));
endtask

// the frequency-locked loop in its tracking stage within the given number of frames
task automatic cl_wait_tracking(int frames);
  logic [31:0] state;
  for (int i = 0; i < frames; i++) begin
    apb.read(REG_FLL_STATE, state);
    if (state[0]) return;
    ctl_wait_frames(1);
  end
  fail($sformatf("frequency-locked loop not tracking after %0d frames, FLL_STATE 0x%08h", frames,
                 state));
endtask

// A change of decimation committed in lock with a carrier offset, the frequency-locked loop
// tracking and then held. The frames still in the synchronizer's delay at the commit were
// derotated at the old sample rate and must leave intact or aborted. Only the frame that the
// cut splits may be lost, so at least five of the six frames after the commit are clean.
task automatic ctl_test_commit_decim_hold();
  real baud;
  int k;
  bit ok;
  logic [31:0] estimate;
  baud = LANES == TM_LANES ? 150.0e6 : 600.0e6;
  k = 1;
  ctl_start(baud, k, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  cl_wait_tracking(40);
  apb.write(REG_FLL_CTRL, 32'h3);
  ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
  if (!ok) fail("hold of the frequency-locked loop not committed");
  ctl_frames(2, 0.0);
  for (int i = 0; i < 2; i++) begin
    logic [31:0] lock;
    apb.read(REG_LOCK, lock);
    if (!lock[1]) fail($sformatf("no frame lock before the commit to decimation %0d", 1 << k));
    apb.read(REG_FLL_FREQ_EST, estimate);
    $display("decimation %0d: FLL_FREQ_EST 0x%08h", 1 << k, estimate);
    k = i == 0 ? 2 : 1;
    ctl_stages = k;
    ctl_sps = ctl_sps_in / real'(1 << k);
    rdm_dpi_sb_clear();
    ctl_program_rate(ctl_sps, k, ctl_bnt);
    ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
    if (!ok) fail($sformatf("commit to decimation %0d not done", 1 << k));
    ctl_frames(6, 20000.0);
    cl_check_frames($sformatf("commit to decimation %0d", 1 << k), 5);
    if (rdm_dpi_sb_get("aborted") > 1 || rdm_dpi_sb_get("lost") > 1)
      fail($sformatf("commit to decimation %0d: %0d aborted and %0d lost, one cut frame allowed",
                     1 << k, rdm_dpi_sb_get("aborted"), rdm_dpi_sb_get("lost")));
  end
endtask

// A clear of the frequency-locked loop committed in lock. The frame whose start leaves the
// synchronizer with the commit must leave intact or aborted, and so must every frame after it.
task automatic ctl_test_commit_fll_clear();
  bit ok;
  ctl_start(LANES == TM_LANES ? 600.0e6 : 2400.0e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  cl_wait_tracking(40);
  ctl_frames(2, 0.0);
  for (int i = 0; i < 2; i++) begin
    rdm_dpi_sb_clear();
    apb.write(REG_FLL_CTRL, 32'h5);
    ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
    if (!ok) fail("clear of the frequency-locked loop not committed");
    apb.write(REG_FLL_CTRL, 32'h1);
    ctl_commit_wait(8 * ctl_frame_clocks + 5000, ok);
    if (!ok) fail("release of the clear not committed");
    cl_wait_tracking(40);
    ctl_frames(4, 0.0);
    cl_check_frames($sformatf("clear %0d", i), 2);
  end
endtask
