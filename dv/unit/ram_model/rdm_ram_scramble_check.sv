`timescale 1ns / 1ps

module rdm_ram_scramble_check #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256,
    parameter int OPS = 3000,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int CHUNKS = (WIDTH + 31) / 32;
  localparam logic [31:0] MULTIPLIER = 32'h9e37_79b1;
  localparam logic [31:0] INCREMENT = 32'h7f4a_7c15;
  localparam logic [31:0] CHUNK_KEY = 32'h6d2b_79f5;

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

  function automatic logic [WIDTH-1:0] pattern(input logic [31:0] state);
    logic [CHUNKS*32-1:0] wide;
    for (int c = 0; c < CHUNKS; c++) wide[c*32+:32] = state ^ (32'(c) * CHUNK_KEY);
    return wide[WIDTH-1:0];
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // reference array, for the reads between the idle cycles
  logic [WIDTH-1:0] model  [DEPTH];
  bit               written[DEPTH];

  initial begin
    logic [     31:0] state;
    bit               locked;
    bit               read;
    bit               check;
    logic [WIDTH-1:0] want;
    int               seen;

    o_done = 1'b0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    locked = 1'b0;
    read = 1'b0;
    check = 1'b0;
    want = '0;
    seen = 0;
    if (!$test$plusargs("scramble")) begin
      o_done = 1'b1;
    end else begin
      @(negedge i_clk);
      for (int op = 0; op < OPS; op++) begin
        @(negedge i_clk);

        // the edge just taken scrambles unless it closed a read
        if (locked) state = state * MULTIPLIER + INCREMENT;
        if (!read) begin
          if (!locked) begin
            state  = rdata[31:0];
            locked = 1'b1;
          end
          if (rdata !== pattern(state)) begin
            $error("ram %0dx%0d: idle read data 0x%0h, expected pattern 0x%0h", DEPTH, WIDTH,
                   rdata, pattern(state));
            o_errors++;
          end
          seen++;
        end else if (check && rdata !== want) begin
          $error("ram %0dx%0d: read 0x%0h gave 0x%0h, expected 0x%0h", DEPTH, WIDTH, addr, rdata,
                 want);
          o_errors++;
        end

        // idle, write or read
        case ($urandom_range(
            7, 0
        ))
          0, 1: begin
            en = 1'b1;
            we = 1'b1;
          end
          2: begin
            en = 1'b1;
            we = 1'b0;
          end
          default: begin
            en = 1'b0;
            we = $urandom_range(1, 0) == 1;
          end
        endcase
        addr  = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wdata = random_word();
        read  = en && !we;
        check = read && written[addr];
        want  = model[addr];
        if (en && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end
      if (seen < OPS / 2) begin
        $error("ram %0dx%0d: only %0d idle cycles checked", DEPTH, WIDTH, seen);
        o_errors++;
      end
      en = 1'b0;
      o_done = 1'b1;
    end
  end

endmodule
