module rdm_front_gear #(
    parameter int SHIFT_W = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_restart,
    input  logic [SHIFT_W-1:0] i_dwell,
    input  logic [SHIFT_W-1:0] i_dc_acq_shift,
    input  logic [SHIFT_W-1:0] i_dc_track_shift,
    input  logic [SHIFT_W-1:0] i_iq_acq_shift,
    input  logic [SHIFT_W-1:0] i_iq_track_shift,
    input  logic               i_update,
    output logic [SHIFT_W-1:0] o_step,
    output logic [SHIFT_W-1:0] o_dc_shift,
    output logic [SHIFT_W-1:0] o_iq_shift,
    output logic               o_tracking
);

  localparam int SUM_W = SHIFT_W + 1;
  localparam int COUNT_W = 2 * (2 ** SHIFT_W - 1);

  logic [SHIFT_W-1:0] step_r;
  logic [SHIFT_W-1:0] step_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               tracking_r;
  logic               tracking_nxt;

  // shifts of the current step
  logic [  SUM_W-1:0] dc_sum;
  logic [  SUM_W-1:0] iq_sum;
  logic               dc_done;
  logic               iq_done;

  assign dc_sum  = SUM_W'(i_dc_acq_shift) + SUM_W'(step_r);
  assign iq_sum  = SUM_W'(i_iq_acq_shift) + SUM_W'(step_r);
  assign dc_done = dc_sum >= SUM_W'(i_dc_track_shift);
  assign iq_done = iq_sum >= SUM_W'(i_iq_track_shift);

  // step length doubles each step
  logic [  SUM_W-1:0] length_log;
  logic [COUNT_W-1:0] count_last;
  logic               step_end;

  assign length_log = SUM_W'(i_dwell) + SUM_W'(step_r);
  assign count_last = ~({COUNT_W{1'b1}} << length_log);
  assign step_end   = count_r >= count_last;

  // Tracking is kept until a restart, so that a later change of a tracking shift acts at once.
  // The step never passes 15, because an acquisition shift plus 15 reaches any tracking shift.
  always_comb begin
    step_nxt     = step_r;
    count_nxt    = count_r;
    tracking_nxt = tracking_r;
    if (i_restart) begin
      step_nxt     = '0;
      count_nxt    = '0;
      tracking_nxt = 1'b0;
    end else if (!tracking_r && dc_done && iq_done) begin
      tracking_nxt = 1'b1;
    end else if (i_update && !tracking_r) begin
      if (step_end) begin
        step_nxt  = step_r + 1'b1;
        count_nxt = '0;
      end else begin
        count_nxt = count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= '0;
      count_r    <= '0;
      tracking_r <= 1'b0;
    end else begin
      step_r     <= step_nxt;
      count_r    <= count_nxt;
      tracking_r <= tracking_nxt;
    end
  end

  assign o_step     = step_r;
  assign o_dc_shift = tracking_r || dc_done ? i_dc_track_shift : dc_sum[SHIFT_W-1:0];
  assign o_iq_shift = tracking_r || iq_done ? i_iq_track_shift : iq_sum[SHIFT_W-1:0];
  assign o_tracking = tracking_r;

`ifndef SYNTHESIS
  property p_step_by_one;
    @(posedge i_clk) disable iff (!i_rst_n) !i_restart |=> step_r == $past(
        step_r
    ) || step_r == $past(
        step_r
    ) + 1'b1;
  endproperty
  a_step_by_one :
  assert property (p_step_by_one);

  property p_tracking_holds;
    @(posedge i_clk) disable iff (!i_rst_n) tracking_r && !i_restart |=> tracking_r && $stable(
        step_r
    ) && $stable(
        count_r
    );
  endproperty
  a_tracking_holds :
  assert property (p_tracking_holds);

  property p_shifts_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_dc_shift <= i_dc_track_shift && o_iq_shift <= i_iq_track_shift;
  endproperty
  a_shifts_bounded :
  assert property (p_shifts_bounded);
`endif

endmodule
