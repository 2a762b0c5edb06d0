module rdm_tb_gateway;

  localparam int LANES = rdm_pkg::GW_LANES;
  localparam logic [31:0] BUILD_VALUE = rdm_tb_regs_pkg::BUILD_GATEWAY;

  logic clk;
  logic rst_n;

  rdm_apb_if apb_if (.clk(clk));
  rdm_smp_if smp_if (.clk(clk));
  rdm_axis_if llr_if (.clk(clk));

  rdm_gateway u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_smp_valid (smp_if.valid),
      .i_smp_re    (smp_if.re[LANES-1:0]),
      .i_smp_im    (smp_if.im[LANES-1:0]),
      .i_psel      (apb_if.psel),
      .i_penable   (apb_if.penable),
      .i_pwrite    (apb_if.pwrite),
      .i_paddr     (apb_if.paddr),
      .i_pwdata    (apb_if.pwdata),
      .i_pstrb     (apb_if.pstrb),
      .i_pprot     (apb_if.pprot),
      .o_prdata    (apb_if.prdata),
      .o_pready    (apb_if.pready),
      .o_pslverr   (apb_if.pslverr),
      .o_irq       (),
      .o_llr_tvalid(llr_if.tvalid),
      .i_llr_tready(llr_if.tready),
      .o_llr_tdata (llr_if.tdata),
      .o_llr_tuser (llr_if.tuser),
      .o_llr_tlast (llr_if.tlast)
  );

  `include "rdm_tb_body.svh"

endmodule
