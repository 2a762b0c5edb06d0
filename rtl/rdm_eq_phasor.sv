module rdm_eq_phasor
  import rdm_pkg::*;
(
    input  logic               i_clk,
    input  logic signed [15:0] i_phase,
    output sym_t               o_phasor
);

  localparam int ITERS = 14;
  localparam int WORK_W = 20;
  localparam int ANGLE_W = 18;
  localparam logic signed [WORK_W-1:0] START_X = 20'sd39797;
  localparam logic [15:0] EIGHTH = 16'h2000;

  // round(atan(2^-i) 2^18 / (2 pi)), entry 0 in the low bits
  localparam logic [ITERS*ANGLE_W-1:0] ATAN_TABLE = {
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

  // phase register
  logic [15:0] phase_r;

  always_ff @(posedge i_clk) begin
    phase_r <= $unsigned(i_phase);
  end

  // quadrant and residual angle
  logic [ 1:0] quadrant;
  logic [15:0] residual;

  assign quadrant = 2'((phase_r + EIGHTH) >> 14);
  assign residual = phase_r - {quadrant, 14'd0};

  logic signed [ WORK_W-1:0] x_r       [ITERS+1];
  logic signed [ WORK_W-1:0] y_r       [ITERS+1];
  logic signed [ANGLE_W-1:0] z_r       [ITERS+1];
  logic        [        1:0] quadrant_r[ITERS+1];

  always_ff @(posedge i_clk) begin
    x_r[0]        <= START_X;
    y_r[0]        <= '0;
    z_r[0]        <= ANGLE_W'($signed(residual)) <<< 2;
    quadrant_r[0] <= quadrant;
  end

  // rotation iterations
  for (genvar i = 0; i < ITERS; i++) begin : g_iter
    localparam logic signed [ANGLE_W-1:0] Atan = ATAN_TABLE[i*ANGLE_W+:ANGLE_W];

    always_ff @(posedge i_clk) begin
      if (!z_r[i][ANGLE_W-1]) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - Atan;
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + Atan;
      end
      quadrant_r[i+1] <= quadrant_r[i];
    end
  end

  // round and turn by the quadrant
  logic signed [WORK_W-1:0] x_round;
  logic signed [WORK_W-1:0] y_round;
  sym_t                     phasor_nxt;

  assign x_round = (x_r[ITERS] + WORK_W'(2)) >>> 2;
  assign y_round = (y_r[ITERS] + WORK_W'(2)) >>> 2;

  always_comb begin
    case (quadrant_r[ITERS])
      2'd0: begin
        phasor_nxt.re = SYM_W'(x_round);
        phasor_nxt.im = SYM_W'(y_round);
      end
      2'd1: begin
        phasor_nxt.re = SYM_W'(-y_round);
        phasor_nxt.im = SYM_W'(x_round);
      end
      2'd2: begin
        phasor_nxt.re = SYM_W'(-x_round);
        phasor_nxt.im = SYM_W'(-y_round);
      end
      default: begin
        phasor_nxt.re = SYM_W'(y_round);
        phasor_nxt.im = SYM_W'(-x_round);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_phasor <= phasor_nxt;
  end

`ifndef SYNTHESIS
  // the residual angle is at most an eighth of a turn, where the iterations converge
  a_residual_range :
  assert property (@(posedge i_clk) $signed(
      residual
  ) >= -16'sd8192 && $signed(
      residual
  ) < 16'sd8192);
`endif

endmodule
