module rdm_eq_update
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_filtered,
    input  window_t                           i_window,
    input  logic                              i_valid,
    input  errs_t                             i_err,
    input  logic                              i_dd,
    input  logic    [                    3:0] i_cma_shift,
    input  logic    [                    3:0] i_dd_shift,
    input  logic                              i_write_ok,
    input  logic                              i_load,
    input  logic    [       EQ_TAP_SEL_W-1:0] i_tap_sel,
    output taps_t                             o_taps,
    output sym_t                              o_tap,
    output logic    [$clog2(2*EQ_TAPS+1)-1:0] o_sat
);

  localparam int STAGES = 5;
  localparam int SAT_CNT_W = $clog2(2 * EQ_TAPS + 1);
  localparam int SLOT_W = $clog2(ERR_SLOTS);

  // points of the filtered words, shifted with each filtered word
  // packed, so that synthesis keeps the delay in registers rather than inferring a memory
  window_t [GRAD_DELAY-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      window_r[0] <= i_window;
      for (int i = 1; i < GRAD_DELAY; i++) begin
        window_r[i] <= window_r[i-1];
      end
    end
  end

  // error store, one entry per word in flight
  // errors leave the error pipeline on the clock and are taken when the 16th later word is
  // filtered, so the store is indexed by the word count modulo 16 on both sides
  errs_t [ERR_SLOTS-1:0] store_err_r;
  logic  [ERR_SLOTS-1:0] store_dd_r;
  logic  [   SLOT_W-1:0] write_slot_r;
  logic  [   SLOT_W-1:0] read_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      read_slot_r  <= '0;
    end else begin
      if (i_valid) begin
        write_slot_r <= write_slot_r + 1'b1;
      end
      if (i_filtered) begin
        read_slot_r <= read_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      store_err_r[write_slot_r] <= i_err;
      store_dd_r[write_slot_r]  <= i_dd;
    end
  end

  // next error, read one filtered word ahead to keep the store mux out of the products
  // at the top word rate the error is still on its way in when it is read, so it is bypassed
  logic  [SLOT_W-1:0] next_slot;
  logic               bypass;
  errs_t              next_err_r;
  logic               next_dd_r;

  assign next_slot = read_slot_r + 1'b1;
  assign bypass    = i_valid && write_slot_r == next_slot;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      next_err_r <= bypass ? i_err : store_err_r[next_slot];
      next_dd_r  <= bypass ? i_dd : store_dd_r[next_slot];
    end
  end

  errs_t err;
  sym_t [WIN_PTS-1:0] points;

  assign err    = next_err_r;
  assign points = window_r[GRAD_DELAY-1];

  // mode of the word in each stage
  logic [STAGES-1:0] dd_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      dd_r <= {dd_r[STAGES-2:0], next_dd_r};
    end
  end

  // one update per tap, tap k on the point k places before the last one of each symbol
  logic [3:0] shift;
  logic write;
  acc_t start[EQ_TAPS];
  logic [EQ_TAPS-1:0] sat_re;
  logic [EQ_TAPS-1:0] sat_im;
  taps_t rounded;

  assign shift = dd_r[STAGES-1] ? i_dd_shift : i_cma_shift;
  assign write = i_filtered && i_write_ok;

  for (genvar k = 0; k < EQ_TAPS; k++) begin : g_tap
    sym_t [WORD_SYMS-1:0] tap_points;

    always_comb begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        tap_points[s] = points[15+2*s-k];
      end
    end

    assign start[k].re = k == CENTRE_TAP ? CENTRE_ACC : '0;
    assign start[k].im = '0;

    rdm_eq_update_tap u_tap (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_filtered(i_filtered),
        .i_points  (tap_points),
        .i_err     (err),
        .i_shift   (shift),
        .i_write   (write),
        .i_load    (i_load),
        .i_start   (start[k]),
        .o_tap     (o_taps[k]),
        .o_rounded (rounded[k]),
        .o_sat_re  (sat_re[k]),
        .o_sat_im  (sat_im[k])
    );
  end

  // saturations of the last write
  logic [SAT_CNT_W-1:0] sat_count;

  always_comb begin
    sat_count = '0;
    for (int k = 0; k < EQ_TAPS; k++) begin
      sat_count = sat_count + SAT_CNT_W'(sat_re[k]) + SAT_CNT_W'(sat_im[k]);
    end
  end

  assign o_tap = rounded[i_tap_sel];
  assign o_sat = sat_count;

`ifndef SYNTHESIS
  // words filtered whose error is not yet stored, at most the depth of the store
  int in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(i_filtered) - int'(i_valid);
    end
  end

  a_store_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight >= 0 && in_flight <= ERR_SLOTS);
  a_load_centres :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |=> o_taps[CENTRE_TAP].re == TAP_W'(CENTRE_ACC >>> (ACC_W - TAP_W))
      && o_taps[CENTRE_TAP].im == '0);
  a_write_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> i_filtered);
`endif

endmodule
