module rdm_decim_gearbox
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic  [DECIM_SEL_W-1:0] i_stages,
    input  logic                    i_valid,
    input  cplx_t [      LANES-1:0] i_vec,
    output logic                    o_valid,
    output cplx_t [      LANES-1:0] o_vec
);

  localparam int LOG_LANES = $clog2(LANES);
  localparam int FILL_W = LOG_LANES + 1;
  localparam logic [FILL_W-1:0] FULL = FILL_W'(unsigned'(LANES));

  // samples per chunk from the last stage in use
  logic [FILL_W-1:0] chunk;

  always_comb begin
    chunk = FILL_W'(1);
    for (int k = 0; k <= LOG_LANES; k++) begin
      if (i_stages == DECIM_SEL_W'(unsigned'(k))) chunk = FILL_W'(unsigned'(LANES >> k));
    end
  end

  // fill level
  logic              take;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_sum;
  logic              full_r;

  assign take = i_valid && !i_flush;
  assign fill_sum = fill_r + chunk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r <= '0;
      full_r <= 1'b0;
    end else begin
      full_r <= take && fill_sum == FULL;
      if (take) fill_r <= (fill_sum == FULL) ? '0 : fill_sum;
    end
  end

  // shift register, the newest chunk enters at the top lanes
  cplx_t [LANES-1:0] buffer_r;
  cplx_t [LANES-1:0] buffer_nxt;

  always_comb begin
    buffer_nxt = buffer_r;
    for (int k = 0; k <= LOG_LANES; k++) begin
      if (chunk == FILL_W'(unsigned'(LANES >> k))) begin
        for (int l = 0; l < LANES; l++) begin
          if (l < LANES - (LANES >> k)) buffer_nxt[l] = buffer_r[(l+(LANES>>k))%LANES];
          else buffer_nxt[l] = i_vec[(l+(LANES>>k))%LANES];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) buffer_r <= buffer_nxt;
  end

  assign o_valid = full_r;
  assign o_vec   = buffer_r;

`ifndef SYNTHESIS
  property p_fill_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> (fill_r & (chunk - 1'b1)) == '0;
  endproperty
  a_fill_aligned :
  assert property (p_fill_aligned);

  property p_fill_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) fill_r < FULL;
  endproperty
  a_fill_bounded :
  assert property (p_fill_bounded);
`endif

endmodule
