module rdm_carrier_recip #(
    parameter  int VALUE_W = 16,
    localparam int LEN_W   = $clog2(VALUE_W + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [VALUE_W-1:0] i_value,
    output logic [       15:0] o_recip,
    output logic [  LEN_W-1:0] o_len
);

  localparam int STAGES = 9;
  localparam logic [15:0] SEED_BASE = 16'd46261;
  localparam logic [15:0] SEED_SLOPE = 16'd30840;
  localparam logic [16:0] TWO = 17'd32768;

  // normalization
  logic [LEN_W-1:0] bit_len;

  always_comb begin
    bit_len = '0;
    for (int b = 0; b < VALUE_W; b++) begin
      if (i_value[b]) begin
        bit_len = LEN_W'(unsigned'(b + 1));
      end
    end
  end

  logic [     15:0] mant_r[STAGES];
  logic [LEN_W-1:0] len_r [STAGES];

  always_ff @(posedge i_clk) begin
    mant_r[0] <= 16'({i_value, 16'd0} >> bit_len);
    len_r[0]  <= bit_len;
    for (int s = 1; s < STAGES; s++) begin
      mant_r[s] <= mant_r[s-1];
      len_r[s]  <= len_r[s-1];
    end
  end

  // linear seed
  logic [15:0] seed_high_r;
  logic [15:0] r0_r;

  always_ff @(posedge i_clk) begin
    seed_high_r <= 16'((32'(SEED_SLOPE) * 32'(mant_r[0])) >> 16);
    r0_r        <= SEED_BASE - seed_high_r;
  end

  // first newton step
  logic [15:0] check1_r;
  logic [15:0] r0_d1_r;
  logic [15:0] r0_d2_r;
  logic [16:0] err1_r;
  logic [15:0] r1_r;

  always_ff @(posedge i_clk) begin
    check1_r <= 16'((32'(mant_r[2]) * 32'(r0_r)) >> 16);
    r0_d1_r  <= r0_r;
    err1_r   <= TWO - 17'(check1_r);
    r0_d2_r  <= r0_d1_r;
    r1_r     <= 16'((33'(r0_d2_r) * 33'(err1_r)) >> 14);
  end

  // second newton step
  logic [15:0] check2_r;
  logic [15:0] r1_d1_r;
  logic [15:0] r1_d2_r;
  logic [16:0] err2_r;
  logic [15:0] r2_r;

  always_ff @(posedge i_clk) begin
    check2_r <= 16'((32'(mant_r[5]) * 32'(r1_r)) >> 16);
    r1_d1_r  <= r1_r;
    err2_r   <= TWO - 17'(check2_r);
    r1_d2_r  <= r1_d1_r;
    r2_r     <= 16'((33'(r1_d2_r) * 33'(err2_r)) >> 14);
  end

  // valid pipeline
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_recip = r2_r;
  assign o_len   = len_r[STAGES-1];

`ifndef SYNTHESIS
  // the seed and both steps stay inside 2.14 for a normalized mantissa
  property p_recip_range;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> (r2_r >= 16'd16380 && r2_r <= 16'd32768);
  endproperty
  a_recip_range :
  assert property (p_recip_range);
`endif

endmodule
