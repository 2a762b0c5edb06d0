module rdm_demap_sync_atan #(
    parameter int IN_W = 18,
    localparam int ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int ITER = 14;
  localparam int PER_STAGE = 2;
  localparam int STAGES = ITER / PER_STAGE;
  localparam int W = IN_W + 3;

  // arctangent of 2^-i in units of 2^-16 turn
  localparam logic [ANGLE_W-1:0] ATAN[ITER] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  logic        [   STAGES:0] valid_r;
  logic signed [      W-1:0] x_r     [STAGES+1];
  logic signed [      W-1:0] y_r     [STAGES+1];
  logic        [ANGLE_W-1:0] angle_r [STAGES+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
    end
  end

  // fold into the right half plane
  always_ff @(posedge i_clk) begin
    if (i_re[IN_W-1]) begin
      x_r[0]     <= -W'(i_re);
      y_r[0]     <= -W'(i_im);
      angle_r[0] <= 16'h8000;
    end else begin
      x_r[0]     <= W'(i_re);
      y_r[0]     <= W'(i_im);
      angle_r[0] <= '0;
    end
  end

  // vectoring iterations
  for (genvar g = 0; g < STAGES; g++) begin : g_stage
    always_ff @(posedge i_clk) begin
      logic signed [W-1:0] x;
      logic signed [W-1:0] y;
      logic signed [W-1:0] x_next;
      logic [ANGLE_W-1:0] angle;
      x     = x_r[g];
      y     = y_r[g];
      angle = angle_r[g];
      for (int i = 0; i < PER_STAGE; i++) begin
        if (!y[W-1]) begin
          x_next = x + (y >>> (g * PER_STAGE + i));
          y      = y - (x >>> (g * PER_STAGE + i));
          angle  = angle + ATAN[g*PER_STAGE+i];
        end else begin
          x_next = x - (y >>> (g * PER_STAGE + i));
          y      = y + (x >>> (g * PER_STAGE + i));
          angle  = angle - ATAN[g*PER_STAGE+i];
        end
        x = x_next;
      end
      x_r[g+1]     <= x;
      y_r[g+1]     <= y;
      angle_r[g+1] <= angle;
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_angle = $signed(angle_r[STAGES]);

`ifndef SYNTHESIS
  a_angle_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_angle));
`endif

endmodule
