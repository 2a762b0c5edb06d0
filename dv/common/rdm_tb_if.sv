interface rdm_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface rdm_smp_if (
    input logic clk
);
  logic                valid;
  longint              index;
  logic   [15:0][11:0] re;
  logic   [15:0][11:0] im;
endinterface

interface rdm_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [  4:0] tuser;
  logic         tlast;
endinterface
