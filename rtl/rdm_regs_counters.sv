module rdm_regs_counters
  import rdm_pkg::*;
#(
    parameter int COUNTERS = 31
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  evt_cnt_t [COUNTERS-1:0]            i_evt,
    input  logic     [COUNTERS-1:0]            i_clear,
    output logic     [COUNTERS-1:0][CNT_W-1:0] o_cnt,
    output logic     [COUNTERS-1:0]            o_evt_seen
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // event input stage
  evt_cnt_t [COUNTERS-1:0] evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= i_evt;
    end
  end

  // saturating counters
  logic [COUNTERS-1:0][CNT_W-1:0] cnt_r;
  logic [COUNTERS-1:0][CNT_W-1:0] cnt_nxt;

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      logic [CNT_W-1:0] base;
      logic [  CNT_W:0] sum;

      base = i_clear[c] ? '0 : cnt_r[c];
      sum = {1'b0, base} + {{(CNT_W + 1 - EVT_W) {1'b0}}, evt_r[c]};
      cnt_nxt[c] = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  assign o_cnt = cnt_r;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_seen
    assign o_evt_seen[c] = |evt_r[c];
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < COUNTERS; c++) begin : g_check
    // a counter only moves up unless cleared, and stops at the top
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_clear[c]
    ) && $past(
        i_rst_n
    ) |-> cnt_r[c] >= $past(
        cnt_r[c]
    ));

    a_hold_at_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        cnt_r[c]
    ) == CNT_MAX && !$past(
        i_clear[c]
    ) && $past(
        i_rst_n
    ) |-> cnt_r[c] == CNT_MAX);
  end
`endif

endmodule
