// carrier acquisition and fades, included by rdm_tb_ctrl.svh

localparam logic [15:0] ADDR_CARRIER_EST = 16'h0128;

// FLL_FREQ_EST as a signed per-sample frequency
task automatic ctl_fll_freq(output longint freq);
  logic [31:0] value;
  apb.read(REG_FLL_FREQ_EST, value);
  freq = longint'(signed'(value));
endtask

// pull-in estimates and stage changes in the log of the acquisition runs
bit ctl_fll_trace;

always @(posedge clk) begin
  if (ctl_fll_trace && u_dut.u_top.u_carrier.u_fll.est_use)
    $display("fll: estimate %0d at %.0f symbols, %s stage", u_dut.u_top.u_carrier.u_fll.est,
             input_symbols(), u_dut.u_top.u_carrier.u_fll.o_interp_en ? "tracking" : "pull-in");
  if (ctl_fll_trace && u_dut.u_top.u_carrier.u_fll.o_evt.stage_change)
    $display("fll: %s stage from %.0f symbols", u_dut.u_top.u_carrier.u_fll.o_interp_en ?
             "tracking" : "pull-in", input_symbols());
end

// lock from reset on one channel of the acquisition target, counted from the first input sample
task automatic ctl_test_acquire();
  real baud, limit;
  logic [31:0] gain, interp_limit, state;
  baud  = LANES == TM_LANES ? 600.0 : 2400.0;
  limit = 20000.0;
  void'($value$plusargs("baud=%f", baud));
  ctl_fll_trace = 1'b1;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  apb.read(REG_FLL_GAIN, gain);
  apb.read(REG_FLL_LIMIT, interp_limit);
  $display("%s: roll-off %.2f, FLL_GAIN pull_shift %0d track_shift %0d, FLL_LIMIT %0d", run_name,
           rolloff, gain[4:0], gain[12:8], interp_limit);
  watch_lock(2.0 * limit);
  check_lock_points("acquisition", limit);

  // the lock holds, with the frames after it delivered
  rdm_dpi_sb_restart();
  ctl_wait_frames(4);
  check_delivered("after lock", 3);
  apb.read(REG_FLL_STATE, state);
  if (!state[1]) fail($sformatf("FLL left the tracking stage after lock, FLL_STATE 0x%08h", state));
endtask

// The signal fades to zero samples with valid high while the loop tracks, and comes back.
// F must stay within one interp_limit of its value before the fade, and clean frames must
// follow within the acquisition bound.
task automatic ctl_test_fade_silent();
  real baud, limit;
  int fade;
  longint held, freq, worst, bound;
  logic [31:0] state, interp_limit;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  fade = 40000;
  limit = 20000.0;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("fade_cycles=%d", fade));
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, limit);

  // tracking before the fade
  for (int i = 0; i < 400; i++) begin
    apb.read(REG_FLL_STATE, state);
    if (state[0]) break;
    repeat (64) @(posedge clk);
  end
  if (!state[0]) fail($sformatf("fade: FLL not tracking before the fade, FLL_STATE 0x%08h", state));
  ctl_wait_frames(2);
  apb.read(REG_FLL_LIMIT, interp_limit);
  apb.read(ADDR_CARRIER_EST, state);
  $display("fade: known symbols at amplitude %0d (CARRIER_EST.AMP) before the fade", state[31:16]);
  ctl_fll_freq(held);

  // one interp_limit in 2^-22 cycle per symbol, as F in 2^-32 cycle per sample
  bound = longint'(real'(interp_limit) * 1024.0 / ctl_sps);
  worst = 0;
  ctl_fll_trace = 1'b1;
  rdm_dpi_fade(0.0);
  for (int c = 0; c < fade; c += 64) begin
    repeat (64) @(posedge clk);
    ctl_fll_freq(freq);
    if (freq - held > worst) worst = freq - held;
    if (held - freq > worst) worst = held - freq;
  end
  rdm_dpi_fade(1.0);
  apb.read(REG_FLL_STATE, state);
  $display("fade of %0d clocks: F 0x%08h before, furthest %0d away (bound %0d), FLL_STATE 0x%08h at the end",
           fade, 32'(held), worst, bound, state);
  if (worst > bound) fail($sformatf("fade: F moved by %0d during the fade, bound %0d", worst, bound));

  // clean frames begun after the fade, within the acquisition bound
  rdm_dpi_sb_restart();
  ctl_frames_after_gap(4, limit);
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0)
    fail("fade: a frame after the fade is spliced or damaged");
endtask

task automatic ctl_test_acquire_case();
  string which;
  which = "lock";
  void'($value$plusargs("case=%s", which));
  case (which)
    "lock": ctl_test_acquire();
    "fade_silent": ctl_test_fade_silent();
    default: fail($sformatf("unknown acquisition case %s", which));
  endcase
endtask
