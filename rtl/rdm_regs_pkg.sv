package rdm_regs_pkg;

  import rdm_pkg::*;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // identification
  localparam word_t ID_VALUE = 32'h5244_4D02;

  // fixed addresses
  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_BUILD = 16'h0004;
  localparam addr_t ADDR_CTRL = 16'h0008;
  localparam addr_t ADDR_COMMIT_STATUS = 16'h000C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0010;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0014;
  localparam addr_t ADDR_STAT_BASE = 16'h0100;
  localparam addr_t ADDR_CAP_STATUS = 16'h0504;
  localparam addr_t ADDR_CNT_BASE = 16'h1000;
  localparam logic [1:0] CAP_WINDOW_TOP = 2'b10;

  // configuration words, in shadow order
  localparam int R_FRONT_CTRL = 0;
  localparam int R_FRONT_DC = 1;
  localparam int R_FRONT_IQ = 2;
  localparam int R_FRONT_AGC = 3;
  localparam int R_FRONT_GEAR = 4;
  localparam int R_DEROT_FREQ = 5;
  localparam int R_DEROT_RAMP = 6;
  localparam int R_DEROT_CTRL = 7;
  localparam int R_ICTL_STEP_LO = 8;
  localparam int R_ICTL_STEP_HI = 9;
  localparam int R_DECIM = 10;
  localparam int R_DROPOUT = 11;
  localparam int R_TED_KP = 12;
  localparam int R_TED_KI = 13;
  localparam int R_TED_COMP = 14;
  localparam int R_TED_CTRL = 15;
  localparam int R_TED_LOCK = 16;
  localparam int R_MFILT_AGC_CTRL = 17;
  localparam int R_MFILT_AGC = 18;
  localparam int R_MFILT_COEF = 19;
  localparam int R_SYNC_THRESH = R_MFILT_COEF + MFILT_COEFS;
  localparam int R_SYNC_CTRL = R_SYNC_THRESH + 1;
  localparam int R_FRAME_UW_LO = R_SYNC_THRESH + 2;
  localparam int R_FRAME_UW_HI = R_SYNC_THRESH + 3;
  localparam int R_FRAME_LEN = R_SYNC_THRESH + 4;
  localparam int R_FRAME_MODE = R_SYNC_THRESH + 5;
  localparam int R_CARRIER_CTRL = R_SYNC_THRESH + 6;
  localparam int R_DEMAP_CTRL = R_SYNC_THRESH + 7;
  localparam int R_DEMAP_RING = R_SYNC_THRESH + 8;
  localparam int R_EQ_CTRL = R_SYNC_THRESH + 9;
  localparam int R_EQ_RADIUS = R_SYNC_THRESH + 10;
  localparam int R_EQ_TAP_SEL = R_SYNC_THRESH + 11;
  localparam int R_TRACK_CTRL = R_SYNC_THRESH + 12;
  localparam int R_TRACK_GAIN = R_SYNC_THRESH + 13;
  localparam int R_FLL_CTRL = R_SYNC_THRESH + 14;
  localparam int R_FLL_GAIN = R_SYNC_THRESH + 15;
  localparam int R_FLL_LIMIT = R_SYNC_THRESH + 16;
  localparam int R_CAP_CTRL = R_SYNC_THRESH + 17;
  localparam int CFG_WORDS = R_CAP_CTRL + 1;

  typedef logic [CFG_WORDS-1:0][APB_DATA_W-1:0] cfg_words_t;

  // status words
  localparam int S_TED_INTEG_LO = 7;
  localparam int S_TED_INTEG_HI = 8;
  localparam int S_FRONT_GEAR = 21;
  localparam int STAT_WORDS = 22;

  // counters in map order
  localparam int C_TED_LOCK_GAIN = 11;
  localparam int C_TED_LOCK_LOSS = 12;
  localparam int C_SYNC_UW_MISS = 14;
  localparam int C_SYNC_SLIP = 15;
  localparam int C_SYNC_SLIP_DROP = 16;
  localparam int C_SYNC_HDR_FAIL = 17;
  localparam int C_SYNC_HDR_MISM = 18;
  localparam int C_SYNC_LOCK_GAIN = 19;
  localparam int C_SYNC_LOCK_LOSS = 20;
  localparam int C_CARRIER_ROT_SAT = 21;
  localparam int C_DEMAP_LLR_SAT = 23;
  localparam int C_DEMAP_MER_DONE = 24;
  localparam int C_OBUF_FRAME_DROP = 26;
  localparam int C_OBUF_FRAME_ABORT = 27;
  localparam int C_SOFT_FRAME_DROP = 29;
  localparam int C_SOFT_FRAME_ABORT = 30;
  localparam int C_DECIM_SAT = 31;
  localparam int C_FLL_FREQ_SAT = 32;
  localparam int C_FLL_EST_SAT = 33;
  localparam int C_TRACK_SLIP = 35;
  localparam int C_TRACK_SLIP_ABORT = 36;
  localparam int C_TRACK_INT_SAT = 37;
  localparam int C_EQ_TAP_SAT = 40;
  localparam int C_EQ_ACC_SAT = 41;
  localparam int C_DEMAP_NVAR_SAT = 42;
  localparam int C_DROPOUT = 43;
  localparam int C_SYNC_CUT = 44;
  localparam int C_CARRIER_ZERO_REF = 45;
  localparam int COUNTERS = 46;

  // saturation and clamp events, counters 0 to 10 and the marked sites above
  localparam logic [COUNTERS-1:0] SAT_COUNTERS = 46'h0723_80A0_07FF;

  // interrupt bits
  localparam int I_SATURATION = 12;
  localparam int I_COMMIT_DONE = 13;
  localparam int I_CYCLE_SLIP = 16;
  localparam int I_DROPOUT = 17;
  localparam int I_FRAME_DROP = 18;
  localparam int I_CAPTURE_DONE = 19;
  localparam int IRQ_BITS = 20;

  // capture
  localparam int CAP_ROWS = 512;
  localparam int CAP_ROW_W = $clog2(CAP_ROWS);
  localparam int CAP_LANE_W = $clog2(WORD_SYMS);
  localparam int CAP_INDEX_W = CAP_ROW_W + CAP_LANE_W;

  // front-end loop gears, acquisition from shift 10 and tracking at 14 (dc) and 12 (iq)
  localparam word_t FRONT_CTRL_RESET = 32'h0040_C0E0;
  localparam word_t FRONT_GEAR_RESET_GW = 32'h0000_0BAA;
  localparam word_t FRONT_GEAR_RESET_TM = 32'h0000_0DAA;

  // legal ranges
  localparam logic [STEP_W-1:0] STEP_MIN = 34'h1_0000_0000;
  localparam logic [STEP_W-1:0] STEP_MAX = 34'h2_8000_0000;
  localparam logic [UW_LEN_W-1:0] UW_LEN_MIN = 7'd16;
  localparam logic [UW_LEN_W-1:0] UW_LEN_MAX = 7'd64;
  localparam logic [DATA_LEN_W-1:0] DATA_LEN_MIN = 12'd1;
  localparam logic [DATA_LEN_W-1:0] DATA_LEN_MAX = 12'd2048;
  localparam logic [DECIM_SEL_W-1:0] DECIM_MAX = 3'd5;

  function automatic addr_t cfg_addr(input int index);
    if (index >= R_MFILT_COEF && index < R_MFILT_COEF + MFILT_COEFS) begin
      return 16'h0300 + {(APB_ADDR_W - 2)'(unsigned'(index - R_MFILT_COEF)), 2'b00};
    end
    case (index)
      R_FRONT_CTRL: return 16'h0200;
      R_FRONT_DC: return 16'h0204;
      R_FRONT_IQ: return 16'h0208;
      R_FRONT_AGC: return 16'h020C;
      R_FRONT_GEAR: return 16'h0210;
      R_DEROT_FREQ: return 16'h0220;
      R_DEROT_RAMP: return 16'h0224;
      R_DEROT_CTRL: return 16'h0228;
      R_ICTL_STEP_LO: return 16'h0240;
      R_ICTL_STEP_HI: return 16'h0244;
      R_DECIM: return 16'h0248;
      R_DROPOUT: return 16'h024C;
      R_TED_KP: return 16'h0260;
      R_TED_KI: return 16'h0264;
      R_TED_COMP: return 16'h0268;
      R_TED_CTRL: return 16'h026C;
      R_TED_LOCK: return 16'h0270;
      R_MFILT_AGC_CTRL: return 16'h0280;
      R_MFILT_AGC: return 16'h0284;
      R_SYNC_THRESH: return 16'h0380;
      R_SYNC_CTRL: return 16'h0384;
      R_FRAME_UW_LO: return 16'h03A0;
      R_FRAME_UW_HI: return 16'h03A4;
      R_FRAME_LEN: return 16'h03A8;
      R_FRAME_MODE: return 16'h03AC;
      R_CARRIER_CTRL: return 16'h03C0;
      R_DEMAP_CTRL: return 16'h03E0;
      R_DEMAP_RING: return 16'h03E4;
      R_EQ_CTRL: return 16'h0400;
      R_EQ_RADIUS: return 16'h0404;
      R_EQ_TAP_SEL: return 16'h0408;
      R_TRACK_CTRL: return 16'h0420;
      R_TRACK_GAIN: return 16'h0424;
      R_FLL_CTRL: return 16'h0440;
      R_FLL_GAIN: return 16'h0444;
      R_FLL_LIMIT: return 16'h0448;
      R_CAP_CTRL: return 16'h0500;
      default: return 16'hFFFF;
    endcase
  endfunction

  // writable bits of each word
  function automatic word_t cfg_mask(input int index);
    if (index >= R_MFILT_COEF && index < R_MFILT_COEF + MFILT_COEFS) begin
      return (word_t'(1) << MFILT_COEF_W[index-R_MFILT_COEF]) - word_t'(1);
    end
    case (index)
      R_FRONT_CTRL: return 32'h00F3_F3F3;
      R_FRONT_GEAR: return 32'h0001_0FFF;
      R_DEROT_CTRL: return 32'h0000_0003;
      R_ICTL_STEP_HI: return 32'h0000_0003;
      R_DECIM: return 32'h0000_0007;
      R_DROPOUT: return 32'h0000_FFFF;
      R_TED_KP: return 32'h003F_FFFF;
      R_TED_KI: return 32'h003F_FFFF;
      R_TED_COMP: return 32'hFFFF_0000;
      R_TED_CTRL: return 32'h0000_00F7;
      R_MFILT_AGC_CTRL: return 32'h0000_00F3;
      R_SYNC_CTRL: return 32'h0000_000F;
      R_FRAME_LEN: return 32'h0FFF_007F;
      R_FRAME_MODE: return 32'h001F_0103;
      R_CARRIER_CTRL: return 32'hFFFF_0003;
      R_DEMAP_CTRL: return 32'hFFFF_011F;
      R_EQ_CTRL: return 32'h003F_FF0F;
      R_EQ_RADIUS: return 32'h0000_FFFF;
      R_EQ_TAP_SEL: return 32'h0000_000F;
      R_TRACK_CTRL: return 32'hFFFF_0003;
      R_TRACK_GAIN: return 32'h0000_1F1F;
      R_FLL_CTRL: return 32'h0000_000F;
      R_FLL_GAIN: return 32'h0000_1F1F;
      R_FLL_LIMIT: return 32'h0000_FFFF;
      R_CAP_CTRL: return 32'h0000_0002;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // a coefficient word holds its tap's width and reads as the sign extension to 16 bits
  function automatic word_t cfg_view(input int index, input word_t word);
    if (index >= R_MFILT_COEF && index < R_MFILT_COEF + MFILT_COEFS) begin
      return
          word_t'($unsigned(mfilt_coef_value(word[COEF_W-1:0], MFILT_COEF_W[index-R_MFILT_COEF])));
    end
    return word;
  endfunction

  // The gateway resets amplitude normalization off because the equalizer sets the level
  // itself and loses MER under an echo when both act. The first gear step counts vectors, so
  // the four-lane build starts it four times longer to give the same time in samples.
  function automatic word_t cfg_reset(input int index, input bit has_eq = GW_HAS_EQ,
                                      input int lanes = GW_LANES);
    case (index)
      R_FRONT_CTRL: return FRONT_CTRL_RESET;
      R_FRONT_AGC: return 32'h0800_1000;
      R_FRONT_GEAR: return lanes == GW_LANES ? FRONT_GEAR_RESET_GW : FRONT_GEAR_RESET_TM;
      R_ICTL_STEP_LO: return 32'h3333_3333;
      R_ICTL_STEP_HI: return 32'h0000_0001;
      R_DROPOUT: return 32'h0000_1000;
      R_TED_KP: return 32'h000E_4000;
      R_TED_KI: return 32'h0016_4000;
      R_TED_CTRL: return 32'h0000_00A4;
      R_TED_LOCK: return 32'h2000_3000;
      R_MFILT_AGC_CTRL: return 32'h0000_0040;
      R_MFILT_AGC: return 32'h0800_1000;
      R_SYNC_THRESH: return 32'h2000_CC00;
      R_SYNC_CTRL: return 32'h0000_0004;
      R_FRAME_UW_LO: return 32'h1ACF_FC1D;
      R_FRAME_LEN: return 32'h0800_0020;
      R_FRAME_MODE: return 32'h001F_0000;
      R_CARRIER_CTRL: return has_eq ? 32'h2000_0001 : 32'h2000_0003;
      R_DEMAP_CTRL: return 32'h0100_000A;
      R_DEMAP_RING: return 32'h4500_2900;
      R_EQ_CTRL: return 32'h0006_9A00;
      R_EQ_RADIUS: return 32'h0000_1000;
      R_TRACK_CTRL: return 32'h1000_0001;
      R_TRACK_GAIN: return 32'h0000_0C06;
      R_FLL_CTRL: return 32'h0000_0001;
      R_FLL_GAIN: return 32'h0000_0A06;
      R_FLL_LIMIT: return 32'h0000_0200;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic cfg_words_t cfg_reset_words(input bit has_eq, input int lanes);
    cfg_words_t words;
    for (int i = 0; i < CFG_WORDS; i++) begin
      words[i] = cfg_reset(i, has_eq, lanes);
    end
    return words;
  endfunction

  // configuration fields from words
  function automatic front_cfg_t front_fields(input cfg_words_t w);
    front_cfg_t cfg;
    cfg.dc_freeze = w[R_FRONT_CTRL][0];
    cfg.dc_override = w[R_FRONT_CTRL][1];
    cfg.dc_shift = w[R_FRONT_CTRL][7:4];
    cfg.iq_freeze = w[R_FRONT_CTRL][8];
    cfg.iq_override = w[R_FRONT_CTRL][9];
    cfg.iq_shift = w[R_FRONT_CTRL][15:12];
    cfg.agc_freeze = w[R_FRONT_CTRL][16];
    cfg.agc_override = w[R_FRONT_CTRL][17];
    cfg.agc_shift = w[R_FRONT_CTRL][23:20];
    cfg.dc_re = $signed(w[R_FRONT_DC][15:0]);
    cfg.dc_im = $signed(w[R_FRONT_DC][31:16]);
    cfg.iq_gain = $signed(w[R_FRONT_IQ][15:0]);
    cfg.iq_phase = $signed(w[R_FRONT_IQ][31:16]);
    cfg.agc_gain = w[R_FRONT_AGC][15:0];
    cfg.agc_target = w[R_FRONT_AGC][31:16];
    cfg.dc_acq_shift = w[R_FRONT_GEAR][3:0];
    cfg.iq_acq_shift = w[R_FRONT_GEAR][7:4];
    cfg.gear_dwell = w[R_FRONT_GEAR][11:8];
    cfg.gear_restart = w[R_FRONT_GEAR][16];
    return cfg;
  endfunction

  function automatic decim_cfg_t decim_fields(input cfg_words_t w);
    decim_cfg_t cfg;
    cfg.stages = w[R_DECIM][DECIM_SEL_W-1:0];
    return cfg;
  endfunction

  function automatic derot_cfg_t derot_fields(input cfg_words_t w);
    derot_cfg_t cfg;
    cfg.freq = $signed(w[R_DEROT_FREQ]);
    cfg.ramp = $signed(w[R_DEROT_RAMP]);
    cfg.ramp_en = w[R_DEROT_CTRL][0];
    cfg.ramp_clear = w[R_DEROT_CTRL][1];
    return cfg;
  endfunction

  function automatic mfilt_cfg_t mfilt_fields(input cfg_words_t w);
    mfilt_cfg_t cfg;
    for (int k = 0; k < MFILT_COEFS; k++) begin
      cfg.coef[k] = $unsigned(mfilt_coef_value(w[R_MFILT_COEF+k][COEF_W-1:0], MFILT_COEF_W[k]));
    end
    cfg.agc_freeze = w[R_MFILT_AGC_CTRL][0];
    cfg.agc_override = w[R_MFILT_AGC_CTRL][1];
    cfg.agc_shift = w[R_MFILT_AGC_CTRL][7:4];
    cfg.agc_gain = w[R_MFILT_AGC][15:0];
    cfg.agc_target = w[R_MFILT_AGC][31:16];
    return cfg;
  endfunction

  function automatic logic [STEP_W-1:0] step_field(input cfg_words_t w);
    return {w[R_ICTL_STEP_HI][STEP_W-33:0], w[R_ICTL_STEP_LO]};
  endfunction

  function automatic logic [15:0] dropout_field(input cfg_words_t w);
    return w[R_DROPOUT][15:0];
  endfunction

  // fields not named here keep zero, so a field dropped from the package needs no edit
  function automatic ted_cfg_t ted_fields(input cfg_words_t w);
    ted_cfg_t cfg;
    cfg = '0;
    cfg.kp_mant = w[R_TED_KP][15:0];
    cfg.kp_exp = w[R_TED_KP][21:16];
    cfg.ki_mant = w[R_TED_KI][15:0];
    cfg.ki_exp = w[R_TED_KI][21:16];
    cfg.comp_sd = w[R_TED_COMP][31:16];
    cfg.hold = w[R_TED_CTRL][0];
    cfg.clear = w[R_TED_CTRL][1];
    cfg.average = w[R_TED_CTRL][2];
    cfg.lock_win = w[R_TED_CTRL][7:4];
    cfg.lock_on = w[R_TED_LOCK][15:0];
    cfg.lock_off = w[R_TED_LOCK][31:16];
    return cfg;
  endfunction

  function automatic sync_cfg_t sync_fields(input cfg_words_t w);
    sync_cfg_t cfg;
    cfg.search_thresh = w[R_SYNC_THRESH][15:0];
    cfg.check_thresh = w[R_SYNC_THRESH][31:16];
    cfg.miss_limit = w[R_SYNC_CTRL][3:0];
    return cfg;
  endfunction

  function automatic frame_cfg_t frame_fields(input cfg_words_t w);
    frame_cfg_t cfg;
    cfg.uw = {w[R_FRAME_UW_HI], w[R_FRAME_UW_LO]};
    cfg.uw_len = w[R_FRAME_LEN][UW_LEN_W-1:0];
    cfg.data_len = w[R_FRAME_LEN][16+:DATA_LEN_W];
    cfg.modulation = mod_e'(w[R_FRAME_MODE][1:0]);
    cfg.pilot_en = w[R_FRAME_MODE][8];
    cfg.pilot_code = w[R_FRAME_MODE][16+:PILOT_CODE_W];
    return cfg;
  endfunction

  function automatic carrier_cfg_t carrier_fields(input cfg_words_t w);
    carrier_cfg_t cfg;
    cfg.ff_enable  = w[R_CARRIER_CTRL][0];
    cfg.amp_enable = w[R_CARRIER_CTRL][1];
    cfg.amp_target = w[R_CARRIER_CTRL][31:16];
    return cfg;
  endfunction

  function automatic demap_cfg_t demap_fields(input cfg_words_t w);
    demap_cfg_t cfg;
    cfg.mer_win = w[R_DEMAP_CTRL][4:0];
    cfg.nvar_override = w[R_DEMAP_CTRL][8];
    cfg.nvar = w[R_DEMAP_CTRL][31:16];
    cfg.ring1 = w[R_DEMAP_RING][15:0];
    cfg.ring2 = w[R_DEMAP_RING][31:16];
    return cfg;
  endfunction

  function automatic eq_cfg_t eq_fields(input cfg_words_t w);
    eq_cfg_t cfg;
    cfg.mode = eq_mode_e'(w[R_EQ_CTRL][1:0]);
    cfg.freeze = w[R_EQ_CTRL][2];
    cfg.restart = w[R_EQ_CTRL][3];
    cfg.cma_shift = w[R_EQ_CTRL][11:8];
    cfg.dd_shift = w[R_EQ_CTRL][15:12];
    cfg.mer_shift = w[R_EQ_CTRL][21:16];
    cfg.cma_radius = w[R_EQ_RADIUS][15:0];
    cfg.tap_sel = w[R_EQ_TAP_SEL][EQ_TAP_SEL_W-1:0];
    return cfg;
  endfunction

  function automatic track_cfg_t track_fields(input cfg_words_t w);
    track_cfg_t cfg;
    cfg.enable = w[R_TRACK_CTRL][0];
    cfg.hold = w[R_TRACK_CTRL][1];
    cfg.slip_limit = w[R_TRACK_CTRL][31:16];
    cfg.kp_shift = w[R_TRACK_GAIN][4:0];
    cfg.ki_shift = w[R_TRACK_GAIN][12:8];
    return cfg;
  endfunction

  function automatic fll_cfg_t fll_fields(input cfg_words_t w);
    fll_cfg_t cfg;
    cfg.enable = w[R_FLL_CTRL][0];
    cfg.hold = w[R_FLL_CTRL][1];
    cfg.clear = w[R_FLL_CTRL][2];
    cfg.track_only = w[R_FLL_CTRL][3];
    cfg.pull_shift = w[R_FLL_GAIN][4:0];
    cfg.track_shift = w[R_FLL_GAIN][12:8];
    cfg.interp_limit = w[R_FLL_LIMIT][15:0];
    return cfg;
  endfunction

  // byte strobes
  function automatic word_t strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

endpackage
