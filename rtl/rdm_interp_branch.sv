module rdm_interp_branch
  import rdm_pkg::*;
  import rdm_interp_coef_pkg::*;
#(
    parameter  int LANES = GW_LANES,
    localparam int WIN   = LANES + FARROW_TAPS - 1
) (
    input  logic                       i_clk,
    input  logic signed [   SMP_W-1:0] i_win   [  WIN],
    output logic signed [BRANCH_W-1:0] o_branch[LANES][1:FARROW_BRANCHES-1],
    output logic signed [   SMP_W-1:0] o_center[LANES]
);

  localparam int HALF = FARROW_TAPS / 2;
  localparam int BRANCH_SEL_W = $clog2(FARROW_BRANCHES);
  localparam int TAP_SEL_W = $clog2(FARROW_TAPS);
  localparam int HORNER_FRAC[1:FARROW_BRANCHES-1] = '{HORNER1_FRAC, HORNER2_FRAC, HORNER3_FRAC};

  // branch 0 must be the bare base sample, which this datapath assumes
  function automatic bit branch0_is_unit();
    bit unit;
    unit = 1'b1;
    for (int k = 0; k < FARROW_TAPS; k++) begin
      if (FARROW_COEF[0][k] != ((k == FARROW_PRE) ? (1 << FARROW_COEF_FRAC) : 0)) begin
        unit = 1'b0;
      end
    end
    return unit;
  endfunction

  localparam bit BRANCH0_UNIT = branch0_is_unit();

  if (!BRANCH0_UNIT) begin : g_bad_table
    $error("branch 0 of the coefficient table is not a single unit tap");
  end

  // sum of shifted samples over the signed digits of half a branch
  function automatic logic signed [BRANCH_W-1:0] half_sum(
      input logic signed [SMP_W-1:0] taps[HALF], input logic [BRANCH_SEL_W-1:0] branch,
      input logic [TAP_SEL_W-1:0] first, input logic signed [BRANCH_W-1:0] offset);
    logic signed [BRANCH_W-1:0] acc;
    acc = offset;
    for (int k = 0; k < HALF; k++) begin
      for (int d = 0; d < FARROW_CSD_W; d++) begin
        if (FARROW_PLUS[branch][int'(first)+k][d]) begin
          acc = acc + (BRANCH_W'(taps[k]) <<< d);
        end
        if (FARROW_MINUS[branch][int'(first)+k][d]) begin
          acc = acc - (BRANCH_W'(taps[k]) <<< d);
        end
      end
    end
    return acc;
  endfunction

  logic signed [BRANCH_W-1:0] lower_r[LANES][1:FARROW_BRANCHES-1];
  logic signed [BRANCH_W-1:0] upper_r[LANES][1:FARROW_BRANCHES-1];
  logic signed [   SMP_W-1:0] center_r[LANES];

  for (genvar m = 0; m < LANES; m++) begin : g_pos
    logic signed [SMP_W-1:0] lower_taps[HALF];
    logic signed [SMP_W-1:0] upper_taps[HALF];

    for (genvar k = 0; k < HALF; k++) begin : g_taps
      assign lower_taps[k] = i_win[m+k];
      assign upper_taps[k] = i_win[m+HALF+k];
    end

    // half sums, rounding constant of the next narrowing included
    for (genvar b = 1; b < FARROW_BRANCHES; b++) begin : g_branch
      localparam logic signed [BRANCH_W-1:0] ROUND = BRANCH_W'(1) <<< (BRANCH_FRAC - HORNER_FRAC[b] - 1);

      always_ff @(posedge i_clk) begin
        lower_r[m][b] <= half_sum(lower_taps, BRANCH_SEL_W'(b), TAP_SEL_W'(0), ROUND);
        upper_r[m][b] <= half_sum(upper_taps, BRANCH_SEL_W'(b), TAP_SEL_W'(HALF), '0);
      end

      always_ff @(posedge i_clk) begin
        o_branch[m][b] <= lower_r[m][b] + upper_r[m][b];
      end
    end

    always_ff @(posedge i_clk) begin
      center_r[m] <= i_win[m+FARROW_PRE];
      o_center[m] <= center_r[m];
    end
  end

`ifndef SYNTHESIS
  for (genvar m = 0; m < LANES; m++) begin : g_check
    logic [FARROW_TAPS*SMP_W-1:0] lane_win;

    for (genvar k = 0; k < FARROW_TAPS; k++) begin : g_tap
      assign lane_win[k*SMP_W+:SMP_W] = $unsigned(i_win[m+k]);
    end

    for (genvar b = 1; b < FARROW_BRANCHES; b++) begin : g_branch
      a_branch_known :
      assert property (@(posedge i_clk) !$isunknown(lane_win) |-> ##2 !$isunknown(o_branch[m][b]));
    end

    a_center_known :
    assert property (@(posedge i_clk) !$isunknown(lane_win) |-> ##2 !$isunknown(o_center[m]));
  end
`endif

endmodule
