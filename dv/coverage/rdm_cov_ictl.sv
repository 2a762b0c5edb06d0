module rdm_cov_ictl
  import rdm_pkg::*;
#(
    parameter  int LANES   = GW_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1),
    localparam int TAU_W   = BASE_W + FRAC_W,
    localparam int POS_W   = BASE_W + 2 + FRAC_W
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_placing,
    input logic                           i_empty,
    input logic                           i_apply,
    input logic                           i_parity,
    input logic       [      COUNT_W-1:0] i_count,
    input logic       [      COUNT_W-1:0] i_split,
    input logic       [        TAU_W-1:0] i_tau,
    input logic       [        TAU_W-1:0] i_tau_next,
    input logic       [LANES:0][POS_W-1:0] i_pos
);

  localparam logic signed [TAU_W:0] ONE = (TAU_W + 1)'(1) <<< FRAC_W;

  typedef enum int {
    ETA_NEGATIVE = 0,
    ETA_UNIT     = 1,
    ETA_ABOVE    = 2
  } eta_e;

  typedef enum int {
    WRAP_INSIDE = 0,
    WRAP_LAST   = 1,
    WRAP_EDGE   = 2
  } wrap_e;

  // symbols are the on-time instants, even instant numbers counted from the parity
  int unsigned             symbols;
  logic signed [TAU_W:0]   eta;
  eta_e                    eta_case;
  wrap_e                   wrap;
  logic        [BASE_W-1:0] last_base;
  logic        [BASE_W-1:0] switch_lane;
  logic                    placed;

  assign placed = i_rst_n && i_placing && !i_empty;
  assign symbols = (int'(i_count) + int'(!i_parity)) / 2;

  // movement of the first instant from this vector to the next, in samples
  assign eta = $signed({1'b0, i_tau_next}) - $signed({1'b0, i_tau});
  assign eta_case = (eta < 0) ? ETA_NEGATIVE : (eta >= ONE) ? ETA_ABOVE : ETA_UNIT;

  always_comb begin
    last_base = '0;
    switch_lane = '0;
    for (int j = 0; j < LANES; j++) begin
      if (COUNT_W'(unsigned'(j + 1)) == i_count) last_base = i_pos[j][TAU_W-1:FRAC_W];
      if (COUNT_W'(unsigned'(j)) == i_split) switch_lane = i_pos[j][TAU_W-1:FRAC_W];
    end
  end

  assign wrap = (i_tau_next == '0) ? WRAP_EDGE
      : (last_base == BASE_W'(LANES - 1)) ? WRAP_LAST : WRAP_INSIDE;

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic        placed_r;
  logic        apply_r;
  int unsigned symbols_r;
  eta_e        eta_r;
  wrap_e       wrap_r;
  logic [BASE_W-1:0] switch_lane_r;

  always_ff @(posedge i_clk) begin
    placed_r      <= placed;
    apply_r       <= placed && i_apply;
    symbols_r     <= symbols;
    eta_r         <= eta_case;
    wrap_r        <= wrap;
    switch_lane_r <= switch_lane;
  end

  covergroup cg_place @(negedge i_clk);
    option.per_instance = 0;
    cp_symbols: coverpoint symbols_r iff (placed_r && reset_seen) {
      bins symbols[] = {[0 : LANES / 2]};
    }
    cp_eta: coverpoint eta_r iff (placed_r && reset_seen) {
      bins negative = {ETA_NEGATIVE};
      bins unit = {ETA_UNIT};
      bins above = {ETA_ABOVE};
    }
    cp_wrap: coverpoint wrap_r iff (placed_r && reset_seen) {
      bins interior = {WRAP_INSIDE};
      bins last_lane = {WRAP_LAST};
      bins on_edge = {WRAP_EDGE};
    }
    x_symbols_eta: cross cp_symbols, cp_eta;
    x_symbols_wrap: cross cp_symbols, cp_wrap;
  endgroup

  covergroup cg_switch @(negedge i_clk);
    option.per_instance = 0;
    cp_lane: coverpoint switch_lane_r iff (apply_r && reset_seen) {
      bins lane[] = {[0 : LANES - 1]};
    }
  endgroup

  cg_place  place_cov = new;
  cg_switch switch_cov = new;

endmodule

bind rdm_ictl rdm_cov_ictl #(
    .LANES(LANES)
) u_cov_ictl (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_placing (placing),
    .i_empty   (empty),
    .i_apply   (apply),
    .i_parity  (parity_r),
    .i_count   (count),
    .i_split   (split),
    .i_tau     (tau_r),
    .i_tau_next(tau_next),
    .i_pos     (pos)
);
