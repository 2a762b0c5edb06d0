module rdm_compact
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES,
    parameter int WORD_PTS = GW_WORD_PTS,
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the flush runs from the start pulse until input returns
    input  dropout_t                 i_dropout,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_valid,
    input  logic     [  COUNT_W-1:0] i_count,
    input  logic                     i_parity,
    input  sym_t     [    LANES-1:0] i_pts,
    input  logic     [   FREQ_W-1:0] i_freq,
    output logic                     o_valid,
    output sym_t     [ WORD_PTS-1:0] o_pts,
    output logic     [   FREQ_W-1:0] o_freq,
    output logic     [WORD_SYMS-1:0] o_flush
);

  localparam int PAIR_PTS = WORD_PTS / WORD_SYMS;
  localparam int VEC_SYMS = LANES / 2;
  localparam int BUF_SYMS = 2 * WORD_SYMS;
  localparam int HOLD_SYMS = WORD_SYMS - 1;
  localparam int NEW_W = $clog2(VEC_SYMS + 1);
  localparam int OCC_W = $clog2(BUF_SYMS + 1);
  localparam logic [OCC_W-1:0] WORD_OCC = OCC_W'(WORD_SYMS);
  localparam logic [OCC_W-1:0] HOLD_OCC = OCC_W'(HOLD_SYMS);
  localparam logic [OCC_W-1:0] BUF_OCC = OCC_W'(BUF_SYMS);
  localparam logic [COUNT_W-1:0] MAX_COUNT = COUNT_W'(LANES);
  localparam int FLUSH_W = $clog2(FLUSH_WORDS + 1);
  localparam logic [FLUSH_W-1:0] FLUSH_LAST = FLUSH_W'(FLUSH_WORDS - 1);

  // pending on-time point
  logic               pend_valid_r;
  sym_t               pend_pt_r;
  logic [ FREQ_W-1:0] pend_freq_r;
  logic [COUNT_W-1:0] last_index;
  logic               last_on_time;

  assign last_index   = i_count - COUNT_W'(1'b1);
  assign last_on_time = !(i_parity ^ last_index[0]);

  // a dropout discards the pending point, so no symbol pairs across the gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_dropout.start) begin
      pend_valid_r <= 1'b0;
    end else if (i_valid && i_count != '0) begin
      pend_valid_r <= last_on_time;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_count != '0 && last_on_time) begin
      pend_pt_r   <= i_pts[last_index];
      pend_freq_r <= i_freq;
    end
  end

  // pairing
  logic [COUNT_W-1:0] mid_count;
  logic               drop_first;
  logic [  NEW_W-1:0] new_count;

  // An on-time point still pending at a dropout start has a strobe number, so it
  // leaves as a symbol with a zero mid-symbol point to keep the symbol count equal
  // to the on-time strobe count.
  logic               orphan;

  assign orphan     = i_dropout.start && !i_valid && pend_valid_r;
  assign mid_count  = (i_count + COUNT_W'(i_parity)) >> 1;
  assign drop_first = i_parity && i_count != '0 && !pend_valid_r;
  assign new_count  = i_valid ? NEW_W'(mid_count - COUNT_W'(drop_first)) : NEW_W'(orphan);

  sym_t              cand_on  [VEC_SYMS+1];
  sym_t              cand_mid [VEC_SYMS+1];
  logic [FREQ_W-1:0] cand_freq[VEC_SYMS+1];

  for (genvar s = 0; s <= VEC_SYMS; s++) begin : g_cand
    if (s == 0) begin : g_first
      assign cand_on[s]   = (i_parity || orphan) ? pend_pt_r : i_pts[0];
      assign cand_mid[s]  = orphan ? '0 : i_parity ? i_pts[0] : i_pts[1];
      assign cand_freq[s] = (i_parity || orphan) ? pend_freq_r : i_freq;
    end else if (s < VEC_SYMS) begin : g_mid
      assign cand_on[s]   = i_parity ? i_pts[2*s-1] : i_pts[2*s];
      assign cand_mid[s]  = i_parity ? i_pts[2*s] : i_pts[2*s+1];
      assign cand_freq[s] = i_freq;
    end else begin : g_spare
      // reached only by a dropped first symbol, which starts on a mid point
      assign cand_on[s]   = i_pts[2*s-1];
      assign cand_mid[s]  = i_pts[2*s-1];
      assign cand_freq[s] = i_freq;
    end
  end

  logic [ NEW_W-1:0] new_count_r;
  sym_t              new_on_r    [VEC_SYMS];
  sym_t              new_mid_r   [VEC_SYMS];
  logic [FREQ_W-1:0] new_freq_r  [VEC_SYMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_count_r <= '0;
    end else begin
      new_count_r <= new_count;
    end
  end

  for (genvar s = 0; s < VEC_SYMS; s++) begin : g_new
    always_ff @(posedge i_clk) begin
      new_on_r[s]   <= drop_first ? cand_on[s+1] : cand_on[s];
      new_mid_r[s]  <= drop_first ? cand_mid[s+1] : cand_mid[s];
      new_freq_r[s] <= drop_first ? cand_freq[s+1] : cand_freq[s];
    end
  end

  // elastic buffer
  logic [  OCC_W-1:0] occ_r;
  sym_t               hold_on_r     [ HOLD_SYMS];
  sym_t               hold_mid_r    [ HOLD_SYMS];
  logic [ FREQ_W-1:0] hold_freq_r   [ HOLD_SYMS];
  logic [  OCC_W-1:0] total;
  logic               emit;
  sym_t               merged_on     [BUF_SYMS-1];
  sym_t               merged_mid    [BUF_SYMS-1];
  logic [ FREQ_W-1:0] merged_freq   [BUF_SYMS-1];

  // flush after a dropout
  logic               flush_r;
  logic [FLUSH_W-1:0] flush_count_r;
  logic               flush_on;
  logic               emit_full;
  logic               flush_zero;

  assign total      = occ_r + OCC_W'(new_count_r);
  assign emit_full  = total >= WORD_OCC;
  assign flush_on   = flush_r & ~i_valid;
  assign flush_zero = flush_on & (total == '0);
  assign emit       = emit_full | flush_on;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r       <= 1'b0;
      flush_count_r <= '0;
    end else if (i_dropout.start) begin
      flush_r       <= 1'b1;
      flush_count_r <= '0;
    end else if (i_valid || (flush_zero && flush_count_r == FLUSH_LAST)) begin
      flush_r <= 1'b0;
    end else if (flush_zero) begin
      flush_count_r <= flush_count_r + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < BUF_SYMS - 1; i++) begin
      merged_on[i]   = '0;
      merged_mid[i]  = '0;
      merged_freq[i] = '0;
      for (int held = 0; held <= HOLD_SYMS; held++) begin
        if (occ_r == OCC_W'(unsigned'(held))) begin
          if (i < held) begin
            merged_on[i]   = hold_on_r[i];
            merged_mid[i]  = hold_mid_r[i];
            merged_freq[i] = hold_freq_r[i];
          end else if (i - held < VEC_SYMS) begin
            merged_on[i]   = new_on_r[i-held];
            merged_mid[i]  = new_mid_r[i-held];
            merged_freq[i] = new_freq_r[i-held];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= emit_full ? total - WORD_OCC : (flush_on ? '0 : total);
    end
  end

  for (genvar i = 0; i < HOLD_SYMS; i++) begin : g_hold
    always_ff @(posedge i_clk) begin
      hold_on_r[i]   <= emit_full ? merged_on[i+WORD_SYMS] : merged_on[i];
      hold_mid_r[i]  <= emit_full ? merged_mid[i+WORD_SYMS] : merged_mid[i];
      hold_freq_r[i] <= emit_full ? merged_freq[i+WORD_SYMS] : merged_freq[i];
    end
  end

  // word output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_flush <= '0;
    end else begin
      o_valid <= emit;
      for (int s = 0; s < WORD_SYMS; s++) begin
        o_flush[s] <= emit && total <= OCC_W'(unsigned'(s));
      end
    end
  end

  // symbols past the buffer fill of a flushed word are zero
  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_word
    localparam logic [OCC_W-1:0] SLOT = OCC_W'(s);
    logic present;

    assign present = total > SLOT;

    if (PAIR_PTS == 2) begin : g_pair
      always_ff @(posedge i_clk) begin
        if (emit) begin
          o_pts[2*s]   <= present ? merged_on[s] : '0;
          o_pts[2*s+1] <= present ? merged_mid[s] : '0;
        end
      end
    end else begin : g_on_time
      always_ff @(posedge i_clk) begin
        if (emit) begin
          o_pts[s] <= present ? merged_on[s] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit && !flush_zero) begin
      o_freq <= merged_freq[0];
    end
  end

`ifndef SYNTHESIS
  a_word_pts :
  assert property (@(posedge i_clk) PAIR_PTS * WORD_SYMS == WORD_PTS && PAIR_PTS >= 1);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_count <= MAX_COUNT);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r + OCC_W'(new_count_r) <= BUF_OCC);
  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= HOLD_OCC);
  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_on && !emit_full |=> occ_r == '0);
  a_flush_only_padding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush != '0 |-> o_valid);
  a_flush_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> flush_count_r <= FLUSH_LAST);
`endif

endmodule
