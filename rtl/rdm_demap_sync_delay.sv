module rdm_demap_sync_delay #(
    parameter int WIDTH = 32,
    parameter int DELAY = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // two words per row, so the one-port RAM writes on odd words and reads on even ones
  localparam int ROWS = 1 << $clog2(DELAY / 2 + 2);
  localparam int ROW_W = $clog2(ROWS);
  localparam logic [ROW_W-1:0] READ_LEAD = ROW_W'((2 - DELAY) / 2);

  logic [ROW_W:0] count_r;
  logic [WIDTH-1:0] first_r;
  logic [2*WIDTH-1:0] rdata;
  logic [ROW_W-1:0] addr;
  logic read_r;
  logic [WIDTH-1:0] even_r;
  logic [WIDTH-1:0] odd_next_r;
  logic [WIDTH-1:0] odd_r;

  // the pair read on word n is output on words n + 2 and n + 3
  assign addr = count_r[0] ? count_r[ROW_W:1] : count_r[ROW_W:1] + READ_LEAD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      read_r  <= 1'b0;
    end else begin
      read_r <= i_en && !count_r[0];
      if (i_en) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !count_r[0]) begin
      first_r <= i_data;
    end
  end

  // The read data is valid only in the clock after the read, which is either
  // the clock of word n + 1 or a gap before it, so the odd word of the previous
  // pair is kept until word n + 1 has passed.
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      even_r     <= rdata[WIDTH-1:0];
      odd_next_r <= rdata[2*WIDTH-1:WIDTH];
      odd_r      <= odd_next_r;
    end
  end

  rdm_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(2 * WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (count_r[0]),
      .i_addr (addr),
      .i_wdata({i_data, first_r}),
      .o_rdata(rdata)
  );

  assign o_data = !count_r[0] ? even_r : read_r ? odd_next_r : odd_r;

`ifndef SYNTHESIS
  // the read data is taken before the odd word of its pair has passed
  a_capture_before_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> count_r[0]);

  initial begin
    assert (DELAY % 2 == 0 && DELAY >= 4)
    else $fatal(1, "rdm_demap_sync_delay needs an even delay of at least 4");
  end
`endif

endmodule
