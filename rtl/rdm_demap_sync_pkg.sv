package rdm_demap_sync_pkg;

  import rdm_pkg::*;

  localparam int TRIG_W = 16;
  localparam int TRIG_FRAC = 14;
  localparam int QUARTER = 64;
  localparam int PROD_W = SYM_W + TRIG_W;
  localparam logic [1:0] REFINE_NONE = 2'd0;
  localparam logic [1:0] REFINE_LOCK = 2'd1;
  localparam logic [1:0] REFINE_FULL = 2'd2;

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic [HDR_BITS-1:0] golay_word_t;

  // Golay parity matrix rows, bit i of row j is B[j][i]
  localparam golay_word_t GOLAY_ROW[HDR_BITS] = '{
      12'ha3b,
      12'hd1d,
      12'he8e,
      12'hb47,
      12'hda3,
      12'hed1,
      12'hf68,
      12'hbb4,
      12'h9da,
      12'h8ed,
      12'hc76,
      12'h7ff
  };

  function automatic golay_word_t golay_times_b(input golay_word_t value);
    golay_word_t acc;
    acc = '0;
    for (int j = 0; j < HDR_BITS; j++) begin
      if (value[j]) begin
        acc = acc ^ GOLAY_ROW[j];
      end
    end
    return acc;
  endfunction
  typedef logic signed [SYM_W-1:0] rail_t;

  typedef struct packed {
    trig_t c;
    trig_t s;
  } phasor_t;

  // quarter-wave cosine table in Q1.14, padded to the full 7-bit index range
  typedef trig_t quarter_t[2*QUARTER];

  function automatic quarter_t make_quarter();
    quarter_t table_value;
    for (int i = 0; i < 2 * QUARTER; i++) begin
      if (i > QUARTER) begin
        table_value[i] = '0;
      end else begin
        table_value[i] =
            trig_t'($rtoi($floor(16384.0 * $cos(3.14159265358979 * real'(i) / 128.0) + 0.5)));
      end
    end
    return table_value;
  endfunction

  localparam quarter_t COS_Q = make_quarter();

  // cosine and sine of an angle in 1/256 turn
  function automatic phasor_t phasor(input logic [7:0] angle);
    logic [6:0] index;
    index = {1'b0, angle[5:0]};
    case (angle[7:6])
      2'd0: return '{c: COS_Q[index], s: COS_Q[7'd64-index]};
      2'd1: return '{c: -COS_Q[7'd64-index], s: COS_Q[index]};
      2'd2: return '{c: -COS_Q[index], s: -COS_Q[7'd64-index]};
      default: return '{c: COS_Q[7'd64-index], s: -COS_Q[index]};
    endcase
  endfunction

  // 2^17 / L for the residual frequency
  typedef logic [15:0] recip_t[1<<UW_LEN_W];

  function automatic recip_t make_recip();
    recip_t table_value;
    table_value[0] = '0;
    for (int i = 1; i < (1 << UW_LEN_W); i++) begin
      table_value[i] = $unsigned(16'((131072 + i / 2) / i));
    end
    return table_value;
  endfunction

  localparam recip_t RECIP = make_recip();

  // rotation result back to a 16-bit rail, symmetric saturation
  function automatic rail_t sat_rail(input logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] shifted;
    shifted = value >>> TRIG_FRAC;
    if (shifted > (PROD_W + 1)'(32767)) begin
      return 16'sh7fff;
    end else if (shifted < -(PROD_W + 1)'(32767)) begin
      return -16'sh7fff;
    end
    return $signed(shifted[SYM_W-1:0]);
  endfunction

  // common shift of four values that takes the highest magnitude bit to NORM_BIT
  localparam int NORM_IN_W = 32;
  localparam int NORM_TOP_W = 5;
  localparam logic [NORM_TOP_W-1:0] NORM_BIT = 5'd14;

  function automatic logic [NORM_IN_W-1:0] magnitude_bits(input logic signed [NORM_IN_W-1:0] value);
    return $unsigned(value) ^ {NORM_IN_W{value[NORM_IN_W-1]}};
  endfunction

  function automatic logic [NORM_TOP_W-1:0] norm_top(
      input logic signed [NORM_IN_W-1:0] a, input logic signed [NORM_IN_W-1:0] b,
      input logic signed [NORM_IN_W-1:0] c, input logic signed [NORM_IN_W-1:0] d);
    logic [ NORM_IN_W-1:0] bits;
    logic [NORM_TOP_W-1:0] top;
    bits = magnitude_bits(a) | magnitude_bits(b) | magnitude_bits(c) | magnitude_bits(d);
    top  = '0;
    for (int i = 0; i < NORM_IN_W; i++) begin
      if (bits[i]) begin
        top = $unsigned(NORM_TOP_W'(i));
      end
    end
    return top;
  endfunction

  function automatic logic signed [15:0] normalize(input logic signed [NORM_IN_W-1:0] value,
                                                   input logic [NORM_TOP_W-1:0] top);
    if (top > NORM_BIT) begin
      return 16'(value >>> (top - NORM_BIT));
    end
    return 16'(value <<< (NORM_BIT - top));
  endfunction

  // frame decisions and the header issue queue
  localparam int SYNC_POS_W = 16;

  typedef struct packed {
    logic [SYNC_POS_W-1:0] start;
    logic [FRAME_ID_W-1:0] id;
    logic                  bank;
    logic                  search;
    logic                  slip;
    logic [1:0]            refine;
  } decision_t;

  typedef struct packed {
    logic [SYNC_POS_W-1:0] start;
    logic [FRAME_ID_W-1:0] id;
    logic                  search;
    logic                  ignore;
    logic                  old;
    logic                  bank;
  } issue_t;

endpackage
