module rdm_carrier_cordic #(
    parameter bit VECTORING = 1'b0,
    parameter int DATA_W = 18,
    parameter int GUARD = 2,
    parameter int WORK_W = 22,
    parameter int ITERS = 14,
    localparam int ANGLE_W = 18
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic        [       15:0] i_angle,
    output logic signed [ WORK_W-1:0] o_x,
    output logic signed [ WORK_W-1:0] o_y,
    output logic        [ANGLE_W-1:0] o_angle,
    output logic                      o_valid
);

  localparam logic [15:0] EIGHTH = 16'h2000;

  // round(atan(2^-i) 2^18 / (2 pi)), entry 0 in the low bits
  localparam int TABLE_STEPS = 14;
  localparam logic [TABLE_STEPS*ANGLE_W-1:0] ATAN_TABLE = {
    18'd5,
    18'd10,
    18'd20,
    18'd41,
    18'd81,
    18'd163,
    18'd326,
    18'd652,
    18'd1303,
    18'd2604,
    18'd5188,
    18'd10221,
    18'd19344,
    18'd32768
  };

  if (ITERS > TABLE_STEPS) begin : g_table_check
    $error("rdm_carrier_cordic: ITERS exceeds the arctangent table");
  end

  // pre-rotation
  logic signed [ WORK_W-1:0] x_ext;
  logic signed [ WORK_W-1:0] y_ext;
  logic signed [ WORK_W-1:0] x_pre;
  logic signed [ WORK_W-1:0] y_pre;
  logic        [ANGLE_W-1:0] z_pre;
  logic        [        1:0] quadrant;
  logic        [       15:0] residual;

  assign x_ext = WORK_W'(i_x) <<< GUARD;
  assign y_ext = WORK_W'(i_y) <<< GUARD;
  assign quadrant = 2'((i_angle + EIGHTH) >> 14);
  assign residual = i_angle - {quadrant, 14'd0};

  always_comb begin
    if (VECTORING) begin
      if (x_ext < 0) begin
        x_pre = -x_ext;
        y_pre = -y_ext;
        z_pre = ANGLE_W'(1) << (ANGLE_W - 1);
      end else begin
        x_pre = x_ext;
        y_pre = y_ext;
        z_pre = '0;
      end
    end else begin
      z_pre = {residual, 2'b00};
      case (quadrant)
        2'd0: begin
          x_pre = x_ext;
          y_pre = y_ext;
        end
        2'd1: begin
          x_pre = -y_ext;
          y_pre = x_ext;
        end
        2'd2: begin
          x_pre = -x_ext;
          y_pre = -y_ext;
        end
        default: begin
          x_pre = y_ext;
          y_pre = -x_ext;
        end
      endcase
    end
  end

  // iterations
  logic signed [ WORK_W-1:0] x_r[ITERS+1];
  logic signed [ WORK_W-1:0] y_r[ITERS+1];
  logic        [ANGLE_W-1:0] z_r[ITERS+1];

  always_ff @(posedge i_clk) begin
    x_r[0] <= x_pre;
    y_r[0] <= y_pre;
    z_r[0] <= z_pre;
    for (int i = 0; i < ITERS; i++) begin
      if (VECTORING ? y_r[i][WORK_W-1] : !z_r[i][ANGLE_W-1]) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - ATAN_TABLE[i*ANGLE_W+:ANGLE_W];
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + ATAN_TABLE[i*ANGLE_W+:ANGLE_W];
      end
    end
  end

  // valid pipeline
  logic [ITERS:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ITERS-1:0], i_valid};
    end
  end

  assign o_valid = valid_r[ITERS];
  assign o_x     = x_r[ITERS];
  assign o_y     = y_r[ITERS];
  assign o_angle = z_r[ITERS];

`ifndef SYNTHESIS
  if (VECTORING) begin : g_vector_check
    // the vectoring magnitude only grows
    a_magnitude :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_x[WORK_W-1]);
  end else begin : g_rotate_check
    // a rotation converges to within the last table steps
    a_converged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (signed'(o_angle) < 18'sd32 && signed'(o_angle) > -18'sd32));
  end
`endif

endmodule
