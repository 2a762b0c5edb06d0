module rdm_demap_golay
  import rdm_pkg::*;
#(
    localparam int CODE_W = 2 * HDR_BITS
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [  CODE_W-1:0] i_code,
    input  logic                i_skip,
    output logic                o_valid,
    output logic                o_skip,
    output logic [HDR_BITS-1:0] o_info,
    output logic [  CODE_W-1:0] o_code,
    output logic                o_ok
);

  typedef logic [HDR_BITS-1:0] word_t;

  localparam word_t ROW[HDR_BITS] = rdm_demap_sync_pkg::GOLAY_ROW;

  function automatic word_t times_b(input word_t value);
    return rdm_demap_sync_pkg::golay_times_b(value);
  endfunction

  function automatic logic weight_le(input word_t value, input int limit);
    int count;
    count = 0;
    for (int i = 0; i < HDR_BITS; i++) begin
      count += int'(value[i]);
    end
    return count <= limit;
  endfunction

  // valid pipeline
  // A given-up header has no code bits and decides nothing. It passes with the same latency as
  // a codeword so that results leave in the order of their frames.
  logic [3:0] valid_r;
  logic [3:0] skip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      skip_r  <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
      skip_r  <= {skip_r[2:0], i_skip};
    end
  end

  // syndrome
  word_t info1_r;
  word_t synd1_r;

  always_ff @(posedge i_clk) begin
    info1_r <= i_code[HDR_BITS-1:0];
    synd1_r <= i_code[CODE_W-1:HDR_BITS] ^ times_b(i_code[HDR_BITS-1:0]);
  end

  // patterns with at most one information error
  word_t                info2_r;
  word_t                back2_r;
  logic                 low2_r;
  logic  [HDR_BITS-1:0] near2_r;

  always_ff @(posedge i_clk) begin
    info2_r <= info1_r;
    back2_r <= times_b(synd1_r);
    low2_r  <= weight_le(synd1_r, 3);
    for (int i = 0; i < HDR_BITS; i++) begin
      near2_r[i] <= weight_le(synd1_r ^ ROW[i], 2);
    end
  end

  // patterns with at most one parity error
  word_t                info3_r;
  word_t                back3_r;
  logic                 low3_r;
  logic  [HDR_BITS-1:0] near3_r;
  logic                 back_low3_r;
  logic  [HDR_BITS-1:0] back_near3_r;

  always_ff @(posedge i_clk) begin
    info3_r     <= info2_r;
    back3_r     <= back2_r;
    low3_r      <= low2_r;
    near3_r     <= near2_r;
    back_low3_r <= weight_le(back2_r, 3);
    for (int i = 0; i < HDR_BITS; i++) begin
      back_near3_r[i] <= weight_le(back2_r ^ ROW[i], 2);
    end
  end

  // correction
  word_t info_nxt;
  logic  ok_nxt;

  always_comb begin
    info_nxt = info3_r;
    ok_nxt   = 1'b1;
    if (low3_r) begin
      info_nxt = info3_r;
    end else if (|near3_r) begin
      for (int i = HDR_BITS - 1; i >= 0; i--) begin
        if (near3_r[i]) begin
          info_nxt = info3_r ^ (word_t'(1) << i);
        end
      end
    end else if (back_low3_r) begin
      info_nxt = info3_r ^ back3_r;
    end else if (|back_near3_r) begin
      for (int i = HDR_BITS - 1; i >= 0; i--) begin
        if (back_near3_r[i]) begin
          info_nxt = info3_r ^ back3_r ^ ROW[i];
        end
      end
    end else begin
      ok_nxt = 1'b0;
    end
  end

  word_t info4_r;
  word_t parity4_r;
  logic  ok4_r;

  // the decoded bits re-encoded, so the header symbols can serve as known symbols
  always_ff @(posedge i_clk) begin
    info4_r   <= info_nxt;
    parity4_r <= times_b(info_nxt);
    ok4_r     <= ok_nxt;
  end

  assign o_valid = valid_r[3];
  assign o_skip  = skip_r[3];
  assign o_info  = info4_r;
  assign o_code  = {parity4_r, info4_r};
  assign o_ok    = ok4_r;

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_skip_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skip |-> !i_valid);
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_info, o_ok}));
`endif

endmodule
