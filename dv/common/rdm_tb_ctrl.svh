// tests of control, multi-rate and recovery behaviour, included by rdm_tb_body.svh

import "DPI-C" function int rdm_ctrl_rrc_coef(
  input real rolloff,
  input real sps,
  input int  k
);
import "DPI-C" function int rdm_ctrl_decim(
  input int lanes,
  input int rst_n,
  input int stages,
  input int flush,
  input int valid,
  input bit [383:0] vec,
  output bit [383:0] out_vec,
  output int out_sat
);
import "DPI-C" function longint rdm_ctrl_decim_get(input string key);
import "DPI-C" function real rdm_ctrl_symbol_time(input longint k);
import "DPI-C" function real rdm_ctrl_symbol_period();
import "DPI-C" function void rdm_ctrl_bw_reset(input int len);
import "DPI-C" function void rdm_ctrl_bw_step(input real delta);
import "DPI-C" function void rdm_ctrl_bw_instant(
  input real t,
  input int  skip
);
import "DPI-C" function real rdm_ctrl_bw_result(
  input int blk,
  input int which
);

// registers and fields of this map revision that the shared testbench package lacks
localparam logic [15:0] ADDR_DECIM = 16'h0248;
localparam logic [15:0] ADDR_DROPOUT = 16'h024C;
localparam logic [15:0] ADDR_TED_CTRL = 16'h026C;
localparam logic [15:0] ADDR_TED_LOCK = 16'h0270;
localparam logic [15:0] ADDR_FRONT_DC_EST = 16'h0108;
localparam logic [15:0] ADDR_FRONT_IQ_EST = 16'h010C;
localparam logic [15:0] ADDR_FRONT_AGC_EST = 16'h0110;
localparam logic [15:0] ADDR_MFILT_GAIN_EST = 16'h0118;
localparam logic [15:0] ADDR_DEROT_FREQ_EST = 16'h0114;
localparam logic [15:0] ADDR_DEROT_RAMP = 16'h0224;
localparam logic [15:0] ADDR_DEROT_CTRL = 16'h0228;
localparam logic [15:0] ADDR_CAP_CTRL = 16'h0500;
localparam logic [15:0] ADDR_CAP_STATUS = 16'h0504;
localparam logic [15:0] ADDR_CAP_DATA = 16'h8000;
localparam int CAP_SYMS = 4096;
localparam int COMMIT_IN_FLIGHT_BIT = 3;

// commit in lock: the lead in symbols from a request to the frame start that it can target
// (half the sequencer's lead in strobes), and the last instant with the old step relative to
// that frame's first instant
localparam int CTL_MIN_LEAD = LANES == GW_LANES ? 504 : 126;
localparam int CTL_SWITCH_OFFSET = 0;
localparam int EQ_DD_SHIFT_MIN = 5;

localparam int IRQ_TIMING_LOCK = 0;
localparam int IRQ_FRAME_LOCK = 2;
localparam int IRQ_FRAME_LOSS = 3;
localparam int IRQ_OBUF_DROP = 8;
localparam int IRQ_OBUF_ABORT = 9;
localparam int IRQ_SOFT_DROP = 10;
localparam int IRQ_SOFT_ABORT = 11;
localparam int IRQ_SATURATION = 12;
localparam int IRQ_COMMIT_DONE = 13;
localparam int IRQ_DROPOUT = 17;
localparam int IRQ_FRAME_DROP = 18;
localparam int IRQ_CAPTURE_DONE = 19;
localparam int IRQ_BITS = 20;

localparam int CNT_DECIM_SAT = 31;
localparam int CNT_DROPOUT = 43;
localparam int CNT_DEMAP_MER_DONE_N = 24;
localparam int CNT_COUNT = 44;
localparam int CNT_SOFT_OUT = 28;
localparam int CNT_SOFT_DROP = 29;
localparam int CNT_SOFT_ABORT = 30;

// converter sample rate of the build in samples per second
localparam real CTL_CLOCK_HZ = 360.0e6;

// FRONT_CTRL at decimation 2^5, the reset value with iq_shift 15 (front-end chapter)
localparam logic [31:0] FRONT_CTRL_DECIM_32 = 32'h0040_F0E0;

// run settings
real ctl_baud;
real ctl_sps_in;
real ctl_sps;
int ctl_stages;
real ctl_bnt;
int ctl_dropout_limit;
bit ctl_zero_gain;
real ctl_delay;
bit ctl_measure;
longint ctl_frame_clocks;
int ctl_front_ctrl;
int ctl_ramp;

