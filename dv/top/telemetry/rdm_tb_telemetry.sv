module rdm_tb_telemetry;

  localparam int LANES = rdm_pkg::TM_LANES;
  localparam logic [31:0] BUILD_VALUE = rdm_tb_regs_pkg::BUILD_TELEMETRY;

  logic clk;
  logic rst_n;

  rdm_apb_if apb_if (.clk(clk));
  rdm_smp_if smp_if (.clk(clk));
  rdm_axis_if llr_if (.clk(clk));
  rdm_axis_if soft_if (.clk(clk));

  rdm_telemetry u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_smp_valid  (smp_if.valid),
      .i_smp_re     (smp_if.re[LANES-1:0]),
      .i_smp_im     (smp_if.im[LANES-1:0]),
      .i_psel       (apb_if.psel),
      .i_penable    (apb_if.penable),
      .i_pwrite     (apb_if.pwrite),
      .i_paddr      (apb_if.paddr),
      .i_pwdata     (apb_if.pwdata),
      .i_pstrb      (apb_if.pstrb),
      .i_pprot      (apb_if.pprot),
      .o_prdata     (apb_if.prdata),
      .o_pready     (apb_if.pready),
      .o_pslverr    (apb_if.pslverr),
      .o_irq        (),
      .o_llr_tvalid (llr_if.tvalid),
      .i_llr_tready (llr_if.tready),
      .o_llr_tdata  (llr_if.tdata),
      .o_llr_tuser  (llr_if.tuser),
      .o_llr_tlast  (llr_if.tlast),
      .o_soft_tvalid(soft_if.tvalid),
      .i_soft_tready(soft_if.tready),
      .o_soft_tdata (soft_if.tdata),
      .o_soft_tuser (soft_if.tuser),
      .o_soft_tlast (soft_if.tlast)
  );

  // soft stream sink, held to the same port rules
  rdm_tb_pkg::rdm_axis_sink soft_sink;
  initial begin
    soft_sink = new(soft_if, "soft", 1'b0, 91);
    soft_sink.ready_percent = 90;
    fork
      soft_sink.run();
    join_none
  end

  property p_soft_quiet;
    @(posedge clk) !rst_n |-> !soft_if.tvalid;
  endproperty
  a_soft_quiet :
  assert property (p_soft_quiet)
  else rdm_tb_pkg::fail("soft tvalid high during reset");

  property p_soft_hold;
    @(posedge clk) disable iff (!rst_n)
      soft_if.tvalid && !soft_if.tready |=> soft_if.tvalid && $stable(
        soft_if.tdata
    ) && $stable(
        soft_if.tuser
    ) && $stable(
        soft_if.tlast
    );
  endproperty
  a_soft_hold :
  assert property (p_soft_hold)
  else rdm_tb_pkg::fail("soft stream changed a pending beat");

  `include "rdm_tb_body.svh"

endmodule
