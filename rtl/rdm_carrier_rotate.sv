module rdm_carrier_rotate
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  sym_t         [ WORD_PTS-1:0]             i_pts,
    input  sym_tag_t     [WORD_SYMS-1:0]             i_tags,
    input  logic         [  BEATS_W-1:0]             i_beats,
    input  logic                                     i_miss,
    input  logic         [WORD_SYMS-1:0][      15:0] i_theta,
    input  logic         [WORD_SYMS-1:0][      15:0] i_theta_mid,
    input  logic         [WORD_SYMS-1:0][GAIN_W-1:0] i_gain,
    input  logic                                     i_gain_sat,
    input  logic                                     i_zero_ref,
    output logic                                     o_valid,
    output sym_t         [ WORD_PTS-1:0]             o_pts,
    output sym_tag_t     [WORD_SYMS-1:0]             o_tags,
    output logic         [  BEATS_W-1:0]             o_beats,
    output carrier_evt_t                             o_evt
);

  localparam int PTS_PER_SYM = WORD_PTS / WORD_SYMS;
  localparam int ROT_IN_W = 18;
  localparam int ROT_W = 22;

  // scale every rail by its gain
  logic                              sc_valid_r;
  logic signed [         32:0]       sc_re_r    [WORD_PTS];
  logic signed [         32:0]       sc_im_r    [WORD_PTS];
  logic        [ WORD_PTS-1:0][15:0] sc_angle_r;
  sym_tag_t    [WORD_SYMS-1:0]       sc_tags_r;
  logic        [  BEATS_W-1:0]       sc_beats_r;
  logic                              sc_miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_valid_r <= 1'b0;
    end else begin
      sc_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_PTS; p++) begin
      logic signed [16:0] gain;
      gain = $signed({1'b0, i_gain[p/PTS_PER_SYM]});
      sc_re_r[p] <= 33'(i_pts[p].re) * 33'(gain);
      sc_im_r[p] <= 33'(i_pts[p].im) * 33'(gain);
      sc_angle_r[p] <= (p % PTS_PER_SYM == 0) ? -i_theta[p/PTS_PER_SYM]
                                              : -i_theta_mid[p/PTS_PER_SYM];
    end
    sc_tags_r  <= i_tags;
    sc_beats_r <= i_beats;
    sc_miss_r  <= i_miss;
  end

  // round and saturate to the cordic input
  localparam logic signed [ROT_IN_W-1:0] ROT_IN_MAX = signed'({1'b0, {(ROT_IN_W - 1) {1'b1}}});
  localparam logic signed [ROT_IN_W-1:0] ROT_IN_MIN = signed'({1'b1, {(ROT_IN_W - 1) {1'b0}}});

  logic                              rt_valid_r;
  logic signed [ ROT_IN_W-1:0]       rt_re_r     [WORD_PTS];
  logic signed [ ROT_IN_W-1:0]       rt_im_r     [WORD_PTS];
  logic        [ WORD_PTS-1:0]       rt_re_sat_r;
  logic        [ WORD_PTS-1:0]       rt_im_sat_r;
  logic        [ WORD_PTS-1:0][15:0] rt_angle_r;
  sym_tag_t    [WORD_SYMS-1:0]       rt_tags_r;
  logic        [  BEATS_W-1:0]       rt_beats_r;
  logic                              rt_miss_r;

  logic signed [         21:0]       scaled_re   [WORD_PTS];
  logic signed [         21:0]       scaled_im   [WORD_PTS];

  always_comb begin
    for (int p = 0; p < WORD_PTS; p++) begin
      scaled_re[p] = 22'((34'(sc_re_r[p]) + 34'sd2048) >>> 12);
      scaled_im[p] = 22'((34'(sc_im_r[p]) + 34'sd2048) >>> 12);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r <= 1'b0;
    end else begin
      rt_valid_r <= sc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_PTS; p++) begin
      rt_re_sat_r[p] <= scaled_re[p] > 22'(ROT_IN_MAX) || scaled_re[p] < 22'(ROT_IN_MIN);
      rt_im_sat_r[p] <= scaled_im[p] > 22'(ROT_IN_MAX) || scaled_im[p] < 22'(ROT_IN_MIN);
      rt_re_r[p] <= scaled_re[p] > 22'(ROT_IN_MAX) ? ROT_IN_MAX
                  : scaled_re[p] < 22'(ROT_IN_MIN) ? ROT_IN_MIN : signed'(scaled_re[p][ROT_IN_W-1:0]);
      rt_im_r[p] <= scaled_im[p] > 22'(ROT_IN_MAX) ? ROT_IN_MAX
                  : scaled_im[p] < 22'(ROT_IN_MIN) ? ROT_IN_MIN : signed'(scaled_im[p][ROT_IN_W-1:0]);
    end
    rt_angle_r <= sc_angle_r;
    rt_tags_r  <= sc_tags_r;
    rt_beats_r <= sc_beats_r;
    rt_miss_r  <= sc_miss_r;
  end

  // derotation
  logic signed [   ROT_W-1:0] cr_x     [WORD_PTS];
  logic signed [   ROT_W-1:0] cr_y     [WORD_PTS];
  logic        [WORD_PTS-1:0] cr_valid;

  for (genvar p = 0; p < WORD_PTS; p++) begin : g_rotate
    logic [17:0] residual_unused;

    rdm_carrier_cordic #(
        .VECTORING(1'b0),
        .DATA_W   (ROT_IN_W),
        .GUARD    (2),
        .WORK_W   (ROT_W),
        .ITERS    (CORDIC_ITERS)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rt_valid_r),
        .i_x    (rt_re_r[p]),
        .i_y    (rt_im_r[p]),
        .i_angle(rt_angle_r[p]),
        .o_x    (cr_x[p]),
        .o_y    (cr_y[p]),
        .o_angle(residual_unused),
        .o_valid(cr_valid[p])
    );
  end

  // sideband alongside the rotation
  sym_tag_t [ WORD_SYMS-1:0] cr_tags_r  [CORDIC_LAT];
  logic     [   BEATS_W-1:0] cr_beats_r [CORDIC_LAT];
  logic     [CORDIC_LAT-1:0] cr_miss_r;
  logic     [  WORD_PTS-1:0] cr_re_sat_r[CORDIC_LAT];
  logic     [  WORD_PTS-1:0] cr_im_sat_r[CORDIC_LAT];

  always_ff @(posedge i_clk) begin
    cr_tags_r[0]   <= rt_tags_r;
    cr_beats_r[0]  <= rt_beats_r;
    cr_miss_r[0]   <= rt_miss_r;
    cr_re_sat_r[0] <= rt_re_sat_r;
    cr_im_sat_r[0] <= rt_im_sat_r;
    for (int m = 1; m < CORDIC_LAT; m++) begin
      cr_tags_r[m]   <= cr_tags_r[m-1];
      cr_beats_r[m]  <= cr_beats_r[m-1];
      cr_miss_r[m]   <= cr_miss_r[m-1];
      cr_re_sat_r[m] <= cr_re_sat_r[m-1];
      cr_im_sat_r[m] <= cr_im_sat_r[m-1];
    end
  end

  // output rounding

  logic [WORD_PTS-1:0] out_re_sat;
  logic [WORD_PTS-1:0] out_im_sat;
  sym_t [WORD_PTS-1:0] out_pts;
  logic [         5:0] sat_count;

  localparam logic signed [ROT_W-1:0] OUT_MAX = ROT_W'(16'sh7fff);
  localparam logic signed [ROT_W-1:0] OUT_MIN = ROT_W'(16'sh8000);

  logic signed [ROT_W-1:0] rounded_re[WORD_PTS];
  logic signed [ROT_W-1:0] rounded_im[WORD_PTS];

  always_comb begin
    sat_count = '0;
    for (int p = 0; p < WORD_PTS; p++) begin
      rounded_re[p] = (cr_x[p] + ROT_W'(3'sd2)) >>> 2;
      rounded_im[p] = (cr_y[p] + ROT_W'(3'sd2)) >>> 2;
      out_re_sat[p] = rounded_re[p] > OUT_MAX || rounded_re[p] < OUT_MIN;
      out_im_sat[p] = rounded_im[p] > OUT_MAX || rounded_im[p] < OUT_MIN;
      out_pts[p].re  = rounded_re[p] > OUT_MAX ? 16'sh7fff
                     : rounded_re[p] < OUT_MIN ? 16'sh8000 : signed'(rounded_re[p][SYM_W-1:0]);
      out_pts[p].im  = rounded_im[p] > OUT_MAX ? 16'sh7fff
                     : rounded_im[p] < OUT_MIN ? 16'sh8000 : signed'(rounded_im[p][SYM_W-1:0]);
      sat_count = sat_count + 6'(out_re_sat[p] || cr_re_sat_r[CORDIC_LAT-1][p])
                + 6'(out_im_sat[p] || cr_im_sat_r[CORDIC_LAT-1][p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_evt   <= '0;
    end else begin
      o_valid        <= cr_valid[0];
      o_evt.rot_sat  <= (cr_valid[0] ? sat_count : '0) + EVT_W'(i_gain_sat);
      o_evt.ref_miss <= cr_valid[0] && cr_miss_r[CORDIC_LAT-1];
      o_evt.zero_ref <= i_zero_ref;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pts   <= out_pts;
    o_tags  <= cr_tags_r[CORDIC_LAT-1];
    o_beats <= cr_beats_r[CORDIC_LAT-1];
  end

`ifndef SYNTHESIS
  // the rotation lanes run in step
  a_rotate_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cr_valid == '0 || cr_valid == '1);
`endif

endmodule
