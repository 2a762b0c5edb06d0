module rdm_carrier_track_rot
  import rdm_pkg::*;
  import rdm_carrier_track_pkg::*;
(
    input  logic                 i_clk,
    input  logic [   TURN_W-1:0] i_angle,
    input  logic [   TURN_W-1:0] i_angle_tail,
    input  logic [WORD_SYMS-1:0] i_tail,
    input  sym_t [WORD_SYMS-1:0] i_syms,
    output sym_t [WORD_SYMS-1:0] o_syms,
    output logic                 o_clip
);

  localparam int PROD_W = 2 * SYM_W;
  localparam int ROT_W = PROD_W + 1;
  localparam logic signed [ROT_W-1:0] ROT_HALF = ROT_W'(1 << (PHASOR_FRAC - 1));
  localparam logic signed [ROT_W-1:0] SYM_MAX = ROT_W'(32767);
  localparam logic signed [ROT_W-1:0] SYM_MIN = -ROT_W'(32768);
  localparam logic [TURN_W-1:0] CELL_ROUND = 16'd32;
  localparam logic signed [SYM_W-1:0] SYM_TOP = 16'sh7fff;
  localparam logic signed [SYM_W-1:0] SYM_BOTTOM = 16'sh8000;

  // stage 1: phasors of the two angles rounded to 1/1024 turn, the tail angle for the marked
  // symbols of a word that holds the end of one frame and the start of the next
  typedef struct packed {
    logic signed [PHASOR_W-1:0] c;
    logic signed [PHASOR_W-1:0] s;
  } phasor_t;

  function automatic phasor_t phasor(input logic [TURN_W-1:0] angle);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TURN_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CELL_W+1:0] table_cell;
    logic signed [PHASOR_W-1:0] cell_cos;
    logic signed [PHASOR_W-1:0] cell_sin;
    phasor_t p;
    rounded    = angle + CELL_ROUND;
    table_cell = rounded[TURN_W-1-:CELL_W+2];
    cell_cos   = $signed(PHASOR_COS[table_cell[CELL_W-1:0]]);
    cell_sin   = $signed(PHASOR_SIN[table_cell[CELL_W-1:0]]);
    case (table_cell[CELL_W+1:CELL_W])
      2'd0: begin
        p.c = cell_cos;
        p.s = cell_sin;
      end
      2'd1: begin
        p.c = -cell_sin;
        p.s = cell_cos;
      end
      2'd2: begin
        p.c = -cell_cos;
        p.s = -cell_sin;
      end
      default: begin
        p.c = cell_sin;
        p.s = -cell_cos;
      end
    endcase
    return p;
  endfunction

  phasor_t                     main;
  phasor_t                     tail;
  logic signed [ PHASOR_W-1:0] cos_r1  [WORD_SYMS];
  logic signed [ PHASOR_W-1:0] sin_r1  [WORD_SYMS];
  sym_t        [WORD_SYMS-1:0] syms_r1;

  assign main = phasor(i_angle);
  assign tail = phasor(i_angle_tail);

  always_ff @(posedge i_clk) begin
    syms_r1 <= i_syms;
    for (int s = 0; s < WORD_SYMS; s++) begin
      cos_r1[s] <= i_tail[s] ? tail.c : main.c;
      sin_r1[s] <= i_tail[s] ? tail.s : main.s;
    end
  end

  // stage 2: products
  logic signed [PROD_W-1:0] re_cos_r[WORD_SYMS];
  logic signed [PROD_W-1:0] im_sin_r[WORD_SYMS];
  logic signed [PROD_W-1:0] im_cos_r[WORD_SYMS];
  logic signed [PROD_W-1:0] re_sin_r[WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      re_cos_r[s] <= PROD_W'(syms_r1[s].re) * PROD_W'(cos_r1[s]);
      im_sin_r[s] <= PROD_W'(syms_r1[s].im) * PROD_W'(sin_r1[s]);
      im_cos_r[s] <= PROD_W'(syms_r1[s].im) * PROD_W'(cos_r1[s]);
      re_sin_r[s] <= PROD_W'(syms_r1[s].re) * PROD_W'(sin_r1[s]);
    end
  end

  // stage 3: y exp(-j angle), rounded half up and saturated
  function automatic logic signed [SYM_W-1:0] fit(input logic signed [ROT_W-1:0] value);
    if (value > SYM_MAX) return SYM_W'(SYM_MAX);
    if (value < SYM_MIN) return SYM_W'(SYM_MIN);
    return SYM_W'(value);
  endfunction

  logic signed [ROT_W-1:0] rot_re[WORD_SYMS];
  logic signed [ROT_W-1:0] rot_im[WORD_SYMS];
  logic [WORD_SYMS-1:0]    clip;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      rot_re[s] = (ROT_W'(re_cos_r[s]) + ROT_W'(im_sin_r[s]) + ROT_HALF) >>> PHASOR_FRAC;
      rot_im[s] = (ROT_W'(im_cos_r[s]) - ROT_W'(re_sin_r[s]) + ROT_HALF) >>> PHASOR_FRAC;
      clip[s] = rot_re[s] > SYM_MAX || rot_re[s] < SYM_MIN || rot_im[s] > SYM_MAX
                || rot_im[s] < SYM_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      o_syms[s].re <= fit(rot_re[s]);
      o_syms[s].im <= fit(rot_im[s]);
    end
    o_clip <= clip != '0;
  end

`ifndef SYNTHESIS
  function automatic logic at_limit(input sym_t [WORD_SYMS-1:0] syms);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      hit = hit | (syms[s].re == SYM_TOP) | (syms[s].re == SYM_BOTTOM) | (syms[s].im == SYM_TOP)
            | (syms[s].im == SYM_BOTTOM);
    end
    return hit;
  endfunction

  // a saturation always leaves a component at a rail
  a_clip_rail :
  assert property (@(posedge i_clk) clip != '0 |=> at_limit(o_syms));
`endif

endmodule
