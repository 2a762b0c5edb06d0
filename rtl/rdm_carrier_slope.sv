module rdm_carrier_slope #(
    parameter int DELTA_W = 22,
    parameter int LEN_W   = 5,
    parameter int SLOPE_W = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [DELTA_W-1:0] i_delta,
    input  logic        [       15:0] i_recip,
    input  logic        [  LEN_W-1:0] i_len,
    output logic signed [SLOPE_W-1:0] o_slope
);

  localparam int LOW_W = DELTA_W / 2;
  localparam int HIGH_W = DELTA_W - LOW_W;
  localparam int PROD_W = DELTA_W + 16;

  // split product
  logic signed [ HIGH_W-1:0] delta_high;
  logic        [  LOW_W-1:0] delta_low;
  logic signed [HIGH_W+16:0] high_prod_r;
  logic        [ LOW_W+15:0] low_prod_r;
  logic        [  LEN_W-1:0] len_d1_r;
  logic                      valid_d1_r;

  assign delta_high = signed'(i_delta[DELTA_W-1:LOW_W]);
  assign delta_low  = i_delta[LOW_W-1:0];

  always_ff @(posedge i_clk) begin
    high_prod_r <= (HIGH_W + 17)'(delta_high) * (HIGH_W + 17)'(signed'({1'b0, i_recip}));
    low_prod_r  <= (LOW_W + 16)'(delta_low) * (LOW_W + 16)'(i_recip);
    len_d1_r    <= i_len;
  end

  // recombine
  logic signed [PROD_W-1:0] prod_r;
  logic        [ LEN_W-1:0] len_d2_r;
  logic                     valid_d2_r;

  always_ff @(posedge i_clk) begin
    prod_r   <= (PROD_W'(high_prod_r) <<< LOW_W) + $signed(PROD_W'(low_prod_r));
    len_d2_r <= len_d1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d1_r <= 1'b0;
      valid_d2_r <= 1'b0;
    end else begin
      valid_d1_r <= i_valid;
      valid_d2_r <= valid_d1_r;
    end
  end

  // scale by the bit length of the distance
  logic signed [SLOPE_W-1:0] slope_r;

  always_ff @(posedge i_clk) begin
    slope_r <= SLOPE_W'(prod_r >>> (len_d2_r - LEN_W'(2'd2)));
  end

  assign o_slope = slope_r;

`ifndef SYNTHESIS
  // distances are at least 25 symbols, so the shift is never negative
  property p_slope_len;
    @(posedge i_clk) disable iff (!i_rst_n) valid_d2_r |-> len_d2_r >= LEN_W'(3'd6);
  endproperty
  a_slope_len :
  assert property (p_slope_len);
`endif

endmodule
