`timescale 1ns / 1ps

module rdm_ram_check #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256,
    parameter int OPS = 4000,
    parameter bit SCRAMBLED = 1'b0,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  rdm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // reference array, written from the wrapper contract
  logic [WIDTH-1:0] model[DEPTH];
  bit               known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // a read value still on o_rdata one clock after its cycle
  logic [WIDTH-1:0] last_read;
  bit               was_read;
  int               held;

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    was_read = 1'b0;
    held = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int op = 0; op < OPS; op++) begin
      logic             read;
      logic [WIDTH-1:0] want;
      bit               check;
      @(negedge i_clk);
      if (was_read && rdata === last_read) held++;
      en = $urandom_range(3, 0) != 0;
      we = $urandom_range(1, 0) == 1;
      addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
      read = en && !we;
      check = read && known[addr];
      want = model[addr];
      if (en && we) begin
        model[addr] = wdata;
        known[addr] = 1'b1;
      end
      @(negedge i_clk);
      en = 1'b0;
      if (check && rdata !== want) begin
        $error("ram %0dx%0d: read 0x%0h gave 0x%0h, expected 0x%0h", DEPTH, WIDTH, addr, rdata,
               want);
        o_errors++;
      end
      was_read = read;
      last_read = rdata;
    end

    // Read data must not survive the idle cycle after its read where the model
    // scrambles it. Two chance matches are allowed for the narrow shapes.
    if (SCRAMBLED && held > 2) begin
      $error("ram %0dx%0d: read data held through %0d idle cycles", DEPTH, WIDTH, held);
      o_errors++;
    end
    o_done = 1'b1;
  end

endmodule
