module rdm_front_agc
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_override,
    input  logic              i_freeze,
    input  logic  [EST_W-1:0] i_load,
    input  logic  [      3:0] i_shift,
    input  logic  [EST_W-1:0] i_target,
    input  logic              i_valid,
    input  cplx_t [LANES-1:0] i_vec,
    output logic  [EST_W-1:0] o_gain,
    output logic              o_fade,
    output logic              o_loud,
    output logic              o_low,
    output logic              o_hold_end,
    output logic              o_sat
);

  localparam int LOG_LANES = $clog2(LANES);
  localparam int SQ_W = 2 * SMP_W;
  localparam int TERMS = 2 * LANES;
  localparam int POWER_W = SQ_W + LOG_LANES + 1;
  localparam int TARGET_SHIFT = 7 + LOG_LANES;
  localparam int ERR_W = POWER_W + 1;
  localparam int FADE_SHIFT = 8;
  localparam int SETTLE_SHIFT = 4;
  localparam int FADE_W = ERR_W + FADE_SHIFT;
  // The in-band fade also holds the timing loop's integrator, and the timing drifts while a
  // weakened signal is still there. The hold is therefore 2^13 clocks, enough to bridge a short
  // fade, and the frames received while it lasts are closed through the level flags.
  localparam int HOLD_W = 13;
  // The level average follows the vector power with a time constant of 2^LOUD_AVG_SHIFT vectors.
  // The output is loud while that average is more than 2^LOUD_SHIFT times the target, and low
  // while it is less than the target over 2^LOW_SHIFT.
  localparam int LOUD_AVG_SHIFT = 4;
  localparam int LOUD_SHIFT = 2;
  localparam int LOW_SHIFT = 2;
  localparam int ACC_W = 32;
  localparam logic [ACC_W-1:0] ACC_RESET = {4'b0001, (ACC_W - 4)'(0)};

  // squares of the output rails
  logic signed [SQ_W-1:0] square_r       [TERMS];
  logic                   square_valid_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      square_r[2*l]   <= SQ_W'(i_vec[l].re) * SQ_W'(i_vec[l].re);
      square_r[2*l+1] <= SQ_W'(i_vec[l].im) * SQ_W'(i_vec[l].im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_valid_r <= 1'b0;
    end else begin
      square_valid_r <= i_valid;
    end
  end

  // power over the lanes
  logic                      power_valid;
  logic signed [POWER_W-1:0] power;

  rdm_front_sum #(
      .COUNT(TERMS),
      .IN_W (SQ_W)
  ) u_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(square_valid_r),
      .i_terms(square_r),
      .o_valid(power_valid),
      .o_sum  (power)
  );

  // error against the target
  logic signed [ERR_W-1:0] error_r;
  logic                    error_valid_r;
  logic signed [ERR_W-1:0] target_power;

  assign target_power = $signed(ERR_W'({i_target, TARGET_SHIFT'(0)}));

  always_ff @(posedge i_clk) begin
    error_r <= target_power - ERR_W'(power);
  end

  // fade and settled state
  logic               faint;
  logic               near_target;
  logic               level_near;
  logic               fade_r;
  logic               fade_nxt;
  logic               settled_r;
  logic               settled_nxt;
  logic [ HOLD_W-1:0] hold_r;
  logic [ HOLD_W-1:0] hold_nxt;
  logic [POWER_W-1:0] level_r;

  assign faint = (FADE_W'(power) <<< FADE_SHIFT) < FADE_W'(target_power);
  assign near_target = (FADE_W'(power) <<< SETTLE_SHIFT) >= FADE_W'(target_power);
  assign level_near = ($signed(FADE_W'({1'b0, level_r})) <<< SETTLE_SHIFT) >= FADE_W'(target_power);

  // A faint vector is taken as a fade with valid high only once the loop has settled, so a weak
  // signal is still acquired from reset. The hold ends after 2^HOLD_W clocks, after which the
  // loop winds up again, so that a level drop that outlasts a fade is still acquired. Only a
  // near vector ends a fade early, because single vectors of a narrowband signal 20 to 30 dB down
  // rise above the faint level now and then. The loop settles on the level average, because
  // single vectors of a weak signal come near long before its level does.
  always_comb begin
    fade_nxt    = fade_r;
    settled_nxt = settled_r;
    hold_nxt    = hold_r;
    if (fade_r) begin
      if (&hold_r) begin
        fade_nxt    = 1'b0;
        settled_nxt = 1'b0;
        hold_nxt    = '0;
      end else begin
        hold_nxt = hold_r + 1'b1;
      end
    end
    if (power_valid) begin
      if (faint) begin
        fade_nxt = settled_nxt;
      end else if (!fade_r || near_target) begin
        fade_nxt    = 1'b0;
        settled_nxt = settled_nxt || level_near;
        hold_nxt    = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fade_r    <= 1'b0;
      settled_r <= 1'b0;
      hold_r    <= '0;
    end else begin
      fade_r    <= fade_nxt;
      settled_r <= settled_nxt;
      hold_r    <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
    end else begin
      error_valid_r <= power_valid;
    end
  end

  // gain accumulator
  logic        [ACC_W-1:0] acc_r;
  logic        [ACC_W-1:0] acc_nxt;
  logic                    sat_r;
  logic                    sat_nxt;
  logic signed [ERR_W-1:0] inc;
  logic signed [ACC_W+1:0] sum;

  assign inc = error_r >>> i_shift;
  assign sum = $signed({2'b00, acc_r}) + (ACC_W + 2)'(inc);

  always_comb begin
    acc_nxt = acc_r;
    sat_nxt = 1'b0;
    if (i_override) begin
      acc_nxt = {i_load, (ACC_W - EST_W)'(0)};
    end else if (!i_freeze && error_valid_r && !fade_r) begin
      if (sum[ACC_W+1]) begin
        acc_nxt = '0;
        sat_nxt = 1'b1;
      end else if (sum[ACC_W]) begin
        acc_nxt = '1;
        sat_nxt = 1'b1;
      end else begin
        acc_nxt = sum[ACC_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= ACC_RESET;
      sat_r <= 1'b0;
    end else begin
      acc_r <= acc_nxt;
      sat_r <= sat_nxt;
    end
  end

  // Loud output: a gain wound up in a long fade, or a level step up, leaves the output far above
  // the target until the loop has come down, and a timing detector driven by it has many times
  // its programmed gain. The flag tells the timing loop to hold. A frozen or overridden gain is
  // the user's, so it raises no flag.
  logic                      loud_r;
  logic                      low_r;
  logic signed [POWER_W+1:0] level_diff;

  assign level_diff = (POWER_W + 2)'(power) - (POWER_W + 2)'($signed({1'b0, level_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      loud_r  <= 1'b0;
      low_r   <= 1'b0;
    end else begin
      if (power_valid) begin
        level_r <= POWER_W'(
            $unsigned((POWER_W + 2)'($signed({1'b0, level_r})) + (level_diff >>> LOUD_AVG_SHIFT)));
      end
      loud_r <= $signed(FADE_W'({1'b0, level_r})) > (FADE_W'(target_power) <<< LOUD_SHIFT);
      low_r  <= ($signed(FADE_W'({1'b0, level_r})) <<< LOW_SHIFT) < FADE_W'(target_power);
    end
  end

  assign o_gain = acc_r[ACC_W-1-:EST_W];
  assign o_fade = fade_r;
  assign o_loud = loud_r && !i_override && !i_freeze;
  assign o_low = low_r && !i_override && !i_freeze;
  assign o_sat = sat_r;
  assign o_hold_end = fade_r && &hold_r;

`ifndef SYNTHESIS
  initial begin
    assert (ERR_W <= ACC_W)
    else $fatal(1, "rdm_front_agc error wider than the accumulator");
  end

  property p_power_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) power_valid |-> power >= 0;
  endproperty
  a_power_in_range :
  assert property (p_power_in_range);

  property p_fade_holds;
    @(posedge i_clk) disable iff (!i_rst_n) error_valid_r && fade_r && !i_override |=> $stable(
        acc_r
    );
  endproperty
  a_fade_holds :
  assert property (p_fade_holds);

  property p_fade_settled;
    @(posedge i_clk) disable iff (!i_rst_n) fade_r |-> settled_r;
  endproperty
  a_fade_settled :
  assert property (p_fade_settled);

  property p_hold_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) fade_r && &hold_r |=> !fade_r;
  endproperty
  a_hold_bounded :
  assert property (p_hold_bounded);

  property p_low_not_loud;
    @(posedge i_clk) disable iff (!i_rst_n) !(low_r && loud_r);
  endproperty
  a_low_not_loud :
  assert property (p_low_not_loud);
`endif

endmodule