// invariant and probe bookkeeping
rdm_boundary b_decim = new("decim");
rdm_boundary b_place = new("place");
rdm_boundary b_strobe = new("strobe");
rdm_boundary b_symbol = new("symbol");
rdm_boundary b_soft = new("soft");
rdm_boundary b_capture = new("capture");
rdm_boundary b_port = new("port");
longint ctl_sat_events[CNT_COUNT];
longint ctl_boundary_instants;
longint ctl_last_lane_instants;
longint ctl_onetime_strobes;
longint ctl_symbols_out;
longint ctl_dropouts_seen;
bit ctl_in_dropout;

`include "rdm_tb_ctrl_probe.svh"

// loop registers for the decimated sample rate, derived as software does
task automatic ctl_program_loop(real sps, real bnt);
  real v, n, es, kappa, k, b, zeta, theta, den, gp, gi, kp, ki;
  int kp_mant, kp_exp, ki_mant, ki_exp;
  v = real'(LANES) / sps;
  n = 2.0 * v;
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
  if (ctl_zero_gain) begin
    kp_mant = 0;
    ki_mant = 0;
  end
  apb.write(REG_TED_KP, {10'h0, 6'(kp_exp), 16'(kp_mant)});
  apb.write(REG_TED_KI, {10'h0, 6'(ki_exp), 16'(ki_mant)});
  apb.write(REG_TED_COMP, {
            ctl_zero_gain ? 16'h0 :
                signed_digits(real'(kp_mant) * 2.0 ** (-16 - kp_exp) * k * ted_vector_gain(v)) [15:0],
            16'h0});
  apb.write(ADDR_TED_CTRL, ctl_zero_gain ? 32'hA6 : 32'hA4);
  // lock thresholds at roll-off / 16 and roll-off / 32 of the energy ratio
  apb.write(ADDR_TED_LOCK, {16'(int'(65536.0 * rolloff / 32.0)), 16'(int'(65536.0 * rolloff / 16.0))});
endtask

function automatic logic [33:0] ctl_step_value(real sps);
  return 34'(longint'(sps / 2.0 * 4294967296.0 + 0.5));
endfunction

// step, decimation, matched filter and loop of one rate
task automatic ctl_program_rate(real sps, int stages, real bnt);
  logic [33:0] step;
  step = ctl_step_value(sps);
  loop_sps = sps;
  ctl_program_loop(sps, bnt);
  apb.write(REG_ICTL_STEP_LO, step[31:0]);
  apb.write(REG_ICTL_STEP_HI, {30'h0, step[33:32]});
  apb.write(ADDR_DECIM, 32'(stages));
  for (int i = 0; i < MFILT_COEFS; i++)
    apb.write(REG_MFILT_COEF_0 + 16'(4 * i), 32'(rdm_ctrl_rrc_coef(rolloff, sps, i)));
endtask

// the whole register set of a run, committed out of lock, then the rate of the run
task automatic ctl_program();
  program_block();
  ctl_program_rate(ctl_sps, ctl_stages, ctl_bnt);
  apb.write(ADDR_DROPOUT, 32'(ctl_dropout_limit));
  if (ctl_front_ctrl >= 0) apb.write(REG_FRONT_CTRL, 32'(ctl_front_ctrl));
  else if (ctl_stages == 5) apb.write(REG_FRONT_CTRL, FRONT_CTRL_DECIM_32);
  if (ctl_ramp != 0) begin
    apb.write(ADDR_DEROT_RAMP, 32'(ctl_ramp));
    apb.write(ADDR_DEROT_CTRL, 32'h1);
  end
  ctl_commit_now();
endtask

// a commit that changes the decimation completes only after the timing hold, which counts
// placements, so with the converter off it is requested here and waited for later
task automatic ctl_commit_poll(longint clocks, output bit ok);
  logic [31:0] status;
  longint start;
  start = cycle;
  ok = 1'b0;
  repeat (2) @(posedge clk);
  while (cycle - start < clocks) begin
    apb.read(REG_COMMIT_STATUS, status);
    if (status[0] == 1'b0 && status[COMMIT_IN_FLIGHT_BIT] == 1'b0 && status[1] == 1'b1) begin
      ok = 1'b1;
      return;
    end
    repeat (4) @(posedge clk);
  end
endtask

// commit request followed by its completion, in at most the given number of clocks
// the status follows the request two clocks after the write, earlier reads show the last commit
task automatic ctl_commit_wait(longint clocks, output bit ok);
  apb.write(REG_CTRL, CTRL_COMMIT);
  ctl_commit_poll(clocks, ok);
endtask

// A commit in lock is done once the frames before its target have reached the demapper, about
// 2,450 symbols after the target start enters the synchronizer, so waits for it allow 3,000.
function automatic longint ctl_drain_clocks();
  return longint'(3000.0 * ctl_sps_in / real'(LANES));
endfunction

bit ctl_commit_open;

task automatic ctl_commit_now();
  bit ok;
  if (!smp.enable) begin
    apb.write(REG_CTRL, CTRL_COMMIT);
    ctl_commit_open = 1'b1;
    return;
  end
  ctl_commit_wait(4000 << ctl_stages, ok);
  if (!ok) fail("commit out of lock did not complete");
endtask

// channel and block brought up at the rate of the run, with the converter off during setup
task automatic ctl_start(real baud_hz, int stages, real esn0, real bnt);
  real level, noise, level_db;
  ctl_baud = baud_hz;
  ctl_stages = stages;
  ctl_sps_in = CTL_CLOCK_HZ * real'(LANES) / baud_hz;
  ctl_sps = ctl_sps_in / real'(1 << stages);
  ctl_bnt = bnt;
  loop_sps = ctl_sps;
  if (ctl_sps < 2.4 - 1e-9 || ctl_sps > 4.8 + 1e-9)
    fail($sformatf("run setup: %.3f samples per symbol after decimation by %0d", ctl_sps,
                   1 << stages));
  smp.enable = 1'b0;
  @(posedge clk);
  noise = esn0 < 99.0 ? ctl_sps_in / (10.0 ** (esn0 / 10.0)) : 0.0;
  level = 512.0 / $sqrt(1.0 + noise);
  if ($value$plusargs("level_db=%f", level_db)) level = level * 10.0 ** (level_db / 20.0);
  rdm_dpi_chan_set("sps", ctl_sps_in);
  rdm_dpi_chan_set("level", level);
  rdm_dpi_chan_set("esn0_db", esn0);
  rdm_dpi_chan_set("noise_en", esn0 < 99.0 ? 1.0 : 0.0);
  rdm_dpi_chan_set("delay", ctl_delay);
  rdm_dpi_frame_set("uw_len", uw_len);
  rdm_dpi_frame_set("uw", longint'(uw));
  rdm_dpi_frame_set("data_len", data_len);
  rdm_dpi_frame_set("pilot_en", pilot_en);
  rdm_dpi_frame_set("pilot_code", pilot_code);
  rdm_dpi_frame_set("modulation", modulation);
  rdm_dpi_start();
  ctl_frame_clocks = longint'(real'(rdm_dpi_frame_length()) * ctl_sps_in / real'(LANES)) + 8;
  $display("run: %.4g Mbaud, %.4f samples per symbol at the converter, decimation %0d, %.4f after it",
           baud_hz / 1e6, ctl_sps_in, 1 << stages, ctl_sps);
  $display("run: Es/N0 %.1f dB, level %.1f, frame %0d symbols, %0d clocks per frame", esn0, level,
           rdm_dpi_frame_length(), ctl_frame_clocks);
  reset_block(10);
  @(posedge clk);
  ctl_program();
  smp.enable = 1'b1;
  if (ctl_commit_open) begin
    bit ok;
    ctl_commit_open = 1'b0;
    ctl_commit_poll(4000 << ctl_stages, ok);
    if (!ok) fail("commit out of lock did not complete once the converter started");
  end
endtask

task automatic ctl_wait_frames(int frames);
  wait_frames(frames, int'(ctl_frame_clocks));
endtask

// input stops, the chain drains, and every saturation counter is compared with its events
task automatic ctl_check_counters();
  int sat_list[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 21, 23, 31, 32, 33, 37, 40, 41, 42};
  logic [31:0] value;
  smp.enable = 1'b0;
  repeat (3000) @(posedge clk);
  foreach (sat_list[i]) begin
    read_counter(sat_list[i], value);
    if (longint'(value) != ctl_sat_events[sat_list[i]])
      fail($sformatf("counter %0d reads %0d, %0d events at the register file", sat_list[i], value,
                     ctl_sat_events[sat_list[i]]));
  end
  ctl_counter_check(CNT_OBUF_FRAME_OUT, ctl_port_frames_rst, "LLR frames out");
  ctl_counter_check(CNT_OBUF_FRAME_ABORT, ctl_port_aborts_rst, "LLR frames aborted");
  ctl_counter_check(CNT_DEMAP_MER_DONE_N, ctl_data_syms / 1024, "MER windows of 1,024 data symbols");
  ctl_counter_check(CNT_DROPOUT, ctl_dropouts_rst, "dropouts");
  if (LANES == TM_LANES) ctl_counter_check(CNT_SOFT_OUT, ctl_soft_frames_rst, "soft frames out");
  check_model_counters();
  read_counter(CNT_DECIM_SAT, value);
  $display("saturation counters checked: decimator %0d (model %0d), %0d counters", value,
           rdm_ctrl_decim_get("sat"), sat_list.size());
  if (longint'(value) != rdm_ctrl_decim_get("sat"))
    fail($sformatf("decimator saturation counter %0d, model %0d", value, rdm_ctrl_decim_get("sat")));
endtask

task automatic ctl_counter_check(int n, longint expected, string what);
  logic [31:0] value;
  read_counter(n, value);
  if (longint'(value) != expected)
    fail($sformatf("counter %0d (%s) reads %0d, %0d expected", n, what, value, expected));
endtask

function automatic void ctl_report();
  rdm_boundary all[$];
  all = '{b_decim, b_place, b_strobe, b_symbol, b_soft, b_capture, b_port};
  foreach (all[i]) begin
    all[i].report();
    if (all[i].mismatches != 0) fail($sformatf("%s check failed", all[i].name));
  end
  $display("instants exactly on a lane boundary %0d, in the last lane %0d", ctl_boundary_instants,
           ctl_last_lane_instants);
  $display("on-time strobes %0d, symbols out of the compactor %0d, dropouts %0d",
           ctl_onetime_strobes, ctl_symbols_out, ctl_dropouts_seen);
endfunction

// timing error over the given number of frames, against the channel's true delay
task automatic ctl_measure_timing(int frames, real limit);
  real rms;
  rdm_dpi_timing_clear();
  ctl_measure = 1'b1;
  ctl_wait_frames(frames);
  ctl_measure = 1'b0;
  rms = rdm_dpi_timing_get("rms");
  $display("timing error at %.4g Mbaud, decimation %0d, against the true delay: rms %.5f T (deviation %.5f T, mean %.5f T) over %0d symbols",
           ctl_baud / 1e6, 1 << ctl_stages, rms, rdm_dpi_timing_get("deviation"),
           rdm_dpi_timing_get("mean"), longint'(rdm_dpi_timing_get("count")));
  if (rdm_dpi_timing_get("count") < 500) fail("too few interpolation instants measured");
  else if (rms > limit)
    fail($sformatf("rms timing error %.5f T against the true delay above %.4f T", rms, limit));
endtask

`include "rdm_tb_ctrl_tests.svh"
`include "rdm_tb_ctrl_sync_lock.svh"
`include "rdm_tb_ctrl_acquire.svh"
`include "rdm_tb_ctrl_gap.svh"
`include "rdm_tb_ctrl_inflight.svh"
`include "rdm_tb_ctrl_commit_lock.svh"
`include "rdm_tb_ctrl_level_hold.svh"

