module rdm_demap_metric
  import rdm_pkg::*;
  import rdm_demap_apsk_pkg::*;
#(
    parameter  bit HAS_APSK = 1'b1,
    localparam int ENERGY_W = 2 * COORD_W,
    localparam int DELTA_W  = 34
) (
    input  logic                                     i_clk,
    input  sym_t                                     i_sym,
    input  mod_e                                     i_mod,
    input  quad_t                                    i_apsk16,
    input  quad_t                                    i_apsk32,
    input  logic        [QUAD_PTS-1:0][ENERGY_W-1:0] i_energy16,
    input  logic        [QUAD_PTS-1:0][ENERGY_W-1:0] i_energy32,
    output logic signed [ DELTA_W-1:0]               o_delta   [LLR_PER_SYM]
);

  localparam int POINTS = HAS_APSK ? QUAD_PTS : 2;
  localparam int MAG_W = SYM_W;
  localparam int PROD_W = MAG_W + COORD_W;
  localparam int LABEL_BITS = 3;
  localparam logic signed [DELTA_W-1:0] FAR = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam logic [ENERGY_W-1:0] QPSK_ENERGY = 30'd16773632;
  localparam logic [ENERGY_W-1:0] PSK8_ENERGY = 30'd16777280;

  // stage 1: fold into the first quadrant and pick the point set
  logic [MAG_W-1:0] x;
  logic [MAG_W-1:0] y;

  assign x = $unsigned(i_sym.re[SYM_W-1] ? -i_sym.re : i_sym.re);
  assign y = $unsigned(i_sym.im[SYM_W-1] ? -i_sym.im : i_sym.im);

  point_t                point  [POINTS];
  logic   [ENERGY_W-1:0] energy [POINTS];
  logic   [  POINTS-1:0] member;

  always_comb begin
    for (int k = 0; k < POINTS; k++) begin
      point[k].x = QPSK_COORD;
      point[k].y = QPSK_COORD;
      energy[k]  = QPSK_ENERGY;
      member[k]  = k == 0;
      case (i_mod)
        MOD_QPSK: ;
        MOD_8PSK: begin
          point[k].x = (k == 1) ? PSK8_FAR : PSK8_NEAR;
          point[k].y = (k == 1) ? PSK8_NEAR : PSK8_FAR;
          energy[k]  = PSK8_ENERGY;
          member[k]  = k < 2;
        end
        MOD_16APSK: begin
          if (HAS_APSK) begin
            point[k]  = i_apsk16[k];
            energy[k] = i_energy16[k];
            member[k] = k < 4;
          end
        end
        MOD_32APSK: begin
          if (HAS_APSK) begin
            point[k]  = i_apsk32[k];
            energy[k] = i_energy32[k];
            member[k] = 1'b1;
          end
        end
        default:  ;
      endcase
    end
  end

  logic                  neg_re_r1;
  logic                  neg_im_r1;
  mod_e                  mod_r1;
  logic   [   MAG_W-1:0] x_r1;
  logic   [   MAG_W-1:0] y_r1;
  point_t                point_r1  [POINTS];
  logic   [ENERGY_W-1:0] energy_r1 [POINTS];
  logic   [  POINTS-1:0] member_r1;

  always_ff @(posedge i_clk) begin
    neg_re_r1 <= i_sym.re[SYM_W-1];
    neg_im_r1 <= i_sym.im[SYM_W-1];
    mod_r1    <= (!HAS_APSK && i_mod[1]) ? MOD_QPSK : i_mod;
    x_r1      <= x;
    y_r1      <= y;
    point_r1  <= point;
    energy_r1 <= energy;
    member_r1 <= member;
  end

  // stage 2: correlations with every point
  logic                neg_re_r2;
  logic                neg_im_r2;
  mod_e                mod_r2;
  logic [  PROD_W-1:0] xp_r2     [POINTS];
  logic [  PROD_W-1:0] yp_r2     [POINTS];
  logic [ENERGY_W-1:0] energy_r2 [POINTS];
  logic [  POINTS-1:0] member_r2;

  always_ff @(posedge i_clk) begin
    neg_re_r2 <= neg_re_r1;
    neg_im_r2 <= neg_im_r1;
    mod_r2    <= mod_r1;
    for (int k = 0; k < POINTS; k++) begin
      xp_r2[k] <= PROD_W'(x_r1) * PROD_W'(point_r1[k].x);
      yp_r2[k] <= PROD_W'(y_r1) * PROD_W'(point_r1[k].y);
    end
    energy_r2 <= energy_r1;
    member_r2 <= member_r1;
  end

  // stage 3: distances less |y|^2, own quadrant and the two neighbours
  logic signed [DELTA_W-1:0] own_r3    [POINTS];
  logic signed [DELTA_W-1:0] flip_re_r3[POINTS];
  logic signed [DELTA_W-1:0] flip_im_r3[POINTS];
  logic                      neg_re_r3;
  logic                      neg_im_r3;
  mod_e                      mod_r3;
  logic signed [DELTA_W-1:0] energy_s  [POINTS];
  logic signed [DELTA_W-1:0] xp2       [POINTS];
  logic signed [DELTA_W-1:0] yp2       [POINTS];

  always_comb begin
    for (int k = 0; k < POINTS; k++) begin
      energy_s[k] = $signed(DELTA_W'(energy_r2[k]));
      xp2[k]      = $signed(DELTA_W'(xp_r2[k]) << 1);
      yp2[k]      = $signed(DELTA_W'(yp_r2[k]) << 1);
    end
  end

  always_ff @(posedge i_clk) begin
    neg_re_r3 <= neg_re_r2;
    neg_im_r3 <= neg_im_r2;
    mod_r3    <= mod_r2;
    for (int k = 0; k < POINTS; k++) begin
      own_r3[k]     <= member_r2[k] ? energy_s[k] - xp2[k] - yp2[k] : FAR;
      flip_re_r3[k] <= member_r2[k] ? energy_s[k] + xp2[k] - yp2[k] : FAR;
      flip_im_r3[k] <= member_r2[k] ? energy_s[k] - xp2[k] + yp2[k] : FAR;
    end
  end

  // stage 4: minima over each half of the label space, and pairs of the neighbours
  function automatic logic signed [DELTA_W-1:0] least(input logic signed [DELTA_W-1:0] a,
                                                      input logic signed [DELTA_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  function automatic logic signed [DELTA_W-1:0] metric(input logic signed [DELTA_W-1:0] m[POINTS],
                                                       input int k);
    return (k < POINTS) ? m[k] : FAR;
  endfunction

  logic signed [DELTA_W-1:0] half      [LABEL_BITS] [2];
  logic signed [DELTA_W-1:0] half_r4   [LABEL_BITS] [2];
  logic signed [DELTA_W-1:0] flip_re_r4[         2];
  logic signed [DELTA_W-1:0] flip_im_r4[         2];
  logic                      neg_re_r4;
  logic                      neg_im_r4;
  mod_e                      mod_r4;

  always_comb begin
    for (int t = 0; t < LABEL_BITS; t++) begin
      for (int v = 0; v < 2; v++) begin
        logic signed [DELTA_W-1:0] part[4];
        int n;
        n = 0;
        for (int k = 0; k < QUAD_PTS; k++) begin
          if (k[t] == v[0]) begin
            part[n] = metric(own_r3, k);
            n++;
          end
        end
        half[t][v] = least(least(part[0], part[1]), least(part[2], part[3]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    neg_re_r4 <= neg_re_r3;
    neg_im_r4 <= neg_im_r3;
    mod_r4    <= mod_r3;
    half_r4   <= half;
    for (int h = 0; h < 2; h++) begin
      flip_re_r4[h] <= least(
          least(
              metric(flip_re_r3, 4 * h), metric(flip_re_r3, 4 * h + 1)
          ),
          least(
              metric(flip_re_r3, 4 * h + 2), metric(flip_re_r3, 4 * h + 3))
      );
      flip_im_r4[h] <= least(
          least(
              metric(flip_im_r3, 4 * h), metric(flip_im_r3, 4 * h + 1)
          ),
          least(
              metric(flip_im_r3, 4 * h + 2), metric(flip_im_r3, 4 * h + 3))
      );
    end
  end

  // stage 5: nearest point overall and in each neighbouring quadrant
  logic signed [DELTA_W-1:0] half_r5    [LABEL_BITS][2];
  logic signed [DELTA_W-1:0] own_min_r5;
  logic signed [DELTA_W-1:0] flip_re_r5;
  logic signed [DELTA_W-1:0] flip_im_r5;
  logic                      neg_re_r5;
  logic                      neg_im_r5;
  mod_e                      mod_r5;

  always_ff @(posedge i_clk) begin
    neg_re_r5  <= neg_re_r4;
    neg_im_r5  <= neg_im_r4;
    mod_r5     <= mod_r4;
    half_r5    <= half_r4;
    own_min_r5 <= least(half_r4[0][0], half_r4[0][1]);
    flip_re_r5 <= least(flip_re_r4[0], flip_re_r4[1]);
    flip_im_r5 <= least(flip_im_r4[0], flip_im_r4[1]);
  end

  // stage 6: metric differences, positive when the bit is more likely 0
  logic signed [DELTA_W-1:0] lab_delta[LABEL_BITS];
  logic signed [DELTA_W-1:0] re_delta;
  logic signed [DELTA_W-1:0] im_delta;

  always_comb begin
    for (int t = 0; t < LABEL_BITS; t++) begin
      lab_delta[t] = half_r5[t][1] - half_r5[t][0];
    end
    re_delta = flip_re_r5 - own_min_r5;
    im_delta = flip_im_r5 - own_min_r5;
  end

  always_ff @(posedge i_clk) begin
    for (int b = 2; b < LLR_PER_SYM; b++) begin
      o_delta[b] <= '0;
    end
    o_delta[0] <= neg_re_r5 ? -re_delta : re_delta;
    o_delta[1] <= neg_im_r5 ? -im_delta : im_delta;
    case (mod_r5)
      MOD_QPSK: ;
      MOD_8PSK: o_delta[2] <= lab_delta[0];
      MOD_16APSK: begin
        o_delta[2] <= lab_delta[1];
        o_delta[3] <= lab_delta[0];
      end
      MOD_32APSK: begin
        o_delta[2] <= lab_delta[2];
        o_delta[3] <= lab_delta[1];
        o_delta[4] <= lab_delta[0];
      end
      default:  ;
    endcase
  end

`ifndef SYNTHESIS
  // bits beyond the modulation carry no metric
  a_unused_bits :
  assert property (@(posedge i_clk)
    mod_r5 == MOD_QPSK |=> o_delta[2] == '0 && o_delta[3] == '0 && o_delta[4] == '0);
`endif

endmodule
