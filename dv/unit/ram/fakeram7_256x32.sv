// simulation model of the ASAP7 macro; the read data is scrambled in every cycle that
// is not a read, so a user that holds o_rdata past its cycle fails
module fakeram7_256x32 (
    output logic [32-1:0] rd_out,
    input  logic [ 8-1:0] addr_in,
    input  logic          we_in,
    input  logic [32-1:0] wd_in,
    input  logic          clk,
    input  logic          ce_in
);

  logic [32-1:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 32'({(32 + 31) / 32{$urandom()}});
    end
  end

endmodule
