module ictl_env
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
  localparam int WIN = LOOP_DELAY - 2;
  localparam longint ONE = 64'd1 << 32;
  localparam longint LIMIT = longint'(LANES) << 32;
  localparam longint STEP_LO = ONE;
  localparam longint STEP_HI = 5 * (ONE / 2);
  localparam int HIST = 16;
  localparam int HOLD_SHIFT = 14;
  localparam longint H_12 = 64'd5153960755;
  localparam longint H_16 = 64'd6871947673;

  // dut
  ictl_cfg_t cfg;
  logic valid;
  dropout_t drop;
  logic signed [CORR_W-1:0] corr;
  logic switch_req;
  logic [STEP_W-1:0] switch_step;
  logic [31:0] switch_strobe;
  logic switch_done;
  logic place_valid;
  logic [COUNT_W-1:0] count;
  logic parity;
  logic [LANES-1:0][BASE_W-1:0] base;
  logic [LANES-1:0][MU_W-1:0] mu;
  logic [31:0] strobe_cnt;
  logic signed [CORR_W+BASE_W+5:0] wsum;
  ictl_evt_t evt;

  rdm_ictl #(
      .LANES(LANES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_valid        (valid),
      .i_dropout      (drop),
      .i_corr         (corr),
      .i_switch       (switch_req),
      .i_switch_step  (switch_step),
      .i_switch_strobe(switch_strobe),
      .o_switch_done  (switch_done),
      .o_place_valid  (place_valid),
      .o_count        (count),
      .o_parity       (parity),
      .o_base         (base),
      .o_mu           (mu),
      .o_strobe_cnt   (strobe_cnt),
      .o_wsum         (wsum),
      .o_evt          (evt)
  );

  // random source
  longint unsigned rng_state = 64'h9E3779B97F4A7C15 ^ SEED;

  function automatic longint unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    return lo + longint'(next_rand() % longint'(hi - lo + 1));
  endfunction

  // input history by cycle
  bit h_valid[HIST];
  bit h_drop[HIST];
  longint h_corr[HIST];
  longint h_cfg[HIST];
  longint h_step_a[HIST];
  longint h_sw_step[HIST];
  bit h_switch[HIST];
  longint h_switch_step[HIST];
  longint h_switch_strobe[HIST];

  // reference state
  longint cyc;
  longint tau;
  bit par;
  bit held;
  bit placed_any;
  bit primed;
  bit coast;
  int since;
  int interval_prev;
  int period;
  bit period_ok;
  longint inc;
  longint lost;
  longint hold;
  longint hold_d;
  bit hold_ok;
  int drop_left;
  longint placed;
  bit override;
  longint active;
  longint sw_step;
  longint sw_target;
  int sw_state;  // 0 idle, otherwise requested
  longint sw_edge;
  longint apply_edge;
  longint wsum_model;
  longint inc_hist[$];

  // plusarg-selected mode
  string mode;
  longint run_cycles;
  longint samples_target;
  longint vectors_in;
  bit check_ref;

  // coverage of the named corner cases
  int n_place;
  int n_base0;
  int n_base_last;
  int n_exact_edge;
  int n_clamp;
  int n_switch_mid;
  int n_switch_first;
  int n_switch_late;
  int n_switch_done;
  int n_gap;
  int n_dropout;
  int n_coast;
  int n_rejoin;
  int n_switch_last;
  int n_switch_lane;
  int n_withdrawn;
  int n_replaced;
  longint withdraw_edge;
  longint max_abs_w;

  // directed switch bookkeeping
  int directed_phase;
  longint directed_wait;
  longint expect_count_next;

  function automatic longint clamp_step(longint h, longint c, output bit clamped);
    longint s = h + c;
    clamped = 1'b1;
    if (s < STEP_LO) return STEP_LO;
    if (s > STEP_HI) return STEP_HI;
    clamped = 1'b0;
    return s;
  endfunction

  function automatic longint signed32(longint v);
    return longint'($signed(v[31:0]));
  endfunction

  function automatic int slot(longint c);
    return int'(((c % HIST) + HIST) % HIST);
  endfunction

  task automatic fail(string what);
    $display("ictl L=%0d cycle %0d: %s", LANES, cyc, what);
    $fatal(1, "ictl mismatch");
  endtask

  // reference placement of one vector at edge e
  task automatic model_edge(longint e);
    bit placing;
    bit exp_done;
    bit exp_clamp;
    int exp_count;
    longint exp_base[LANES];
    longint exp_mu[LANES];
    bit clamp_a;
    bit clamp_b;
    longint step_old;
    longint step_new;
    longint c;
    longint x;
    longint js;
    bit live;
    bit applied;
    bit was_primed;
    longint s_hold;
    longint hold_cur;
    int n;

    placing   = h_valid[slot(e-1)] && held && !h_drop[slot(e-1)];
    was_primed = primed;

    // vector period and the time lost beyond it, kept modulo two steps
    c = h_corr[slot(e-3)];
    if ((apply_edge == e - 1 || apply_edge == e - 2) && apply_edge >= 0) begin
      step_old = clamp_step(h_sw_step[slot(e-3)], c, clamp_a);
    end else begin
      step_old = clamp_step(h_step_a[slot(e-3)], c, clamp_a);
    end
    // the hold step registered in cycle e - 1 is the average of cycle e - 2
    s_hold = hold_d >>> HOLD_SHIFT;
    hold_cur = hold;
    if (h_valid[slot(e-1)] && coast && !held && !h_drop[slot(e-1)]) begin
      // the first vector after a dropout moves tau on by the lost time
      for (int j = 3; j >= 0; j--) begin
        if (tau + j * s_hold - lost >= 0) begin
          x = tau + j * s_hold - lost;
          n = j;
        end
      end
      if (lost != 0) n_rejoin++;
      tau = x;
      par = par ^ n[0];
    end
    if (h_valid[slot(e-1)]) begin
      for (int k = 0; k <= 5; k++) begin
        if (since + 1 == (1 << k) && since + 1 == interval_prev) begin
          period = since + 1;
          period_ok = 1;
          inc = (longint'(LANES) <<< 32) >>> k;
        end
      end
      interval_prev = since + 1;
      since = 0;
      lost = 0;
    end else begin
      if (period_ok && hold_ok && since >= period - 1) begin
        lost = lost + inc;
        for (int j = LANES / 2; j >= 1; j--) begin
          if (lost >= 2 * j * s_hold) begin
            lost = lost - 2 * j * s_hold;
            break;
          end
        end
      end
      if (since < 63) since++;
    end
    exp_done  = 0;
    exp_clamp = 0;
    exp_count = 0;

    // The controller registers i_switch, so the request level at edge e is the port value
    // of cycle e - 2. A fall of the request or a dropout drops a switch not yet applied.
    if (sw_state != 0 && (!h_switch[slot(e-2)] || h_drop[slot(e-1)])) begin
      sw_state = 0;
      withdraw_edge = e;
      n_withdrawn++;
    end

    // switch request
    if (sw_state == 0 && h_switch[slot(e-2)] && !h_switch[slot(e-3)] && !h_drop[slot(e-1)]) begin
      if (e - withdraw_edge <= 3) n_replaced++;
      sw_state  = 1;
      sw_edge   = e;
      sw_step   = h_switch_step[slot(e-1)];
      sw_target = h_switch_strobe[slot(e-1)];
    end

    if (placing) begin
      if (!primed) begin
        exp_count = 0;
      end else begin
        c = h_corr[slot(e-3)];
        if ((apply_edge == e - 1 || apply_edge == e - 2) && apply_edge >= 0) begin
          step_old = clamp_step(h_sw_step[slot(e-3)], c, clamp_a);
        end else begin
          step_old = clamp_step(h_step_a[slot(e-3)], c, clamp_a);
        end
        step_new = clamp_step(h_sw_step[slot(e-3)], c, clamp_b);
        live = (sw_state != 0) && (sw_edge <= e - 3);
        js = longint'(LANES) + 1000;
        if (live) begin
          js = signed32(sw_target - placed);
          if (js < 0) begin
            js = 0;
            n_switch_late++;
          end
        end
        x = tau;
        n = 0;
        applied = 0;
        while (x < LIMIT) begin
          if (n >= LANES) fail("reference placed more than LANES instants");
          exp_base[n] = x >>> 32;
          exp_mu[n]   = (x >>> 16) & 16'hFFFF;
          if (exp_base[n] == 0) n_base0++;
          if (exp_base[n] == LANES - 1) n_base_last++;
          if (live && n == js) applied = 1;
          x = x + ((live && n >= js) ? step_new : step_old);
          n++;
        end
        if (x == LIMIT) n_exact_edge++;
        exp_count = n;
        exp_clamp = applied ? (clamp_b || (js > 0 && clamp_a)) : clamp_a;
        exp_done  = applied;
        if (applied) begin
          if (js == 0) n_switch_first++;
          else n_switch_mid++;
          if (js == n - 1) n_switch_last++;
          if (exp_mu[js] == 0) n_switch_lane++;
          sw_state = 0;
          override = 1;
          active = sw_step;
          apply_edge = e;
        end
        tau = x - LIMIT;
        par = par ^ exp_count[0];
        if (!applied) begin
          hold = hold_ok ? hold + step_old - (hold >>> HOLD_SHIFT)
              : h_step_a[slot(e-1)] <<< HOLD_SHIFT;
          hold_ok = 1;
        end
      end
    end

    // outputs of cycle e
    if (place_valid !== placing)
      fail($sformatf("o_place_valid %0b expected %0b", place_valid, placing));
    if (switch_done !== exp_done)
      fail($sformatf("o_switch_done %0b expected %0b", switch_done, exp_done));
    if (evt.clamp !== (placing && exp_clamp))
      fail($sformatf("o_evt.clamp %0b expected %0b", evt.clamp, exp_clamp));
    if (placing) begin
      n_place++;
      if (exp_clamp) n_clamp++;
      if (exp_done) n_switch_done++;
      if (count !== COUNT_W'(exp_count))
        fail($sformatf("o_count %0d expected %0d", count, exp_count));
      if (strobe_cnt !== 32'(placed))
        fail($sformatf("o_strobe_cnt %0d expected %0d", strobe_cnt, placed));
      if (placed_any && parity !== (par ^ exp_count[0])) fail("o_parity");
      for (int j = 0; j < LANES; j++) begin
        if (j < exp_count) begin
          if (base[j] !== BASE_W'(exp_base[j]) || mu[j] !== MU_W'(exp_mu[j])) begin
            fail($sformatf(
                 "instant %0d base %0d mu %0d expected %0d %0d",
                 j,
                 base[j],
                 mu[j],
                 exp_base[j],
                 exp_mu[j]
                 ));
          end
        end else if (base[j] !== '0 || mu[j] !== '0) begin
          fail($sformatf("lane %0d beyond o_count is not zero", j));
        end
      end
      if (expect_count_next > 0) begin
        if (exp_count != expect_count_next) fail("directed case count");
        $display("ictl L=%0d directed switch vector: %0d instants", LANES, count);
        expect_count_next = 0;
      end
      placed = placed + exp_count;
      placed_any = 1;
      primed = 1;
    end

    // A vector discarded at a dropout, and the empty placement after one, place no
    // instant but still advance tau and the parity with the step of the edge.
    if ((h_drop[slot(e-1)] && held) || (placing && !was_primed && coast)) begin
      c = h_corr[slot(e-3)];
      if ((apply_edge == e - 1 || apply_edge == e - 2) && apply_edge >= 0) begin
        step_old = clamp_step(h_sw_step[slot(e-3)], c, clamp_a);
      end else begin
        step_old = clamp_step(h_step_a[slot(e-3)], c, clamp_a);
      end
      x = tau;
      n = 0;
      while (x < LIMIT) begin
        x = x + step_old;
        n++;
      end
      tau = x - LIMIT;
      par = par ^ n[0];
      n_coast++;
    end
    if (placing) coast = 0;

    // a dropout discards the held vector and holds a vector that arrives with it
    if (h_drop[slot(e-1)]) begin
      held   = h_valid[slot(e-1)];
      primed = 0;
      coast  = 1;
    end

    // active step register, and a new step starts a new average
    if (h_cfg[slot(e-1)] != h_cfg[slot(e-2)] && apply_edge != e) override = 0;
    if (h_cfg[slot(e-1)] != h_cfg[slot(e-2)] || apply_edge == e) hold_ok = 0;
    hold_d = hold_cur;
  endtask

  // window sum of cycle e from the outputs and corrections of earlier cycles
  task automatic model_wsum_check();
    longint wmax;
    if (wsum !== (CORR_W + BASE_W + 6)'(wsum_model)) begin
      fail($sformatf("o_wsum %0d expected %0d", wsum, wsum_model));
    end
    if (wsum_model > max_abs_w) max_abs_w = wsum_model;
    if (-wsum_model > max_abs_w) max_abs_w = -wsum_model;
    wmax = 0;
    foreach (inc_hist[k]) begin
      if (inc_hist[k] > wmax) wmax = inc_hist[k];
      if (-inc_hist[k] > wmax) wmax = -inc_hist[k];
    end
    if (wsum_model > WIN * wmax || -wsum_model > WIN * wmax)
      fail("window sum above WIN times the largest increment");
  endtask

  task automatic model_wsum_push();
    longint inc;
    inc = (place_valid ? longint'(count) : 0) * longint'(corr);
    inc_hist.push_back(inc);
    wsum_model += inc;
    if (inc_hist.size() > WIN) wsum_model -= inc_hist.pop_front();
  endtask

  // stimulus for the cycle that starts now
  task automatic drive(longint c);
    longint h;
    longint corr_v;
    bit v;
    h = longint'(cfg.step);
    corr_v = longint'(corr);
    v = 1'b0;
    case (mode)
      "random": begin
        v = (next_rand() % 10) < 8;
        if ((next_rand() % 400) == 0) h = rand_range(STEP_LO - ONE / 8, STEP_HI + ONE / 8);
        if ((next_rand() % 64) == 0) corr_v = rand_range(-ONE * 3 / 2, ONE * 3 / 2);
        else corr_v = rand_range(-ONE / 64, ONE / 64);
        if (switch_req && switch_done) switch_req = 1'b0;
        else if (!switch_req && sw_state == 0 && (next_rand() % 200) == 0) begin
          switch_req = 1'b1;
          switch_step = STEP_W'(rand_range(STEP_LO, STEP_HI));
          switch_strobe = 32'(placed + rand_range(-2, 4 * LANES));
        end
      end
      "boundary": begin
        v = (c % 3) == 0;
        case ((c / 240) % 4)
          0: h = 2 * ONE;
          1: h = ONE;
          2: h = ONE + ONE / 4;
          default: h = 5 * (ONE / 2);
        endcase
        corr_v = 0;
      end
      "switch": begin
        corr_v = 0;
        v = 1'b0;
        // each request stays up until its switch is applied
        if (switch_req && switch_done) switch_req = 1'b0;
        if (directed_wait > 0) begin
          directed_wait--;
        end else begin
          case (directed_phase)
            0: begin
              h = ONE + ONE / 4;
              v = 1'b1;
              directed_wait = 5;
              if (vectors_in == 3) directed_phase = 1;
            end
            1: begin
              // tau is 0.5 here; 1.2 up to instant 4, then 1.6
              h = H_12;
              switch_req = 1'b1;
              switch_step = STEP_W'(H_16);
              switch_strobe = 32'(placed + ((LANES == 16) ? 4 : 1));
              directed_wait = 6;
              directed_phase = 2;
            end
            2: begin
              v = 1'b1;
              if (LANES == 16) expect_count_next = 11;
              directed_wait  = 6;
              directed_phase = 3;
            end
            3: begin
              switch_req = 1'b1;
              switch_step = STEP_W'(H_12);
              switch_strobe = 32'(placed);
              directed_wait = 6;
              directed_phase = 4;
            end
            4: begin
              v = 1'b1;
              directed_wait = 6;
              directed_phase = 5;
            end
            default: begin
              v = (next_rand() % 4) != 0;
              corr_v = rand_range(-ONE / 64, ONE / 64);
              if (!switch_req && sw_state == 0 && (next_rand() % 50) == 0) begin
                switch_req = 1'b1;
                switch_step = STEP_W'(rand_range(STEP_LO, STEP_HI));
                switch_strobe = 32'(placed + rand_range(0, 3 * LANES));
              end
            end
          endcase
        end
      end
      "dropout": begin
        // gaps of a few clocks, some of them reported as dropouts
        v = (next_rand() % 10) < 8;
        corr_v = rand_range(-ONE / 64, ONE / 64);
        if (drop_left > 0) begin
          v = 1'b0;
          drop_left--;
        end else if ((next_rand() % 300) == 0) begin
          drop_left = int'(rand_range(1, 30));
          v = 1'b0;
        end
        // the sequencer lowers the request on a dropout
        if (drop_left > 0 || (switch_req && switch_done)) switch_req = 1'b0;
        else if (!switch_req && sw_state == 0 && (next_rand() % 150) == 0) begin
          switch_req = 1'b1;
          switch_step = STEP_W'(rand_range(STEP_LO, STEP_HI));
          switch_strobe = 32'(placed + rand_range(0, 4 * LANES));
        end
      end
      "withdraw": begin
        // switches dropped before their instant by a fall of the request or by a
        // dropout, often followed by a new request one clock later
        v = (next_rand() % 10) < 8;
        corr_v = rand_range(-ONE / 64, ONE / 64);
        if (drop_left > 0) begin
          v = 1'b0;
          drop_left--;
        end else if ((next_rand() % 400) == 0) begin
          drop_left = int'(rand_range(1, 20));
          v = 1'b0;
        end
        if (switch_req && switch_done) begin
          switch_req = 1'b0;
        end else if (switch_req && (next_rand() % 8) == 0) begin
          switch_req = 1'b0;
        end else if (!switch_req && (next_rand() % 3) == 0) begin
          switch_req = 1'b1;
          switch_step = STEP_W'(rand_range(STEP_LO, STEP_HI));
          switch_strobe = 32'(placed + rand_range(LANES, 6 * LANES));
        end
      end
      "switch_edges": begin
        // steps that put instants on lane boundaries and switches near the window wrap
        v = (next_rand() % 8) != 0;
        corr_v = 0;
        // half-sample steps keep every instant on a lane boundary or half-way
        if (c < 4) h = ONE;
        if ((next_rand() % 300) == 0) begin
          case (next_rand() % 3)
            0: h = ONE;
            1: h = 2 * ONE;
            default: h = ONE + ONE / 2;
          endcase
        end
        if (switch_req && switch_done) switch_req = 1'b0;
        else if (!switch_req && sw_state == 0 && (next_rand() % 20) == 0) begin
          switch_req = 1'b1;
          case (next_rand() % 3)
            0: switch_step = STEP_W'(ONE);
            1: switch_step = STEP_W'(2 * ONE);
            default: switch_step = STEP_W'(ONE + ONE / 2);
          endcase
          switch_strobe = 32'(placed + rand_range(2 * LANES, 4 * LANES));
        end
      end
      "long": begin
        v = vectors_in * LANES < samples_target + 2 * LANES;
        h = H_12;
        corr_v = 0;
      end
      "wsum": begin
        v = vectors_in * LANES < samples_target + 2 * LANES;
        h = H_12;
        // a loop holding 200 ppm, with detector noise on top
        corr_v = 1030792 + rand_range(-ONE / 4096, ONE / 4096);
      end
      default: fail({"unknown mode ", mode});
    endcase
    if (v && !valid) n_gap++;
    drop.start  = (drop_left > 0) && !drop.active;
    drop.active = drop_left > 0;
    if (drop.start) n_dropout++;
    valid = v;
    cfg.step = STEP_W'(h);
    corr = CORR_W'(corr_v);
    if (v) vectors_in++;
    h_valid[slot(c)] = v;
    h_drop[slot(c)] = drop.active;
    h_corr[slot(c)] = corr_v;
    h_cfg[slot(c)] = h;
    h_step_a[slot(c)] = override ? active : h;
    h_sw_step[slot(c)] = sw_step;
    h_switch[slot(c)] = switch_req;
    h_switch_step[slot(c)] = longint'(switch_step);
    h_switch_strobe[slot(c)] = longint'(switch_strobe);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("samples=%d", samples_target)) samples_target = 0;
    check_ref = mode != "long" && mode != "wsum";
    o_done = 1'b0;
  end

  // inputs are driven and outputs checked at the falling edge
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      cyc = 0;
      tau = 0;
      par = 0;
      held = 0;
      placed_any = 0;
      primed = 0;
      coast = 0;
      since = 0;
      interval_prev = 0;
      period = 0;
      period_ok = 0;
      inc = 0;
      lost = 0;
      hold = 0;
      hold_d = 0;
      hold_ok = 0;
      n_coast = 0;
      n_rejoin = 0;
      drop_left = 0;
      drop = '0;
      placed = 0;
      override = 0;
      active = 0;
      sw_state = 0;
      sw_edge = -100;
      withdraw_edge = -100;
      apply_edge = -100;
      sw_step = 0;
      wsum_model = 0;
      inc_hist.delete();
      vectors_in = 0;
      directed_phase = 0;
      directed_wait = 0;
      expect_count_next = 0;
      valid = 1'b0;
      corr = '0;
      switch_req = 1'b0;
      switch_step = '0;
      switch_strobe = '0;
      cfg.step = STEP_W'(H_12);
      for (int k = 0; k < HIST; k++) begin
        h_valid[k] = 0;
        h_drop[k] = 0;
        h_corr[k] = 0;
        h_cfg[k] = H_12;
        h_step_a[k] = H_12;
        h_sw_step[k] = 0;
        h_switch[k] = 0;
        h_switch_step[k] = 0;
        h_switch_strobe[k] = 0;
      end
    end else if (!o_done) begin
      cyc++;
      if (check_ref) begin
        model_edge(cyc);
      end else if (place_valid) begin
        placed = longint'(strobe_cnt) + longint'(count);
      end
      if (mode != "long") model_wsum_check();
      if (h_valid[slot(cyc-1)]) held = 1;
      if (h_drop[slot(cyc-1)]) held = h_valid[slot(cyc-1)];
      drive(cyc);
      if (mode != "long") model_wsum_push();
      if (check_ref && cyc >= run_cycles) o_done = 1'b1;
      if (!check_ref && !valid && !h_valid[slot(cyc-1)] && cyc > 8) o_done = 1'b1;
    end
  end

  // summary
  task automatic report();
    longint vecs;
    real expect_syms;
    real got_syms;
    if (check_ref) begin
      $display(
          "ictl L=%0d mode %s: %0d placements, base 0 %0d, base L-1 %0d, instant at L %0d, clamps %0d",
          LANES, mode, n_place, n_base0, n_base_last, n_exact_edge, n_clamp);
      $display(
          "ictl L=%0d switches: %0d applied, %0d inside a vector, %0d at a first instant, %0d late",
          LANES, n_switch_done, n_switch_mid, n_switch_first, n_switch_late);
      $display("ictl L=%0d largest |W| %0d", LANES, max_abs_w);
      if (mode == "boundary" && (n_base0 == 0 || n_base_last == 0 || n_exact_edge == 0))
        fail("boundary cases not reached");
      if (mode == "switch" && (n_switch_mid == 0 || n_switch_first == 0))
        fail("switch cases not reached");
      if (mode == "random" && (n_clamp == 0 || n_switch_done == 0 || n_gap == 0))
        fail("random run missed clamps, switches or gaps");
      $display(
          "ictl L=%0d switches at the last instant of a vector %0d, on a lane boundary %0d, dropouts %0d, vectors coasted %0d",
          LANES, n_switch_last, n_switch_lane, n_dropout, n_coast);
      $display("ictl L=%0d rejoins after a dropout with lost time %0d", LANES, n_rejoin);
      if (mode == "switch_edges" && (n_switch_last == 0 || n_switch_first == 0 || n_switch_lane == 0))
        fail("switch edge cases not reached");
      if (mode == "dropout" && (n_dropout < 10 || n_switch_done == 0 || n_coast < 10
                                || n_rejoin < 5))
        fail("dropout run missed dropouts, coasted vectors or switches");
      $display("ictl L=%0d switches withdrawn %0d, replaced at once %0d", LANES, n_withdrawn,
               n_replaced);
      if (mode == "withdraw" && (n_withdrawn < 20 || n_replaced < 5 || n_switch_done < 20
                                 || n_dropout < 5))
        fail("withdraw run missed withdrawals, replacements, switches or dropouts");
    end else begin
      // vector 0 holds no instants, so the strobes cover vectors 1 to vecs - 1
      vecs = vectors_in - 2;
      expect_syms = real'(vecs * LANES) / (2.0 * real'(cfg.step) / 4294967296.0);
      got_syms = real'(placed) / 2.0;
      $display(
          "ictl L=%0d mode %s: %0d samples, %0d strobes, %.3f symbols, sample count / 2H %.3f, difference %.3f symbols, largest |W| %0d (bound %0d)",
          LANES, mode, vecs * LANES, placed, got_syms, expect_syms, got_syms - expect_syms,
          max_abs_w, longint'(WIN) * LANES * (longint'(1) << 33));
      if (mode == "long" && (got_syms - expect_syms > 1.0 || expect_syms - got_syms > 1.0)) begin
        fail("strobe count off by more than one symbol");
      end
    end
  endtask

endmodule
