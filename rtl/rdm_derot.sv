module rdm_derot
  import rdm_pkg::*;
  import rdm_derot_table_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  derot_cfg_t               i_cfg,
    input  logic signed [FREQ_W-1:0] i_fll_freq,
    input  logic                     i_rescale,
    input  logic signed [       3:0] i_rescale_shift,
    input  logic                     i_valid,
    input  cplx_t       [ LANES-1:0] i_vec,
    output logic                     o_valid,
    output cplx_t       [ LANES-1:0] o_vec,
    output logic        [FREQ_W-1:0] o_freq,
    output derot_stat_t              o_stat,
    output derot_evt_t               o_evt
);

  localparam int LOG_LANES = $clog2(LANES);
  localparam int STEPS = 4;
  localparam int BLOCKS = LANES / STEPS;
  localparam int STAGES = 11;
  localparam int SAMPLE_DELAY = 8;
  localparam int TAG_FIRST = 3;
  localparam int SUM_W = FREQ_W + 2;
  localparam int SHIFT_MAX = 7;
  localparam int RAMP_W = FREQ_W + RAMP_FRAC_W;
  localparam int RAMP_SUM_W = RAMP_W + 1;
  localparam int SCALE_W = RAMP_W + SHIFT_MAX + 1;
  localparam int INDEX_W = $clog2(PHASOR_ENTRIES);
  localparam int FINE_W = 8;
  localparam int FINE_LSB = PHASE_W - 2 - INDEX_W - FINE_W;
  localparam int PI_SCALED = 12868;
  localparam int EPS_W = 16;
  localparam int EPS_PROD_W = FINE_W + EPS_W;
  localparam int EPS_SHIFT = 8;
  localparam int CORR_PROD_W = PHASOR_W + EPS_W;
  localparam int CORR_SHIFT = 19;
  localparam int MIX_W = SMP_W + PHASOR_W;
  localparam int MIX_SUM_W = MIX_W + 1;
  localparam int MIX_SHIFT = 14;
  localparam int SCALED_W = MIX_SUM_W - MIX_SHIFT;
  localparam logic signed [SUM_W-1:0] FREQ_MAX = SUM_W'(2 ** (FREQ_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] FREQ_MIN = -SUM_W'(2 ** (FREQ_W - 1));
  localparam logic signed [RAMP_W-1:0] RAMP_MAX = $signed({1'b0, {(RAMP_W - 1) {1'b1}}});
  localparam logic signed [RAMP_W-1:0] RAMP_MIN = $signed({1'b1, {(RAMP_W - 1) {1'b0}}});
  localparam logic signed [EPS_PROD_W-1:0] EPS_ROUND = EPS_PROD_W'(2 ** (EPS_SHIFT - 1));
  localparam logic signed [CORR_PROD_W-1:0] CORR_ROUND = $signed(
      {{(CORR_PROD_W - CORR_SHIFT) {1'b0}}, 1'b1, (CORR_SHIFT - 1)'(0)}
  );
  localparam logic signed [MIX_SUM_W-1:0] MIX_ROUND = MIX_SUM_W'(2 ** (MIX_SHIFT - 1));
  localparam logic signed [SCALED_W-1:0] SMP_MAX = SCALED_W'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] SMP_MIN = -SCALED_W'(2 ** (SMP_W - 1));

  function automatic logic signed [FREQ_W-1:0] clamp_freq(input logic signed [SUM_W-1:0] value);
    if (value > FREQ_MAX) return FREQ_W'(FREQ_MAX);
    if (value < FREQ_MIN) return FREQ_W'(FREQ_MIN);
    return FREQ_W'(value);
  endfunction

  function automatic logic clamps_freq(input logic signed [SUM_W-1:0] value);
    return value > FREQ_MAX || value < FREQ_MIN;
  endfunction

  function automatic logic signed [RAMP_W-1:0] clamp_ramp(
      input logic signed [RAMP_SUM_W-1:0] value);
    if (value > RAMP_SUM_W'(RAMP_MAX)) return RAMP_MAX;
    if (value < RAMP_SUM_W'(RAMP_MIN)) return RAMP_MIN;
    return RAMP_W'(value);
  endfunction

  function automatic logic clamps_ramp(input logic signed [RAMP_SUM_W-1:0] value);
    return value > RAMP_SUM_W'(RAMP_MAX) || value < RAMP_SUM_W'(RAMP_MIN);
  endfunction

  function automatic logic signed [RAMP_W-1:0] clamp_scaled(input logic signed [SCALE_W-1:0] value);
    if (value > SCALE_W'(RAMP_MAX)) return RAMP_MAX;
    if (value < SCALE_W'(RAMP_MIN)) return RAMP_MIN;
    return RAMP_W'(value);
  endfunction

  function automatic logic clamps_scaled(input logic signed [SCALE_W-1:0] value);
    return value > SCALE_W'(RAMP_MAX) || value < SCALE_W'(RAMP_MIN);
  endfunction

  function automatic logic signed [SMP_W-1:0] clamp_smp(input logic signed [SCALED_W-1:0] value);
    if (value > SMP_MAX) return SMP_W'(SMP_MAX);
    if (value < SMP_MIN) return SMP_W'(SMP_MIN);
    return SMP_W'(value);
  endfunction

  function automatic logic clamps_smp(input logic signed [SCALED_W-1:0] value);
    return value > SMP_MAX || value < SMP_MIN;
  endfunction

  // sample delay line up to the mixer
  logic  [STAGES-1:0] valid_r;
  cplx_t [ LANES-1:0] sample_r[SAMPLE_DELAY];

  always_ff @(posedge i_clk) begin
    sample_r[0] <= i_vec;
    for (int s = 1; s < SAMPLE_DELAY; s++) sample_r[s] <= sample_r[s-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // ramp accumulator, RAMP_FRAC_W bits below the frequency LSB
  logic signed [    RAMP_W-1:0] ramp_r;
  logic signed [RAMP_SUM_W-1:0] ramp_sum;
  logic signed [   SCALE_W-1:0] ramp_scaled;
  logic signed [    FREQ_W-1:0] ramp_whole;
  logic                         ramp_sat_1_r;

  assign ramp_sum   = RAMP_SUM_W'(ramp_r) + RAMP_SUM_W'(i_cfg.ramp);
  assign ramp_whole = FREQ_W'(ramp_r >>> RAMP_FRAC_W);

  // rescale by 2^shift, a right shift rounds half up
  always_comb begin
    logic [2:0] left;
    logic [3:0] right;
    left  = i_rescale_shift[2:0];
    right = unsigned'(-i_rescale_shift);
    if (!i_rescale_shift[3]) begin
      ramp_scaled = SCALE_W'(ramp_r) <<< left;
    end else begin
      ramp_scaled = ((SCALE_W'(ramp_r) >>> (right - 4'd1)) + SCALE_W'(1)) >>> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_r       <= '0;
      ramp_sat_1_r <= 1'b0;
    end else begin
      ramp_sat_1_r <= 1'b0;
      if (i_cfg.ramp_clear) begin
        ramp_r <= '0;
      end else if (i_rescale) begin
        ramp_r       <= clamp_scaled(ramp_scaled);
        ramp_sat_1_r <= clamps_scaled(ramp_scaled);
      end else if (i_valid && i_cfg.ramp_en) begin
        ramp_r       <= clamp_ramp(ramp_sum);
        ramp_sat_1_r <= clamps_ramp(ramp_sum);
      end
    end
  end

  // stage 1 and 2: frequency sum
  logic signed [ SUM_W-1:0] freq_sum_1_r;
  logic signed [FREQ_W-1:0] fll_1_r;
  logic signed [ SUM_W-1:0] freq_total;
  logic signed [FREQ_W-1:0] freq_2_r;
  logic                     freq_sat_r;

  assign freq_total = freq_sum_1_r + SUM_W'(fll_1_r);

  always_ff @(posedge i_clk) begin
    freq_sum_1_r <= SUM_W'(i_cfg.freq) + SUM_W'(ramp_whole);
    fll_1_r      <= i_fll_freq;
    freq_2_r     <= clamp_freq(freq_total);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_sat_r <= 1'b0;
    end else begin
      freq_sat_r <= (valid_r[0] && clamps_freq(freq_total)) || ramp_sat_1_r;
    end
  end

  // stage 3: base phase and lane offsets
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] base_3_r;
  logic [PHASE_W-1:0] step_3_r  [ STEPS];
  logic [PHASE_W-1:0] block_3_r [BLOCKS];
  logic [PHASE_W-1:0] freq_word;

  assign freq_word = $unsigned(freq_2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (valid_r[1]) begin
      phase_r <= phase_r + (freq_word << LOG_LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    base_3_r <= phase_r;
    for (int j = 0; j < STEPS; j++) begin
      step_3_r[j] <= (j[0] ? freq_word : '0) + (j[1] ? freq_word << 1 : '0);
    end
    for (int k = 0; k < BLOCKS; k++) begin
      block_3_r[k] <= (k[0] ? freq_word << 2 : '0) + (k[1] ? freq_word << 3 : '0);
    end
  end

  // stage 4 and 5: lane phases
  logic [PHASE_W-1:0] block_4_r[BLOCKS];
  logic [PHASE_W-1:0] step_4_r [ STEPS];
  logic [PHASE_W-1:0] theta_5_r[ LANES];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BLOCKS; k++) block_4_r[k] <= base_3_r + block_3_r[k];
    step_4_r <= step_3_r;
    for (int l = 0; l < LANES; l++) theta_5_r[l] <= block_4_r[l/STEPS] + step_4_r[l%STEPS];
  end

  // stage 6: table and fine angle
  logic signed [PHASOR_W-1:0] cos_6_r[LANES];
  logic signed [PHASOR_W-1:0] sin_6_r[LANES];
  logic signed [   EPS_W-1:0] eps_6_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic        [           1:0] quadrant;
      logic        [   INDEX_W-1:0] index;
      logic signed [    FINE_W-1:0] fine;
      logic signed [  PHASOR_W-1:0] cos_cell;
      logic signed [  PHASOR_W-1:0] sin_cell;
      logic signed [EPS_PROD_W-1:0] eps_prod;
      quadrant = theta_5_r[l][PHASE_W-1-:2];
      index = theta_5_r[l][PHASE_W-3-:INDEX_W];
      fine = $signed({~theta_5_r[l][FINE_LSB+FINE_W-1], theta_5_r[l][FINE_LSB+:FINE_W-1]});
      cos_cell = PHASOR_COS[index];
      sin_cell = PHASOR_SIN[index];
      eps_prod = EPS_PROD_W'(fine) * EPS_PROD_W'(PI_SCALED) + EPS_ROUND;
      eps_6_r[l] <= EPS_W'(eps_prod >>> EPS_SHIFT);
      case (quadrant)
        2'd0: begin
          cos_6_r[l] <= cos_cell;
          sin_6_r[l] <= sin_cell;
        end
        2'd1: begin
          cos_6_r[l] <= -sin_cell;
          sin_6_r[l] <= cos_cell;
        end
        2'd2: begin
          cos_6_r[l] <= -cos_cell;
          sin_6_r[l] <= -sin_cell;
        end
        default: begin
          cos_6_r[l] <= sin_cell;
          sin_6_r[l] <= -cos_cell;
        end
      endcase
    end
  end

  // stage 7 and 8: first-order correction
  logic signed [PHASOR_W-1:0] cos_7_r      [LANES];
  logic signed [PHASOR_W-1:0] sin_7_r      [LANES];
  logic signed [PHASOR_W-1:0] cos_corr_7_r [LANES];
  logic signed [PHASOR_W-1:0] sin_corr_7_r [LANES];
  logic signed [PHASOR_W-1:0] phasor_re_8_r[LANES];
  logic signed [PHASOR_W-1:0] phasor_im_8_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [CORR_PROD_W-1:0] sin_prod;
      logic signed [CORR_PROD_W-1:0] cos_prod;
      sin_prod = CORR_PROD_W'(sin_6_r[l]) * CORR_PROD_W'(eps_6_r[l]) + CORR_ROUND;
      cos_prod = CORR_PROD_W'(cos_6_r[l]) * CORR_PROD_W'(eps_6_r[l]) + CORR_ROUND;
      cos_7_r[l] <= cos_6_r[l];
      sin_7_r[l] <= sin_6_r[l];
      sin_corr_7_r[l] <= PHASOR_W'(sin_prod >>> CORR_SHIFT);
      cos_corr_7_r[l] <= PHASOR_W'(cos_prod >>> CORR_SHIFT);
      phasor_re_8_r[l] <= cos_7_r[l] - sin_corr_7_r[l];
      phasor_im_8_r[l] <= sin_7_r[l] + cos_corr_7_r[l];
    end
  end

  // stage 9 and 10: conjugate mixing
  logic signed [    MIX_W-1:0] re_re_9_r  [LANES];
  logic signed [    MIX_W-1:0] im_im_9_r  [LANES];
  logic signed [    MIX_W-1:0] im_re_9_r  [LANES];
  logic signed [    MIX_W-1:0] re_im_9_r  [LANES];
  logic signed [MIX_SUM_W-1:0] mix_re_10_r[LANES];
  logic signed [MIX_SUM_W-1:0] mix_im_10_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      re_re_9_r[l]   <= MIX_W'(sample_r[SAMPLE_DELAY-1][l].re) * MIX_W'(phasor_re_8_r[l]);
      im_im_9_r[l]   <= MIX_W'(sample_r[SAMPLE_DELAY-1][l].im) * MIX_W'(phasor_im_8_r[l]);
      im_re_9_r[l]   <= MIX_W'(sample_r[SAMPLE_DELAY-1][l].im) * MIX_W'(phasor_re_8_r[l]);
      re_im_9_r[l]   <= MIX_W'(sample_r[SAMPLE_DELAY-1][l].re) * MIX_W'(phasor_im_8_r[l]);
      mix_re_10_r[l] <= MIX_SUM_W'(re_re_9_r[l]) + MIX_SUM_W'(im_im_9_r[l]) + MIX_ROUND;
      mix_im_10_r[l] <= MIX_SUM_W'(im_re_9_r[l]) - MIX_SUM_W'(re_im_9_r[l]) + MIX_ROUND;
    end
  end

  // stage 11: output narrowing
  cplx_t [LANES-1:0] out_11_r;
  logic  [LANES-1:0] mix_flag_11_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SCALED_W-1:0] scaled_re;
      logic signed [SCALED_W-1:0] scaled_im;
      scaled_re = SCALED_W'(mix_re_10_r[l] >>> MIX_SHIFT);
      scaled_im = SCALED_W'(mix_im_10_r[l] >>> MIX_SHIFT);
      out_11_r[l].re   <= clamp_smp(scaled_re);
      out_11_r[l].im   <= clamp_smp(scaled_im);
      mix_flag_11_r[l] <= clamps_smp(scaled_re) || clamps_smp(scaled_im);
    end
  end

  // frequency tag
  logic signed [FREQ_W-1:0] tag_r[TAG_FIRST:STAGES];

  always_ff @(posedge i_clk) begin
    tag_r[TAG_FIRST] <= freq_2_r;
    for (int s = TAG_FIRST + 1; s <= STAGES; s++) tag_r[s] <= tag_r[s-1];
  end

  // status and events
  logic signed [FREQ_W-1:0] stat_freq_r;
  evt_cnt_t                 mix_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_freq_r <= '0;
      mix_count_r <= '0;
    end else begin
      if (valid_r[STAGES-1]) stat_freq_r <= tag_r[STAGES];
      mix_count_r <= evt_cnt_t'($countones(mix_flag_11_r & {LANES{valid_r[STAGES-1]}}));
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_vec = out_11_r;
  assign o_freq = $unsigned(tag_r[STAGES]);

  assign o_stat.freq = stat_freq_r;

  assign o_evt.freq_sat = freq_sat_r;
  assign o_evt.mult_sat = mix_count_r;

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= STEPS && LANES <= STEPS * 4 && (LANES & (LANES - 1)) == 0)
    else $fatal(1, "rdm_derot supports 4, 8 or 16 lanes");
  end

  property p_freq_sat_on_vector;
    @(posedge i_clk) disable iff (!i_rst_n) freq_sat_r |-> valid_r[1] || $past(
        i_rescale, 2
    );
  endproperty
  a_freq_sat_on_vector :
  assert property (p_freq_sat_on_vector);

  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) mix_count_r <= evt_cnt_t'(LANES);
  endproperty
  a_count_bounded :
  assert property (p_count_bounded);

  property p_output_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_vec
    ) && !$isunknown(
        o_freq
    );
  endproperty
  a_output_known :
  assert property (p_output_known);
`endif

endmodule
