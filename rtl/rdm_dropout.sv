module rdm_dropout
  import rdm_pkg::*;
#(
    localparam int LIMIT_W = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic     [LIMIT_W-1:0] i_limit,
    input  logic                   i_valid,
    output dropout_t               o_dropout
);

  localparam int RUN_W = LIMIT_W + 1;

  // low run since the last valid, saturating one above the largest limit
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic             armed_r;
  logic             trip;

  assign run_nxt = (run_r == {RUN_W{1'b1}}) ? run_r : run_r + 1'b1;

  // The watchdog arms on the first valid after reset or after a dropout, so an
  // input that has not started yet is never reported as lost.
  assign trip = armed_r && !i_valid && (i_limit != '0) && (run_nxt > RUN_W'(i_limit));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r            <= '0;
      armed_r          <= 1'b0;
      o_dropout.start  <= 1'b0;
      o_dropout.active <= 1'b0;
    end else begin
      o_dropout.start <= trip;
      if (i_valid) begin
        run_r            <= '0;
        armed_r          <= 1'b1;
        o_dropout.active <= 1'b0;
      end else begin
        run_r <= run_nxt;
        if (trip) begin
          armed_r          <= 1'b0;
          o_dropout.active <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_start_sets_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropout.start |-> o_dropout.active);

  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropout.start |=> !o_dropout.start);

  a_active_ends_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dropout.active && i_valid |=> !o_dropout.active);

  a_start_after_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropout.start |-> !$past(i_valid));
`endif

endmodule
