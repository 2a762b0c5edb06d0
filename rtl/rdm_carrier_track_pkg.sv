package rdm_carrier_track_pkg;

  localparam int THETA_W = 32;
  localparam int TRK_FREQ_W = 24;
  localparam int TURN_W = 16;
  localparam int PHASOR_W = 16;
  localparam int PHASOR_CELLS = 256;
  localparam int PHASOR_FRAC = 14;
  localparam int CELL_W = 8;
  localparam int INV_W = 17;
  localparam int UW_SUM_W = 24;
  localparam int ANGLE_W = 18;
  localparam int ATAN_STEPS = 14;
  localparam int ATAN_LAT = ATAN_STEPS / 2 + 2;

  // quarter-wave table, round(2^14 cos(2 pi c / 1024)) and the same for sin
  function automatic logic signed [PHASOR_W-1:0] phasor_entry(input int index, input bit sine);
    real angle;
    real value;
    angle = 2.0 * 3.14159265358979323846 * real'(index) / 1024.0;
    value = (sine ? $sin(angle) : $cos(angle)) * 16384.0;
    return PHASOR_W'($rtoi($floor(value + 0.5)));
  endfunction

  function automatic logic [PHASOR_CELLS-1:0][PHASOR_W-1:0] phasor_table(input bit sine);
    logic [PHASOR_CELLS-1:0][PHASOR_W-1:0] table_out;
    for (int c = 0; c < PHASOR_CELLS; c++) begin
      table_out[c] = $unsigned(phasor_entry(c, sine));
    end
    return table_out;
  endfunction

  localparam logic [PHASOR_CELLS-1:0][PHASOR_W-1:0] PHASOR_COS = phasor_table(1'b0);
  localparam logic [PHASOR_CELLS-1:0][PHASOR_W-1:0] PHASOR_SIN = phasor_table(1'b1);

  // round(2^16 / n), the mean over n usable symbols of a word
  localparam logic [8:0][INV_W-1:0] INV_COUNT = {
    17'd8192, 17'd9362, 17'd10923, 17'd13107, 17'd16384, 17'd21845, 17'd32768, 17'd65536, 17'd0
  };

  // round(atan(2^-i) 2^18 / (2 pi))
  localparam logic [ATAN_STEPS-1:0][ANGLE_W-1:0] ATAN_TABLE = {
    18'd5,
    18'd10,
    18'd20,
    18'd41,
    18'd81,
    18'd163,
    18'd326,
    18'd652,
    18'd1303,
    18'd2604,
    18'd5188,
    18'd10221,
    18'd19344,
    18'd32768
  };

endpackage
