module rdm_eq_error
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  sym_t       [            WORD_SYMS-1:0] i_syms,
    input  sym_tag_t   [            WORD_SYMS-1:0] i_tags,
    input  frame_cfg_t [                      1:0] i_frame_cfg,
    input  logic       [                     15:0] i_ring1,
    input  logic       [                     15:0] i_ring2,
    input  sym_t                                   i_phasor,
    input  logic       [                     15:0] i_radius,
    input  logic                                   i_dd,
    output logic                                   o_valid,
    output errs_t                                  o_err,
    output logic                                   o_dd,
    output logic       [$clog2(4*WORD_SYMS+1)-1:0] o_sat
);

  localparam int STAGES = 8;
  localparam int SQ_W = 2 * SYM_W;
  localparam int DIFF_W = 21;
  localparam int CMA_W = SYM_W + DIFF_W;
  localparam int ROT_W = 2 * SYM_W + 1;
  localparam int Z_W = SYM_W + 1;
  localparam int U_W = SYM_W + 2;
  localparam int BACK_W = U_W + SYM_W + 1;
  localparam int SAT_CNT_W = $clog2(4 * WORD_SYMS + 1);
  // unique-word, header and pilot symbols have unit modulus whatever the data constellation
  localparam logic [15:0] UNIT_RADIUS = 16'd4096;

  typedef logic [SQ_W-1:0] sq_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [CMA_W-1:0] cma_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [BACK_W-1:0] back_t;

  // valid chain, T + 9 to T + 16
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // adapting symbols and slicer modulation
  logic [WORD_SYMS-1:0] mask;
  logic [WORD_SYMS-1:0] data;
  mod_e [WORD_SYMS-1:0] mods;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      mask[s] = i_tags[s].field inside {FLD_UW, FLD_HDR, FLD_PILOT, FLD_DATA};
      data[s] = i_tags[s].field == FLD_DATA;
      mods[s] = i_tags[s].field == FLD_DATA ? i_frame_cfg[i_tags[s].bank].modulation : MOD_QPSK;
    end
  end

  logic [WORD_SYMS-1:0] mask_r[STAGES];
  logic [WORD_SYMS-1:0] data_r[2];
  mod_e [WORD_SYMS-1:0] mods_r[3];

  always_ff @(posedge i_clk) begin
    mask_r[0] <= mask;
    for (int i = 1; i < STAGES; i++) begin
      mask_r[i] <= mask_r[i-1];
    end
    data_r[0] <= data;
    data_r[1] <= data_r[0];
    mods_r[0] <= mods;
    mods_r[1] <= mods_r[0];
    mods_r[2] <= mods_r[1];
  end

  // cma: squares, modulus, difference, product, rounding
  sq_t   [WORD_SYMS-1:0]       sq_re_r;
  sq_t   [WORD_SYMS-1:0]       sq_im_r;
  sq_t   [WORD_SYMS-1:0]       modulus_r;
  diff_t [WORD_SYMS-1:0]       diff_r;
  cma_t  [WORD_SYMS-1:0]       cma_re_r;
  cma_t  [WORD_SYMS-1:0]       cma_im_r;
  sym_t  [WORD_SYMS-1:0]       y_r       [3];

  logic  [WORD_SYMS-1:0][15:0] radius;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      radius[s] = data_r[1][s] ? i_radius : UNIT_RADIUS;
    end
  end

  always_ff @(posedge i_clk) begin
    y_r[0] <= i_syms;
    y_r[1] <= y_r[0];
    y_r[2] <= y_r[1];
    for (int s = 0; s < WORD_SYMS; s++) begin
      sq_re_r[s]   <= $unsigned(SQ_W'(i_syms[s].re) * SQ_W'(i_syms[s].re));
      sq_im_r[s]   <= $unsigned(SQ_W'(i_syms[s].im) * SQ_W'(i_syms[s].im));
      modulus_r[s] <= sq_re_r[s] + sq_im_r[s];
      diff_r[s]    <= $signed(DIFF_W'(modulus_r[s] >> 12)) - $signed(DIFF_W'(radius[s]));
      cma_re_r[s]  <= CMA_W'(y_r[2][s].re) * CMA_W'(diff_r[s]);
      cma_im_r[s]  <= CMA_W'(y_r[2][s].im) * CMA_W'(diff_r[s]);
    end
  end

  function automatic logic [ERR_W:0] round_sat(input logic signed [47:0] value, input int shift);
    logic signed [47:0] rounded;
    rounded = (value + (48'sd1 <<< (shift - 1))) >>> shift;
    if (rounded > 48'sd2047) begin
      return {1'b1, 12'sd2047};
    end
    if (rounded < -48'sd2048) begin
      return {1'b1, -12'sd2048};
    end
    return {1'b0, rounded[ERR_W-1:0]};
  endfunction

  err_t [WORD_SYMS-1:0] cma_err_r[4];
  logic [WORD_SYMS-1:0] cma_sat_r[4];
  err_t [WORD_SYMS-1:0] cma_err;
  logic [WORD_SYMS-1:0] cma_sat;

  logic [WORD_SYMS-1:0] cma_sat_im;
  logic [WORD_SYMS-1:0] cma_sat_im_r[4];

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      {cma_sat[s], cma_err[s].re}    = round_sat(48'(cma_re_r[s]), 14);
      {cma_sat_im[s], cma_err[s].im} = round_sat(48'(cma_im_r[s]), 14);
    end
  end

  always_ff @(posedge i_clk) begin
    cma_err_r[0]    <= cma_err;
    cma_sat_r[0]    <= cma_sat;
    cma_sat_im_r[0] <= cma_sat_im;
    for (int i = 1; i < 4; i++) begin
      cma_err_r[i]    <= cma_err_r[i-1];
      cma_sat_r[i]    <= cma_sat_r[i-1];
      cma_sat_im_r[i] <= cma_sat_im_r[i-1];
    end
  end

  // dd: rotation by minus the tracking phase
  rot_t [WORD_SYMS-1:0] rot_a_r;
  rot_t [WORD_SYMS-1:0] rot_b_r;
  rot_t [WORD_SYMS-1:0] rot_c_r;
  rot_t [WORD_SYMS-1:0] rot_d_r;
  rot_t [WORD_SYMS-1:0] rot_re_r;
  rot_t [WORD_SYMS-1:0] rot_im_r;
  sym_t                 phasor_r [6];

  always_ff @(posedge i_clk) begin
    phasor_r[0] <= i_phasor;
    for (int i = 1; i < 6; i++) begin
      phasor_r[i] <= phasor_r[i-1];
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      rot_a_r[s]  <= ROT_W'(i_syms[s].re) * ROT_W'(i_phasor.re);
      rot_b_r[s]  <= ROT_W'(i_syms[s].im) * ROT_W'(i_phasor.im);
      rot_c_r[s]  <= ROT_W'(i_syms[s].im) * ROT_W'(i_phasor.re);
      rot_d_r[s]  <= ROT_W'(i_syms[s].re) * ROT_W'(i_phasor.im);
      rot_re_r[s] <= rot_a_r[s] + rot_b_r[s];
      rot_im_r[s] <= rot_c_r[s] - rot_d_r[s];
    end
  end

  // rotated symbol, exact, and its saturated copy for the slicer
  z_t   [WORD_SYMS-1:0] z_re_r      [3];
  z_t   [WORD_SYMS-1:0] z_im_r      [3];
  sym_t [WORD_SYMS-1:0] slicer_in_r;
  logic [WORD_SYMS-1:0] zsat_re_r   [6];
  logic [WORD_SYMS-1:0] zsat_im_r   [6];

  function automatic logic signed [Z_W-1:0] rotate_round(input logic signed [ROT_W-1:0] value);
    return Z_W'((value + ROT_W'(1 << 13)) >>> 14);
  endfunction

  function automatic logic signed [SYM_W-1:0] clamp16(input logic signed [Z_W-1:0] value);
    if (value > Z_W'(32767)) return 16'sd32767;
    if (value < -Z_W'(32768)) return -16'sd32768;
    return $signed(value[SYM_W-1:0]);
  endfunction

  z_t [WORD_SYMS-1:0] z_re;
  z_t [WORD_SYMS-1:0] z_im;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      z_re[s] = rotate_round(rot_re_r[s]);
      z_im[s] = rotate_round(rot_im_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    z_re_r[0] <= z_re;
    z_im_r[0] <= z_im;
    for (int s = 0; s < WORD_SYMS; s++) begin
      slicer_in_r[s].re <= clamp16(z_re[s]);
      slicer_in_r[s].im <= clamp16(z_im[s]);
      zsat_re_r[0][s]   <= z_re[s] > Z_W'(32767) || z_re[s] < -Z_W'(32768);
      zsat_im_r[0][s]   <= z_im[s] > Z_W'(32767) || z_im[s] < -Z_W'(32768);
    end
    z_re_r[1] <= z_re_r[0];
    z_im_r[1] <= z_im_r[0];
    z_re_r[2] <= z_re_r[1];
    z_im_r[2] <= z_im_r[1];
    for (int i = 1; i < 6; i++) begin
      zsat_re_r[i] <= zsat_re_r[i-1];
      zsat_im_r[i] <= zsat_im_r[i-1];
    end
  end

  // decisions, SLICER_LAT clocks after the slicer input
  sym_t [WORD_SYMS-1:0] decision;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_slicer
    rdm_slicer u_slicer (
        .i_clk  (i_clk),
        .i_sym  (slicer_in_r[s]),
        .i_mod  (mods_r[2][s]),
        .i_ring1(i_ring1),
        .i_ring2(i_ring2),
        .o_dec  (decision[s])
    );
  end

  // dd: error and rotation back
  u_t    [WORD_SYMS-1:0] u_re_r;
  u_t    [WORD_SYMS-1:0] u_im_r;
  back_t [WORD_SYMS-1:0] back_a_r;
  back_t [WORD_SYMS-1:0] back_b_r;
  back_t [WORD_SYMS-1:0] back_c_r;
  back_t [WORD_SYMS-1:0] back_d_r;
  back_t [WORD_SYMS-1:0] back_re_r;
  back_t [WORD_SYMS-1:0] back_im_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      u_re_r[s]    <= U_W'(z_re_r[2][s]) - U_W'(decision[s].re);
      u_im_r[s]    <= U_W'(z_im_r[2][s]) - U_W'(decision[s].im);
      back_a_r[s]  <= BACK_W'(u_re_r[s]) * BACK_W'(phasor_r[5].re);
      back_b_r[s]  <= BACK_W'(u_im_r[s]) * BACK_W'(phasor_r[5].im);
      back_c_r[s]  <= BACK_W'(u_im_r[s]) * BACK_W'(phasor_r[5].re);
      back_d_r[s]  <= BACK_W'(u_re_r[s]) * BACK_W'(phasor_r[5].im);
      back_re_r[s] <= back_a_r[s] - back_b_r[s];
      back_im_r[s] <= back_c_r[s] + back_d_r[s];
    end
  end

  // error select
  errs_t                 err_nxt;
  logic  [SAT_CNT_W-1:0] sat_nxt;

  always_comb begin
    err_nxt = '0;
    sat_nxt = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic [ERR_W:0] dd_re;
      logic [ERR_W:0] dd_im;
      dd_re = round_sat(48'(back_re_r[s]), 16);
      dd_im = round_sat(48'(back_im_r[s]), 16);
      if (mask_r[STAGES-1][s]) begin
        if (i_dd) begin
          err_nxt[s].re = $signed(dd_re[ERR_W-1:0]);
          err_nxt[s].im = $signed(dd_im[ERR_W-1:0]);
          sat_nxt = sat_nxt + SAT_CNT_W'(dd_re[ERR_W]) + SAT_CNT_W'(dd_im[ERR_W])
              + SAT_CNT_W'(zsat_re_r[5][s]) + SAT_CNT_W'(zsat_im_r[5][s]);
        end else begin
          err_nxt[s] = cma_err_r[3][s];
          sat_nxt = sat_nxt + SAT_CNT_W'(cma_sat_r[3][s]) + SAT_CNT_W'(cma_sat_im_r[3][s]);
        end
      end
    end
  end

  // the error leaves unregistered, the store of the update stage is its register
  logic [SAT_CNT_W-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= valid_r[STAGES-1] ? sat_nxt : '0;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_err   = err_nxt;
  assign o_dd    = i_dd;
  assign o_sat   = sat_r;

`ifndef SYNTHESIS
  a_sat_only_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(o_valid) |-> o_sat == '0);
  a_sat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_sat) <= 4 * WORD_SYMS);
`endif

endmodule
