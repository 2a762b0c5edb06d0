module rdm_cov_top
  import rdm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_smp_valid,
    input dropout_t                   i_dropout,
    input decim_cfg_t                 i_decim,
    input decim_cfg_t                 i_shadow_decim,
    input logic                       i_commit_req,
    input sync_stat_t                 i_sync_stat,
    input sync_evt_t                  i_sync_evt,
    input logic                       i_sync_valid,
    input sym_tag_t   [WORD_SYMS-1:0] i_sync_tags,
    input logic       [WORD_SYMS-1:0] i_sync_flush
);

  // transmitted frame, position and field of the symbol peaking at channel sample t
  import "DPI-C" function int rdm_ctrl_symbol_info(
    input real t,
    output longint frame,
    output int position,
    output int field
  );

  typedef enum int {
    KIND_UNLOCKED = 0,
    KIND_DECIM    = 1,
    KIND_LOCKED   = 2
  } kind_e;

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic                   gain_r;
  logic [DECIM_SEL_W-1:0] stages_r;
  logic                   request_r;
  kind_e                  kind_r;
  field_e                 request_field_r;

  // decimation in use when frame lock is gained
  covergroup cg_decim @(negedge i_clk);
    option.per_instance = 0;
    cp_stages: coverpoint stages_r iff (gain_r && reset_seen) {
      bins stages[] = {[0 : DECIM_STAGES]};
    }
  endgroup

  // commit kind against the field leaving the synchronizer at the request
  field_e field_r;
  kind_e  kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r <= FLD_NONE;
    end else if (i_sync_valid) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (!i_sync_flush[s]) field_r <= i_sync_tags[s].field;
      end
    end
  end

  assign kind = !i_sync_stat.lock ? KIND_UNLOCKED
      : (i_shadow_decim.stages != i_decim.stages) ? KIND_DECIM : KIND_LOCKED;

  always_ff @(posedge i_clk) begin
    gain_r          <= i_rst_n && i_sync_evt.lock_gain;
    stages_r        <= i_decim.stages;
    request_r       <= i_rst_n && i_commit_req;
    kind_r          <= kind;
    request_field_r <= field_r;
  end

  covergroup cg_commit @(negedge i_clk);
    option.per_instance = 0;
    cp_kind: coverpoint kind_r iff (request_r && reset_seen) {
      bins unlocked = {KIND_UNLOCKED};
      bins decim = {KIND_DECIM};
      bins locked = {KIND_LOCKED};
    }
    cp_field: coverpoint request_field_r iff (request_r && reset_seen) {
      bins none = {FLD_NONE};
      bins uw = {FLD_UW};
      bins header = {FLD_HDR};
      bins data = {FLD_DATA};
      bins pilot = {FLD_PILOT};
    }
    x_kind_field: cross cp_kind, cp_field;
  endgroup

  // Field of the transmitted frame that a dropout hits, read from the channel model. The
  // synchronizer removes or retags the frame at a cut, so its output cannot show the field.
  // The sample count is read at the falling edge after each valid vector, when the model has
  // produced exactly that vector, so it is the index of the first sample not received.
  covergroup cg_dropout with function sample (int field);
    option.per_instance = 0;
    cp_field: coverpoint field {
      bins uw = {FLD_UW};
      bins header = {FLD_HDR};
      bins data = {FLD_DATA};
      bins pilot = {FLD_PILOT};
    }
  endgroup

  cg_decim   decim_cov = new;
  cg_commit  commit_cov = new;
  cg_dropout dropout_cov = new;

  longint next_sample;
  logic   dropout_start_r;

  always_ff @(posedge i_clk) begin
    dropout_start_r <= i_rst_n && i_dropout.start;
  end

  always @(negedge i_clk) begin
    if (i_rst_n && i_smp_valid) next_sample = rdm_tb_pkg::rdm_dpi_samples();
    if (dropout_start_r && reset_seen) begin
      longint frame;
      int     position;
      int     field;
      if (rdm_ctrl_symbol_info(real'(next_sample), frame, position, field) != 0) begin
        dropout_cov.sample(field);
      end
    end
  end

endmodule

bind rdm_top rdm_cov_top u_cov_top (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_smp_valid   (i_smp_valid),
    .i_dropout     (dropout),
    .i_decim       (decim_cfg),
    .i_shadow_decim(shadow_decim),
    .i_commit_req  (commit_req),
    .i_sync_stat   (sync_stat),
    .i_sync_evt    (sync_evt),
    .i_sync_valid  (sync_valid),
    .i_sync_tags   (sync_tags),
    .i_sync_flush  (sync_flush)
);
