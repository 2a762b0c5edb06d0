package rdm_pkg;

  // build parameter sets, each build uses one of them
  /* verilator lint_off UNUSEDPARAM */
  localparam int GW_LANES = 16;
  localparam int TM_LANES = 4;
  localparam bit GW_HAS_EQ = 1'b1;
  localparam bit TM_HAS_EQ = 1'b0;
  localparam bit GW_HAS_APSK = 1'b1;
  localparam bit TM_HAS_APSK = 1'b0;
  localparam bit GW_HAS_SOFT = 1'b0;
  localparam bit TM_HAS_SOFT = 1'b1;
  localparam int GW_OBUF_ROWS = 320;
  localparam int TM_OBUF_ROWS = 256;
  /* verilator lint_on UNUSEDPARAM */

  // sample and symbol widths
  localparam int SMP_W = 12;
  localparam int SYM_W = 16;
  localparam int SOFT_W = 16;
  localparam int LLR_W = 6;
  localparam int MU_W = 16;
  localparam int FRAC_W = 32;
  localparam int STEP_W = 34;
  localparam int CORR_W = 34;
  localparam int FREQ_W = 32;
  localparam int RAMP_FRAC_W = 24;
  localparam int PHASE_W = 32;
  localparam int COEF_W = 16;
  localparam int EST_W = 16;
  localparam int EVT_W = 6;
  localparam int CNT_W = 32;

  // words and frames
  localparam int WORD_SYMS = 8;
  localparam int GW_WORD_PTS = 2 * WORD_SYMS;
  localparam int TM_WORD_PTS = WORD_SYMS;
  localparam int LLR_PER_SYM = 5;
  localparam int BEAT_LLRS = WORD_SYMS * LLR_PER_SYM;
  localparam int TDATA_W = 256;
  localparam int TUSER_W = 5;
  localparam int SYM_CNT_W = 4;
  localparam int FRAME_ID_W = 4;
  localparam int BEATS_W = 10;
  localparam int UW_MAX = 64;
  localparam int UW_LEN_W = 7;
  localparam int HDR_SYMS = 96;
  localparam int HDR_BITS = 12;
  localparam int PILOT_SYMS = 32;
  localparam int DATA_LEN_W = 12;
  localparam int PILOT_CODE_W = 5;
  localparam int MFILT_TAPS = 49;
  localparam int MFILT_COEFS = (MFILT_TAPS + 1) / 2;

  // matched-filter coefficient width by tap index, outermost pair first
  // set by hand to hold every root-raised-cosine set for roll-off 0.05 to 0.35 at 2.4 to 4.8
  // samples per symbol in s1.15, least-squares designs and plain truncated pulses alike, scaled
  // to unit gain on the symbol peak; a register write outside its tap's range is rejected
  localparam int MFILT_COEF_W[MFILT_COEFS] = '{
      10,
      10,
      10,
      10,
      10,
      11,
      11,
      11,
      11,
      11,
      11,
      11,
      11,
      11,
      12,
      12,
      12,
      12,
      12,
      13,
      13,
      13,
      14,
      15,
      15
  };
  localparam int MFILT_COEF_MAX_W = 15;

  // a coefficient from the low bits of its field, sign-extended
  function automatic logic signed [COEF_W-1:0] mfilt_coef_value(input logic [COEF_W-1:0] value,
                                                                input int width);
    logic [COEF_W-1:0] top;
    top = value << (COEF_W - width);
    return $signed(top) >>> (COEF_W - width);
  endfunction

  function automatic logic mfilt_coef_fits(input logic [COEF_W-1:0] value, input int width);
    logic [COEF_W-1:0] high;
    high = $unsigned($signed(value) >>> (width - 1));
    return high == '0 || high == '1;
  endfunction

  // fixed pipeline latencies in clocks
  localparam int INTERP_LAT = 10;
  localparam int TED_LAT = 11;
  localparam int LOOP_DELAY = 1 + INTERP_LAT + TED_LAT;

  // apb
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // complex sample and symbol
  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } cplx_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef logic [EVT_W-1:0] evt_cnt_t;

  // per-symbol field tag
  typedef enum logic [2:0] {
    FLD_NONE  = 3'd0,
    FLD_UW    = 3'd1,
    FLD_HDR   = 3'd2,
    FLD_DATA  = 3'd3,
    FLD_PILOT = 3'd4,
    FLD_DROP  = 3'd5
  } field_e;

  typedef struct packed {
    field_e                field;
    logic                  sof;
    logic                  eof;
    logic                  aborted;
    logic [FRAME_ID_W-1:0] frame_id;
    logic                  bank;
    logic                  hdr_known;
    logic                  hdr_bit;
  } sym_tag_t;

  // a word holds a frame symbol of the bank
  function automatic logic word_holds_bank(input sym_tag_t [WORD_SYMS-1:0] tags, input logic bank);
    logic found;
    found = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      found = found | (tags[s].field != FLD_NONE && tags[s].bank == bank);
    end
    return found;
  endfunction

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_8PSK   = 2'd1,
    MOD_16APSK = 2'd2,
    MOD_32APSK = 2'd3
  } mod_e;

  // output beat sideband
  typedef struct packed {
    logic [SYM_CNT_W-1:0]  count;
    logic                  first;
    logic                  last;
    logic                  aborted;
    logic [FRAME_ID_W-1:0] frame_id;
    logic [BEATS_W-1:0]    beats;
  } beat_info_t;

  // data symbols of a frame by lane, for the zero beats that complete a cut frame
  localparam int SEGMENT_W = PILOT_CODE_W + 6;

  typedef struct packed {
    logic [2:0]            lane;
    logic [DATA_LEN_W-1:0] data_len;
    logic [SEGMENT_W-1:0]  segment;
  } frame_layout_t;

  // front end
  typedef struct packed {
    logic                    dc_freeze;
    logic                    dc_override;
    logic [3:0]              dc_shift;
    logic signed [EST_W-1:0] dc_re;
    logic signed [EST_W-1:0] dc_im;
    logic                    iq_freeze;
    logic                    iq_override;
    logic [3:0]              iq_shift;
    logic signed [EST_W-1:0] iq_gain;
    logic signed [EST_W-1:0] iq_phase;
    logic                    agc_freeze;
    logic                    agc_override;
    logic [3:0]              agc_shift;
    logic [EST_W-1:0]        agc_gain;
    logic [EST_W-1:0]        agc_target;
    logic [3:0]              dc_acq_shift;
    logic [3:0]              iq_acq_shift;
    logic [3:0]              gear_dwell;
    logic                    gear_restart;
  } front_cfg_t;

  typedef struct packed {
    logic signed [EST_W-1:0] dc_re;
    logic signed [EST_W-1:0] dc_im;
    logic signed [EST_W-1:0] iq_gain;
    logic signed [EST_W-1:0] iq_phase;
    logic [EST_W-1:0]        agc_gain;
    logic [3:0]              gear_step;
    logic                    gear_tracking;
    logic [3:0]              dc_shift;
    logic [3:0]              iq_shift;
  } front_stat_t;

  typedef struct packed {
    evt_cnt_t dc_sat;
    evt_cnt_t iq_sat;
    evt_cnt_t agc_sat;
    logic     loop_sat;
  } front_evt_t;

  // decimator
  /* verilator lint_off UNUSEDPARAM */
  localparam int DECIM_STAGES = 5;
  localparam int EQ_TAPS = 16;
  localparam int SLICER_LAT = 2;
  // the word delays after the compactor: synchronizer 100, carrier 160, equalizer 1, tracking 32
  localparam int FLUSH_WORDS = 320;
  /* verilator lint_on UNUSEDPARAM */
  localparam int DECIM_SEL_W = 3;

  typedef struct packed {logic [DECIM_SEL_W-1:0] stages;} decim_cfg_t;

  typedef struct packed {evt_cnt_t sat;} decim_evt_t;

  // derotator
  typedef struct packed {
    logic signed [FREQ_W-1:0] freq;
    logic signed [FREQ_W-1:0] ramp;
    logic                     ramp_en;
    logic                     ramp_clear;
  } derot_cfg_t;

  typedef struct packed {logic signed [FREQ_W-1:0] freq;} derot_stat_t;

  typedef struct packed {
    logic     freq_sat;
    evt_cnt_t mult_sat;
  } derot_evt_t;

  // matched filter and in-band gain
  typedef struct packed {
    logic [MFILT_COEFS-1:0][COEF_W-1:0] coef;
    logic                               agc_freeze;
    logic                               agc_override;
    logic [3:0]                         agc_shift;
    logic [EST_W-1:0]                   agc_gain;
    logic [EST_W-1:0]                   agc_target;
  } mfilt_cfg_t;

  typedef struct packed {logic [EST_W-1:0] gain;} mfilt_stat_t;

  typedef struct packed {
    evt_cnt_t out_sat;
    evt_cnt_t gain_sat;
    logic     loop_sat;
  } mfilt_evt_t;

  // interpolation controller
  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic [15:0]       dropout_limit;
  } ictl_cfg_t;

  typedef struct packed {logic clamp;} ictl_evt_t;

  // timing detector and loop filter
  typedef struct packed {
    logic [15:0] kp_mant;
    logic [5:0]  kp_exp;
    logic [15:0] ki_mant;
    logic [5:0]  ki_exp;
    logic [15:0] comp_sd;
    logic        hold;
    logic        clear;
    logic        average;
    logic [3:0]  lock_win;
    logic [15:0] lock_on;
    logic [15:0] lock_off;
  } ted_cfg_t;

  typedef struct packed {
    logic                     lock;
    logic signed [CORR_W-1:0] integ;
    logic signed [15:0]       lock_metric;
  } ted_stat_t;

  typedef struct packed {
    logic int_sat;
    logic lock_gain;
    logic lock_loss;
  } ted_evt_t;

  // frame format, banked downstream of the synchronizer
  typedef struct packed {
    logic [UW_LEN_W-1:0]     uw_len;
    logic [UW_MAX-1:0]       uw;
    logic [DATA_LEN_W-1:0]   data_len;
    logic                    pilot_en;
    logic [PILOT_CODE_W-1:0] pilot_code;
    mod_e                    modulation;
  } frame_cfg_t;

  // frame synchronizer
  typedef struct packed {
    logic [15:0] search_thresh;
    logic [15:0] check_thresh;
    logic [3:0]  miss_limit;
  } sync_cfg_t;

  typedef enum logic [1:0] {
    SYNC_SEARCH = 2'd0,
    SYNC_ACQUIRE = 2'd1,
    SYNC_LOCK = 2'd2
  } sync_state_e;

  typedef struct packed {
    sync_state_e           state;
    logic                  lock;
    logic [HDR_BITS-1:0]   last_header;
    logic [FRAME_ID_W-1:0] frame_id;
  } sync_stat_t;

  typedef struct packed {
    logic frame_ok;
    logic uw_miss;
    logic slip;
    logic slip_drop;
    logic hdr_fail;
    logic hdr_mismatch;
    logic lock_gain;
    logic lock_loss;
    logic cut;
  } sync_evt_t;

  // carrier recovery, feedforward section
  typedef struct packed {
    logic        ff_enable;
    logic        amp_enable;
    logic [15:0] amp_target;
  } carrier_cfg_t;

  typedef struct packed {
    logic signed [15:0] phase;
    logic [15:0]        amp;
  } carrier_stat_t;

  typedef struct packed {
    evt_cnt_t rot_sat;
    logic     ref_miss;
    logic     zero_ref;
  } carrier_evt_t;

  // carrier recovery, frequency-locked loop
  typedef struct packed {
    logic        enable;
    logic        hold;
    logic        clear;
    logic        track_only;
    logic [4:0]  pull_shift;
    logic [4:0]  track_shift;
    logic [15:0] interp_limit;
  } fll_cfg_t;

  typedef struct packed {
    logic signed [FREQ_W-1:0] freq;
    logic                     tracking;
    logic                     interp_en;
    logic signed [15:0]       residual;
  } fll_stat_t;

  typedef struct packed {
    logic freq_sat;
    logic est_sat;
    logic stage_change;
  } fll_evt_t;

  // carrier recovery, tracking section
  typedef struct packed {
    logic        enable;
    logic        hold;
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [15:0] slip_limit;
  } track_cfg_t;

  typedef struct packed {
    logic signed [15:0] phase;
    logic signed [15:0] freq;
    logic signed [15:0] uw_error;
  } track_stat_t;

  typedef struct packed {
    logic slip;
    logic slip_abort;
    logic int_sat;
  } track_evt_t;

  // equalizer
  typedef enum logic [1:0] {
    EQ_AUTO = 2'd0,
    EQ_CMA  = 2'd1,
    EQ_DD   = 2'd2,
    EQ_OFF  = 2'd3
  } eq_mode_e;

  localparam int EQ_TAP_SEL_W = 4;

  typedef struct packed {
    eq_mode_e                mode;
    logic                    freeze;
    logic                    restart;
    logic [3:0]              cma_shift;
    logic [3:0]              dd_shift;
    logic [5:0]              mer_shift;
    logic [15:0]             cma_radius;
    logic [EQ_TAP_SEL_W-1:0] tap_sel;
  } eq_cfg_t;

  typedef struct packed {
    logic dd;
    logic adapting;
    logic frozen;
    sym_t tap;
  } eq_stat_t;

  typedef struct packed {
    logic     restart;
    logic     uw_restart;
    evt_cnt_t tap_sat;
    evt_cnt_t acc_sat;
  } eq_evt_t;

  // demapper and mer
  typedef struct packed {
    logic [4:0]  mer_win;
    logic        nvar_override;
    logic [15:0] nvar;
    logic [15:0] ring1;
    logic [15:0] ring2;
  } demap_cfg_t;

  typedef struct packed {
    logic [CNT_W-1:0] mer_sig;
    logic [CNT_W-1:0] mer_err;
    logic [15:0]      nvar;
  } demap_stat_t;

  typedef struct packed {
    evt_cnt_t llr_sat;
    logic     mer_done;
    logic     nvar_sat;
  } demap_evt_t;

  // commit sequencing, one strobe per group of active registers
  typedef struct packed {
    logic front;
    logic decim;
    logic derot;
    logic mfilt;
    logic ted;
    logic bank;
    logic other;
  } commit_apply_t;

  typedef struct packed {
    logic pending;
    logic in_flight;
    logic done;
  } commit_stat_t;

  typedef struct packed {
    logic start;
    logic active;
  } dropout_t;

  // capture
  typedef struct packed {
    logic arm;
    logic at_frame;
  } capture_cfg_t;

  // output buffer
  typedef struct packed {logic [BEATS_W-1:0] level;} obuf_stat_t;

  typedef struct packed {
    logic frame_out;
    logic frame_drop;
    logic frame_abort;
  } obuf_evt_t;

endpackage
