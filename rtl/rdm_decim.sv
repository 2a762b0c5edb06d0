module rdm_decim
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  decim_cfg_t             i_cfg,
    input  logic                   i_flush,
    input  logic                   i_valid,
    input  cplx_t      [LANES-1:0] i_vec,
    output logic                   o_valid,
    output cplx_t      [LANES-1:0] o_vec,
    output decim_evt_t             o_evt
);

  localparam logic [DECIM_SEL_W-1:0] LAST_STAGE = DECIM_SEL_W'(unsigned'(DECIM_STAGES));

  function automatic int stage_lanes(input int n);
    return (LANES >> (n - 1)) > 1 ? LANES >> (n - 1) : 1;
  endfunction

  function automatic int stage_outs(input int n);
    return (LANES >> n) > 1 ? LANES >> n : 1;
  endfunction

  // stage count and flush
  logic [DECIM_SEL_W-1:0] stages_r;
  logic [DECIM_SEL_W-1:0] stages_used;
  logic                   flush;

  assign flush = i_flush || i_cfg.stages != stages_r;
  assign stages_used = (stages_r > LAST_STAGE) ? LAST_STAGE : stages_r;

  // loaded in reset as well, so the first cycle after reset does not flush
  always_ff @(posedge i_clk) begin
    stages_r <= i_cfg.stages;
  end

  // halfband cascade, stage n reads row n-1 and writes row n
  logic                 stage_valid[DECIM_STAGES+1];
  cplx_t    [LANES-1:0] stage_vec  [DECIM_STAGES+1];
  evt_cnt_t             stage_sat  [DECIM_STAGES+1];

  assign stage_valid[0] = i_valid;
  assign stage_vec[0]   = i_vec;
  assign stage_sat[0]   = '0;

  for (genvar n = 1; n <= DECIM_STAGES; n++) begin : g_stage
    localparam int IN_LANES = stage_lanes(n);
    localparam int OUT_LANES = stage_outs(n);

    logic                  in_valid;
    logic                  out_valid;
    cplx_t [OUT_LANES-1:0] out_vec;

    assign in_valid = stage_valid[n-1] && stages_used >= DECIM_SEL_W'(unsigned'(n));

    rdm_decim_stage #(
        .IN_LANES (IN_LANES),
        .OUT_LANES(OUT_LANES)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(flush),
        .i_valid(in_valid),
        .i_vec  (stage_vec[n-1][IN_LANES-1:0]),
        .o_valid(out_valid),
        .o_vec  (out_vec),
        .o_sat  (stage_sat[n])
    );

    assign stage_valid[n] = out_valid;

    always_comb begin
      stage_vec[n] = '0;
      stage_vec[n][OUT_LANES-1:0] = out_vec;
    end
  end

  // gearbox after the last stage in use
  rdm_decim_gearbox #(
      .LANES(LANES)
  ) u_gearbox (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (flush),
      .i_stages(stages_used),
      .i_valid (stage_valid[stages_used]),
      .i_vec   (stage_vec[stages_used]),
      .o_valid (o_valid),
      .o_vec   (o_vec)
  );

  // saturation count
  evt_cnt_t sat_sum;
  evt_cnt_t sat_r;

  always_comb begin
    sat_sum = '0;
    for (int n = 1; n <= DECIM_STAGES; n++) sat_sum = sat_sum + stage_sat[n];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= sat_sum;
    end
  end

  assign o_evt.sat = sat_r;

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 2 && (LANES & (LANES - 1)) == 0 && 2 * LANES < 2 ** EVT_W)
    else $fatal(1, "rdm_decim needs a power-of-two lane count below 2^(EVT_W-1)");
  end

  property p_stages_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_cfg.stages <= LAST_STAGE;
  endproperty
  a_stages_legal :
  assert property (p_stages_legal);

  property p_decimated_rate;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && stages_used != '0 |=> !o_valid;
  endproperty
  a_decimated_rate :
  assert property (p_decimated_rate);

  property p_sat_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) sat_r <= evt_cnt_t'(unsigned'(LANES));
  endproperty
  a_sat_bounded :
  assert property (p_sat_bounded);

  property p_output_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_vec
    );
  endproperty
  a_output_known :
  assert property (p_output_known);
`endif

endmodule
