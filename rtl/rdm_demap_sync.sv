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
    input  logic       [WORD_SYMS-1:0] i_flush,
    input  logic       [   FREQ_W-1:0] i_freq,
    input  logic       [   STEP_W-1:0] i_step,
    input  logic                       i_loud,
    input  logic                       i_timing_lock,
    output logic                       o_valid,
    output sym_t       [ WORD_PTS-1:0] o_pts,
    output logic       [   FREQ_W-1:0] o_freq,
    output logic       [   STEP_W-1:0] o_step,
    output sym_tag_t   [WORD_SYMS-1:0] o_tags,
    output logic       [  BEATS_W-1:0] o_beats,
    output logic       [WORD_SYMS-1:0] o_flush,
    output logic                       o_loss_mark,
    output logic                       o_cut_mark,
    output logic                       o_loud_mark,
    output logic                       o_lock_loss,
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
  localparam int ALIGN_WORDS = 2;
  localparam int SUM_W = 18;
  localparam int ACC_W = 22;
  localparam int PERIOD_W = 11;
  localparam int IDS = 1 << FRAME_ID_W;
  localparam int ONTIME_W = WORD_SYMS * 2 * SYM_W;
  localparam int CODE_W = 2 * HDR_BITS;
  localparam int SYM_COUNT_W = $clog2(WORD_SYMS + 1);
  localparam int CUT_W = 3;
  localparam logic [POS_W-1:0] WORD_STEP = POS_W'(WORD_SYMS);
  localparam logic [6:0] FILL_END = 7'(OUT_DELAY);
  localparam logic [POS_W-1:0] CHECK_BACK = POS_W'(CHECK_DELAY * WORD_SYMS);
  localparam logic [POS_W-1:0] HEADER_BACK = POS_W'(HEADER_DELAY * WORD_SYMS);
  localparam logic [POS_W-1:0] OUT_BACK = POS_W'(OUT_DELAY * WORD_SYMS);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef sym_t [WORD_SYMS-1:0] syms_t;

  // Word position, its 32-bit symbol number, and fill. Positions count every
  // lane, while the symbol number leaves out flush symbols, which have no strobe.
  logic [      POS_W-1:0] pos_r;
  logic [           31:0] sym_r;
  logic [            6:0] fill_r;
  logic                   filled;
  logic [SYM_COUNT_W-1:0] word_syms;

  assign filled = fill_r == FILL_END;

  always_comb begin
    word_syms = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      word_syms = word_syms + SYM_COUNT_W'(!i_flush[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r  <= '0;
      sym_r  <= '0;
      fill_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos_r + WORD_STEP;
      sym_r <= sym_r + 32'(word_syms);
      if (!filled) begin
        fill_r <= fill_r + 7'd1;
      end
    end
  end

  // on-time points with the applied frequency of their word, and the delay taps
  localparam int APPLIED_W = 16;
  localparam int STEP_TOP_W = 18;
  localparam int VIEW_W = ONTIME_W + APPLIED_W;

  sym_t [WORD_SYMS-1:0] ontime;
  logic [ ONTIME_W-1:0] aligned_y;
  logic [APPLIED_W-1:0] applied;
  logic [   VIEW_W-1:0] check_view;
  logic [   VIEW_W-1:0] header_view;
  logic [ ONTIME_W-1:0] check_y;
  logic [ ONTIME_W-1:0] header_y;
  logic [APPLIED_W-1:0] check_applied;
  logic [APPLIED_W-1:0] header_applied;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_ontime
    assign ontime[s] = i_pts[s*WORD_PTS/WORD_SYMS];
  end

  rdm_demap_sync_freq u_freq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_y       (ONTIME_W'(ontime)),
      .i_freq    (i_freq),
      .i_step_top(i_step[STEP_W-1-:STEP_TOP_W]),
      .o_y       (aligned_y),
      .o_applied (applied)
  );

  rdm_demap_sync_delay #(
      .WIDTH(VIEW_W),
      .DELAY(CHECK_DELAY - ALIGN_WORDS)
  ) u_check_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_valid),
      .i_data({applied, aligned_y}),
      .o_data(check_view)
  );

  rdm_demap_sync_delay #(
      .WIDTH(VIEW_W),
      .DELAY(HEADER_DELAY - CHECK_DELAY)
  ) u_header_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_valid),
      .i_data(check_view),
      .o_data(header_view)
  );

  logic [APPLIED_W-1:0] check_view_applied;
  logic [APPLIED_W-1:0] header_view_applied;

  assign {check_view_applied, check_y} = check_view;
  assign {header_view_applied, header_y} = header_view;

  // the taps give stale rows until the lines have filled after reset
  assign check_applied = (fill_r >= $unsigned(7'(CHECK_DELAY))) ? check_view_applied : '0;
  assign header_applied = (fill_r >= $unsigned(7'(HEADER_DELAY))) ? header_view_applied : '0;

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
  logic                                check_load;
  logic        [ POS_W-1:0]            check_start;
  logic signed [      15:0]            omega_r;
  logic                                check_pending;
  logic                                check_unused_full;
  logic                                check_valid;
  logic        [       2:0]            check_pass;
  logic        [       2:0][ACC_W-1:0] check_mag;
  logic        [ POS_W-1:0]            check_used_start;
  logic signed [       1:0]            check_shift;
  logic                                check_drop;
  logic                                check_found;
  logic signed [      15:0]            check_found_omega;

  logic                                check_unused_valid;
  logic        [CODE_W-1:0]            check_unused_code;
  logic                                check_unused_live;
  logic                                check_unused_skip;
  logic                                check_unused_omega_valid;
  logic signed [      15:0]            check_unused_omega;

  rdm_demap_sync_coh #(
      .POS_W (POS_W),
      .HEADER(1'b0)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_valid),
      .i_pos        (pos_r - CHECK_BACK),
      .i_y          (syms_t'(check_y)),
      .i_applied    (check_applied),
      .i_drop       (check_drop),
      .i_load       (check_load),
      .i_start      (check_start),
      .i_shift      (check_shift),
      .i_omega      (omega_r),
      .i_refine     (2'd0),
      .i_found      (check_found),
      .i_found_omega(check_found_omega),
      .i_uw         (live_cfg.uw),
      .i_uw_len     (live_cfg.uw_len),
      .i_thresh     (i_cfg.check_thresh),
      .i_dec_valid  (1'b0),
      .i_dec_code   ('0),
      .i_dec_ok     (1'b0),
      .o_pending    (check_pending),
      .o_full       (check_unused_full),
      .o_chk_valid  (check_valid),
      .o_chk_pass   (check_pass),
      .o_chk_mag    (check_mag),
      .o_chk_start  (check_used_start),
      .o_hdr_valid  (check_unused_valid),
      .o_hdr_code   (check_unused_code),
      .o_hdr_live   (check_unused_live),
      .o_hdr_skip   (check_unused_skip),
      .o_omega_valid(check_unused_omega_valid),
      .o_omega      (check_unused_omega)
  );

  // header decoder results, which also refine the frequency estimate
  logic                                                    golay_valid;
  logic                          [HDR_BITS-1:0]            golay_info;
  logic                          [  CODE_W-1:0]            golay_code;
  logic                                                    golay_ok;
  logic                                                    golay_skip;

  // decisions waiting for the estimator and the length unit
  rdm_demap_sync_pkg::decision_t                           decision_r;

  logic                                                    refine_valid;
  logic signed                   [        15:0]            refine_omega;

  // header combining
  logic                                                    header_load;
  logic                          [   POS_W-1:0]            header_start;
  logic signed                   [        15:0]            header_omega;
  logic                          [  UW_MAX-1:0]            header_uw;
  logic                          [UW_LEN_W-1:0]            header_uw_len;
  logic                                                    header_unused_pending;
  logic                                                    header_full;
  logic                                                    header_valid;
  logic                          [  CODE_W-1:0]            header_code;
  logic                                                    header_live;
  logic                                                    header_skip;
  logic                                                    golay_live_r;
  logic                                                    header_unused_valid;
  logic                          [         2:0]            header_unused_pass;
  logic                          [         2:0][ACC_W-1:0] header_unused_mag;
  logic                          [   POS_W-1:0]            header_unused_start;

  rdm_demap_sync_coh #(
      .POS_W (POS_W),
      .HEADER(1'b1)
  ) u_header (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_valid),
      .i_pos        (pos_r - HEADER_BACK),
      .i_y          (syms_t'(header_y)),
      .i_applied    (header_applied),
      .i_drop       (1'b0),
      .i_load       (header_load),
      .i_start      (header_start),
      .i_shift      (2'sd0),
      .i_omega      (header_omega),
      .i_refine     (decision_r.refine),
      .i_found      (1'b0),
      .i_found_omega(16'sd0),
      .i_uw         (header_uw),
      .i_uw_len     (header_uw_len),
      .i_thresh     (16'h0000),
      .i_dec_valid  (golay_valid),
      .i_dec_code   (golay_code),
      .i_dec_ok     (golay_ok),
      .o_pending    (header_unused_pending),
      .o_full       (header_full),
      .o_chk_valid  (header_unused_valid),
      .o_chk_pass   (header_unused_pass),
      .o_chk_mag    (header_unused_mag),
      .o_chk_start  (header_unused_start),
      .o_hdr_valid  (header_valid),
      .o_hdr_code   (header_code),
      .o_hdr_live   (header_live),
      .o_hdr_skip   (header_skip),
      .o_omega_valid(refine_valid),
      .o_omega      (refine_omega)
  );

  rdm_demap_golay u_golay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(header_valid),
      .i_code (header_code),
      .i_skip (header_skip),
      .o_valid(golay_valid),
      .o_skip (golay_skip),
      .o_info (golay_info),
      .o_code (golay_code),
      .o_ok   (golay_ok)
  );

  // flag of the header in the decoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      golay_live_r <= 1'b0;
    end else if (header_valid) begin
      golay_live_r <= header_live;
    end
  end

  // dropout and commit cuts
  logic             cut;
  logic [POS_W-1:0] cut_pos;
  logic [POS_W-1:0] cut_pos_r;
  logic             decision_old_r;

  assign cut     = i_dropout.start || i_cut;
  assign cut_pos = pos_r + WORD_STEP;

  sync_state_e             state_r;

  // search peak in this word
  logic                    search_hit;
  sum_t                    search_re;
  sum_t                    search_im;
  logic        [POS_W-1:0] search_start;

  rdm_demap_sync_search #(
      .POS_W(POS_W)
  ) u_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_flush    (i_flush),
      .i_pos      (pos_r),
      .i_hold     (i_dropout.active),
      .i_cut      (cut),
      .i_cut_pos  (cut_pos),
      .i_corr_pos (corr_pos),
      .i_corr_pass(corr_pass),
      .i_corr_mag (corr_mag),
      .i_corr_re  (corr_re),
      .i_corr_im  (corr_im),
      .i_enable   (filled),
      .i_search   (state_r == SYNC_SEARCH),
      .o_hit      (search_hit),
      .o_start    (search_start),
      .o_re       (search_re),
      .o_im       (search_im),
      .o_cut_pos  (cut_pos_r)
  );

  // flywheel chain and armed checks
  logic             cancel;
  logic             lose;
  logic             check_take;
  logic             check_ok;
  logic             check_slip;
  logic [POS_W-1:0] check_target;
  logic             check_bank;
  logic             arm_now;
  logic             chain_next_valid;
  logic [POS_W-1:0] chain_next;
  logic [CUT_W-1:0] before_cut;
  logic             record_valid;
  logic [LEN_W-1:0] record_len;

  rdm_demap_sync_fly #(
      .POS_W(POS_W),
      .ACC_W(ACC_W)
  ) u_fly (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_cfg    (i_frame_cfg),
      .i_bank         (i_bank),
      .i_arm_hold     (i_arm_hold),
      .i_search       (state_r == SYNC_SEARCH),
      .i_stop         (cancel || lose),
      .i_check_pending(check_pending),
      .i_check_valid  (check_valid),
      .i_check_pass   (check_pass),
      .i_check_mag    (check_mag),
      .i_check_start  (check_used_start),
      .i_found        (record_valid && decision_r.search),
      .i_found_next   (decision_r.start + POS_W'(record_len)),
      .i_cut_pos      (cut_pos),
      .o_take         (check_take),
      .o_pass         (check_ok),
      .o_slip         (check_slip),
      .o_shift        (check_shift),
      .o_start        (check_target),
      .o_bank         (check_bank),
      .o_arm          (arm_now),
      .o_next_valid   (chain_next_valid),
      .o_next         (chain_next),
      .o_frame_len    (o_frame_len),
      .o_before_cut   (before_cut)
  );

  assign check_load  = arm_now;
  assign check_start = chain_next;
  assign check_drop  = cancel || lose;

  // decisions
  logic                                         decide;
  rdm_demap_sync_pkg::decision_t                decide_info;
  sum_t                                         decide_re;
  sum_t                                         decide_im;
  logic                          [PERIOD_W-1:0] record_period;
  logic                          [ BEATS_W-1:0] record_beats;

  assign decision_cfg = i_frame_cfg[decision_r.bank];

  rdm_demap_sync_len u_record_len (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (decide),
      .i_cfg   (i_frame_cfg),
      .i_bank  (decide_info.bank),
      .i_lane  (decide_info.start[2:0]),
      .o_valid (record_valid),
      .o_length(record_len),
      .o_period(record_period),
      .o_beats (record_beats)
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

  // the first predictions after a search are armed before its estimate is ready
  assign check_found       = atan_valid;
  assign check_found_omega = header_omega;

  // controller
  sync_evt_t                                   evt;
  logic                                        header_take;
  rdm_demap_sync_pkg::issue_t                  header_head;
  logic                                        header_head_valid;
  logic                       [       IDS-1:0] done;
  logic                       [       IDS-1:0] accept;
  logic                       [       IDS-1:0] known;
  logic                       [       IDS-1:0] hdr_done;
  logic                       [    CODE_W-1:0] code              [IDS];
  logic                       [FRAME_ID_W-1:0] last_id;
  logic                       [  HDR_BITS-1:0] last_header;

  assign header_cfg = i_frame_cfg[header_head.bank];

  rdm_demap_sync_ctrl #(
      .POS_W(POS_W)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_miss_limit  (i_cfg.miss_limit),
      .i_bank        (i_bank),
      .i_cut         (cut),
      .i_cut_pos     (cut_pos_r),
      .i_golay_valid (golay_valid),
      .i_golay_info  (golay_info),
      .i_golay_code  (golay_code),
      .i_golay_ok    (golay_ok),
      .i_golay_live  (golay_live_r),
      .i_skip        (golay_skip),
      .i_head        (header_head),
      .i_head_valid  (header_head_valid),
      .i_head_cfg    (header_cfg),
      .i_check_take  (check_take),
      .i_check_ok    (check_ok),
      .i_check_slip  (check_slip),
      .i_check_target(check_target),
      .i_check_bank  (check_bank),
      .i_search_hit  (search_hit),
      .i_search_start(search_start),
      .i_search_re   (search_re),
      .i_search_im   (search_im),
      .o_state       (state_r),
      .o_decide      (decide),
      .o_decide_info (decide_info),
      .o_decide_re   (decide_re),
      .o_decide_im   (decide_im),
      .o_cancel      (cancel),
      .o_lose        (lose),
      .o_header_take (header_take),
      .o_evt         (evt),
      .o_done        (done),
      .o_accept      (accept),
      .o_known       (known),
      .o_hdr_done    (hdr_done),
      .o_code        (code),
      .o_last_id     (last_id),
      .o_last_header (last_header)
  );

  // decision, frequency estimate and header issue
  rdm_demap_sync_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_decide      (decide),
      .i_decide_info (decide_info),
      .i_cancel      (cancel),
      .i_cut         (cut),
      .i_header_take (header_take),
      .i_applied     ($signed(applied)),
      .i_atan_valid  (atan_valid),
      .i_atan_angle  (atan_angle),
      .i_refine_valid(refine_valid),
      .i_refine_omega(refine_omega),
      .o_decision    (decision_r),
      .o_old         (decision_old_r),
      .o_omega       (omega_r),
      .o_header_load (header_load),
      .o_header_omega(header_omega),
      .o_head        (header_head),
      .o_head_valid  (header_head_valid)
  );

  assign header_start  = decision_r.start;
  assign header_uw     = decision_cfg.uw;
  assign header_uw_len = decision_cfg.uw_len;

  // output path
  rdm_demap_sync_out #(
      .WORD_PTS(WORD_PTS),
      .POS_W   (POS_W),
      .DELAY   (OUT_DELAY)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_filled    (filled),
      .i_pos       (pos_r - OUT_BACK),
      .i_pts       (i_pts),
      .i_freq      (i_freq),
      .i_step      (i_step),
      .i_flush     (i_flush),
      .i_push      (record_valid),
      .i_start     (decision_r.start),
      .i_id        (decision_r.id),
      .i_bank      (decision_r.bank),
      .i_uw_len    (decision_cfg.uw_len),
      .i_pilot_en  (decision_cfg.pilot_en),
      .i_period    (record_period),
      .i_length    (record_len),
      .i_beats     (record_beats),
      .i_slip      (decision_r.slip),
      .i_old       (decision_old_r),
      .i_cut       (cut),
      .i_cut_pos   (cut_pos),
      .i_done      (done),
      .i_accept    (accept),
      .i_hdr_done  (hdr_done),
      .i_known     (known),
      .i_code      (code),
      .i_evt       (evt),
      .i_cut_frames(cut ? before_cut : '0),
      .o_valid     (o_valid),
      .o_pts       (o_pts),
      .o_freq      (o_freq),
      .o_step      (o_step),
      .o_flush     (o_flush),
      .o_tags      (o_tags),
      .o_beats     (o_beats),
      .o_out_sym   (o_out_sym),
      .o_evt       (o_evt)
  );

  // loss of lock for the units behind the output delay
  // Frame lock is lost at the check or the header, or at a cut, while the words of the frames
  // placed before the loss are still in the delay. Every loss is therefore marked on the first
  // word received after it and given out with that word, and so is a fall of timing lock in
  // frame lock. A second bit tells a dropout loss from the others, because the FLL takes a
  // dropout loss from its mark and any other loss at once. A word received while the input level
  // is loud carries a mark of its own on the same line.
  logic timing_prev_r;
  logic timing_fall;
  logic lock_end;
  logic loss_mark_r;
  logic cut_mark_r;
  logic loss_mark_out;
  logic cut_mark_out;
  logic loud_mark_out;
  logic loss_now_r;

  assign timing_fall = timing_prev_r && !i_timing_lock && state_r == SYNC_LOCK;
  assign lock_end = evt.lock_loss || timing_fall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timing_prev_r <= 1'b0;
      loss_mark_r   <= 1'b0;
      cut_mark_r    <= 1'b0;
    end else begin
      timing_prev_r <= i_timing_lock;
      if (lock_end) begin
        loss_mark_r <= 1'b1;
        cut_mark_r  <= (cut_mark_r && !i_valid) || (i_dropout.start && evt.lock_loss);
      end else if (i_valid) begin
        loss_mark_r <= 1'b0;
        cut_mark_r  <= 1'b0;
      end
    end
  end

  rdm_demap_sync_delay #(
      .WIDTH(3),
      .DELAY(OUT_DELAY)
  ) u_mark_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_valid),
      .i_data ({i_loud, cut_mark_r, loss_mark_r}),
      .o_data ({loud_mark_out, cut_mark_out, loss_mark_out})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_loss_mark <= 1'b0;
      o_cut_mark  <= 1'b0;
      o_loud_mark <= 1'b0;
      loss_now_r  <= 1'b0;
    end else begin
      o_loss_mark <= i_valid && filled && loss_mark_out;
      o_cut_mark  <= i_valid && filled && cut_mark_out;
      o_loud_mark <= i_valid && filled && loud_mark_out;
      loss_now_r  <= evt.lock_loss && !i_dropout.start;
    end
  end

  assign o_lock_loss = loss_now_r || o_cut_mark;

  // flywheel view for the commit sequencer
  function automatic logic [31:0] extend(input logic [POS_W-1:0] position);
    logic [POS_W-1:0] offset;
    offset = position - pos_r;
    return sym_r + $unsigned(32'($signed(offset)));
  endfunction

  assign o_next_valid = chain_next_valid;
  assign o_next_sym = extend(chain_next);
  assign o_arm = arm_now;
  assign o_arm_sym = extend(chain_next);

  assign o_stat = '{
          state: state_r,
          lock: state_r == SYNC_LOCK,
          last_header: last_header,
          frame_id: last_id
      };

`ifndef SYNTHESIS
  a_check_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_load |-> $signed(
      chain_next - (pos_r - CHECK_BACK)
  ) > 24);
  a_header_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_load |-> !header_full && $signed(
      decision_r.start - (pos_r - HEADER_BACK)
  ) > 24);
  a_record_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_valid |-> $signed(
      decision_r.start - (pos_r - OUT_BACK)
  ) > 16);
  a_lock_loss_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.lock_loss |-> o_stat.state == SYNC_SEARCH);
  a_loss_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loss_mark |-> o_valid);
  a_cut_is_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_mark |-> o_loss_mark);
  a_loud_mark_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loud_mark |-> o_valid);
  a_lock_loss_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss_now_r |-> o_evt.lock_loss);
  a_lock_loss_from_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.lock_loss |-> $past(
      state_r
  ) == SYNC_LOCK);
`endif

endmodule
