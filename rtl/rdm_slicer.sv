module rdm_slicer
  import rdm_pkg::*;
  import rdm_demap_apsk_pkg::*;
#(
    parameter bit HAS_APSK = 1'b1
) (
    input  logic        i_clk,
    input  sym_t        i_sym,
    input  mod_e        i_mod,
    input  logic [15:0] i_ring1,
    input  logic [15:0] i_ring2,
    output sym_t        o_dec
);

  localparam int MAG_W = SYM_W;
  localparam int SQ_W = 2 * MAG_W;
  localparam int POW_W = SQ_W + 2;
  localparam int LINE_W = MAG_W + COS_W;
  localparam logic signed [SYM_W-1:0] QPSK_DEC = 16'sd2896;

  // ring table, two register stages ahead of its use
  radii_t radii_r;
  table_t table_r;

  always_ff @(posedge i_clk) begin
    radii_r <= radii(i_ring1, i_ring2);
    table_r <= points(radii_r);
  end

  // stage 1: fold into the first quadrant, squares and sector lines
  logic [MAG_W-1:0] x;
  logic [MAG_W-1:0] y;

  assign x = $unsigned(i_sym.re[SYM_W-1] ? -i_sym.re : i_sym.re);
  assign y = $unsigned(i_sym.im[SYM_W-1] ? -i_sym.im : i_sym.im);

  function automatic logic above(input logic [MAG_W-1:0] px, input logic [MAG_W-1:0] py,
                                 input logic [COS_W-1:0] c, input logic [COS_W-1:0] s);
    return LINE_W'(py) * LINE_W'(c) >= LINE_W'(px) * LINE_W'(s);
  endfunction

  logic            neg_re_r;
  logic            neg_im_r;
  mod_e            mod_r;
  logic [SQ_W-1:0] xx_r;
  logic [SQ_W-1:0] yy_r;
  logic            ge_pi_8_r;
  logic            ge_pi_6_r;
  logic            ge_pi_4_r;
  logic            ge_pi_3_r;
  logic            ge_3pi_8_r;

  always_ff @(posedge i_clk) begin
    neg_re_r   <= i_sym.re[SYM_W-1];
    neg_im_r   <= i_sym.im[SYM_W-1];
    mod_r      <= i_mod;
    xx_r       <= SQ_W'(x) * SQ_W'(x);
    yy_r       <= SQ_W'(y) * SQ_W'(y);
    ge_pi_8_r  <= above(x, y, COS_PI_8, SIN_PI_8);
    ge_pi_6_r  <= above(x, y, COS_PI_6, SIN_PI_6);
    ge_pi_4_r  <= y >= x;
    ge_pi_3_r  <= above(x, y, SIN_PI_6, COS_PI_6);
    ge_3pi_8_r <= above(x, y, SIN_PI_8, COS_PI_8);
  end

  // stage 2: ring by radius, point by angle, signs restored
  logic   [POW_W-1:0] power4;
  point_t             point;
  logic   [      2:0] label16;
  logic   [      2:0] label32;

  assign power4 = (POW_W'(xx_r) + POW_W'(yy_r)) << 2;

  always_comb begin
    if (power4 < POW_W'(table_r.inner16)) begin
      label16 = 3'd3;
    end else if (!ge_pi_6_r) begin
      label16 = 3'd1;
    end else if (ge_pi_3_r) begin
      label16 = 3'd2;
    end else begin
      label16 = 3'd0;
    end

    if (power4 < POW_W'(table_r.inner32)) begin
      label32 = 3'd6;
    end else if (power4 >= POW_W'(table_r.outer32)) begin
      if (!ge_pi_8_r) begin
        label32 = 3'd0;
      end else if (!ge_pi_4_r) begin
        label32 = 3'd1;
      end else if (!ge_3pi_8_r) begin
        label32 = 3'd3;
      end else begin
        label32 = 3'd2;
      end
    end else if (!ge_pi_6_r) begin
      label32 = 3'd4;
    end else if (ge_pi_3_r) begin
      label32 = 3'd7;
    end else begin
      label32 = 3'd5;
    end
  end

  always_comb begin
    point.x = QPSK_COORD;
    point.y = QPSK_COORD;
    case (mod_r)
      MOD_QPSK: ;
      MOD_8PSK: begin
        point.x = ge_pi_4_r ? PSK8_FAR : PSK8_NEAR;
        point.y = ge_pi_4_r ? PSK8_NEAR : PSK8_FAR;
      end
      MOD_16APSK: begin
        if (HAS_APSK) point = table_r.apsk16[label16];
      end
      MOD_32APSK: begin
        if (HAS_APSK) point = table_r.apsk32[label32];
      end
      default:  ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_dec.re <= neg_re_r ? -$signed(SYM_W'(point.x)) : $signed(SYM_W'(point.x));
    o_dec.im <= neg_im_r ? -$signed(SYM_W'(point.y)) : $signed(SYM_W'(point.y));
  end

`ifndef SYNTHESIS
  // a qpsk decision is always a corner of the unit square
  a_qpsk_point :
  assert property (@(posedge i_clk)
    mod_r == MOD_QPSK |=> (o_dec.re == QPSK_DEC || o_dec.re == -QPSK_DEC)
      && (o_dec.im == QPSK_DEC || o_dec.im == -QPSK_DEC));
`endif

endmodule
