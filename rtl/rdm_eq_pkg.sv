package rdm_eq_pkg;

  import rdm_pkg::*;

  // tap accumulators and reduced-precision errors
  localparam int TAP_W = 16;
  localparam int ACC_W = 32;
  localparam int ERR_W = 12;
  localparam int CENTRE_TAP = 8;
  localparam logic signed [ACC_W-1:0] CENTRE_ACC = 32'sh4000_0000;

  // window of T/2 points that the outputs of one word read
  localparam int WIN_BASE = 9;
  localparam int WIN_PTS = 30;

  // filter products and sums
  localparam int PROD_W = 2 * SYM_W;
  localparam int SUM_W = PROD_W + 5;

  // filter latency in clocks, gradient delays in filtered words
  localparam int EQ_LAT = 8;
  localparam int GRAD_DELAY = 16;
  localparam int ERR_SLOTS = 16;
  localparam int DLMS_WORDS = 22;

  // words adapted in cma before a window below the dd switch restarts the unit
  localparam int CMA_LIMIT_LOG2 = 14;
  localparam int LEVEL_SETTLE_LOG2 = 10;

  // unique-word check
  localparam int UW_K_W = 7;
  localparam int UW_TERM_W = SYM_W + 2;
  localparam int UW_ACC_W = 24;
  localparam int UW_MAG_W = 16;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } err_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef sym_t [WIN_PTS-1:0] window_t;
  typedef sym_t [EQ_TAPS-1:0] taps_t;
  typedef err_t [WORD_SYMS-1:0] errs_t;

endpackage
