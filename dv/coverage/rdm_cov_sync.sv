module rdm_cov_sync
  import rdm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input frame_cfg_t [          1:0] i_frame_cfg,
    input logic                       i_valid,
    input sym_tag_t   [WORD_SYMS-1:0] i_tags,
    input logic       [WORD_SYMS-1:0] i_flush,
    input sync_stat_t                 i_stat,
    input sync_evt_t                  i_evt
);

  typedef enum int {
    EVT_UW_MISS   = 0,
    EVT_SLIP      = 1,
    EVT_SLIP_DROP = 2,
    EVT_HDR_FAIL  = 3,
    EVT_MISMATCH  = 4,
    EVT_LOCK_GAIN = 5,
    EVT_LOCK_LOSS = 6,
    EVT_CUT       = 7
  } event_e;

  typedef enum int {
    UW_16     = 0,
    UW_SHORT  = 1,
    UW_32     = 2,
    UW_LONG   = 3,
    UW_64     = 4
  } uw_e;

  // state transitions
  sync_state_e state_r;
  logic        moved;

  assign moved = i_rst_n && i_stat.state != state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SYNC_SEARCH;
    end else begin
      state_r <= i_stat.state;
    end
  end

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic        moved_r;
  sync_state_e from_r;
  sync_state_e to_r;
  sync_evt_t   evt_r;
  sync_state_e evt_state_r;

  // The events and the state change of one decision reach the port in the same clock,
  // so each event is crossed with the state at the port in its own clock.
  always_ff @(posedge i_clk) begin
    moved_r     <= moved;
    from_r      <= state_r;
    to_r        <= i_stat.state;
    evt_r       <= i_rst_n ? i_evt : '0;
    evt_state_r <= i_stat.state;
  end

  covergroup cg_transition @(negedge i_clk);
    option.per_instance = 0;
    cp_from: coverpoint from_r iff (moved_r && reset_seen) {
      bins search = {SYNC_SEARCH};
      bins acquire = {SYNC_ACQUIRE};
      bins lock = {SYNC_LOCK};
    }
    cp_to: coverpoint to_r iff (moved_r && reset_seen) {
      bins search = {SYNC_SEARCH};
      bins acquire = {SYNC_ACQUIRE};
      bins lock = {SYNC_LOCK};
    }
    x_transition: cross cp_from, cp_to;
  endgroup

  covergroup cg_event with function sample (event_e kind, sync_state_e state);
    option.per_instance = 0;
    cp_kind: coverpoint kind {
      bins uw_miss = {EVT_UW_MISS};
      bins slip = {EVT_SLIP};
      bins slip_drop = {EVT_SLIP_DROP};
      bins hdr_fail = {EVT_HDR_FAIL};
      bins hdr_mismatch = {EVT_MISMATCH};
      bins lock_gain = {EVT_LOCK_GAIN};
      bins lock_loss = {EVT_LOCK_LOSS};
      bins cut = {EVT_CUT};
    }
    cp_state: coverpoint state {
      bins search = {SYNC_SEARCH};
      bins acquire = {SYNC_ACQUIRE};
      bins lock = {SYNC_LOCK};
    }
    x_kind_state: cross cp_kind, cp_state;
  endgroup

  // frame formats at each frame start leaving the synchronizer
  logic sof_any;
  logic sof_bank;
  uw_e  uw_class;
  mod_e modulation;
  logic pilots;

  always_comb begin
    sof_any  = 1'b0;
    sof_bank = 1'b0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (i_tags[s].sof && !i_flush[s]) begin
        sof_any  = 1'b1;
        sof_bank = i_tags[s].bank;
      end
    end
  end

  always_comb begin
    logic [UW_LEN_W-1:0] length;
    length = i_frame_cfg[sof_bank].uw_len;
    if (length <= 7'd16) uw_class = UW_16;
    else if (length < 7'd32) uw_class = UW_SHORT;
    else if (length == 7'd32) uw_class = UW_32;
    else if (length < 7'd64) uw_class = UW_LONG;
    else uw_class = UW_64;
  end

  assign modulation = i_frame_cfg[sof_bank].modulation;
  assign pilots = i_frame_cfg[sof_bank].pilot_en;

  logic format_r;
  mod_e modulation_r;
  logic pilots_r;
  uw_e  uw_class_r;

  always_ff @(posedge i_clk) begin
    format_r     <= i_rst_n && i_valid && sof_any;
    modulation_r <= modulation;
    pilots_r     <= pilots;
    uw_class_r   <= uw_class;
  end

  covergroup cg_format @(negedge i_clk);
    option.per_instance = 0;
    cp_modulation: coverpoint modulation_r iff (format_r && reset_seen) {
      bins qpsk = {MOD_QPSK};
      bins psk8 = {MOD_8PSK};
      bins apsk16 = {MOD_16APSK};
      bins apsk32 = {MOD_32APSK};
    }
    cp_pilots: coverpoint pilots_r iff (format_r && reset_seen) {
      bins off = {1'b0};
      bins on = {1'b1};
    }
    cp_uw: coverpoint uw_class_r iff (format_r && reset_seen) {
      bins uw16 = {UW_16};
      bins uw17_31 = {UW_SHORT};
      bins uw32 = {UW_32};
      bins uw33_63 = {UW_LONG};
      bins uw64 = {UW_64};
    }
    x_format: cross cp_modulation, cp_pilots, cp_uw;
  endgroup

  cg_transition transition_cov = new;
  cg_event      event_cov = new;
  cg_format     format_cov = new;

  always @(negedge i_clk) begin
    if (reset_seen) begin
      if (evt_r.uw_miss) event_cov.sample(EVT_UW_MISS, evt_state_r);
      if (evt_r.slip) event_cov.sample(EVT_SLIP, evt_state_r);
      if (evt_r.slip_drop) event_cov.sample(EVT_SLIP_DROP, evt_state_r);
      if (evt_r.hdr_fail) event_cov.sample(EVT_HDR_FAIL, evt_state_r);
      if (evt_r.hdr_mismatch) event_cov.sample(EVT_MISMATCH, evt_state_r);
      if (evt_r.lock_gain) event_cov.sample(EVT_LOCK_GAIN, evt_state_r);
      if (evt_r.lock_loss) event_cov.sample(EVT_LOCK_LOSS, evt_state_r);
      if (evt_r.cut) event_cov.sample(EVT_CUT, evt_state_r);
    end
  end

endmodule

bind rdm_demap_sync rdm_cov_sync u_cov_sync (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_frame_cfg(i_frame_cfg),
    .i_valid    (o_valid),
    .i_tags     (o_tags),
    .i_flush    (o_flush),
    .i_stat     (o_stat),
    .i_evt      (o_evt)
);
