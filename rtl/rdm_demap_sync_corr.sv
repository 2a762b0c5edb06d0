module rdm_demap_sync_corr
  import rdm_pkg::*;
#(
    parameter  int POS_W = 16,
    localparam int Z_W   = 12,
    localparam int SUM_W = 18,
    localparam int WIN   = 9 * WORD_SYMS,
    localparam int TAPS  = UW_MAX
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  logic        [    POS_W-1:0]            i_pos,
    input  sym_t        [WORD_SYMS-1:0]            i_y,
    input  logic        [   UW_MAX-1:0]            i_uw,
    input  logic        [ UW_LEN_W-1:0]            i_uw_len,
    input  logic        [         15:0]            i_thresh,
    output logic        [    POS_W-1:0]            o_pos,
    output logic        [WORD_SYMS-1:0]            o_pass,
    output logic        [WORD_SYMS-1:0][SUM_W-1:0] o_mag,
    output logic signed [    SUM_W-1:0]            o_dre   [WORD_SYMS],
    output logic signed [    SUM_W-1:0]            o_dim   [WORD_SYMS]
);

  localparam int PROD_W = 2 * SYM_W;
  localparam int Z_SHIFT = 16;
  localparam logic signed [Z_W-1:0] Z_MAX = $signed({1'b0, {(Z_W - 1) {1'b1}}});
  localparam logic signed [Z_W-1:0] Z_MIN = $signed({1'b1, {(Z_W - 1) {1'b0}}});

  function automatic logic signed [Z_W-1:0] sat_z(input logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] shifted;
    shifted = value >>> Z_SHIFT;
    if (shifted > (PROD_W + 1)'(Z_MAX)) begin
      return Z_MAX;
    end else if (shifted < (PROD_W + 1)'(Z_MIN)) begin
      return Z_MIN;
    end
    return $signed(shifted[Z_W-1:0]);
  endfunction

  function automatic logic [Z_W-1:0] mag_z(input logic signed [Z_W-1:0] re,
                                           input logic signed [Z_W-1:0] im);
    logic [Z_W-1:0] abs_re;
    logic [Z_W-1:0] abs_im;
    abs_re = $unsigned(re[Z_W-1] ? -re : re);
    abs_im = $unsigned(im[Z_W-1] ? -im : im);
    return (abs_re > abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
  endfunction

  // differential products
  sym_t                     last_r;
  logic signed [PROD_W-1:0] rr1_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] ii1_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] ir1_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] ri1_r  [WORD_SYMS];
  logic        [ POS_W-1:0] pos1_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_t prev;
        prev = (s == 0) ? last_r : i_y[s-1];
        rr1_r[s] <= i_y[s].re * prev.re;
        ii1_r[s] <= i_y[s].im * prev.im;
        ir1_r[s] <= i_y[s].im * prev.re;
        ri1_r[s] <= i_y[s].re * prev.im;
      end
      last_r <= i_y[WORD_SYMS-1];
      pos1_r <= i_pos;
    end
  end

  logic signed [  Z_W-1:0] zre2_r [WORD_SYMS];
  logic signed [  Z_W-1:0] zim2_r [WORD_SYMS];
  logic        [POS_W-1:0] pos2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        zre2_r[s] <= sat_z((PROD_W + 1)'(rr1_r[s]) + (PROD_W + 1)'(ii1_r[s]));
        zim2_r[s] <= sat_z((PROD_W + 1)'(ir1_r[s]) - (PROD_W + 1)'(ri1_r[s]));
      end
      pos2_r <= pos1_r;
    end
  end

  // product window, oldest first
  logic signed [  Z_W-1:0] zre_r  [WIN];
  logic signed [  Z_W-1:0] zim_r  [WIN];
  logic        [  Z_W-1:0] zmag_r [WIN];
  logic        [POS_W-1:0] pos3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int i = 0; i < WIN - WORD_SYMS; i++) begin
        zre_r[i]  <= zre_r[i+WORD_SYMS];
        zim_r[i]  <= zim_r[i+WORD_SYMS];
        zmag_r[i] <= zmag_r[i+WORD_SYMS];
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        zre_r[WIN-WORD_SYMS+s]  <= zre2_r[s];
        zim_r[WIN-WORD_SYMS+s]  <= zim2_r[s];
        zmag_r[WIN-WORD_SYMS+s] <= mag_z(zre2_r[s], zim2_r[s]);
      end
      pos3_r <= pos2_r - $unsigned(POS_W'(WIN - WORD_SYMS));
    end
  end

  // correlator taps against the differential unique word
  // A negated tap is taken as its inverse, which is one less, and the count of inverted taps is
  // added once in the second stage. The terms then keep 12 bits and the trees stay narrow.
  localparam int SUM8_W = Z_W + 3;
  localparam int SUM32_W = Z_W + 5;
  localparam int COUNT_W = $clog2(TAPS);

  logic [TAPS-1:0] tap_live;
  logic [TAPS-1:0] tap_flip;
  logic [COUNT_W-1:0] flips_re;
  logic [COUNT_W-1:0] flips_im;

  always_comb begin
    tap_live = '0;
    tap_flip = '0;
    flips_re = '0;
    flips_im = '0;
    for (int k = 1; k < TAPS; k++) begin
      tap_live[k] = $unsigned(UW_LEN_W'(k)) < i_uw_len;
      tap_flip[k] = !k[0] ^ i_uw[k] ^ i_uw[k-1];
      flips_re += COUNT_W'(tap_live[k] && tap_flip[k]);
      flips_im += COUNT_W'(tap_live[k] && !tap_flip[k]);
    end
  end

  logic signed [Z_W-1:0] tap_re [WORD_SYMS][TAPS];
  logic signed [Z_W-1:0] tap_im [WORD_SYMS][TAPS];
  logic        [Z_W-1:0] tap_mag[WORD_SYMS][TAPS];

  always_comb begin
    for (int o = 0; o < WORD_SYMS; o++) begin
      tap_re[o][0]  = '0;
      tap_im[o][0]  = '0;
      tap_mag[o][0] = '0;
      for (int k = 1; k < TAPS; k++) begin
        if (tap_live[k]) begin
          tap_re[o][k]  = zim_r[o+k] ^ $signed({Z_W{tap_flip[k]}});
          tap_im[o][k]  = zre_r[o+k] ^ $signed({Z_W{!tap_flip[k]}});
          tap_mag[o][k] = zmag_r[o+k];
        end else begin
          tap_re[o][k]  = '0;
          tap_im[o][k]  = '0;
          tap_mag[o][k] = '0;
        end
      end
    end
  end

  // adder trees, three levels in the first stage
  logic signed [ SUM8_W-1:0] re4_r       [WORD_SYMS][TAPS/8];
  logic signed [ SUM8_W-1:0] im4_r       [WORD_SYMS][TAPS/8];
  logic        [ SUM8_W-1:0] mag4_r      [WORD_SYMS][TAPS/8];
  logic        [COUNT_W-1:0] flips_re4_r;
  logic        [COUNT_W-1:0] flips_im4_r;
  logic        [  POS_W-1:0] pos4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        for (int i = 0; i < TAPS / 8; i++) begin
          logic signed [SUM8_W-1:0] sum_re;
          logic signed [SUM8_W-1:0] sum_im;
          logic        [SUM8_W-1:0] sum_mag;
          sum_re  = '0;
          sum_im  = '0;
          sum_mag = '0;
          for (int k = 8 * i; k < 8 * i + 8; k++) begin
            sum_re += SUM8_W'(tap_re[o][k]);
            sum_im += SUM8_W'(tap_im[o][k]);
            sum_mag += SUM8_W'(tap_mag[o][k]);
          end
          re4_r[o][i]  <= sum_re;
          im4_r[o][i]  <= sum_im;
          mag4_r[o][i] <= sum_mag;
        end
      end
      flips_re4_r <= flips_re;
      flips_im4_r <= flips_im;
      pos4_r <= pos3_r;
    end
  end

  logic signed [SUM32_W-1:0] re5_r  [WORD_SYMS][TAPS/32];
  logic signed [SUM32_W-1:0] im5_r  [WORD_SYMS][TAPS/32];
  logic        [SUM32_W-1:0] mag5_r [WORD_SYMS][TAPS/32];
  logic        [  POS_W-1:0] pos5_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        for (int i = 0; i < TAPS / 32; i++) begin
          logic signed [SUM32_W-1:0] sum_re;
          logic signed [SUM32_W-1:0] sum_im;
          logic        [SUM32_W-1:0] sum_mag;
          sum_re  = '0;
          sum_im  = '0;
          sum_mag = '0;
          if (i == 0) begin
            sum_re = $signed(SUM32_W'(flips_re4_r));
            sum_im = $signed(SUM32_W'(flips_im4_r));
          end
          for (int g = 4 * i; g < 4 * i + 4; g++) begin
            sum_re += SUM32_W'(re4_r[o][g]);
            sum_im += SUM32_W'(im4_r[o][g]);
            sum_mag += SUM32_W'(mag4_r[o][g]);
          end
          re5_r[o][i]  <= sum_re;
          im5_r[o][i]  <= sum_im;
          mag5_r[o][i] <= sum_mag;
        end
      end
      pos5_r <= pos4_r;
    end
  end

  logic signed [SUM_W-1:0] re6_r  [WORD_SYMS];
  logic signed [SUM_W-1:0] im6_r  [WORD_SYMS];
  logic        [SUM_W-1:0] mag6_r [WORD_SYMS];
  logic        [POS_W-1:0] pos6_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        re6_r[o]  <= SUM_W'(re5_r[o][0]) + SUM_W'(re5_r[o][1]);
        im6_r[o]  <= SUM_W'(im5_r[o][0]) + SUM_W'(im5_r[o][1]);
        mag6_r[o] <= SUM_W'(mag5_r[o][0]) + SUM_W'(mag5_r[o][1]);
      end
      pos6_r <= pos5_r;
    end
  end

  // peak metric against the threshold
  logic        [SUM_W-1:0] abs_re7_r[WORD_SYMS];
  logic        [SUM_W-1:0] abs_im7_r[WORD_SYMS];
  logic        [SUM_W-1:0] energy7_r[WORD_SYMS];
  logic signed [SUM_W-1:0] re7_r    [WORD_SYMS];
  logic signed [SUM_W-1:0] im7_r    [WORD_SYMS];
  logic        [POS_W-1:0] pos7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        abs_re7_r[o] <= $unsigned(re6_r[o][SUM_W-1] ? -re6_r[o] : re6_r[o]);
        abs_im7_r[o] <= $unsigned(im6_r[o][SUM_W-1] ? -im6_r[o] : im6_r[o]);
        energy7_r[o] <= mag6_r[o];
        re7_r[o]     <= re6_r[o];
        im7_r[o]     <= im6_r[o];
      end
      pos7_r <= pos6_r;
    end
  end

  logic        [SUM_W-1:0] mag8_r   [WORD_SYMS];
  logic        [SUM_W-1:0] energy8_r[WORD_SYMS];
  logic signed [SUM_W-1:0] re8_r    [WORD_SYMS];
  logic signed [SUM_W-1:0] im8_r    [WORD_SYMS];
  logic        [POS_W-1:0] pos8_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        mag8_r[o]    <= (abs_re7_r[o] > abs_im7_r[o]) ? abs_re7_r[o] + (abs_im7_r[o] >> 1)
            : abs_im7_r[o] + (abs_re7_r[o] >> 1);
        energy8_r[o] <= energy7_r[o];
        re8_r[o] <= re7_r[o];
        im8_r[o] <= im7_r[o];
      end
      pos8_r <= pos7_r;
    end
  end

  logic        [         31:0] limit9_r[WORD_SYMS];
  logic        [WORD_SYMS-1:0] live9_r;
  logic        [    SUM_W-1:0] mag9_r  [WORD_SYMS];
  logic signed [    SUM_W-1:0] re9_r   [WORD_SYMS];
  logic signed [    SUM_W-1:0] im9_r   [WORD_SYMS];
  logic        [    POS_W-1:0] pos9_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        limit9_r[o] <= i_thresh * energy8_r[o][SUM_W-1:SUM_W-16];
        live9_r[o]  <= energy8_r[o][SUM_W-1:SUM_W-16] != '0;
        mag9_r[o]   <= mag8_r[o];
        re9_r[o]    <= re8_r[o];
        im9_r[o]    <= im8_r[o];
      end
      pos9_r <= pos8_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        // a silent window has P = E = 0 and would pass any threshold
        o_pass[o] <= live9_r[o] && {mag9_r[o][SUM_W-1:SUM_W-16], 16'h0000} >= limit9_r[o];
        o_mag[o]  <= mag9_r[o];
        o_dre[o]  <= re9_r[o];
        o_dim[o]  <= im9_r[o];
      end
      o_pos <= pos9_r;
    end
  end

`ifndef SYNTHESIS
  a_uw_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_uw_len != '0 |-> i_uw_len <= $unsigned(
      UW_LEN_W'(UW_MAX)
  ));
`endif

endmodule
