module rdm_carrier_track_uw
  import rdm_pkg::*;
  import rdm_carrier_track_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  frame_cfg_t  [          1:0] i_frame_cfg,
    input  logic                        i_valid,
    input  sym_t        [WORD_SYMS-1:0] i_syms,
    input  sym_tag_t    [WORD_SYMS-1:0] i_tags,
    output logic                        o_valid,
    output logic signed [ UW_SUM_W-1:0] o_re,
    output logic signed [ UW_SUM_W-1:0] o_im
);

  localparam int POS_W = 7;
  localparam int LANE_W = $clog2(WORD_SYMS);
  localparam int TERM_W = SYM_W + 1;
  localparam int WORD_SUM_W = TERM_W + LANE_W;
  localparam logic [POS_W-1:0] POS_LIMIT = 7'd127;
  localparam logic [POS_W-1:0] WORD_STEP = POS_W'(WORD_SYMS);
  localparam logic signed [TERM_W-1:0] TERM_ZERO = '0;
  localparam logic signed [UW_SUM_W-1:0] SUM_ZERO = '0;

  // symbol index within the frame, counted from the unique word's first symbol
  logic [    POS_W-1:0] pos_r;
  logic [    POS_W-1:0] index    [WORD_SYMS];
  logic [WORD_SYMS-1:0] sof;
  logic                 any_sof;
  logic [   LANE_W-1:0] sof_lane;
  logic [    POS_W-1:0] pos_next;

  always_comb begin
    any_sof  = 1'b0;
    sof_lane = '0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      sof[s] = i_tags[s].sof;
      if (sof[s]) begin
        any_sof  = 1'b1;
        sof_lane = s[LANE_W-1:0];
      end
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (any_sof) begin
        index[s] = s[POS_W-1:0] - POS_W'(sof_lane);
      end else begin
        index[s] = (pos_r > POS_LIMIT - s[POS_W-1:0]) ? POS_LIMIT : pos_r + s[POS_W-1:0];
      end
    end
    if (any_sof) begin
      pos_next = WORD_STEP - POS_W'(sof_lane);
    end else begin
      pos_next = (pos_r > POS_LIMIT - WORD_STEP) ? POS_LIMIT : pos_r + WORD_STEP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= POS_LIMIT;
    end else if (i_valid) begin
      pos_r <= pos_next;
    end
  end

  // stage 1: remove the known symbol, leaving the common exp(j pi/4)
  logic signed [TERM_W-1:0] term_re_r[WORD_SYMS];
  logic signed [TERM_W-1:0] term_im_r[WORD_SYMS];
  logic                     start_r;
  logic                     last_r;
  logic                     valid_r1;

  always_ff @(posedge i_clk) begin
    start_r <= any_sof;
    last_r  <= 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic        [UW_LEN_W-1:0] uw_len;
      logic        [  UW_MAX-1:0] uw;
      logic                       known;
      logic                       flip;
      logic signed [  TERM_W-1:0] re;
      logic signed [  TERM_W-1:0] im;
      uw_len = i_frame_cfg[i_tags[s].bank].uw_len;
      uw = i_frame_cfg[i_tags[s].bank].uw;
      known = i_tags[s].field == FLD_UW && index[s] < uw_len
              && !(any_sof && s[POS_W-1:0] < POS_W'(sof_lane));
      flip = uw[index[s][5:0]];
      re = TERM_W'(i_syms[s].re);
      im = TERM_W'(i_syms[s].im);
      // odd symbols carry a factor j, removed by multiplying with -j
      if (index[s][0]) begin
        re = TERM_W'(i_syms[s].im);
        im = -TERM_W'(i_syms[s].re);
      end
      term_re_r[s] <= !known ? TERM_ZERO : flip ? -re : re;
      term_im_r[s] <= !known ? TERM_ZERO : flip ? -im : im;
      if (known && index[s] == uw_len - 1'b1) last_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r1 <= 1'b0;
    end else begin
      valid_r1 <= i_valid;
    end
  end

  // stage 2: word sum
  logic signed [WORD_SUM_W-1:0] word_re_r;
  logic signed [WORD_SUM_W-1:0] word_im_r;
  logic                         start_r2;
  logic                         last_r2;
  logic                         valid_r2;

  always_ff @(posedge i_clk) begin
    logic signed [WORD_SUM_W-1:0] sum_re;
    logic signed [WORD_SUM_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      sum_re = sum_re + WORD_SUM_W'(term_re_r[s]);
      sum_im = sum_im + WORD_SUM_W'(term_im_r[s]);
    end
    word_re_r <= sum_re;
    word_im_r <= sum_im;
    start_r2  <= start_r;
    last_r2   <= last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
    end
  end

  // stage 3: sum over the unique word
  logic signed [UW_SUM_W-1:0] acc_re_r;
  logic signed [UW_SUM_W-1:0] acc_im_r;
  logic signed [UW_SUM_W-1:0] next_re;
  logic signed [UW_SUM_W-1:0] next_im;
  logic                       done_r;

  assign next_re = (start_r2 ? SUM_ZERO : acc_re_r) + UW_SUM_W'(word_re_r);
  assign next_im = (start_r2 ? SUM_ZERO : acc_im_r) + UW_SUM_W'(word_im_r);

  always_ff @(posedge i_clk) begin
    if (valid_r2) begin
      acc_re_r <= next_re;
      acc_im_r <= next_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= valid_r2 & last_r2;
    end
  end

  assign o_valid = done_r;
  assign o_re = acc_re_r;
  assign o_im = acc_im_r;

`ifndef SYNTHESIS
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $countones(sof) <= 1);
`endif

endmodule
