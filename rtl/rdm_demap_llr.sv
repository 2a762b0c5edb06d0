module rdm_demap_llr
  import rdm_pkg::*;
  import rdm_demap_recip_pkg::*;
#(
    localparam int SHIFT_W = 4
) (
    input  logic                                        i_clk,
    input  sym_t [WORD_SYMS-1:0]                        i_syms,
    input  logic [  RECIP_W-1:0]                        i_recip,
    input  logic [  SHIFT_W-1:0]                        i_shift,
    output logic [WORD_SYMS-1:0][LLR_PER_SYM*LLR_W-1:0] o_llr,
    output logic [WORD_SYMS-1:0][      LLR_PER_SYM-1:0] o_sat
);

  localparam int QPSK_BITS = 2;
  localparam int PROD_W = SYM_W + RECIP_W;
  localparam int SCALED_W = PROD_W - 10;
  localparam logic [SHIFT_W:0] SHIFT_BASE = (SHIFT_W + 1)'(10);
  localparam logic signed [SCALED_W-1:0] LLR_MAX = SCALED_W'(31);
  localparam logic signed [SCALED_W-1:0] LLR_MIN = -SCALED_W'(31);

  // stage 1: component times reciprocal, exact
  logic signed [ PROD_W-1:0] prod_r   [WORD_SYMS][QPSK_BITS];
  logic        [SHIFT_W-1:0] shift_r;
  logic signed [  RECIP_W:0] component[WORD_SYMS][QPSK_BITS];
  logic signed [  RECIP_W:0] recip;

  assign recip = $signed({1'b0, i_recip});

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      component[s][0] = (RECIP_W + 1)'(i_syms[s].re);
      component[s][1] = (RECIP_W + 1)'(i_syms[s].im);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < QPSK_BITS; b++) begin
        prod_r[s][b] <= component[s][b] * recip;
      end
    end
    shift_r <= i_shift;
  end

  // stage 2: scale down to one bit below the llr lsb
  logic signed [SCALED_W-1:0] scaled_r[WORD_SYMS][QPSK_BITS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < QPSK_BITS; b++) begin
        scaled_r[s][b] <= SCALED_W'(prod_r[s][b] >>> ({1'b0, shift_r} + SHIFT_BASE));
      end
    end
  end

  // stage 3: round half up and clamp to plus or minus 31
  logic signed [SCALED_W-1:0] rounded[WORD_SYMS][QPSK_BITS];

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < QPSK_BITS; b++) begin
        rounded[s][b] = (scaled_r[s][b] + SCALED_W'(1)) >>> 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr <= '0;
    o_sat <= '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < QPSK_BITS; b++) begin
        if (rounded[s][b] > LLR_MAX) begin
          o_llr[s][b*LLR_W+:LLR_W] <= LLR_MAX[LLR_W-1:0];
          o_sat[s][b] <= 1'b1;
        end else if (rounded[s][b] < LLR_MIN) begin
          o_llr[s][b*LLR_W+:LLR_W] <= LLR_MIN[LLR_W-1:0];
          o_sat[s][b] <= 1'b1;
        end else begin
          o_llr[s][b*LLR_W+:LLR_W] <= rounded[s][b][LLR_W-1:0];
        end
      end
    end
  end

endmodule
