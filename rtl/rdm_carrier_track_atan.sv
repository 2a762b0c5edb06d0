module rdm_carrier_track_atan
  import rdm_carrier_track_pkg::*;
#(
    parameter  int DATA_W = UW_SUM_W,
    localparam int STAGES = ATAN_STEPS / 2
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_x,
    input  logic signed [DATA_W-1:0] i_y,
    output logic                     o_valid,
    output logic        [TURN_W-1:0] o_angle
);

  localparam int WORK_W = DATA_W + 3;
  localparam logic [ANGLE_W-1:0] HALF_TURN = 18'h20000;
  localparam logic [ANGLE_W-1:0] ROUND = 18'd2;

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [ANGLE_W-1:0]       z;
  } vec_t;

  // one micro-rotation towards the positive real axis
  function automatic vec_t step(input vec_t v, input int i);
    vec_t n;
    if (!v.y[WORK_W-1]) begin
      n.x = v.x + (v.y >>> i);
      n.y = v.y - (v.x >>> i);
      n.z = v.z + ATAN_TABLE[i];
    end else begin
      n.x = v.x - (v.y >>> i);
      n.y = v.y + (v.x >>> i);
      n.z = v.z - ATAN_TABLE[i];
    end
    return n;
  endfunction

  // stage 0: fold the left half plane by half a turn
  vec_t              vec_r   [STAGES+1];
  logic [STAGES+1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (i_x[DATA_W-1]) begin
      vec_r[0].x <= -WORK_W'(i_x);
      vec_r[0].y <= -WORK_W'(i_y);
      vec_r[0].z <= HALF_TURN;
    end else begin
      vec_r[0].x <= WORK_W'(i_x);
      vec_r[0].y <= WORK_W'(i_y);
      vec_r[0].z <= '0;
    end
  end

  // two iterations per stage
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      vec_r[s+1] <= step(step(vec_r[s], 2 * s), 2 * s + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES:0], i_valid};
    end
  end

  // angle in units of 2^-16 turn, rounded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded = vec_r[STAGES].z + ROUND;

  always_ff @(posedge i_clk) begin
    o_angle <= rounded[ANGLE_W-1:ANGLE_W-TURN_W];
  end

  assign o_valid = valid_r[STAGES+1];

`ifndef SYNTHESIS
  // the folded vector stays in the right half plane
  a_right_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES] |-> !vec_r[STAGES].x[WORK_W-1]);
`endif

endmodule
