module ted_env
  import rdm_pkg::*;
#(
    parameter int LANES = 16,
    parameter longint SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done
);

  localparam int BASE_W = $clog2(LANES);
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int WSUM_W = CORR_W + BASE_W + 6;
  localparam int HIST = 64;
  localparam longint ONE = 64'd1 << 32;
  localparam longint LIMIT = longint'(LANES) << 32;

  typedef logic signed [127:0] wide_t;

  // dut
  ted_cfg_t cfg;
  logic valid;
  logic [COUNT_W-1:0] count;
  logic parity;
  sym_t [LANES-1:0] pts;
  logic signed [WSUM_W-1:0] wsum;
  logic signed [CORR_W-1:0] corr;
  ted_stat_t stat;
  ted_evt_t evt;
  dropout_t drop;

  rdm_ted #(
      .LANES(LANES)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (cfg),
      .i_hold  (1'b0),
      .i_dropout(drop),
      .i_valid (valid),
      .i_count (count),
      .i_parity(parity),
      .i_pts   (pts),
      .i_wsum  (wsum),
      .o_corr  (corr),
      .o_stat  (stat),
      .o_evt   (evt)
  );

  longint unsigned rng_state = 64'h2545F4914F6CDD1D ^ SEED;

  function automatic longint unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    return lo + longint'(next_rand() % longint'(hi - lo + 1));
  endfunction

  string mode;
  longint run_vectors;
  longint cyc;
  longint vectors;
  int drain;

  // stimulus nco
  longint nco_x;
  longint nco_step;
  bit nco_par;
  int sps_phase;

  // carried stream state of the model
  longint last_on_re;
  longint last_on_im;
  longint last_mid_re;
  longint last_mid_im;
  bit have_on;
  longint on_total;
  longint first_on;
  int drop_left;
  int n_drop;
  longint err_total;
  longint dut_err_total;

  // per-cycle history
  bit h_vec[HIST];
  int h_n[HIST];
  longint h_s[HIST];
  longint h_e[HIST];
  longint h_eon[HIST];
  longint h_emid[HIST];
  ted_cfg_t h_cfg[HIST];
  dropout_t h_drop[HIST];
  longint h_wsum[HIST];
  longint h_psum[HIST];

  // proportional moving sum over the last SMOOTH vectors with errors
  localparam int SMOOTH = 32 / LANES;
  longint p_hist[$];
  int c_hist[$];

  // loop filter and lock detector model
  wide_t prop;
  wide_t integ;
  longint corr_model;
  bit sat_pending;
  int win_count;
  wide_t diff_acc;
  wide_t sum_acc;
  bit win_done;
  longint metric_model;
  bit lock_model;
  longint win_end_cycle[$];
  longint win_d[$];
  longint win_s[$];
  longint decide_cycle[$];
  longint decide_d[$];
  longint decide_s[$];
  int n_updates;
  int n_sat;
  int n_gain;
  int n_loss;
  int n_hold;
  int n_clear;
  int n_average;
  int n_summed;

  // the average form's scale k round(2^16 / N) / 2^4, rounded half up, for N errors in k vectors
  // of the moving-sum window; 2^12 in the sum form
  function automatic longint recip(bit average, int count, int fill);
    longint rate;
    if (!average) return 4096;
    rate = (131072 + count) / (2 * count);
    return (fill * rate + 8) >>> 4;
  endfunction

  function automatic int slot(longint c);
    return int'(((c % HIST) + HIST) % HIST);
  endfunction

  task automatic fail(string what);
    $display("ted L=%0d cycle %0d: %s", LANES, cyc, what);
    $fatal(1, "ted mismatch");
  endtask

  function automatic wide_t sat_w(wide_t v, int width, inout bit flag);
    wide_t hi = (wide_t'(1) <<< (width - 1)) - 1;
    wide_t lo = -(wide_t'(1) <<< (width - 1));
    if (v > hi) begin
      flag = 1;
      return hi;
    end
    if (v < lo) begin
      flag = 1;
      return lo;
    end
    return v;
  endfunction

  // builds one vector of interpolants and its expected detector values
  task automatic make_vector(longint c);
    int n_inst;
    longint x;
    int n;
    longint s;
    longint on_e;
    longint mid_e;
    longint re;
    longint im;
    longint amp_on;
    longint amp_mid;
    bit is_on;
    x = nco_x;
    n_inst = 0;
    while (x < LIMIT) begin
      n_inst++;
      x += nco_step;
    end
    nco_x = x - LIMIT;
    count = COUNT_W'(n_inst);
    parity = nco_par;
    // on-time and mid-symbol levels change slowly so the lock detector moves
    amp_on = ((vectors / 300) % 2 == 0) ? 12000 : 3000;
    amp_mid = 6000;
    n = 0;
    s = 0;
    on_e = 0;
    mid_e = 0;
    for (int j = 0; j < LANES; j++) begin
      is_on = ((j + int'(nco_par)) % 2) == 0;
      re = rand_range(-(is_on ? amp_on : amp_mid), is_on ? amp_on : amp_mid);
      im = rand_range(-(is_on ? amp_on : amp_mid), is_on ? amp_on : amp_mid);
      if ((next_rand() % 97) == 0) re = (next_rand() % 2) ? 32767 : -32768;
      pts[j].re = SYM_W'(re);
      pts[j].im = SYM_W'(im);
      if (j < n_inst) begin
        if (is_on) begin
          on_total++;
          if (!have_on) first_on++;
          on_e += re * re + im * im;
          if (have_on) begin
            s += last_mid_re * (last_on_re - re) + last_mid_im * (last_on_im - im);
            n++;
          end
          last_on_re = re;
          last_on_im = im;
          have_on = 1;
        end else begin
          mid_e += re * re + im * im;
          last_mid_re = re;
          last_mid_im = im;
        end
      end
    end
    if (n_inst % 2 == 1) nco_par = !nco_par;
    err_total += n;
    h_n[slot(c)] = n;
    h_s[slot(c)] = s;
    h_e[slot(c)] = 0;
    h_eon[slot(c)] = on_e;
    h_emid[slot(c)] = mid_e;
  endtask

  task automatic drive(longint c);
    bit v;
    v = (next_rand() % 8) != 0;
    if (mode == "symbols" && (vectors % 2000) == 0 && v) begin
      case ((vectors / 2000) % 3)
        0: nco_step = 64'd5153960755;  // sps 2.4
        1: nco_step = 64'd7086696038;  // sps 3.3
        default: nco_step = 64'd10307921510;  // sps 4.8
      endcase
      // each rate in both detector forms
      cfg.average = ((vectors / 6000) % 2) == 1;
    end
    valid = v;
    h_vec[slot(c)] = v;
    h_n[slot(c)] = 0;
    if (v) begin
      make_vector(c);
      vectors++;
    end else begin
      count  = COUNT_W'(next_rand() % (LANES + 1));
      parity = next_rand() % 2;
      for (int j = 0; j < LANES; j++) pts[j] = sym_t'(next_rand());
    end
    if (mode == "filter") begin
      if ((next_rand() % 500) == 0) begin
        cfg.kp_mant = 16'(next_rand());
        cfg.kp_exp  = 6'(rand_range(0, 40));
        cfg.ki_mant = 16'(next_rand());
        cfg.ki_exp  = 6'(rand_range(0, 50));
        cfg.comp_sd = 16'(next_rand()) & 16'h7FFF;
      end
      if ((next_rand() % 300) == 0) cfg.average = !cfg.average;
      cfg.hold = (next_rand() % 50) == 0 ? !cfg.hold : cfg.hold;
      cfg.clear = (next_rand() % 200) == 0;
      // dropouts of 1 to 40 clocks; the carried on-time point is lost at the edge after each
      // cycle of one
      drop.start = 1'b0;
      if (drop.active) begin
        drop_left--;
        drop.active = drop_left > 0;
      end else if ((next_rand() % 400) == 0) begin
        drop.start = 1'b1;
        drop.active = 1'b1;
        drop_left = int'(rand_range(1, 40));
        n_drop++;
      end
      if (drop.active) have_on = 0;
      wsum = WSUM_W'(rand_range(-(64'sd1 <<< 42), 64'sd1 <<< 42));
      if ((next_rand() % 4) == 0) wsum = WSUM_W'(rand_range(-1000000, 1000000));
    end else begin
      wsum = WSUM_W'(rand_range(-(64'sd1 <<< 36), 64'sd1 <<< 36));
    end
    h_cfg[slot(c)]  = cfg;
    h_drop[slot(c)] = drop;
    h_wsum[slot(c)] = longint'(wsum);
  endtask

  // model of the clock edge that starts cycle u
  task automatic model_edge(longint u);
    ted_cfg_t cp;
    ted_cfg_t cx;
    ted_cfg_t ch;
    wide_t a;
    wide_t b;
    wide_t terms;
    wide_t c_full;
    bit sat_c;
    bit sat_u;
    int shift;
    longint d_n;
    longint s_n;
    int h;
    int w_count;

    // correction from the previous cycle's state
    terms = 0;
    cp = h_cfg[slot(u-1)];
    for (int d = 0; d < 3; d++) begin
      shift = int'(cp.comp_sd[5*d+:4]);
      if (shift != 0) begin
        if (cp.comp_sd[5*d+4]) terms -= wide_t'(h_wsum[slot(u-1)]) >>> shift;
        else terms += wide_t'(h_wsum[slot(u-1)]) >>> shift;
      end
    end
    c_full = ((prop + integ) >>> 16) - terms;
    sat_c = 0;
    corr_model = longint'(sat_w(c_full, 34, sat_c));

    // loop filter update from the vector of cycle u - 8
    sat_u = 0;
    if (h_vec[slot(u-8)] && h_n[slot(u-8)] > 0) begin
      cx = h_cfg[slot(u-3)];
      ch = h_cfg[slot(u-2)];
      a = (wide_t'(h_psum[slot(u-8)]) * wide_t'(cx.kp_mant) * (wide_t'(1) <<< 32)) >>>
          (ch.kp_exp + $clog2(SMOOTH));
      b = (wide_t'(h_e[slot(u-8)]) * wide_t'(cx.ki_mant) * (wide_t'(1) <<< 32)) >>> ch.ki_exp;
      a = sat_w(a, 50, sat_u);
      b = sat_w(b, 50, sat_u);
      if (h_cfg[slot(u-1)].hold || h_drop[slot(u-1)].active) begin
        prop  = 0;
        sat_u = 0;
        n_hold++;
      end else begin
        prop  = a;
        integ = sat_w(integ + b, 50, sat_u);
        n_updates++;
      end
    end else if (h_drop[slot(u-1)].start) begin
      prop = 0;
    end
    if (h_cfg[slot(u-1)].clear) begin
      prop  = 0;
      integ = 0;
      sat_u = 0;
      n_clear++;
    end

    // vector error of cycle u - 4, in the form read in cycle u - 1, then its count history
    if (h_vec[slot(u-4)] && h_n[slot(u-4)] > 0) begin
      w_count = h_n[slot(u-4)];
      foreach (c_hist[k]) w_count += c_hist[k];
      h_e[slot(u-4)] = ((h_s[slot(u-4)] * recip(
          h_cfg[slot(u-1)].average, w_count, c_hist.size() + 1
      )) + (64'sd1 <<< 21)) >>> 22;
      if (h_cfg[slot(u-1)].average) n_average++;
      else n_summed++;
    end
    if (h_cfg[slot(u-1)].clear || h_drop[slot(u-1)].active) begin
      c_hist.delete();
    end else if (h_vec[slot(u-4)] && h_n[slot(u-4)] > 0) begin
      c_hist.push_front(h_n[slot(u-4)]);
      if (c_hist.size() > SMOOTH - 1) void'(c_hist.pop_back());
    end

    // moving sum for the vector of cycle u - 5, then its history update or clear
    h_psum[slot(u-5)] = h_e[slot(u-5)];
    foreach (p_hist[k]) h_psum[slot(u-5)] += p_hist[k];
    if (h_cfg[slot(u-1)].clear || h_drop[slot(u-1)].active) begin
      p_hist.delete();
    end else if (h_vec[slot(u-5)] && h_n[slot(u-5)] > 0) begin
      p_hist.push_front(h_e[slot(u-5)]);
      if (p_hist.size() > SMOOTH - 1) void'(p_hist.pop_back());
    end

    if (corr !== CORR_W'(corr_model)) fail($sformatf("o_corr %0d expected %0d", corr, corr_model));
    if (stat.integ !== CORR_W'(integ >>> 16)) fail("o_stat.integ");
    if (evt.int_sat !== (sat_c || sat_u))
      fail($sformatf("o_evt.int_sat %0b expected %0b", evt.int_sat, sat_c || sat_u));
    if (evt.int_sat) n_sat++;

    // lock detector window from the vector of cycle u - 6
    if (win_done) begin
      diff_acc = 0;
      sum_acc  = 0;
    end
    win_done = 0;
    if (h_vec[slot(u-6)]) begin
      diff_acc += h_eon[slot(u-6)] - h_emid[slot(u-6)];
      sum_acc += h_eon[slot(u-6)] + h_emid[slot(u-6)];
      if (win_count >= (1 << h_cfg[slot(u-1)].lock_win) - 1) begin
        win_count = 0;
        win_done = 1;
        h = 0;
        while ((sum_acc >>> h) >= (1 << 15)) h++;
        win_end_cycle.push_back(u + 2);
        win_d.push_back(longint'(diff_acc >>> h));
        win_s.push_back(longint'(sum_acc >>> h));
      end else begin
        win_count++;
      end
    end
    if (win_end_cycle.size() > 0 && win_end_cycle[0] == u) begin
      void'(win_end_cycle.pop_front());
      d_n = win_d.pop_front();
      s_n = win_s.pop_front();
      metric_model = d_n;
      decide_cycle.push_back(u + 2);
      decide_d.push_back(d_n);
      decide_s.push_back(s_n);
    end
    if (stat.lock_metric !== 16'(metric_model))
      fail($sformatf("lock_metric %0d expected %0d", stat.lock_metric, metric_model));
    if (decide_cycle.size() > 0 && decide_cycle[0] == u) begin
      void'(decide_cycle.pop_front());
      d_n = decide_d.pop_front();
      s_n = decide_s.pop_front();
      cp  = h_cfg[slot(u-2)];
      if (!lock_model && d_n * 65536 >= longint'(cp.lock_on) * s_n) begin
        lock_model = 1;
        if (evt.lock_gain !== 1'b1) fail("lock_gain missing");
        n_gain++;
      end else if (lock_model && d_n * 65536 < longint'(cp.lock_off) * s_n) begin
        lock_model = 0;
        if (evt.lock_loss !== 1'b1) fail("lock_loss missing");
        n_loss++;
      end else if (evt.lock_gain || evt.lock_loss) begin
        fail("unexpected lock event");
      end
    end else if (evt.lock_gain || evt.lock_loss) begin
      fail("lock event outside a decision");
    end
    if (stat.lock !== lock_model) fail("o_stat.lock");

    // symbol count inside the detector
    if (u_dut.valid3_r) dut_err_total += longint'(u_dut.num3_r);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "symbols";
    if (!$value$plusargs("vectors=%d", run_vectors)) run_vectors = 6000;
    o_done = 1'b0;
  end

  // inputs are driven and outputs checked at the falling edge
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      cyc = 0;
      vectors = 0;
      drain = 0;
      nco_x = 0;
      nco_step = 64'd5153960755;
      nco_par = 0;
      have_on = 0;
      on_total = 0;
      first_on = 0;
      drop = '0;
      drop_left = 0;
      n_drop = 0;
      err_total = 0;
      dut_err_total = 0;
      n_average = 0;
      n_summed = 0;
      prop = 0;
      integ = 0;
      p_hist.delete();
      c_hist.delete();
      win_count = 0;
      diff_acc = 0;
      sum_acc = 0;
      win_done = 0;
      metric_model = 0;
      lock_model = 0;
      valid = 1'b0;
      count = '0;
      parity = 1'b0;
      pts = '0;
      wsum = '0;
      cfg = '0;
      cfg.kp_mant = 16'd40000;
      cfg.kp_exp = 6'd20;
      cfg.ki_mant = 16'd50000;
      cfg.ki_exp = 6'd30;
      cfg.comp_sd = {1'b0, 5'b1_0011, 5'b0_0101, 5'b0_0110};
      cfg.lock_win = 4'd3;
      cfg.lock_on = 16'd2000;
      cfg.lock_off = 16'd600;
      for (int k = 0; k < HIST; k++) begin
        h_vec[k] = 0;
        h_n[k] = 0;
        h_s[k] = 0;
        h_e[k] = 0;
        h_cfg[k] = cfg;
        h_drop[k] = '0;
        h_wsum[k] = 0;
        h_psum[k] = 0;
      end
    end else if (!o_done) begin
      cyc++;
      model_edge(cyc);
      if (vectors < run_vectors) begin
        drive(cyc);
      end else begin
        valid = 1'b0;
        drop = '0;
        h_vec[slot(cyc)] = 1'b0;
        h_cfg[slot(cyc)] = cfg;
        h_drop[slot(cyc)] = drop;
        h_wsum[slot(cyc)] = longint'(wsum);
        drain++;
        if (drain > 24) o_done = 1'b1;
      end
    end
  end

  task automatic report();
    $display(
        "ted L=%0d mode %s: %0d vectors, %0d on-time interpolants, %0d errors expected, %0d counted by the detector",
        LANES, mode, vectors, on_total, err_total, dut_err_total);
    $display(
        "ted L=%0d loop updates %0d, held %0d, clears %0d, saturation events %0d, lock gains %0d, losses %0d, averaged vectors %0d",
        LANES, n_updates, n_hold, n_clear, n_sat, n_gain, n_loss, n_average);
    $display("ted L=%0d dropouts %0d, on-time interpolants without a carried one %0d", LANES,
             n_drop, first_on);
    if (err_total != on_total - first_on) fail("model error count is not one per symbol");
    if (mode == "symbols" && first_on != 1) fail("carried on-time point lost without a dropout");
    if (mode == "filter" && n_drop == 0) fail("filter run missed a dropout");
    if (dut_err_total != err_total) fail("detector error count differs from one per symbol");
    if (mode == "filter" && (n_hold == 0 || n_clear == 0 || n_sat == 0))
      fail("filter run missed hold, clear or saturation");
    if (n_gain == 0 || n_loss == 0) fail("lock detector never changed state");
    if (n_average == 0 || n_summed == 0) fail("one detector form never ran");
  endtask

endmodule
