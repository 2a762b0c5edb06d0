module rdm_decim_stage
  import rdm_pkg::*;
  import rdm_decim_coef_pkg::*;
#(
    parameter int IN_LANES  = 16,
    parameter int OUT_LANES = (IN_LANES > 1) ? IN_LANES / 2 : 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_valid,
    input  cplx_t    [ IN_LANES-1:0] i_vec,
    output logic                     o_valid,
    output cplx_t    [OUT_LANES-1:0] o_vec,
    output evt_cnt_t                 o_sat
);

  localparam int HIST = HB_TAPS - 1;
  localparam int WINDOW = HIST + IN_LANES;
  localparam int CENTER = HB_TAPS / 2;
  localparam int PIPE = 6;
  localparam int PRE_W = SMP_W + 1;
  localparam int PROD_W = PRE_W + HB_COEF_W;
  localparam int ACC_W = PROD_W;
  localparam int TERMS = HB_PAIRS + 1;
  localparam int SUM3 = (TERMS + 1) / 2;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (HB_FRAC - 1));
  localparam logic signed [ACC_W-1:0] SMP_MAX = ACC_W'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] SMP_MIN = -ACC_W'(2 ** (SMP_W - 1));

  // newest window position used by output o
  function automatic int newest(input int o);
    return HIST + IN_LANES - 1 - 2 * (OUT_LANES - 1 - o);
  endfunction

  function automatic logic signed [SMP_W-1:0] clamp_smp(input logic signed [ACC_W-1:0] value);
    if (value > SMP_MAX) return SMP_W'(SMP_MAX);
    if (value < SMP_MIN) return SMP_W'(SMP_MIN);
    return SMP_W'(value);
  endfunction

  function automatic logic clamps_smp(input logic signed [ACC_W-1:0] value);
    return value > SMP_MAX || value < SMP_MIN;
  endfunction

  // accepted input and output phase
  logic take;
  logic phase_r;
  logic emit;

  assign take = i_valid && !i_flush;
  assign emit = (IN_LANES > 1) ? take : take && phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= 1'b0;
    end else if (take) begin
      phase_r <= !phase_r;
    end
  end

  // history and window
  cplx_t hist_r[  HIST];
  cplx_t window[WINDOW];

  always_comb begin
    for (int i = 0; i < HIST; i++) window[i] = hist_r[i];
    for (int l = 0; l < IN_LANES; l++) window[HIST+l] = i_vec[l];
  end

  // the history is state of the filter, so reset and flush clear it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int i = 0; i < HIST; i++) hist_r[i] <= '0;
    end else if (take) begin
      for (int i = 0; i < HIST; i++) hist_r[i] <= window[i+IN_LANES];
    end
  end

  // valid pipeline
  logic [PIPE-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE-2:0], emit};
    end
  end

  // stage 1: symmetric pre-adds
  logic signed [PRE_W-1:0] pre_re_1_r[OUT_LANES] [HB_PAIRS];
  logic signed [PRE_W-1:0] pre_im_1_r[OUT_LANES] [HB_PAIRS];
  logic signed [SMP_W-1:0] ctr_re_1_r[OUT_LANES];
  logic signed [SMP_W-1:0] ctr_im_1_r[OUT_LANES];

  always_ff @(posedge i_clk) begin
    // held without an output so that an unused stage does not toggle
    if (emit) begin
      for (int o = 0; o < OUT_LANES; o++) begin
        cplx_t middle;
        cplx_t late;
        cplx_t early;
        middle = window[newest(o)-CENTER];
        ctr_re_1_r[o] <= middle.re;
        ctr_im_1_r[o] <= middle.im;
        for (int j = 0; j < HB_PAIRS; j++) begin
          late  = window[newest(o)-CENTER+2*j+1];
          early = window[newest(o)-CENTER-2*j-1];
          pre_re_1_r[o][j] <= PRE_W'(late.re) + PRE_W'(early.re);
          pre_im_1_r[o][j] <= PRE_W'(late.im) + PRE_W'(early.im);
        end
      end
    end
  end

  // stage 2: constant multiplies
  logic signed [ACC_W-1:0] term_re_2_r[OUT_LANES][TERMS];
  logic signed [ACC_W-1:0] term_im_2_r[OUT_LANES][TERMS];

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < OUT_LANES; o++) begin
      for (int j = 0; j < HB_PAIRS; j++) begin
        term_re_2_r[o][j] <= ACC_W'(pre_re_1_r[o][j]) * ACC_W'(HB_COEF[j]);
        term_im_2_r[o][j] <= ACC_W'(pre_im_1_r[o][j]) * ACC_W'(HB_COEF[j]);
      end
      term_re_2_r[o][HB_PAIRS] <= (ACC_W'(ctr_re_1_r[o]) <<< (HB_FRAC - 1)) + ROUND;
      term_im_2_r[o][HB_PAIRS] <= (ACC_W'(ctr_im_1_r[o]) <<< (HB_FRAC - 1)) + ROUND;
    end
  end

  // stage 3 to 5: adder tree
  logic signed [ACC_W-1:0] sum_re_3_r[OUT_LANES][SUM3];
  logic signed [ACC_W-1:0] sum_im_3_r[OUT_LANES][SUM3];
  logic signed [ACC_W-1:0] sum_re_4_r[OUT_LANES][2];
  logic signed [ACC_W-1:0] sum_im_4_r[OUT_LANES][2];
  logic signed [ACC_W-1:0] sum_re_5_r[OUT_LANES];
  logic signed [ACC_W-1:0] sum_im_5_r[OUT_LANES];

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < OUT_LANES; o++) begin
      for (int s = 0; s < SUM3; s++) begin
        sum_re_3_r[o][s] <= term_re_2_r[o][2*s] + term_re_2_r[o][2*s+1];
        sum_im_3_r[o][s] <= term_im_2_r[o][2*s] + term_im_2_r[o][2*s+1];
      end
      sum_re_4_r[o][0] <= sum_re_3_r[o][0] + sum_re_3_r[o][1];
      sum_im_4_r[o][0] <= sum_im_3_r[o][0] + sum_im_3_r[o][1];
      sum_re_4_r[o][1] <= sum_re_3_r[o][2];
      sum_im_4_r[o][1] <= sum_im_3_r[o][2];
      sum_re_5_r[o] <= sum_re_4_r[o][0] + sum_re_4_r[o][1];
      sum_im_5_r[o] <= sum_im_4_r[o][0] + sum_im_4_r[o][1];
    end
  end

  // stage 6: rounding and clamp
  cplx_t [OUT_LANES-1:0] out_6_r;
  logic  [OUT_LANES-1:0] flag_6_r;

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < OUT_LANES; o++) begin
      logic signed [ACC_W-1:0] scaled_re;
      logic signed [ACC_W-1:0] scaled_im;
      scaled_re = sum_re_5_r[o] >>> HB_FRAC;
      scaled_im = sum_im_5_r[o] >>> HB_FRAC;
      out_6_r[o].re <= clamp_smp(scaled_re);
      out_6_r[o].im <= clamp_smp(scaled_im);
      flag_6_r[o]   <= clamps_smp(scaled_re) || clamps_smp(scaled_im);
    end
  end

  assign o_valid = valid_r[PIPE-1];
  assign o_vec   = out_6_r;
  assign o_sat   = o_valid ? evt_cnt_t'($countones(flag_6_r)) : '0;

`ifndef SYNTHESIS
  initial begin
    assert (HB_TAPS == 4 * HB_PAIRS - 1 && TERMS == 6)
    else $fatal(1, "rdm_decim_stage expects a 19-tap halfband");
    assert (IN_LANES == 1 || IN_LANES % 2 == 0)
    else $fatal(1, "rdm_decim_stage takes one or an even number of lanes");
  end

  property p_output_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_vec
    );
  endproperty
  a_output_known :
  assert property (p_output_known);

  property p_flush_empties;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> valid_r == '0;
  endproperty
  a_flush_empties :
  assert property (p_flush_empties);
`endif

endmodule
