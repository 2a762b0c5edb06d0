module rdm_demap_sync_out
  import rdm_pkg::*;
#(
    parameter  int WORD_PTS = GW_WORD_PTS,
    parameter  int POS_W    = 16,
    parameter  int DELAY    = 100,
    localparam int IDS      = 1 << FRAME_ID_W,
    localparam int LEN_W    = 14,
    localparam int PERIOD_W = 11,
    localparam int CODE_W   = 2 * HDR_BITS,
    localparam int CUT_W    = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic                       i_filled,
    input  logic      [     POS_W-1:0] i_pos,
    input  sym_t      [  WORD_PTS-1:0] i_pts,
    input  logic      [    FREQ_W-1:0] i_freq,
    input  logic      [    STEP_W-1:0] i_step,
    input  logic      [ WORD_SYMS-1:0] i_flush,
    input  logic                       i_push,
    input  logic      [     POS_W-1:0] i_start,
    input  logic      [FRAME_ID_W-1:0] i_id,
    input  logic                       i_bank,
    input  logic      [  UW_LEN_W-1:0] i_uw_len,
    input  logic                       i_pilot_en,
    input  logic      [  PERIOD_W-1:0] i_period,
    input  logic      [     LEN_W-1:0] i_length,
    input  logic      [   BEATS_W-1:0] i_beats,
    input  logic                       i_slip,
    input  logic                       i_old,
    input  logic                       i_cut,
    input  logic      [     POS_W-1:0] i_cut_pos,
    input  logic      [       IDS-1:0] i_done,
    input  logic      [       IDS-1:0] i_accept,
    input  logic      [       IDS-1:0] i_hdr_done,
    input  logic      [       IDS-1:0] i_known,
    input  logic      [    CODE_W-1:0] i_code      [IDS],
    input  sync_evt_t                  i_evt,
    input  logic      [     CUT_W-1:0] i_cut_frames,
    output logic                       o_valid,
    output sym_t      [  WORD_PTS-1:0] o_pts,
    output logic      [    FREQ_W-1:0] o_freq,
    output logic      [    STEP_W-1:0] o_step,
    output logic      [ WORD_SYMS-1:0] o_flush,
    output sym_tag_t  [ WORD_SYMS-1:0] o_tags,
    output logic      [   BEATS_W-1:0] o_beats,
    output logic      [          31:0] o_out_sym,
    output sync_evt_t                  o_evt
);

  localparam int WORD_W = WORD_PTS * 2 * SYM_W + FREQ_W + STEP_W + WORD_SYMS;
  localparam int REACH = (WORD_PTS == GW_WORD_PTS) ?
      rdm_eq_pkg::CENTRE_TAP * WORD_SYMS / WORD_PTS : 0;
  localparam int SYM_COUNT_W = $clog2(WORD_SYMS + 1);
  localparam int OWED_W = 5;
  localparam logic [OWED_W-1:0] OWED_LIMIT = OWED_W'(16);

  // word delay line, the flush flags and the timing step travel with the word
  sym_t [WORD_PTS-1:0] out_pts;
  logic [FREQ_W-1:0] out_freq;
  logic [STEP_W-1:0] out_step;
  logic [WORD_SYMS-1:0] out_flush;

  rdm_demap_sync_delay #(
      .WIDTH(WORD_W),
      .DELAY(DELAY)
  ) u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_valid),
      .i_data ({i_pts, i_freq, i_step, i_flush}),
      .o_data ({out_pts, out_freq, out_step, out_flush})
  );

  // Flush flags of the output word and of the lanes of the next word that the equalizer reads
  // for it. Only the gateway words carry T/2 points, and the telemetry build has no equalizer.
  logic [WORD_SYMS+REACH-1:0] flush_ahead;

  if (REACH > 0) begin : g_ahead
    logic [REACH-1:0] next_flush;
    logic [REACH-1:0] next_flush_r;

    rdm_demap_sync_delay #(
        .WIDTH(REACH),
        .DELAY(DELAY - 2)
    ) u_ahead_line (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_valid),
        .i_data (i_flush[REACH-1:0]),
        .o_data (next_flush)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        next_flush_r <= '0;
      end else if (i_valid) begin
        next_flush_r <= next_flush;
      end
    end

    assign flush_ahead = {next_flush_r, out_flush};
  end else begin : g_no_ahead
    assign flush_ahead = out_flush;
  end

  // tags
  sym_tag_t [WORD_SYMS-1:0] tags;
  logic     [  BEATS_W-1:0] beats;
  logic                     tag_abort;
  logic                     tag_late;
  logic     [    CUT_W-1:0] tag_cut;

  rdm_demap_sync_tag #(
      .POS_W(POS_W),
      .REACH(REACH)
  ) u_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_valid && i_filled),
      .i_pos     (i_pos),
      .i_flush   (flush_ahead),
      .i_push    (i_push),
      .i_start   (i_start),
      .i_id      (i_id),
      .i_bank    (i_bank),
      .i_uw_len  (i_uw_len),
      .i_pilot_en(i_pilot_en),
      .i_period  (i_period),
      .i_length  (i_length),
      .i_beats   (i_beats),
      .i_slip    (i_slip),
      .i_old     (i_old),
      .i_cut     (i_cut),
      .i_cut_pos (i_cut_pos),
      .i_done    (i_done),
      .i_accept  (i_accept),
      .i_hdr_done(i_hdr_done),
      .i_known   (i_known),
      .i_code    (i_code),
      .o_tags    (tags),
      .o_beats   (beats),
      .o_abort   (tag_abort),
      .o_late    (tag_late),
      .o_cut     (tag_cut)
  );

  // symbols without the flush flag of the word
  logic [SYM_COUNT_W-1:0] real_syms;

  always_comb begin
    real_syms = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      real_syms = real_syms + SYM_COUNT_W'(!out_flush[s]);
    end
  end

  logic [31:0] out_sym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sym_r <= '0;
      o_valid   <= 1'b0;
      o_flush   <= '0;
    end else begin
      o_valid <= i_valid && i_filled;
      if (i_valid) begin
        o_flush <= i_filled ? out_flush : '0;
      end
      if (i_valid && i_filled) begin
        out_sym_r <= out_sym_r + 32'(real_syms);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_pts     <= out_pts;
      o_freq    <= out_freq;
      o_step    <= out_step;
      o_tags    <= tags;
      o_beats   <= i_filled ? beats : '0;
      o_out_sym <= out_sym_r;
    end
  end

  // Events. A second slip_drop in one clock is delayed by one clock, and frames
  // dropped by cuts are owed and reported one per clock.
  logic              slip_drop_extra_r;
  logic [OWED_W-1:0] cut_owed_r;
  logic [OWED_W-1:0] cut_owed;

  assign cut_owed = cut_owed_r + OWED_W'(tag_cut) + OWED_W'(i_cut_frames);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt             <= '0;
      slip_drop_extra_r <= 1'b0;
      cut_owed_r        <= '0;
    end else begin
      o_evt <= i_evt;
      o_evt.slip_drop <= i_evt.slip_drop || slip_drop_extra_r
          || (i_valid && i_filled && tag_abort && !i_evt.slip_drop);
      o_evt.cut <= cut_owed != '0;
      slip_drop_extra_r <= (i_evt.slip_drop || slip_drop_extra_r) && i_valid && i_filled
          && tag_abort;
      cut_owed_r <= (cut_owed != '0) ? cut_owed - 1'b1 : '0;
    end
  end

`ifndef SYNTHESIS
  // decisions must reach the output stage before the symbols they label
  a_tags_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_filled) |-> !tag_late);
  a_cut_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_owed_r < OWED_LIMIT);

  // the flags taken ahead are those of the next output word
  if (REACH > 0) begin : g_ahead_check
    logic [REACH-1:0] ahead_seen_r;

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        ahead_seen_r <= g_ahead.next_flush_r;
      end
    end

    a_ahead_is_next_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_filled |-> out_flush[REACH-1:0] == ahead_seen_r);
  end
`endif

endmodule
