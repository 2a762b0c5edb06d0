module rdm_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef RDM_ASAP7

  localparam int FLOP_BITS = 4096;

  // macro shape by depth and width
  localparam int MACRO_DEPTH = DEPTH <= 64 ? 64 : (DEPTH <= 256 || WIDTH > 39) ? 256 : 2048;
  localparam int MACRO_WIDTH = DEPTH <= 64 ? 256
      : DEPTH <= 256 ? (WIDTH <= 32 ? 32 : WIDTH <= 34 ? 34 : 256) : (WIDTH <= 39 ? 39 : 256);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;
    logic [    MACRO_ADDR_W-1:0]                       macro_addr;
    logic [           ROW_W-1:0]                       row;
    logic [           ROW_W-1:0]                       row_r;

    assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_stacked
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = i_addr;
      end
      assign row = '0;
    end

    // the row select is registered with the read, so the latency stays one clock
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && row == ROW_W'(unsigned'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_WIDTH == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // padding columns above WIDTH are written as zero and never read
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rdata_wide = rdata_rows[row_r];
    assign o_rdata = rdata_wide[WIDTH-1:0];
  end

`else

  // simulation model
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem_r   [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic [     31:0] noise_r;
  logic [WIDTH-1:0] noise;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  // The read data is scrambled in every cycle that does not follow a read, because a
  // macro does not hold it. A user that takes o_rdata late then reads noise.
  always_ff @(posedge i_clk) begin
    noise_r <= noise_r * 32'h9e37_79b1 + 32'h7f4a_7c15;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // chunks above WIDTH are dropped
  logic [CHUNKS*32-1:0] noise_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      noise_wide[c*32+:32] = noise_r ^ (unsigned'(c) * 32'h6d2b_79f5);
    end
  end

  assign noise = noise_wide[WIDTH-1:0];

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end else begin
      rdata_r <= noise;
    end
  end

  assign o_rdata = rdata_r;

`endif

`ifndef SYNTHESIS
  // The wrapper has no reset, and the users' control state is random until their first
  // reset edge, so the checks start at the second clock.
  bit checking;

  initial begin
    checking = 1'b0;
    @(posedge i_clk);
    checking <= 1'b1;
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!checking) i_en |-> !$isunknown({i_we, i_addr}));

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!checking) !$isunknown(i_en));

  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!checking) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule
