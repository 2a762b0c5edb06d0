module rdm_gateway
  import rdm_pkg::*;
#(
    localparam int LANES = GW_LANES
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_smp_valid,
    input  logic [     LANES-1:0][SMP_W-1:0] i_smp_re,
    input  logic [     LANES-1:0][SMP_W-1:0] i_smp_im,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [APB_ADDR_W-1:0]            i_paddr,
    input  logic [APB_DATA_W-1:0]            i_pwdata,
    input  logic [           3:0]            i_pstrb,
    input  logic [           2:0]            i_pprot,
    output logic [APB_DATA_W-1:0]            o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output logic                             o_irq,
    output logic                             o_llr_tvalid,
    input  logic                             i_llr_tready,
    output logic [   TDATA_W-1:0]            o_llr_tdata,
    output logic [   TUSER_W-1:0]            o_llr_tuser,
    output logic                             o_llr_tlast
);

  cplx_t [  LANES-1:0] smp;

  // this build has no soft-symbol stream
  /* verilator lint_off UNUSEDSIGNAL */
  logic                soft_tvalid;
  logic  [TDATA_W-1:0] soft_tdata;
  logic  [TUSER_W-1:0] soft_tuser;
  logic                soft_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign smp[l].re = signed'(i_smp_re[l]);
    assign smp[l].im = signed'(i_smp_im[l]);
  end

  rdm_top #(
      .LANES   (LANES),
      .HAS_EQ  (GW_HAS_EQ),
      .HAS_APSK(GW_HAS_APSK),
      .HAS_SOFT(GW_HAS_SOFT)
  ) u_top (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_smp_valid  (i_smp_valid),
      .i_smp        (smp),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_llr_tvalid (o_llr_tvalid),
      .i_llr_tready (i_llr_tready),
      .o_llr_tdata  (o_llr_tdata),
      .o_llr_tuser  (o_llr_tuser),
      .o_llr_tlast  (o_llr_tlast),
      .o_soft_tvalid(soft_tvalid),
      .i_soft_tready(1'b1),
      .o_soft_tdata (soft_tdata),
      .o_soft_tuser (soft_tuser),
      .o_soft_tlast (soft_tlast)
  );

endmodule
