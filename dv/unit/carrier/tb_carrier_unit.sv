module tb_carrier_unit;
  tb_carrier u_ff_bench ();
  tb_carrier_fll u_fll_bench ();
endmodule
