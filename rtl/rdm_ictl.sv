module rdm_ictl
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES,
  localparam int BASE_W = $clog2(LANES),
  localparam int COUNT_W = $clog2(LANES + 1)
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  ictl_cfg_t                           i_cfg,
  input  logic                                i_valid,
  input  logic signed [CORR_W-1:0]            i_corr,
  input  logic                                i_switch,
  input  logic [STEP_W-1:0]                   i_switch_step,
  input  logic [31:0]                         i_switch_strobe,
  output logic                                o_switch_done,
  output logic                                o_place_valid,
  output logic [COUNT_W-1:0]                  o_count,
  output logic                                o_parity,
  output logic [LANES-1:0][BASE_W-1:0]        o_base,
  output logic [LANES-1:0][MU_W-1:0]          o_mu,
  output logic [31:0]                         o_vec_seq,
  output logic [31:0]                         o_strobe_cnt,
  output logic signed [CORR_W+BASE_W+5:0]     o_wsum,
  output ictl_evt_t                           o_evt
);

endmodule
