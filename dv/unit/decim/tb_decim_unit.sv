module tb_decim_unit
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input logic i_clk
);

  localparam int STAGE_LAT = 6;
  localparam int HIST = 19;
  localparam int FULL_SCALE = 2047;
  localparam real PI = 3.14159265358979;
  localparam real BAND = 0.28125;

  // coefficients as listed in the decimator chapter
  localparam int G[5] = '{20246, -5299, 1907, -580, 110};

  typedef struct {
    int re;
    int im;
  } sample_t;

  typedef struct {
    sample_t smp[LANES];
    longint  cycle;
  } vector_t;

  // dut
  logic                   rst_n;
  decim_cfg_t             cfg;
  logic                   flush;
  logic                   valid;
  cplx_t      [LANES-1:0] vec;
  logic                   out_valid;
  cplx_t      [LANES-1:0] out_vec;
  decim_evt_t             evt;

  rdm_decim #(
      .LANES(LANES)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_cfg  (cfg),
      .i_flush(flush),
      .i_valid(valid),
      .i_vec  (vec),
      .o_valid(out_valid),
      .o_vec  (out_vec),
      .o_evt  (evt)
  );

  bit reset_req = 1'b0;
  bit checking = 1'b0;
  int errors = 0;
  int notes = 0;
  longint cycle = 0;

  // model state
  int model_k = 0;
  sample_t hist[DECIM_STAGES+1][$];
  int count[DECIM_STAGES+1];
  sample_t gear[$];
  vector_t expect_q[$];
  int sat_at[longint];
  int sat_total = 0;
  int out_total = 0;

  // capture of output samples for the tone measurements
  bit capture = 1'b0;
  sample_t captured[$];

  function automatic int clamp(input int value, output bit clamped);
    clamped = value > FULL_SCALE || value < -FULL_SCALE - 1;
    if (value > FULL_SCALE) return FULL_SCALE;
    if (value < -FULL_SCALE - 1) return -FULL_SCALE - 1;
    return value;
  endfunction

  function automatic int rail_filter(input int x[HIST]);
    // x[HIST-1] is the newest sample x[2m+1], x[HIST-10] the center x[2m-8]
    longint sum;
    sum = longint'(x[HIST-10]) * 32768;
    for (int j = 1; j <= 5; j++) begin
      sum += longint'(G[j-1]) * (x[HIST-10+2*j-1] + x[HIST-10-2*j+1]);
    end
    sum += 32768;
    return int'(sum >>> 16);
  endfunction

  function automatic void model_clear();
    for (int n = 1; n <= DECIM_STAGES; n++) begin
      hist[n].delete();
      for (int i = 0; i < HIST - 1; i++) hist[n].push_back('{0, 0});
      count[n] = 0;
    end
    gear.delete();
  endfunction

  function automatic void model_gear(input sample_t s, input longint t);
    vector_t v;
    gear.push_back(s);
    if (gear.size() == LANES) begin
      for (int l = 0; l < LANES; l++) v.smp[l] = gear[l];
      v.cycle = t + 1;
      expect_q.push_back(v);
      gear.delete();
    end
  endfunction

  function automatic void model_feed(input int n, input sample_t s, input longint t);
    int xr[HIST];
    int xi[HIST];
    bit cr;
    bit ci;
    sample_t y;
    if (n > model_k) begin
      model_gear(s, t);
      return;
    end
    hist[n].push_back(s);
    if (hist[n].size() > HIST) void'(hist[n].pop_front());
    count[n]++;
    if (count[n] % 2 != 0) return;
    for (int i = 0; i < HIST; i++) begin
      xr[i] = hist[n][i].re;
      xi[i] = hist[n][i].im;
    end
    y.re = clamp(rail_filter(xr), cr);
    y.im = clamp(rail_filter(xi), ci);
    if (cr || ci) begin
      if (sat_at.exists(t + STAGE_LAT)) sat_at[t+STAGE_LAT]++;
      else sat_at[t+STAGE_LAT] = 1;
    end
    model_feed(n + 1, y, t + STAGE_LAT);
  endfunction

  // a flush in cycle t keeps what is presented in t and drops the rest
  function automatic void model_flush(input longint t, input bit in_reset);
    int keep[$];
    longint key;
    while (expect_q.size() > 0 && expect_q[$].cycle > t) void'(expect_q.pop_back());
    if (sat_at.first(key)) begin
      do begin if (key > t || (in_reset && key == t)) keep.push_back(int'(key - t));
          end while (sat_at.next(key));
    end
    foreach (keep[i]) sat_at.delete(t + keep[i]);
    model_clear();
  endfunction

  // one cycle of stimulus, driven at the falling edge
  task automatic drive(input bit v, input cplx_t [LANES-1:0] data, input bit f, input int k);
    bit is_flush;
    sample_t s;
    @(negedge i_clk);
    rst_n = !reset_req;
    is_flush = f || k != int'(cfg.stages) || !rst_n;
    valid = v;
    vec = data;
    flush = f;
    cfg.stages = DECIM_SEL_W'(k);
    if (is_flush) begin
      model_flush(cycle, !rst_n);
      model_k = k;
    end else if (v) begin
      for (int l = 0; l < LANES; l++) begin
        s.re = int'(data[l].re);
        s.im = int'(data[l].im);
        model_feed(1, s, cycle);
      end
    end
  endtask

  task automatic idle(input int cycles);
    cplx_t [LANES-1:0] data;
    data = '0;
    repeat (cycles) drive(1'b0, data, 1'b0, model_k);
  endtask

  task automatic reset(input int cycles);
    cplx_t [LANES-1:0] data;
    data = '0;
    reset_req = 1'b1;
    repeat (cycles) drive(1'b0, data, 1'b0, model_k);
    reset_req = 1'b0;
    checking  = 1'b1;
  endtask

  function automatic cplx_t [LANES-1:0] random_vec(input int amplitude);
    cplx_t [LANES-1:0] data;
    for (int l = 0; l < LANES; l++) begin
      data[l].re = SMP_W'($urandom_range(2 * amplitude) - amplitude);
      data[l].im = SMP_W'($urandom_range(2 * amplitude) - amplitude);
    end
    return data;
  endfunction

  // monitor, at the falling edge start_count the drive of the same cycle
  always @(negedge i_clk) begin
    int want_sat;
    vector_t v;
    if (checking) begin
      want_sat = sat_at.exists(cycle - 1) ? sat_at[cycle-1] : 0;
      if (sat_at.exists(cycle - 1)) sat_at.delete(cycle - 1);
      if (int'(evt.sat) != want_sat) begin
        errors++;
        if (errors < 10)
          $display("L=%0d cycle %0d: sat %0d, expected %0d", LANES, cycle, evt.sat, want_sat);
      end
      sat_total += int'(evt.sat);
      if (out_valid === 1'b1) begin
        out_total++;
        if (expect_q.size() == 0 || expect_q[0].cycle != cycle) begin
          errors++;
          if (errors < 10)
            $display(
                "L=%0d cycle %0d: unexpected output vector (next expected at %0d)",
                LANES,
                cycle,
                expect_q.size() > 0 ? expect_q[0].cycle : -1
            );
        end else begin
          v = expect_q.pop_front();
          for (int l = 0; l < LANES; l++) begin
            if (int'(out_vec[l].re) != v.smp[l].re || int'(out_vec[l].im) != v.smp[l].im) begin
              errors++;
              if (errors < 10)
                $display(
                    "L=%0d cycle %0d lane %0d: (%0d, %0d), expected (%0d, %0d)",
                    LANES,
                    cycle,
                    l,
                    out_vec[l].re,
                    out_vec[l].im,
                    v.smp[l].re,
                    v.smp[l].im
                );
            end
            if (capture) captured.push_back('{int'(out_vec[l].re), int'(out_vec[l].im)});
          end
        end
      end else if (expect_q.size() > 0 && expect_q[0].cycle <= cycle) begin
        errors++;
        if (errors < 10) $display("L=%0d cycle %0d: missing output vector", LANES, cycle);
        void'(expect_q.pop_front());
      end
    end
  end

  always @(posedge i_clk) cycle++;

  // wait until every expected vector is out
  task automatic drain();
    cplx_t [LANES-1:0] data;
    data = '0;
    repeat (STAGE_LAT * DECIM_STAGES + 4) drive(1'b0, data, 1'b0, model_k);
    if (expect_q.size() != 0) begin
      errors++;
      $display("L=%0d: %0d expected vectors never came out", LANES, expect_q.size());
      expect_q.delete();
    end
  endtask

  function automatic bit draw(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // random traffic at one decimation, valid with the given probability
  task automatic traffic(input int k, input int vectors, input int percent, input int amplitude);
    for (int v = 0; v < vectors; v++) drive(draw(percent), random_vec(amplitude), 1'b0, k);
  endtask

  task automatic test_bitexact();
    int first;
    int last;
    if (!$value$plusargs("k=%d", first)) first = 0;
    last = first;
    if (!$test$plusargs("k=")) last = DECIM_STAGES;
    for (int k = first; k <= last; k++) begin
      int start_count;
      start_count = out_total;
      traffic(k, (64 << k) * 16 / LANES + 8, 100, 1400);
      traffic(k, (16 << k) * 16 / LANES, 100, 2048);
      drain();
      if (out_total == start_count) begin
        errors++;
        $display("L=%0d k=%0d: no output vector", LANES, k);
      end
      notes += out_total - start_count;
    end
  endtask

  task automatic test_valid();
    int percent[4] = '{100, 50, 15, 70};
    for (int k = 0; k <= DECIM_STAGES; k++) begin
      foreach (percent[p]) traffic(k, (4 << k) * 16 / LANES + 5, percent[p], 1800);
      // bursts and gaps
      for (int b = 0; b < 6; b++) begin
        traffic(k, $urandom_range(1, 3 << k), 100, 1800);
        idle($urandom_range(1, 20));
      end
      drain();
    end
    notes += out_total;
  endtask

  task automatic test_flush(input int rounds);
    int k;
    k = 2;
    for (int i = 0; i < rounds; i++) begin
      int action;
      action = $urandom_range(99);
      if (action < 4) begin
        // flush alone, with or without a vector in the same cycle
        drive(draw(50), random_vec(1800), 1'b1, k);
      end else if (action < 7) begin
        // new decimation with a flush
        k = $urandom_range(DECIM_STAGES);
        drive(draw(50), random_vec(1800), 1'b1, k);
      end else if (action < 10) begin
        // new decimation alone
        k = $urandom_range(DECIM_STAGES);
        drive(draw(50), random_vec(1800), 1'b0, k);
      end else begin
        traffic(k, $urandom_range(1, 2 << k), 80, 1800);
      end
    end
    drain();
    notes += out_total;
  endtask

  task automatic test_reset();
    for (int r = 0; r < 6; r++) begin
      int k;
      k = r % (DECIM_STAGES + 1);
      traffic(k, (2 << k) * 16 / LANES + $urandom_range(40), 90, 1800);
      reset($urandom_range(1, 3));
      // an access in the first cycle after reset
      traffic(k, (4 << k) * 16 / LANES + 2, 100, 1800);
      drain();
    end
    notes += out_total;
  endtask

  task automatic test_sat();
    for (int k = 1; k <= DECIM_STAGES; k++) begin
      int start_count;
      int period;
      start_count = sat_total;
      period = 8 << k;
      // a full-scale square wave overshoots at every edge
      for (int v = 0; v < (24 << k) * 16 / LANES; v++) begin
        cplx_t [LANES-1:0] data;
        for (int l = 0; l < LANES; l++) begin
          int index;
          index = v * LANES + l;
          data[l].re = ((index / period) % 2 == 0) ? 12'sd2047 : -12'sd2048;
          data[l].im = ((index / (period / 2)) % 2 == 0) ? -12'sd2048 : 12'sd2047;
        end
        drive(1'b1, data, 1'b0, k);
      end
      drain();
      if (sat_total == start_count) begin
        errors++;
        $display("L=%0d k=%0d: no saturation seen", LANES, k);
      end
      notes += sat_total - start_count;
    end
  endtask

  // complex amplitude of the captured output at a frequency in cycles per output sample
  function automatic real measure(input real freq);
    real acc_re;
    real acc_im;
    acc_re = 0.0;
    acc_im = 0.0;
    foreach (captured[n]) begin
      real c;
      real s;
      c = $cos(2.0 * PI * freq * n);
      s = $sin(2.0 * PI * freq * n);
      acc_re += captured[n].re * c + captured[n].im * s;
      acc_im += captured[n].im * c - captured[n].re * s;
    end
    return $sqrt(acc_re * acc_re + acc_im * acc_im) / captured.size();
  endfunction

  task automatic tone(input int k, input real freq, input real amplitude, input int outputs,
                      output real gain, input real out_freq);
    int index;
    int first;
    index = 0;
    drive(1'b0, '0, 1'b1, k);
    // skip the response to the zero history
    first = out_total + 32 / LANES + 2;
    captured.delete();
    while (captured.size() < outputs) begin
      cplx_t [LANES-1:0] data;
      for (int l = 0; l < LANES; l++) begin
        real phase;
        phase = 2.0 * PI * freq * index;
        data[l].re = SMP_W'($rtoi($floor(amplitude * $cos(phase) + 0.5)));
        data[l].im = SMP_W'($rtoi($floor(amplitude * $sin(phase) + 0.5)));
        index++;
      end
      drive(1'b1, data, 1'b0, k);
      capture = out_total >= first;
    end
    capture = 1'b0;
    while (captured.size() > outputs) void'(captured.pop_back());
    gain = measure(out_freq) / amplitude;
  endtask

  real worst_reject = 1000.0;
  real worst_ripple = 0.0;

  task automatic test_tones();
    real amplitude;
    amplitude = 1500.0;
    for (int k = 1; k <= DECIM_STAGES; k++) begin
      real gain;
      real low;
      real high;
      real reject;
      real band_edge[3] = '{-BAND, 0.0703125, BAND};
      low = 10.0;
      high = 0.0;
      reject = 1000.0;
      for (int p = -4; p <= 4; p++) begin
        real f_out;
        f_out = BAND * p / 4.0;
        tone(k, f_out / (1 << k), amplitude, 512, gain, f_out);
        if (gain < low) low = gain;
        if (gain > high) high = gain;
      end
      for (int m = 1; m < (1 << k); m++) begin
        foreach (band_edge[e]) begin
          real f_in;
          f_in = (band_edge[e] + m) / (1 << k);
          if (f_in > 0.5) f_in -= 1.0;
          tone(k, f_in, amplitude, 256, gain, band_edge[e]);
          if (-20.0 * $log10(gain) < reject) reject = -20.0 * $log10(gain);
        end
      end
      $display("L=%0d k=%0d: passband gain %.5f to %.5f (ripple %.4f dB), alias rejection %.1f dB",
               LANES, k, low, high, 20.0 * $log10(high / low), reject);
      if (20.0 * $log10(high / low) > worst_ripple) worst_ripple = 20.0 * $log10(high / low);
      if (reject < worst_reject) worst_reject = reject;
      if (reject < 60.0) begin
        errors++;
        $display("L=%0d k=%0d: alias rejection %.1f dB is below 60 dB", LANES, k, reject);
      end
      if (20.0 * $log10(high / low) > 0.05 || low < 0.99) begin
        errors++;
        $display("L=%0d k=%0d: passband ripple out of bounds", LANES, k);
      end
      notes++;
    end
    drain();
  endtask

  task automatic run(input string name);
    rst_n = 1'b0;
    cfg   = '0;
    flush = 1'b0;
    valid = 1'b0;
    vec   = '0;
    model_clear();
    reset(4);
    case (name)
      "bitexact": test_bitexact();
      "valid": test_valid();
      "flush": test_flush(1000);
      "random": test_flush(20000);
      "reset": test_reset();
      "sat": test_sat();
      "tones": test_tones();
      default: begin
        errors++;
        $display("unknown test %s", name);
      end
    endcase
    drain();
    if (sat_at.num() != 0) begin
      errors++;
      $display("L=%0d: %0d expected saturation counts never came", LANES, sat_at.num());
    end
  endtask

endmodule