task automatic ctrl_run(string name, output bit found);
  found = 1'b1;
  if (name.len() < 5 || name.substr(0, 4) != "ctrl_") begin
    found = 1'b0;
    return;
  end
  ctl_defaults();
  case (name)
    "ctrl_rate": ctl_test_rate();
    "ctrl_level_gain": ctl_test_level_gain();
    "ctrl_corner": ctl_test_corner();
    "ctrl_commit": ctl_test_commit();
    "ctrl_commit_vector": ctl_test_commit_vector();
    "ctrl_commit_decim_hold": ctl_test_commit_decim_hold();
    "ctrl_commit_fll_clear": ctl_test_commit_fll_clear();
    "ctrl_dropout": ctl_test_dropout();
    "ctrl_dropout_jump": ctl_test_dropout_jump();
    "ctrl_dropout_inflight": ctl_test_dropout_inflight();
    "ctrl_r1_sweep": ctl_test_r1_sweep();
    "ctrl_stall": ctl_test_stall();
    "ctrl_capture": ctl_test_capture();
    "ctrl_irq": ctl_test_irq();
    "ctrl_irq_rare": ctl_test_irq_rare();
    "ctrl_random": ctl_test_random();
    "ctrl_reset": ctl_test_reset();
    "ctrl_bandwidth": ctl_test_bandwidth();
    "ctrl_impair": ctl_test_impair();
    "ctrl_first_check": ctl_test_first_check();
    "ctrl_level": ctl_test_level();
    "ctrl_reset_access": ctl_test_reset_access();
    "ctrl_sync_lock": ctl_test_sync_lock();
    "ctrl_acquire": ctl_test_acquire_case();
    "ctrl_level_hold": ctl_test_level_hold();
    default: found = 1'b0;
  endcase
  if (found) ctl_report();
endtask
