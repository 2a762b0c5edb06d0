module rdm_carrier_tag_start
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic                    i_sof_any,
    input  logic [       POS_W-1:0] i_sof_pos,
    input  logic [    UW_LEN_W-1:0] i_uw_len,
    input  logic [  DATA_LEN_W-1:0] i_data_len,
    input  logic                    i_pilot_en,
    input  logic [PILOT_CODE_W-1:0] i_pilot_code,
    output logic                    o_in_step,
    output logic                    o_last_in_step
);

  localparam int QUOT_W = DATA_LEN_W - 5;
  localparam int DIV_W = PILOT_CODE_W + 1;
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(QUOT_W + 1);
  localparam logic [POS_W-1:0] HDR_LEN = POS_W'(HDR_SYMS);

  logic [       POS_W-1:0] frame_start_r;
  logic [    UW_LEN_W-1:0] frame_uw_len_r;
  logic [  DATA_LEN_W-1:0] frame_data_len_r;
  logic                    frame_pilot_en_r;
  logic [PILOT_CODE_W-1:0] frame_pilot_code_r;
  logic                    frame_seen_r;
  logic [       AGE_W-1:0] frame_age_r;
  logic                    in_step_r;
  logic [      QUOT_W-1:0] blocks_dividend;
  logic [       DIV_W-1:0] blocks_divisor;
  logic [       DIV_W-1:0] div_rem_r          [QUOT_W];
  logic [      QUOT_W-1:0] div_quot_r         [QUOT_W];
  logic [       POS_W-1:0] base_start_r;
  logic [       POS_W-1:0] next_start_r;

  assign o_in_step = frame_seen_r && frame_age_r == AGE_READY && i_sof_pos == next_start_r;
  assign o_last_in_step = in_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_seen_r <= 1'b0;
      frame_age_r  <= '0;
      in_step_r    <= 1'b0;
    end else if (i_valid && i_sof_any) begin
      frame_seen_r <= 1'b1;
      frame_age_r  <= '0;
      in_step_r    <= o_in_step;
    end else if (frame_age_r != AGE_READY) begin
      frame_age_r <= frame_age_r + AGE_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_sof_any) begin
      frame_start_r      <= i_sof_pos;
      frame_uw_len_r     <= i_uw_len;
      frame_data_len_r   <= i_data_len;
      frame_pilot_en_r   <= i_pilot_en;
      frame_pilot_code_r <= i_pilot_code;
    end
  end

  // pilot blocks per frame by restoring division, one quotient bit per clock
  // The stages read the held frame configuration rather than carrying it, so the result is
  // only trusted once AGE_READY clocks have passed since the frame start.
  assign blocks_dividend = QUOT_W'((frame_data_len_r - DATA_LEN_W'(1'b1)) >> 5);
  assign blocks_divisor  = DIV_W'(frame_pilot_code_r) + DIV_W'(1'b1);

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < QUOT_W; b++) begin
      logic [DIV_W:0] trial;
      logic [QUOT_W-1:0] quot;
      if (b == 0) begin
        trial = (DIV_W + 1)'(blocks_dividend[QUOT_W-1]);
        quot  = '0;
      end else begin
        trial = {div_rem_r[b-1], blocks_dividend[QUOT_W-1-b]};
        quot  = div_quot_r[b-1];
      end
      if (trial >= {1'b0, blocks_divisor}) begin
        div_rem_r[b]  <= DIV_W'(trial - {1'b0, blocks_divisor});
        div_quot_r[b] <= quot | (QUOT_W'(1'b1) << (QUOT_W - 1 - b));
      end else begin
        div_rem_r[b]  <= DIV_W'(trial);
        div_quot_r[b] <= quot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    base_start_r <= frame_start_r + POS_W'(frame_uw_len_r) + POS_W'(frame_data_len_r) + HDR_LEN;
    if (frame_pilot_en_r) begin
      next_start_r <= base_start_r + POS_W'({div_quot_r[QUOT_W-1], 5'd0});
    end else begin
      next_start_r <= base_start_r;
    end
  end

endmodule
