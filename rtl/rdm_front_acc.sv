module rdm_front_acc
  import rdm_pkg::*;
#(
    parameter int STAT_W = 20
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_override,
    input  logic                     i_freeze,
    input  logic signed [ EST_W-1:0] i_load,
    input  logic        [       3:0] i_shift,
    input  logic                     i_valid,
    input  logic                     i_jump,
    input  logic signed [ EST_W-1:0] i_jump_value,
    input  logic signed [STAT_W-1:0] i_stat,
    output logic signed [ EST_W-1:0] o_estimate,
    output logic                     o_sat
);

  localparam int ACC_W = 32;
  localparam int GAIN_SHIFT = 8;
  localparam int INC_W = STAT_W + GAIN_SHIFT;
  localparam logic signed [ACC_W:0] ACC_MAX = $signed({2'b00, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [ACC_W:0] ACC_MIN = $signed({2'b11, {(ACC_W - 1) {1'b0}}});

  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W-1:0] acc_nxt;
  logic                    sat_r;
  logic                    sat_nxt;
  logic signed [INC_W-1:0] inc;
  logic signed [  ACC_W:0] addend;
  logic signed [  ACC_W:0] sum;

  // increment or jump, and clamp
  assign inc = $signed({i_stat, GAIN_SHIFT'(0)}) >>> i_shift;
  assign addend = i_jump ? (ACC_W + 1)'(i_jump_value) <<< (ACC_W - EST_W) : (ACC_W + 1)'(inc);
  assign sum = (ACC_W + 1)'(acc_r) + addend;

  always_comb begin
    acc_nxt = acc_r;
    sat_nxt = 1'b0;
    if (i_override) begin
      acc_nxt = $signed({i_load, (ACC_W - EST_W)'(0)});
    end else if (i_jump || (!i_freeze && i_valid)) begin
      if (sum > ACC_MAX) begin
        acc_nxt = ACC_W'(ACC_MAX);
        sat_nxt = 1'b1;
      end else if (sum < ACC_MIN) begin
        acc_nxt = ACC_W'(ACC_MIN);
        sat_nxt = 1'b1;
      end else begin
        acc_nxt = ACC_W'(sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      sat_r <= 1'b0;
    end else begin
      acc_r <= acc_nxt;
      sat_r <= sat_nxt;
    end
  end

  assign o_estimate = EST_W'(acc_r >>> (ACC_W - EST_W));
  assign o_sat      = sat_r;

`ifndef SYNTHESIS
  initial begin
    assert (INC_W <= ACC_W)
    else $fatal(1, "rdm_front_acc statistic too wide");
  end

  property p_no_stat_x;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
        i_stat
    );
  endproperty
  a_no_stat_x :
  assert property (p_no_stat_x);
`endif

endmodule
