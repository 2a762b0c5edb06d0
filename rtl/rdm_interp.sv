module rdm_interp
  import rdm_pkg::*;
  import rdm_interp_coef_pkg::*;
#(
    parameter  int LANES   = GW_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  cplx_t [  LANES-1:0]             i_vec,
    input  logic  [ FREQ_W-1:0]             i_freq,
    input  logic                            i_place_valid,
    input  logic  [COUNT_W-1:0]             i_count,
    input  logic                            i_parity,
    input  logic  [  LANES-1:0][BASE_W-1:0] i_base,
    input  logic  [  LANES-1:0][  MU_W-1:0] i_mu,
    output logic                            o_valid,
    output logic  [COUNT_W-1:0]             o_count,
    output logic                            o_parity,
    output sym_t  [  LANES-1:0]             o_pts,
    output logic  [ FREQ_W-1:0]             o_freq
);

  localparam int TAIL = FARROW_PRE;
  localparam int WIN = LANES + FARROW_TAPS - 1;
  localparam int SELECT_STAGE = 2;
  localparam logic [COUNT_W-1:0] MAX_COUNT = COUNT_W'(LANES);

  // vector window
  cplx_t [ LANES-1:0] next_r;
  cplx_t [ LANES-1:0] cur_r;
  cplx_t [  TAIL-1:0] tail_r;
  logic  [FREQ_W-1:0] next_freq_r;
  logic  [FREQ_W-1:0] cur_freq_r;
  logic               fresh_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tail_r      <= cur_r[LANES-1:LANES-TAIL];
      cur_r       <= next_r;
      next_r      <= i_vec;
      cur_freq_r  <= next_freq_r;
      next_freq_r <= i_freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= i_valid;
    end
  end

  logic signed [SMP_W-1:0] win_re[WIN];
  logic signed [SMP_W-1:0] win_im[WIN];

  for (genvar i = 0; i < WIN; i++) begin : g_win
    if (i < TAIL) begin : g_tail
      assign win_re[i] = tail_r[i].re;
      assign win_im[i] = tail_r[i].im;
    end else if (i < TAIL + LANES) begin : g_cur
      assign win_re[i] = cur_r[i-TAIL].re;
      assign win_im[i] = cur_r[i-TAIL].im;
    end else begin : g_next
      assign win_re[i] = next_r[i-TAIL-LANES].re;
      assign win_im[i] = next_r[i-TAIL-LANES].im;
    end
  end

  // branch filters, stages 1 and 2
  logic signed [BRANCH_W-1:0] branch_re[LANES][1:FARROW_BRANCHES-1];
  logic signed [BRANCH_W-1:0] branch_im[LANES][1:FARROW_BRANCHES-1];
  logic signed [   SMP_W-1:0] center_re[LANES];
  logic signed [   SMP_W-1:0] center_im[LANES];

  rdm_interp_branch #(
      .LANES(LANES)
  ) u_branch_re (
      .i_clk   (i_clk),
      .i_win   (win_re),
      .o_branch(branch_re),
      .o_center(center_re)
  );

  rdm_interp_branch #(
      .LANES(LANES)
  ) u_branch_im (
      .i_clk   (i_clk),
      .i_win   (win_im),
      .o_branch(branch_im),
      .o_center(center_im)
  );

  // placement pipeline
  logic [  INTERP_LAT-1:0]                          valid_r;
  logic [  INTERP_LAT-1:0][COUNT_W-1:0]             count_r;
  logic [  INTERP_LAT-1:0]                          parity_r;
  logic [  INTERP_LAT-1:0][ FREQ_W-1:0]             freq_r;
  logic [SELECT_STAGE-1:0][  LANES-1:0][BASE_W-1:0] base_r;
  logic [SELECT_STAGE-1:0][  LANES-1:0][  MU_W-1:0] mu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[INTERP_LAT-2:0], i_place_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    count_r[0] <= i_count;
    count_r[INTERP_LAT-1:1] <= count_r[INTERP_LAT-2:0];
    parity_r[0] <= i_parity;
    parity_r[INTERP_LAT-1:1] <= parity_r[INTERP_LAT-2:0];
    freq_r[0] <= cur_freq_r;
    freq_r[INTERP_LAT-1:1] <= freq_r[INTERP_LAT-2:0];
    base_r[0] <= i_base;
    base_r[SELECT_STAGE-1:1] <= base_r[SELECT_STAGE-2:0];
    mu_r[0] <= i_mu;
    mu_r[SELECT_STAGE-1:1] <= mu_r[SELECT_STAGE-2:0];
  end

  // interpolators, stages 3 to 9
  sym_t [LANES-1:0] pts;

  for (genvar j = 0; j < LANES; j++) begin : g_interp
    logic [BASE_W-1:0] base;
    logic signed [BRANCH_W-1:0] select_re[1:FARROW_BRANCHES-1];
    logic signed [BRANCH_W-1:0] select_im[1:FARROW_BRANCHES-1];

    assign base = base_r[SELECT_STAGE-1][j];

    for (genvar b = 1; b < FARROW_BRANCHES; b++) begin : g_select
      assign select_re[b] = branch_re[base][b];
      assign select_im[b] = branch_im[base][b];
    end

    rdm_interp_horner u_horner_re (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[SELECT_STAGE-1]),
        .i_branch(select_re),
        .i_center(center_re[base]),
        .i_mu    (mu_r[SELECT_STAGE-1][j]),
        .o_pt    (pts[j].re)
    );

    rdm_interp_horner u_horner_im (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[SELECT_STAGE-1]),
        .i_branch(select_im),
        .i_center(center_im[base]),
        .i_mu    (mu_r[SELECT_STAGE-1][j]),
        .o_pt    (pts[j].im)
    );
  end

  // output register, stage 10
  always_ff @(posedge i_clk) begin
    o_pts <= pts;
  end

  assign o_valid  = valid_r[INTERP_LAT-1];
  assign o_count  = count_r[INTERP_LAT-1];
  assign o_parity = parity_r[INTERP_LAT-1];
  assign o_freq   = freq_r[INTERP_LAT-1];

`ifndef SYNTHESIS
  a_place_after_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_valid |-> fresh_r);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_valid |-> i_count <= MAX_COUNT);

  for (genvar j = 0; j + 1 < LANES; j++) begin : g_order
    localparam logic [COUNT_W-1:0] NEXT = COUNT_W'(j + 1);

    a_time_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_valid && NEXT < i_count |-> {i_base[j], i_mu[j]} < {i_base[j+1], i_mu[j+1]});
  end
`endif

endmodule
