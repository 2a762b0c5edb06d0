module rdm_demap_sync
  import rdm_pkg::*;
#(
    parameter  int WORD_PTS = GW_WORD_PTS,
    localparam int LEN_W    = 14
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  sync_cfg_t                  i_cfg,
    input  frame_cfg_t [          1:0] i_frame_cfg,
    input  logic                       i_bank,
    input  dropout_t                   i_dropout,
    input  logic                       i_cut,
    input  logic                       i_arm_hold,
    input  logic                       i_valid,
    input  sym_t       [ WORD_PTS-1:0] i_pts,
    input  logic       [   FREQ_W-1:0] i_freq,
    output logic                       o_valid,
    output sym_t       [ WORD_PTS-1:0] o_pts,
    output logic       [   FREQ_W-1:0] o_freq,
    output sym_tag_t   [WORD_SYMS-1:0] o_tags,
    output logic       [  BEATS_W-1:0] o_beats,
    output logic       [         31:0] o_out_sym,
    output logic                       o_next_valid,
    output logic       [         31:0] o_next_sym,
    output logic       [    LEN_W-1:0] o_frame_len,
    output logic                       o_arm,
    output logic       [         31:0] o_arm_sym,
    output sync_stat_t                 o_stat,
    output sync_evt_t                  o_evt
);

  localparam int POS_W = 16;
  localparam int CHECK_DELAY = 14;
  localparam int HEADER_DELAY = 48;
  localparam int OUT_DELAY = 100;
  localparam int SUM_W = 18;
  localparam int ACC_W = 22;
  localparam int PERIOD_W = 11;
  localparam int ARM_DEPTH = 4;
  localparam int ISSUE_DEPTH = 8;
  localparam int IDS = 1 << FRAME_ID_W;
  localparam int ONTIME_W = WORD_SYMS * 2 * SYM_W;
  localparam int WORD_W = WORD_PTS * 2 * SYM_W + FREQ_W;
  localparam int CODE_W = 2 * HDR_BITS;
  localparam logic [POS_W-1:0] WORD_STEP = POS_W'(WORD_SYMS);
  localparam logic [6:0] FILL_END = 7'(OUT_DELAY);
  localparam logic [POS_W-1:0] CHECK_BACK = POS_W'(CHECK_DELAY * WORD_SYMS);
  localparam logic [POS_W-1:0] HEADER_BACK = POS_W'(HEADER_DELAY * WORD_SYMS);
  localparam logic [POS_W-1:0] OUT_BACK = POS_W'(OUT_DELAY * WORD_SYMS);
  localparam logic [POS_W-1:0] ONE = POS_W'(1'b1);
  localparam logic [2:0] ARM_LIMIT = 3'(ARM_DEPTH);
  localparam logic [3:0] ISSUE_LIMIT = 4'(ISSUE_DEPTH);
  localparam int CUT_BLOCK = 512;
  localparam int ZERO_HOLD = 24;
  localparam int ZERO_HOLD_W = $clog2(ZERO_HOLD + 1);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef sym_t [WORD_SYMS-1:0] syms_t;

  // word position, its 32-bit extension, and fill
  logic [POS_W-1:0] pos_r;
  logic [     31:0] sym_r;
  logic [      6:0] fill_r;
  logic             filled;

  assign filled = fill_r == FILL_END;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r  <= '0;
      sym_r  <= '0;
      fill_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos_r + WORD_STEP;
      sym_r <= sym_r + 32'(WORD_STEP);
      if (!filled) begin
        fill_r <= fill_r + 7'd1;
      end
    end
  end

  // on-time points and the delay taps
  sym_t [WORD_SYMS-1:0] ontime;
  logic [ONTIME_W-1:0] check_y;
  logic [ONTIME_W-1:0] header_y;
  logic [WORD_W-1:0]    out_word;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_ontime
    assign ontime[s] = i_pts[s*WORD_PTS/WORD_SYMS];
  end

  rdm_demap_sync_delay #(
      .WIDTH(ONTIME_W),
      .DELAY(CHECK_DELAY)
  ) u_check_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_valid),
      .i_data(ONTIME_W'(ontime)),
      .o_data(check_y)
  );

  rdm_demap_sync_delay #(
      .WIDTH(ONTIME_W),
      .DELAY(HEADER_DELAY - CHECK_DELAY)
  ) u_header_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_valid),
      .i_data(check_y),
      .o_data(header_y)
  );

  rdm_demap_sync_delay #(
      .WIDTH(WORD_W),
      .DELAY(OUT_DELAY)
  ) u_out_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_valid),
      .i_data({i_pts, i_freq}),
      .o_data(out_word)
  );

  // search correlator
  /* verilator lint_off UNUSEDSIGNAL */
  // each view of the frame configuration reads only some of its fields
  frame_cfg_t                            live_cfg;
  frame_cfg_t                            decision_cfg;
  frame_cfg_t                            header_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    POS_W-1:0]            corr_pos;
  logic       [WORD_SYMS-1:0]            corr_pass;
  logic       [WORD_SYMS-1:0][SUM_W-1:0] corr_mag;
  sum_t                                  corr_re      [WORD_SYMS];
  sum_t                                  corr_im      [WORD_SYMS];

  assign live_cfg = i_frame_cfg[i_bank];

  rdm_demap_sync_corr #(
      .POS_W(POS_W)
  ) u_corr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (i_valid),
      .i_pos   (pos_r),
      .i_y     (ontime),
      .i_uw    (live_cfg.uw),
      .i_uw_len(live_cfg.uw_len),
      .i_thresh(i_cfg.search_thresh),
      .o_pos   (corr_pos),
      .o_pass  (corr_pass),
      .o_mag   (corr_mag),
      .o_dre   (corr_re),
      .o_dim   (corr_im)
  );

  // coherent unique-word check
  logic                               check_load;
  logic        [POS_W-1:0]            check_start;
  logic signed [     15:0]            omega_r;
  logic                               check_pending;
  logic                               check_unused_full;
  logic                               check_valid;
  logic        [      2:0]            check_pass;
  logic        [      2:0][ACC_W-1:0] check_mag;
  logic        [      3:0][ACC_W-1:0] mag_pad;
  logic        [      3:0]            pass_pad;

  // the candidate index has a fourth, unused value
  assign mag_pad  = {{ACC_W{1'b0}}, check_mag[2], check_mag[1], check_mag[0]};
  assign pass_pad = {1'b0, check_pass};

  logic                     check_unused_valid;
  logic        [CODE_W-1:0] check_unused_code;
  logic                     check_unused_omega_valid;
  logic signed [      15:0] check_unused_omega;

  rdm_demap_sync_coh #(
      .POS_W (POS_W),
      .HEADER(1'b0)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_valid),
      .i_pos        (pos_r - CHECK_BACK),
      .i_y          (syms_t'(check_y)),
      .i_load       (check_load),
      .i_start      (check_start),
      .i_omega      (omega_r),
      .i_refine     (2'd0),
      .i_uw         (live_cfg.uw),
      .i_uw_len     (live_cfg.uw_len),
      .i_thresh     (i_cfg.check_thresh),
      .o_pending    (check_pending),
      .o_full       (check_unused_full),
      .o_chk_valid  (check_valid),
      .o_chk_pass   (check_pass),
      .o_chk_mag    (check_mag),
      .o_hdr_valid  (check_unused_valid),
      .o_hdr_code   (check_unused_code),
      .o_omega_valid(check_unused_omega_valid),
      .o_omega      (check_unused_omega)
  );

  // decisions waiting for the estimator and the length unit
  typedef struct packed {
    logic [POS_W-1:0]      start;
    logic [FRAME_ID_W-1:0] id;
    logic                  bank;
    logic                  search;
    logic                  slip;
    logic [1:0]            refine;
  } decision_t;

  decision_t                             decision_r;
  logic                                  decision_cancel_r;

  logic                                  refine_valid;
  logic signed [        15:0]            refine_omega;

  // header combining
  logic                                  header_load;
  logic        [   POS_W-1:0]            header_start;
  logic signed [        15:0]            header_omega;
  logic        [  UW_MAX-1:0]            header_uw;
  logic        [UW_LEN_W-1:0]            header_uw_len;
  logic                                  header_unused_pending;
  logic                                  header_full;
  logic                                  header_valid;
  logic        [  CODE_W-1:0]            header_code;
  logic                                  header_unused_valid;
  logic        [         2:0]            header_unused_pass;
  logic        [         2:0][ACC_W-1:0] header_unused_mag;

  rdm_demap_sync_coh #(
      .POS_W (POS_W),
      .HEADER(1'b1)
  ) u_header (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_valid),
      .i_pos        (pos_r - HEADER_BACK),
      .i_y          (syms_t'(header_y)),
      .i_load       (header_load),
      .i_start      (header_start),
      .i_omega      (header_omega),
      .i_refine     (decision_r.refine),
      .i_uw         (header_uw),
      .i_uw_len     (header_uw_len),
      .i_thresh     (16'h0000),
      .o_pending    (header_unused_pending),
      .o_full       (header_full),
      .o_chk_valid  (header_unused_valid),
      .o_chk_pass   (header_unused_pass),
      .o_chk_mag    (header_unused_mag),
      .o_hdr_valid  (header_valid),
      .o_hdr_code   (header_code),
      .o_omega_valid(refine_valid),
      .o_omega      (refine_omega)
  );

  logic                golay_valid;
  logic [HDR_BITS-1:0] golay_info;
  logic [  CODE_W-1:0] golay_code;
  logic                golay_ok;

  rdm_demap_golay u_golay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(header_valid),
      .i_code (header_code),
      .o_valid(golay_valid),
      .o_info (golay_info),
      .o_code (golay_code),
      .o_ok   (golay_ok)
  );

  // state
  sync_state_e                  state_r;
  logic        [           3:0] miss_r;
  logic        [FRAME_ID_W-1:0] next_id_r;
  logic        [FRAME_ID_W-1:0] last_id_r;
  logic        [  HDR_BITS-1:0] last_header_r;
  logic        [       IDS-1:0] done_r;
  logic        [       IDS-1:0] accept_r;
  logic        [       IDS-1:0] known_r;
  logic        [       IDS-1:0] hdr_done_r;
  logic        [    CODE_W-1:0] code_r         [IDS];

  // dropout and commit cuts
  logic                         cut;
  logic        [     POS_W-1:0] cut_pos;
  logic        [     POS_W-1:0] cut_pos_r;
  logic                         cut_block_r;
  logic                         decision_old_r;

  assign cut     = i_dropout.start || i_cut;
  assign cut_pos = pos_r + WORD_STEP;

  // flywheel chain and armed checks
  typedef struct packed {
    logic [POS_W-1:0] arm;
    logic [POS_W-1:0] target;
    logic             bank;
  } armed_t;

  armed_t             armed_r       [ARM_DEPTH];
  logic   [      2:0] check_skip_r;
  logic   [      2:0] armed_count_r;
  logic               chain_valid_r;
  logic               chain_wait_r;
  logic   [POS_W-1:0] chain_next_r;

  typedef struct packed {
    logic [POS_W-1:0]      start;
    logic [FRAME_ID_W-1:0] id;
    logic                  search;
    logic                  ignore;
    logic                  old;
    logic                  bank;
  } issue_t;

  issue_t                issue_r          [ISSUE_DEPTH];
  logic   [         3:0] issue_count_r;

  // length units
  logic                  chain_len_valid;
  logic   [   LEN_W-1:0] chain_len;
  /* verilator lint_off UNUSEDSIGNAL */
  // the flywheel needs only the frame length
  logic   [PERIOD_W-1:0] chain_len_period;
  logic   [ BEATS_W-1:0] chain_len_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  arm_now;
  rdm_demap_sync_len u_chain_len (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (arm_now),
      .i_uw_len    (live_cfg.uw_len),
      .i_data_len  (live_cfg.data_len),
      .i_pilot_en  (live_cfg.pilot_en),
      .i_pilot_code(live_cfg.pilot_code),
      .i_lane      (3'd0),
      .o_valid     (chain_len_valid),
      .o_length    (chain_len),
      .o_period    (chain_len_period),
      .o_beats     (chain_len_beats)
  );

  logic                     decide;
  decision_t                decide_info;
  sum_t                     decide_re;
  sum_t                     decide_im;
  logic                     record_valid;
  logic      [   LEN_W-1:0] record_len;
  logic      [PERIOD_W-1:0] record_period;
  logic      [ BEATS_W-1:0] record_beats;

  assign decision_cfg = i_frame_cfg[decision_r.bank];

  rdm_demap_sync_len u_record_len (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (decide),
      .i_uw_len    (i_frame_cfg[decide_info.bank].uw_len),
      .i_data_len  (i_frame_cfg[decide_info.bank].data_len),
      .i_pilot_en  (i_frame_cfg[decide_info.bank].pilot_en),
      .i_pilot_code(i_frame_cfg[decide_info.bank].pilot_code),
      .i_lane      (decide_info.start[2:0]),
      .o_valid     (record_valid),
      .o_length    (record_len),
      .o_period    (record_period),
      .o_beats     (record_beats)
  );

  logic               atan_valid;
  logic signed [15:0] atan_angle;

  rdm_demap_sync_atan #(
      .IN_W(SUM_W)
  ) u_atan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(decide && decide_info.search),
      .i_re   (decide_re),
      .i_im   (decide_im),
      .o_valid(atan_valid),
      .o_angle(atan_angle)
  );

  // search peak in this word
  logic                   search_hit;
  logic [            2:0] search_lane;
  logic                   search_open;
  logic [      POS_W-1:0] search_rel;
  logic [ZERO_HOLD_W-1:0] zero_hold_r;

  always_comb begin
    search_hit  = 1'b0;
    search_lane = '0;
    for (int o = 0; o < WORD_SYMS; o++) begin
      if (corr_pass[o] && (!search_hit || corr_mag[o] > corr_mag[search_lane])) begin
        search_hit  = 1'b1;
        search_lane = $unsigned(3'(o));
      end
    end
  end

  // check outcome for the oldest armed frame
  armed_t                  head;
  logic        [      1:0] best;
  logic                    best_valid;
  logic signed [      1:0] best_shift;
  logic        [POS_W-1:0] shift_pos;

  assign shift_pos = $unsigned(POS_W'(best_shift));

  assign head = armed_r[0];

  always_comb begin
    best       = 2'd0;
    best_valid = 1'b0;
    best_shift = '0;
    // the on-time candidate wins ties
    for (int pass = 0; pass < 2; pass++) begin
      for (int e = 0; e < 3; e++) begin
        logic signed [POS_W-1:0] rel;
        rel = $signed(head.arm + $unsigned(POS_W'(e)) - ONE - head.target);
        if ((pass == 0) == (rel == 0) && rel >= -1 && rel <= 1) begin
          if (!best_valid || check_mag[e] > mag_pad[best]) begin
            best       = $unsigned(2'(e));
            best_valid = 1'b1;
            best_shift = 2'(rel);
          end
        end
      end
    end
  end

  // Right after a cut the correlator can still see a unique word that ends before
  // the cut, whose frame would run on into the flush words, so such starts are
  // not taken.
  assign search_rel = corr_pos + POS_W'(search_lane) - cut_pos_r;
  assign search_open = !i_dropout.active && (!cut_block_r || !search_rel[POS_W-1])
      && (zero_hold_r == '0);

  // Flush words after a dropout are zero, and a correlation window that holds
  // them and a few real symbols can pass the threshold on those alone, so the
  // search waits until every window is clear of exact zeros.
  logic any_zero;

  always_comb begin
    any_zero = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (ontime[s] == '0) any_zero = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_hold_r <= '0;
    end else if (i_valid) begin
      if (any_zero) begin
        zero_hold_r <= ZERO_HOLD_W'(ZERO_HOLD);
      end else if (zero_hold_r != '0) begin
        zero_hold_r <= zero_hold_r - 1'b1;
      end
    end
  end

  // controller
  sync_state_e             state_nxt;
  logic        [      3:0] miss_nxt;
  sync_evt_t               evt;
  logic                    cancel;
  logic                    lose;
  logic                    check_take;
  logic                    header_take;
  logic                    header_ok;
  logic                    header_match;
  issue_t                  header_head;
  logic        [      3:0] miss_limit;
  logic        [POS_W-1:0] header_end;
  logic                    header_cut;

  assign header_head = issue_r[0];
  assign header_end = header_head.start + POS_W'(header_cfg.uw_len) + $unsigned(POS_W'(HDR_SYMS));
  assign header_cut = header_head.old && $signed(header_end - cut_pos_r) > 0;
  assign header_cfg = i_frame_cfg[header_head.bank];
  assign header_take = golay_valid && issue_count_r != '0;
  assign header_match = golay_info[1:0] == 2'(header_cfg.modulation)
      && golay_info[2] == header_cfg.pilot_en && golay_info[7:3] == header_cfg.pilot_code;
  assign header_ok = golay_ok && header_match;
  assign miss_limit = (i_cfg.miss_limit == '0) ? 4'd1 : i_cfg.miss_limit;
  assign check_take   = check_valid && check_skip_r == '0 && armed_count_r != '0
      && state_r != SYNC_SEARCH;

  always_comb begin
    state_nxt = state_r;
    miss_nxt = miss_r;
    evt = '0;
    cancel = 1'b0;
    lose = 1'b0;
    decide = 1'b0;
    decide_info = '{
        start: '0,
        id: next_id_r,
        bank: i_bank,
        search: 1'b0,
        slip: 1'b0,
        refine: 2'd0
    };
    decide_re = '0;
    decide_im = '0;

    // header results
    if (header_take && !header_head.ignore && !header_cut) begin
      if (!golay_ok) begin
        evt.hdr_fail = 1'b1;
      end else if (!header_match) begin
        evt.hdr_mismatch = 1'b1;
      end else begin
        evt.frame_ok = 1'b1;
      end
      if (header_head.search && state_r == SYNC_ACQUIRE) begin
        if (header_ok) begin
          state_nxt     = SYNC_LOCK;
          evt.lock_gain = 1'b1;
        end else begin
          state_nxt = SYNC_SEARCH;
          cancel    = 1'b1;
        end
      end
    end

    // unique-word check at the flywheel position
    if (check_take && !cancel) begin
      if (best_valid && pass_pad[best]) begin
        miss_nxt = '0;
        decide = 1'b1;
        decide_info.start = head.target + shift_pos;
        decide_info.bank = head.bank;
        decide_info.slip = best_shift != 0;
        decide_info.refine = (best_shift == 0) ? rdm_demap_sync_pkg::REFINE_LOCK : rdm_demap_sync_pkg::REFINE_NONE;
        if (best_shift != 0) begin
          evt.slip      = 1'b1;
          evt.slip_drop = 1'b1;
        end
      end else begin
        evt.uw_miss = 1'b1;
        if (miss_r + 4'd1 >= miss_limit) begin
          lose = 1'b1;
          if (state_r == SYNC_LOCK) begin
            evt.lock_loss = 1'b1;
          end
          state_nxt = SYNC_SEARCH;
        end else begin
          miss_nxt = miss_r + 4'd1;
          decide = 1'b1;
          decide_info.start = head.target;
          decide_info.bank = head.bank;
        end
      end
    end

    // search
    if (state_r == SYNC_SEARCH && i_valid && search_hit && filled && search_open) begin
      decide             = 1'b1;
      decide_info.start  = corr_pos + POS_W'(search_lane);
      decide_info.search = 1'b1;
      decide_info.refine = rdm_demap_sync_pkg::REFINE_FULL;
      decide_re          = corr_re[search_lane];
      decide_im          = corr_im[search_lane];
      state_nxt          = SYNC_ACQUIRE;
      miss_nxt           = '0;
    end

    // a dropout or a decimation change ends every frame in progress
    if (cut) begin
      decide        = 1'b0;
      lose          = 1'b1;
      state_nxt     = SYNC_SEARCH;
      miss_nxt      = '0;
      evt.uw_miss   = 1'b0;
      evt.slip      = 1'b0;
      evt.slip_drop = 1'b0;
      evt.lock_gain = 1'b0;
      evt.lock_loss = state_r == SYNC_LOCK;
    end
  end

  assign arm_now = chain_valid_r && !chain_wait_r && !check_pending && !i_arm_hold
      && state_r != SYNC_SEARCH && !cancel && !lose && armed_count_r < ARM_LIMIT;
  assign check_load = arm_now;
  assign check_start = chain_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SYNC_SEARCH;
      miss_r        <= '0;
      next_id_r     <= '0;
      last_id_r     <= '0;
      last_header_r <= '0;
      done_r        <= '0;
      accept_r      <= '0;
      known_r       <= '0;
      hdr_done_r    <= '0;
    end else begin
      state_r <= state_nxt;
      miss_r  <= miss_nxt;
      if (decide) begin
        next_id_r             <= next_id_r + 1'b1;
        last_id_r             <= next_id_r;
        done_r[next_id_r]     <= decide_info.slip;
        accept_r[next_id_r]   <= 1'b0;
        known_r[next_id_r]    <= 1'b0;
        hdr_done_r[next_id_r] <= 1'b0;
      end
      if (header_take) begin
        known_r[header_head.id]    <= golay_ok && !header_cut;
        hdr_done_r[header_head.id] <= 1'b1;
      end
      if (header_take && !header_head.ignore) begin
        done_r[header_head.id]   <= 1'b1;
        accept_r[header_head.id] <= header_ok && !header_cut;
      end
      if (header_take && golay_ok) begin
        last_header_r <= golay_info;
      end
      if (cancel) begin
        // frames placed after the failed acquisition are dropped
        for (int i = 0; i < IDS; i++) begin
          if ($unsigned(
                  FRAME_ID_W'(i)
              ) - header_head.id != '0 && $unsigned(
                  FRAME_ID_W'(i)
              ) - header_head.id < next_id_r - header_head.id) begin
            done_r[i]   <= 1'b1;
            accept_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_take) begin
      code_r[header_head.id] <= golay_code;
    end
  end

  // cut position and the frames decided before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pos_r      <= '0;
      cut_block_r    <= 1'b0;
      decision_old_r <= 1'b0;
    end else begin
      if (cut) begin
        cut_pos_r   <= cut_pos;
        cut_block_r <= 1'b1;
      end else if ($signed(pos_r - cut_pos_r) > $signed(POS_W'(CUT_BLOCK))) begin
        cut_block_r <= 1'b0;
      end
      if (cut) begin
        decision_old_r <= 1'b1;
      end else if (decide) begin
        decision_old_r <= 1'b0;
      end
    end
  end

  // flywheel chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_valid_r <= 1'b0;
      chain_wait_r  <= 1'b0;
      chain_next_r  <= '0;
      armed_count_r <= '0;
    end else if (cancel || lose) begin
      chain_valid_r <= 1'b0;
      chain_wait_r  <= 1'b0;
      armed_count_r <= '0;
    end else begin
      logic [2:0] count;
      count = armed_count_r;

      // pop the checked frame and shift later ones by a slip
      if (check_take) begin
        for (int i = 0; i < ARM_DEPTH - 1; i++) begin
          armed_t entry;
          entry = armed_r[i+1];
          if (best_valid && pass_pad[best]) begin
            entry.target = entry.target + shift_pos;
          end
          armed_r[i] <= entry;
        end
        count = count - 3'd1;
      end

      if (arm_now) begin
        armed_r[count[1:0]] <= '{arm: chain_next_r, target: chain_next_r, bank: i_bank};
        count = count + 3'd1;
        chain_wait_r <= 1'b1;
      end
      armed_count_r <= count;

      if (chain_len_valid) begin
        chain_next_r <= chain_next_r + POS_W'(chain_len);
        chain_wait_r <= 1'b0;
      end else if (check_take && best_valid && pass_pad[best]) begin
        chain_next_r <= chain_next_r + shift_pos;
      end

      // a found frame starts the chain one frame length later
      if (record_valid && decision_r.search) begin
        chain_valid_r <= 1'b1;
        chain_next_r  <= decision_r.start + POS_W'(record_len);
      end
    end
  end

  // results of checks armed before a loss of lock are discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_skip_r <= '0;
    end else if (cancel || lose) begin
      check_skip_r <= armed_count_r - 3'(check_take) + check_skip_r - 3'(check_valid && check_skip_r != '0);
    end else if (check_valid && check_skip_r != '0) begin
      check_skip_r <= check_skip_r - 3'd1;
    end
  end

  // decision, frequency estimate and header issue
  always_ff @(posedge i_clk) begin
    if (decide) begin
      decision_r <= decide_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_cancel_r <= 1'b0;
    end else if (decide) begin
      decision_cancel_r <= 1'b0;
    end else if (cancel) begin
      decision_cancel_r <= 1'b1;
    end
  end

  // frequency estimate, from the search peak or refined by each header
  logic decide_lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      omega_r <= '0;
    end else if (atan_valid) begin
      omega_r <= atan_angle;
    end else if (refine_valid) begin
      omega_r <= refine_omega;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_lock_r <= 1'b0;
    end else begin
      decide_lock_r <= decide && !decide_info.search;
    end
  end

  assign header_load   = atan_valid || decide_lock_r;
  assign header_start  = decision_r.start;
  assign header_omega  = atan_valid ? atan_angle : omega_r;
  assign header_uw     = decision_cfg.uw;
  assign header_uw_len = decision_cfg.uw_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_count_r <= '0;
    end else begin
      logic   [3:0] count;
      issue_t       next_issue[ISSUE_DEPTH];
      count = issue_count_r;
      for (int i = 0; i < ISSUE_DEPTH; i++) begin
        next_issue[i] = issue_r[i];
      end
      if (header_take) begin
        for (int i = 0; i < ISSUE_DEPTH - 1; i++) begin
          next_issue[i] = issue_r[i+1];
          next_issue[i].ignore = issue_r[i+1].ignore || cancel;
        end
        count = count - 4'd1;
      end
      if (header_load) begin
        next_issue[count[2:0]] = '{
            start: decision_r.start,
            id: decision_r.id,
            search: decision_r.search,
            ignore: decision_r.slip || decision_cancel_r || cancel,
            old: decision_old_r,
            bank: decision_r.bank
        };
        count = count + 4'd1;
      end
      if (cut) begin
        for (int i = 0; i < ISSUE_DEPTH; i++) begin
          next_issue[i].old = 1'b1;
        end
      end
      for (int i = 0; i < ISSUE_DEPTH; i++) begin
        issue_r[i] <= next_issue[i];
      end
      issue_count_r <= count;
    end
  end

  // tags at the output
  sym_tag_t [WORD_SYMS-1:0] tags;
  logic     [  BEATS_W-1:0] beats;
  logic                     tag_abort;
  logic                     tag_late;

  rdm_demap_sync_tag #(
      .POS_W(POS_W)
  ) u_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_valid && filled),
      .i_pos     (pos_r - OUT_BACK),
      .i_push    (record_valid),
      .i_start   (decision_r.start),
      .i_id      (decision_r.id),
      .i_bank    (decision_r.bank),
      .i_uw_len  (decision_cfg.uw_len),
      .i_pilot_en(decision_cfg.pilot_en),
      .i_period  (record_period),
      .i_length  (record_len),
      .i_beats   (record_beats),
      .i_slip    (decision_r.slip),
      .i_old     (decision_old_r),
      .i_cut     (cut),
      .i_cut_pos (cut_pos),
      .i_done    (done_r),
      .i_accept  (accept_r),
      .i_hdr_done(hdr_done_r),
      .i_known   (known_r),
      .i_code    (code_r),
      .o_tags    (tags),
      .o_beats   (beats),
      .o_abort   (tag_abort),
      .o_late    (tag_late)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid && filled;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      {o_pts, o_freq} <= out_word;
      o_tags          <= tags;
      o_beats         <= filled ? beats : '0;
      o_out_sym       <= sym_r - 32'(OUT_BACK);
    end
  end

  // flywheel view for the commit sequencer
  function automatic logic [31:0] extend(input logic [POS_W-1:0] position);
    logic [POS_W-1:0] offset;
    offset = position - pos_r;
    return sym_r + $unsigned(32'($signed(offset)));
  endfunction

  logic [LEN_W-1:0] frame_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_len_r <= '0;
    end else if (chain_len_valid) begin
      frame_len_r <= chain_len;
    end
  end

  assign o_next_valid = chain_valid_r && !chain_wait_r && state_r != SYNC_SEARCH;
  assign o_next_sym   = extend(chain_next_r);
  assign o_frame_len  = frame_len_r;
  assign o_arm        = arm_now;
  assign o_arm_sym    = extend(chain_next_r);

  // events and status
  logic slip_drop_extra_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt             <= '0;
      slip_drop_extra_r <= 1'b0;
    end else begin
      o_evt <= evt;
      o_evt.slip_drop <= evt.slip_drop || slip_drop_extra_r
          || (i_valid && filled && tag_abort && !evt.slip_drop);
      slip_drop_extra_r <= (evt.slip_drop || slip_drop_extra_r) && i_valid && filled && tag_abort;
    end
  end

  assign o_stat = '{
          state: state_r,
          lock: state_r == SYNC_LOCK,
          last_header: last_header_r,
          frame_id: last_id_r
      };


`ifndef SYNTHESIS
  // decisions must reach the output stage before the symbols they label
  a_tags_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && filled) |-> !tag_late);
  a_check_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_load |-> $signed(
      chain_next_r - (pos_r - CHECK_BACK)
  ) > 24);
  a_header_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_load |-> !header_full && $signed(
      decision_r.start - (pos_r - HEADER_BACK)
  ) > 24);
  a_record_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_valid |-> $signed(
      decision_r.start - (pos_r - OUT_BACK)
  ) > 16);
  a_armed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_count_r <= ARM_LIMIT);
  a_issue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_count_r <= ISSUE_LIMIT);
  a_decision_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide [* 8]);
`endif

endmodule
