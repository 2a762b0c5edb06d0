module rdm_cov_obuf
  import rdm_pkg::*;
#(
    parameter int ROWS = 256
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_tready,
    input obuf_stat_t i_stat,
    input obuf_evt_t  i_evt
);

  localparam int CAPACITY = 2 * ROWS;
  localparam int STALL_W = 12;

  typedef enum int {
    LEVEL_EMPTY   = 0,
    LEVEL_QUARTER = 1,
    LEVEL_HALF    = 2,
    LEVEL_THREE   = 3,
    LEVEL_HIGH    = 4,
    LEVEL_FULL    = 5
  } level_e;

  typedef enum int {
    STALL_ONE    = 0,
    STALL_SHORT  = 1,
    STALL_LONG   = 2,
    STALL_LIMIT  = 3,
    STALL_BEYOND = 4,
    STALL_HUGE   = 5
  } stall_e;

  level_e               band;
  int                   level;
  logic   [STALL_W-1:0] stall_r;
  stall_e               stall_class;
  logic                 stall_end;

  assign level = int'(i_stat.level);
  assign band = (level == 0) ? LEVEL_EMPTY
      : (level <= CAPACITY / 4) ? LEVEL_QUARTER
      : (level <= CAPACITY / 2) ? LEVEL_HALF
      : (level <= 3 * CAPACITY / 4) ? LEVEL_THREE
      : (level < CAPACITY) ? LEVEL_HIGH : LEVEL_FULL;

  // tready low for stall_r clocks, classed when it rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_tready) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  assign stall_end = i_rst_n && i_tready && stall_r != '0;
  assign stall_class = (stall_r == 1) ? STALL_ONE
      : (stall_r < 16) ? STALL_SHORT
      : (stall_r < 256) ? STALL_LONG
      : (stall_r == 256) ? STALL_LIMIT
      : (stall_r < 1024) ? STALL_BEYOND : STALL_HUGE;

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic   run_r;
  level_e band_r;
  logic   stall_end_r;
  stall_e stall_class_r;
  logic   drop_r;
  logic   abort_r;

  always_ff @(posedge i_clk) begin
    run_r         <= i_rst_n;
    band_r        <= band;
    stall_end_r   <= stall_end;
    stall_class_r <= stall_class;
    drop_r        <= i_rst_n && i_evt.frame_drop;
    abort_r       <= i_rst_n && i_evt.frame_abort;
  end

  covergroup cg_obuf @(negedge i_clk);
    option.per_instance = 0;
    cp_level: coverpoint band_r iff (run_r && reset_seen) {
      bins empty = {LEVEL_EMPTY};
      bins to_quarter = {LEVEL_QUARTER};
      bins to_half = {LEVEL_HALF};
      bins to_three_quarters = {LEVEL_THREE};
      bins below_full = {LEVEL_HIGH};
      bins full = {LEVEL_FULL};
    }
    cp_stall: coverpoint stall_class_r iff (stall_end_r && reset_seen) {
      bins one = {STALL_ONE};
      bins to_15 = {STALL_SHORT};
      bins to_255 = {STALL_LONG};
      bins exactly_256 = {STALL_LIMIT};
      bins to_1023 = {STALL_BEYOND};
      bins from_1024 = {STALL_HUGE};
    }
    cp_drop: coverpoint drop_r iff (run_r && reset_seen) {
      bins drop = {1'b1};
    }
    cp_abort: coverpoint abort_r iff (run_r && reset_seen) {
      bins abort = {1'b1};
    }
    cp_drop_level: coverpoint band_r iff (drop_r && reset_seen) {
      bins to_half = {LEVEL_QUARTER, LEVEL_HALF};
      bins to_three_quarters = {LEVEL_THREE};
      bins above = {LEVEL_HIGH, LEVEL_FULL};
    }
  endgroup

  cg_obuf obuf_cov = new;

endmodule

bind rdm_obuf rdm_cov_obuf #(
    .ROWS(ROWS)
) u_cov_obuf (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_tready(i_tready),
    .i_stat  (o_stat),
    .i_evt   (o_evt)
);
