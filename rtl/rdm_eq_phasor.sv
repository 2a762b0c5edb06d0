module rdm_eq_phasor
  import rdm_pkg::*;
  import rdm_carrier_track_pkg::*;
(
    input  logic               i_clk,
    input  logic signed [15:0] i_phase,
    output sym_t               o_phasor
);

  localparam logic [TURN_W-1:0] CELL_ROUND = 16'd32;

  // the tracking section's quarter-wave table, so that both turn a word alike
  logic        [  TURN_W-1:0] rounded;
  logic        [  CELL_W-1:0] table_cell;
  logic        [         1:0] quadrant;
  logic signed [PHASOR_W-1:0] cell_cos;
  logic signed [PHASOR_W-1:0] cell_sin;

  assign rounded    = $unsigned(i_phase) + CELL_ROUND;
  assign quadrant   = rounded[TURN_W-1-:2];
  assign table_cell = rounded[TURN_W-3-:CELL_W];
  assign cell_cos   = $signed(PHASOR_COS[table_cell]);
  assign cell_sin   = $signed(PHASOR_SIN[table_cell]);

  always_ff @(posedge i_clk) begin
    case (quadrant)
      2'd0: begin
        o_phasor.re <= cell_cos;
        o_phasor.im <= cell_sin;
      end
      2'd1: begin
        o_phasor.re <= -cell_sin;
        o_phasor.im <= cell_cos;
      end
      2'd2: begin
        o_phasor.re <= -cell_cos;
        o_phasor.im <= -cell_sin;
      end
      default: begin
        o_phasor.re <= cell_sin;
        o_phasor.im <= -cell_cos;
      end
    endcase
  end

  // the low six bits only round the phase to a table table_cell
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_bits = ^rounded[TURN_W-3-CELL_W:0];

`ifndef SYNTHESIS
  a_unit_phasor :
  assert property (@(posedge i_clk) 1'b1 |=> o_phasor.re >= -16'sd16384 && o_phasor.re <= 16'sd16384
      && o_phasor.im >= -16'sd16384 && o_phasor.im <= 16'sd16384);
`endif

endmodule
