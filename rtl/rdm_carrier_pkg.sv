package rdm_carrier_pkg;

  import rdm_pkg::*;

  // delay line and reference table
  localparam int DELAY_WORDS = 160;
  localparam int REF_SLOTS = 32;
  localparam int SLOT_W = $clog2(REF_SLOTS);
  localparam int SEQ_W = SLOT_W + 1;

  // formats
  localparam int POS_W = 16;
  localparam int Z_W = 18;
  localparam int SUM_W = 24;
  localparam int PHASE16_W = 16;
  localparam int STEP_SUM_W = 22;
  localparam int SLOPE_W = 32;
  localparam int GAIN_W = 16;
  localparam int MAG_W = 27;
  localparam int BLOCK_LEN_W = $clog2(UW_MAX + 1);
  localparam int ANGLE_W = 18;
  localparam int CORDIC_ITERS = 14;
  localparam int CORDIC_LAT = CORDIC_ITERS + 1;
  localparam int RECIP_LAT = 9;
  localparam logic [GAIN_W-1:0] UNITY_GAIN = 16'd2487;
  localparam int WORD_IDX_W = $clog2(WORD_SYMS);

  // applied derotator phase, 2^-32 cycle, and its frequency per half-symbol
  localparam int APPLIED_W = 32;
  localparam int STEP_TOP_W = 18;

  // frequency-locked loop
  localparam int FLL_LAGS = 4;
  localparam int BLOCK_W = 16;
  localparam int BLOCK_SHIFT = 5;
  localparam int FLL_TERM_SHIFT = 6;
  localparam int FLL_EST_W = 20;
  localparam int FLL_PULL_SCALE = 13;
  localparam int FLL_TRACK_SCALE = 5;
  // below this distance in half-symbols a tracking update scales with the distance
  localparam int FLL_NEAR_LOG2 = 10;
  localparam int FLL_NEAR_SCALE = FLL_TRACK_SCALE + 16 - FLL_NEAR_LOG2;
  localparam int FLL_TRACK_RES_SHIFT = 9;
  localparam int FLL_PULL_RUNS = 2;
  localparam int FLL_LEAVE_RUNS = 64;
  // words at the input before a pull-in update has reached them, the synchronizer's delay of
  // 100 words and at most 42 words in the derotator to compactor path, with a margin
  localparam int FLL_SETTLE_WORDS = 160;
  // clocks without a change of the input word frequency before a tracking estimate that make it
  // the base of the next, the 28 clocks from the word that ends a reference block with a margin
  localparam int FLL_BASE_CLOCKS = 32;
  localparam int FLL_FINE_SCALE = 4;

  // slope used by a symbol
  typedef enum logic [1:0] {
    LINE_HOLD = 2'd0,
    LINE_BACK = 2'd1,
    LINE_FWD  = 2'd2
  } line_e;

  // one reference block on its way to the table
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic                   uw;
    logic                   linked;
    logic                   in_step;
    logic [POS_W-1:0]       center;
    logic [POS_W-1:0]       distance;
    logic [POS_W-1:0]       uw_distance;
    logic [BLOCK_LEN_W-1:0] len;
    logic [APPLIED_W-1:0]   applied;
    logic [APPLIED_W-1:0]   base_advance;
    logic [APPLIED_W-1:0]   base_freq;
    logic [FRAME_ID_W-1:0]  frame_id;
    logic                   interp;
  } ref_meta_t;

  // one table entry as the output side reads it
  typedef struct packed {
    logic [PHASE16_W-1:0]      phase;
    logic [POS_W-1:0]          center;
    logic signed [SLOPE_W-1:0] back;
    logic                      back_ok;
    logic signed [SLOPE_W-1:0] fwd;
    logic                      fwd_ok;
    logic [GAIN_W-1:0]         gain;
    logic [SEQ_W-1:0]          seq;
  } ref_entry_t;

endpackage
