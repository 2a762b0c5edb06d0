module rdm_regs
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES,
    parameter bit HAS_EQ = GW_HAS_EQ,
    parameter bit HAS_APSK = GW_HAS_APSK,
    parameter bit HAS_SOFT = GW_HAS_SOFT
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic          [APB_ADDR_W-1:0] i_paddr,
    input  logic          [APB_DATA_W-1:0] i_pwdata,
    input  logic          [           3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is not checked, every access is allowed
    input  logic          [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    output front_cfg_t                     o_front_cfg,
    output derot_cfg_t                     o_derot_cfg,
    output mfilt_cfg_t                     o_mfilt_cfg,
    output ictl_cfg_t                      o_ictl_cfg,
    output ted_cfg_t                       o_ted_cfg,
    output sync_cfg_t                      o_sync_cfg,
    output frame_cfg_t    [           1:0] o_frame_cfg,
    output logic                           o_bank,
    output carrier_cfg_t                   o_carrier_cfg,
    output demap_cfg_t                     o_demap_cfg,
    input  front_stat_t                    i_front_stat,
    input  front_evt_t                     i_front_evt,
    input  derot_stat_t                    i_derot_stat,
    input  derot_evt_t                     i_derot_evt,
    input  mfilt_stat_t                    i_mfilt_stat,
    input  mfilt_evt_t                     i_mfilt_evt,
    input  ictl_evt_t                      i_ictl_evt,
    input  ted_stat_t                      i_ted_stat,
    input  ted_evt_t                       i_ted_evt,
    input  sync_stat_t                     i_sync_stat,
    input  sync_evt_t                      i_sync_evt,
    input  carrier_stat_t                  i_carrier_stat,
    input  carrier_evt_t                   i_carrier_evt,
    input  demap_stat_t                    i_demap_stat,
    input  demap_evt_t                     i_demap_evt,
    input  obuf_stat_t                     i_obuf_stat,
    input  obuf_evt_t                      i_obuf_evt,
    input  obuf_stat_t                     i_soft_stat,
    input  obuf_evt_t                      i_soft_evt
);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-3:0] waddr_t;

  // identification
  localparam word_t ID_VALUE = 32'h5244_4D01;
  localparam word_t BUILD_VALUE = {21'd0, HAS_SOFT, HAS_APSK, HAS_EQ, 8'(LANES)};

  // fixed addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_STATUS = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 16'h1000;
  localparam logic [1:0] CAP_WINDOW_TOP = 2'b10;

  // configuration words, in shadow order
  localparam int R_FRONT_CTRL = 0;
  localparam int R_FRONT_DC = 1;
  localparam int R_FRONT_IQ = 2;
  localparam int R_FRONT_AGC = 3;
  localparam int R_DEROT_FREQ = 4;
  localparam int R_DEROT_RAMP = 5;
  localparam int R_DEROT_CTRL = 6;
  localparam int R_ICTL_STEP_LO = 7;
  localparam int R_ICTL_STEP_HI = 8;
  localparam int R_DECIM = 9;
  localparam int R_DROPOUT = 10;
  localparam int R_TED_KP = 11;
  localparam int R_TED_KI = 12;
  localparam int R_TED_COMP = 13;
  localparam int R_TED_CTRL = 14;
  localparam int R_TED_LOCK = 15;
  localparam int R_MFILT_AGC_CTRL = 16;
  localparam int R_MFILT_AGC = 17;
  localparam int R_MFILT_COEF = 18;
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
  localparam int R_EQ_MER_THRESH = R_SYNC_THRESH + 10;
  localparam int R_PLL_CTRL = R_SYNC_THRESH + 11;
  localparam int R_PLL_GAIN = R_SYNC_THRESH + 12;
  localparam int R_FLL_CTRL = R_SYNC_THRESH + 13;
  localparam int R_FLL_GAIN = R_SYNC_THRESH + 14;
  localparam int R_CAP_CTRL = R_SYNC_THRESH + 15;
  localparam int CFG_WORDS = R_CAP_CTRL + 1;

  localparam int STAT_WORDS = 15;
  localparam int S_TED_INTEG_LO = 7;
  localparam int S_TED_INTEG_HI = 8;
  localparam int COUNTERS = 31;
  localparam int IRQ_BITS = 16;

  typedef logic [CFG_WORDS-1:0][APB_DATA_W-1:0] cfg_words_t;

  // legal ranges
  localparam logic [STEP_W-1:0] STEP_MIN = 34'h1_0000_0000;
  localparam logic [STEP_W-1:0] STEP_MAX = 34'h2_8000_0000;
  localparam logic [UW_LEN_W-1:0] UW_LEN_MIN = 7'd16;
  localparam logic [UW_LEN_W-1:0] UW_LEN_MAX = 7'd64;
  localparam logic [DATA_LEN_W-1:0] DATA_LEN_MIN = 12'd1;
  localparam logic [DATA_LEN_W-1:0] DATA_LEN_MAX = 12'd2048;
  localparam logic [2:0] DECIM_MAX = 3'd5;

  function automatic logic [APB_ADDR_W-1:0] cfg_addr(input int index);
    if (index >= R_MFILT_COEF && index < R_MFILT_COEF + MFILT_COEFS) begin
      return 16'h0300 + {(APB_ADDR_W - 2)'(unsigned'(index - R_MFILT_COEF)), 2'b00};
    end
    case (index)
      R_FRONT_CTRL: return 16'h0200;
      R_FRONT_DC: return 16'h0204;
      R_FRONT_IQ: return 16'h0208;
      R_FRONT_AGC: return 16'h020C;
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
      R_EQ_MER_THRESH: return 16'h0404;
      R_PLL_CTRL: return 16'h0420;
      R_PLL_GAIN: return 16'h0424;
      R_FLL_CTRL: return 16'h0440;
      R_FLL_GAIN: return 16'h0444;
      R_CAP_CTRL: return 16'h0500;
      default: return 16'hFFFF;
    endcase
  endfunction

  function automatic word_t cfg_mask(input int index);
    if (index >= R_MFILT_COEF && index < R_MFILT_COEF + MFILT_COEFS) begin
      return 32'h0000_FFFF;
    end
    case (index)
      R_FRONT_CTRL: return 32'h00F3_F3F3;
      R_DEROT_CTRL: return 32'h0000_0003;
      R_ICTL_STEP_HI: return 32'h0000_0003;
      R_DECIM: return 32'h0000_0007;
      R_DROPOUT: return 32'h00FF_FFFF;
      R_TED_KP: return 32'h003F_FFFF;
      R_TED_KI: return 32'h003F_FFFF;
      R_TED_CTRL: return 32'h0000_00F3;
      R_MFILT_AGC_CTRL: return 32'h0000_00F3;
      R_SYNC_CTRL: return 32'h0000_000F;
      R_FRAME_LEN: return 32'h0FFF_007F;
      R_FRAME_MODE: return 32'h001F_0103;
      R_CARRIER_CTRL: return 32'hFFFF_0003;
      R_DEMAP_CTRL: return 32'hFFFF_011F;
      R_EQ_CTRL: return 32'h0000_FF03;
      R_EQ_MER_THRESH: return 32'h0000_FFFF;
      R_PLL_CTRL: return 32'hFFFF_0001;
      R_FLL_CTRL: return 32'h0000_0003;
      R_CAP_CTRL: return 32'h0000_0003;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic word_t cfg_reset(input int index);
    case (index)
      R_FRONT_CTRL: return 32'h0040_8080;
      R_FRONT_AGC: return 32'h0800_1000;
      R_ICTL_STEP_LO: return 32'h3333_3333;
      R_ICTL_STEP_HI: return 32'h0000_0001;
      R_DROPOUT: return 32'h0000_1000;
      R_TED_KP: return 32'h000E_4000;
      R_TED_KI: return 32'h0016_4000;
      R_TED_CTRL: return 32'h0000_00A0;
      R_TED_LOCK: return 32'h2000_3000;
      R_MFILT_AGC_CTRL: return 32'h0000_0040;
      R_MFILT_AGC: return 32'h0800_1000;
      R_SYNC_THRESH: return 32'h2000_4000;
      R_SYNC_CTRL: return 32'h0000_0004;
      R_FRAME_UW_LO: return 32'h1ACF_FC1D;
      R_FRAME_LEN: return 32'h0800_0020;
      R_FRAME_MODE: return 32'h001F_0000;
      R_CARRIER_CTRL: return 32'h2000_0003;
      R_DEMAP_CTRL: return 32'h0100_000A;
      R_DEMAP_RING: return 32'h4500_2900;
      R_EQ_CTRL: return 32'h0000_CA01;
      R_EQ_MER_THRESH: return 32'h0000_0C00;
      R_PLL_CTRL: return 32'h1000_0001;
      R_PLL_GAIN: return 32'h0004_0100;
      R_FLL_CTRL: return 32'h0000_0003;
      R_FLL_GAIN: return 32'h0040_0400;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic cfg_words_t cfg_reset_words();
    cfg_words_t words;
    for (int i = 0; i < CFG_WORDS; i++) begin
      words[i] = cfg_reset(i);
    end
    return words;
  endfunction

  localparam cfg_words_t CFG_RESET = cfg_reset_words();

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
      cfg.coef[k] = w[R_MFILT_COEF+k][COEF_W-1:0];
    end
    cfg.agc_freeze = w[R_MFILT_AGC_CTRL][0];
    cfg.agc_override = w[R_MFILT_AGC_CTRL][1];
    cfg.agc_shift = w[R_MFILT_AGC_CTRL][7:4];
    cfg.agc_gain = w[R_MFILT_AGC][15:0];
    cfg.agc_target = w[R_MFILT_AGC][31:16];
    return cfg;
  endfunction

  function automatic ictl_cfg_t ictl_fields(input cfg_words_t w);
    ictl_cfg_t cfg;
    cfg.step = {w[R_ICTL_STEP_HI][STEP_W-33:0], w[R_ICTL_STEP_LO]};
    return cfg;
  endfunction

  function automatic ted_cfg_t ted_fields(input cfg_words_t w);
    ted_cfg_t cfg;
    cfg.kp_mant = w[R_TED_KP][15:0];
    cfg.kp_exp = w[R_TED_KP][21:16];
    cfg.ki_mant = w[R_TED_KI][15:0];
    cfg.ki_exp = w[R_TED_KI][21:16];
    cfg.kdet = w[R_TED_COMP][15:0];
    cfg.comp_sd = w[R_TED_COMP][31:16];
    cfg.hold = w[R_TED_CTRL][0];
    cfg.clear = w[R_TED_CTRL][1];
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

  // byte strobes
  function automatic word_t strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // ready after reset
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // pready is gated by the reset input itself so that no transfer completes in the
  // first reset cycle, before ready_r has been cleared
  assign o_pready = ready_r & i_rst_n;

  // shadow set and counters
  cfg_words_t                             cfg_r;
  logic       [  COUNTERS-1:0][CNT_W-1:0] cnt;
  logic       [  IRQ_BITS-1:0]            irq_status_r;
  logic       [  IRQ_BITS-1:0]            irq_enable_r;
  logic                                   pending_r;
  logic                                   done_r;
  logic                                   bank_r;
  logic       [           1:0]            integ_hold_r;

  // address decode
  waddr_t                                 waddr;
  logic                                   misaligned;
  logic       [ CFG_WORDS-1:0]            hit_cfg;
  logic       [STAT_WORDS-1:0]            hit_stat;
  logic       [  COUNTERS-1:0]            hit_cnt;
  logic                                   hit_id;
  logic                                   hit_build;
  logic                                   hit_ctrl;
  logic                                   hit_commit_status;
  logic                                   hit_irq_status;
  logic                                   hit_irq_enable;
  logic                                   hit_cap_status;
  logic                                   hit_cap_data;
  logic                                   hit_any;
  logic                                   hit_read_only;

  assign waddr = i_paddr[APB_ADDR_W-1:2];
  assign misaligned = |i_paddr[1:0];

  for (genvar i = 0; i < CFG_WORDS; i++) begin : g_hit_cfg
    localparam logic [APB_ADDR_W-1:0] ADDR = cfg_addr(i);
    assign hit_cfg[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  for (genvar i = 0; i < STAT_WORDS; i++) begin : g_hit_stat
    localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_STAT_BASE + {(APB_ADDR_W - 2)'(unsigned'(i)), 2'b00};
    assign hit_stat[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  for (genvar i = 0; i < COUNTERS; i++) begin : g_hit_cnt
    localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_CNT_BASE + {(APB_ADDR_W - 2)'(unsigned'(i)), 2'b00};
    assign hit_cnt[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  assign hit_id = waddr == ADDR_ID[APB_ADDR_W-1:2];
  assign hit_build = waddr == ADDR_BUILD[APB_ADDR_W-1:2];
  assign hit_ctrl = waddr == ADDR_CTRL[APB_ADDR_W-1:2];
  assign hit_commit_status = waddr == ADDR_COMMIT_STATUS[APB_ADDR_W-1:2];
  assign hit_irq_status = waddr == ADDR_IRQ_STATUS[APB_ADDR_W-1:2];
  assign hit_irq_enable = waddr == ADDR_IRQ_ENABLE[APB_ADDR_W-1:2];
  assign hit_cap_status = waddr == ADDR_CAP_STATUS[APB_ADDR_W-1:2];
  assign hit_cap_data = i_paddr[APB_ADDR_W-1-:2] == CAP_WINDOW_TOP;

  assign hit_read_only = hit_id | hit_build | hit_commit_status | (|hit_stat)
      | hit_cap_status | hit_cap_data;
  assign hit_any = hit_read_only | (|hit_cfg) | (|hit_cnt) | hit_ctrl | hit_irq_status
      | hit_irq_enable;

  // value checks on the word a write would leave
  word_t                  wmask;
  logic  [  UW_LEN_W-1:0] uw_len_next;
  logic  [DATA_LEN_W-1:0] data_len_next;
  logic                   apsk_next;
  logic  [           2:0] decim_next;
  logic  [    STEP_W-1:0] step_shadow;
  logic                   len_bad;
  logic                   mode_bad;
  logic                   decim_bad;
  logic                   step_bad;
  logic                   commit_bad;
  logic                   value_bad;

  assign wmask = strobe_mask(i_pstrb);
  assign uw_len_next = (cfg_r[R_FRAME_LEN][UW_LEN_W-1:0] & ~wmask[UW_LEN_W-1:0])
      | (i_pwdata[UW_LEN_W-1:0] & wmask[UW_LEN_W-1:0]);
  assign data_len_next = (cfg_r[R_FRAME_LEN][16+:DATA_LEN_W] & ~wmask[16+:DATA_LEN_W])
      | (i_pwdata[16+:DATA_LEN_W] & wmask[16+:DATA_LEN_W]);
  assign apsk_next = wmask[1] ? i_pwdata[1] : cfg_r[R_FRAME_MODE][1];
  assign decim_next = wmask[0] ? i_pwdata[2:0] : cfg_r[R_DECIM][2:0];

  assign len_bad = uw_len_next < UW_LEN_MIN || uw_len_next > UW_LEN_MAX
      || data_len_next < DATA_LEN_MIN || data_len_next > DATA_LEN_MAX;
  assign mode_bad = !HAS_APSK && apsk_next;
  assign decim_bad = decim_next > DECIM_MAX;

  assign step_shadow = {cfg_r[R_ICTL_STEP_HI][STEP_W-33:0], cfg_r[R_ICTL_STEP_LO]};
  assign step_bad = step_shadow < STEP_MIN || step_shadow > STEP_MAX;
  assign commit_bad = i_pstrb[0] && i_pwdata[0] && step_bad;

  assign value_bad = i_pwrite && ((hit_cfg[R_FRAME_LEN] && len_bad)
      || (hit_cfg[R_FRAME_MODE] && mode_bad) || (hit_cfg[R_DECIM] && decim_bad)
      || (hit_ctrl && commit_bad));

  logic error;

  assign error = misaligned || !hit_any || (i_pwrite && hit_read_only) || value_bad
      || (!i_pwrite && hit_cap_data);

  // status words
  logic [STAT_WORDS-1:0][APB_DATA_W-1:0] stat_word;

  assign stat_word[0] = {
    20'd0, i_sync_stat.frame_id, 2'd0, i_sync_stat.state, 2'd0, i_sync_stat.lock, i_ted_stat.lock
  };
  assign stat_word[1] = {20'd0, i_sync_stat.last_header};
  assign stat_word[2] = {i_front_stat.dc_im, i_front_stat.dc_re};
  assign stat_word[3] = {i_front_stat.iq_phase, i_front_stat.iq_gain};
  assign stat_word[4] = {16'd0, i_front_stat.agc_gain};
  assign stat_word[5] = $unsigned(i_derot_stat.freq);
  assign stat_word[6] = {16'd0, i_mfilt_stat.gain};
  assign stat_word[S_TED_INTEG_LO] = i_ted_stat.integ[31:0];
  assign stat_word[S_TED_INTEG_HI] = {{30{integ_hold_r[1]}}, integ_hold_r};
  assign stat_word[9] = {16'd0, i_ted_stat.lock_metric};
  assign stat_word[10] = {i_carrier_stat.amp, i_carrier_stat.phase};
  assign stat_word[11] = i_demap_stat.mer_sig;
  assign stat_word[12] = i_demap_stat.mer_err;
  assign stat_word[13] = {16'd0, i_demap_stat.nvar};
  assign stat_word[14] = {6'd0, i_soft_stat.level, 6'd0, i_obuf_stat.level};

  // read data
  word_t rdata;

  always_comb begin
    rdata = '0;
    for (int i = 0; i < CFG_WORDS; i++) begin
      rdata |= hit_cfg[i] ? cfg_r[i] : '0;
    end
    for (int i = 0; i < STAT_WORDS; i++) begin
      rdata |= hit_stat[i] ? stat_word[i] : '0;
    end
    for (int i = 0; i < COUNTERS; i++) begin
      rdata |= hit_cnt[i] ? cnt[i] : '0;
    end
    rdata |= hit_id ? ID_VALUE : '0;
    rdata |= hit_build ? BUILD_VALUE : '0;
    rdata |= hit_commit_status ? {29'd0, bank_r, done_r, pending_r} : '0;
    rdata |= hit_irq_status ? {16'd0, irq_status_r} : '0;
    rdata |= hit_irq_enable ? {16'd0, irq_enable_r} : '0;
  end

  // setup sample: every edge of a selected bus that does not complete a transfer
  logic                  sample;
  logic                  complete;
  logic                  err_r;
  word_t                 prdata_r;
  logic  [CFG_WORDS-1:0] sel_cfg_r;
  logic  [ COUNTERS-1:0] sel_cnt_r;
  logic                  sel_ctrl_r;
  logic                  sel_irq_status_r;
  logic                  sel_irq_enable_r;

  assign complete = i_psel && i_penable && o_pready;
  assign sample   = i_psel && !complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
      sel_cfg_r <= '0;
      sel_cnt_r <= '0;
      sel_ctrl_r <= 1'b0;
      sel_irq_status_r <= 1'b0;
      sel_irq_enable_r <= 1'b0;
    end else if (sample) begin
      err_r <= error;
      sel_cfg_r <= hit_cfg & {CFG_WORDS{!misaligned}};
      sel_cnt_r <= hit_cnt & {COUNTERS{!misaligned}};
      sel_ctrl_r <= hit_ctrl && !misaligned;
      sel_irq_status_r <= hit_irq_status && !misaligned;
      sel_irq_enable_r <= hit_irq_enable && !misaligned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample) begin
      prdata_r <= error ? '0 : rdata;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pslverr = err_r && i_psel && i_penable;

  // integrator snapshot for the high word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integ_hold_r <= '0;
    end else if (sample && hit_stat[S_TED_INTEG_LO] && !misaligned && !i_pwrite) begin
      integ_hold_r <= i_ted_stat.integ[CORR_W-1:32];
    end
  end

  // write strobes
  logic  write;
  word_t wbits;
  logic  commit_req;
  logic  clear_all;

  assign write = complete && i_pwrite && !err_r;
  assign wbits = i_pwdata & wmask;
  assign commit_req = write && sel_ctrl_r && wbits[0];
  assign clear_all = write && sel_ctrl_r && wbits[1];

  // shadow set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      for (int i = 0; i < CFG_WORDS; i++) begin
        if (write && sel_cfg_r[i]) begin
          cfg_r[i] <= (cfg_r[i] & ~(wmask & cfg_mask(i))) | (wbits & cfg_mask(i));
        end
      end
    end
  end

  // commit
  logic apply;

  assign apply = pending_r && !i_sync_stat.lock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      pending_r <= (pending_r || commit_req) && !apply;
      done_r <= apply || (done_r && !commit_req);
    end
  end

  // active set
  front_cfg_t         front_cfg_r;
  derot_cfg_t         derot_cfg_r;
  mfilt_cfg_t         mfilt_cfg_r;
  ictl_cfg_t          ictl_cfg_r;
  ted_cfg_t           ted_cfg_r;
  sync_cfg_t          sync_cfg_r;
  carrier_cfg_t       carrier_cfg_r;
  demap_cfg_t         demap_cfg_r;
  frame_cfg_t   [1:0] frame_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_cfg_r <= front_fields(CFG_RESET);
      derot_cfg_r <= derot_fields(CFG_RESET);
      mfilt_cfg_r <= mfilt_fields(CFG_RESET);
      ictl_cfg_r <= ictl_fields(CFG_RESET);
      ted_cfg_r <= ted_fields(CFG_RESET);
      sync_cfg_r <= sync_fields(CFG_RESET);
      carrier_cfg_r <= carrier_fields(CFG_RESET);
      demap_cfg_r <= demap_fields(CFG_RESET);
      frame_cfg_r[0] <= frame_fields(CFG_RESET);
      frame_cfg_r[1] <= frame_fields(CFG_RESET);
      bank_r <= 1'b0;
    end else if (apply) begin
      front_cfg_r <= front_fields(cfg_r);
      derot_cfg_r <= derot_fields(cfg_r);
      mfilt_cfg_r <= mfilt_fields(cfg_r);
      ictl_cfg_r <= ictl_fields(cfg_r);
      ted_cfg_r <= ted_fields(cfg_r);
      sync_cfg_r <= sync_fields(cfg_r);
      carrier_cfg_r <= carrier_fields(cfg_r);
      demap_cfg_r <= demap_fields(cfg_r);
      frame_cfg_r[!bank_r] <= frame_fields(cfg_r);
      bank_r <= !bank_r;
    end
  end

  assign o_front_cfg = front_cfg_r;
  assign o_derot_cfg = derot_cfg_r;
  assign o_mfilt_cfg = mfilt_cfg_r;
  assign o_ictl_cfg = ictl_cfg_r;
  assign o_ted_cfg = ted_cfg_r;
  assign o_sync_cfg = sync_cfg_r;
  assign o_carrier_cfg = carrier_cfg_r;
  assign o_demap_cfg = demap_cfg_r;
  assign o_frame_cfg = frame_cfg_r;
  assign o_bank = bank_r;

  // events in counter order
  evt_cnt_t [COUNTERS-1:0] evt;
  logic     [COUNTERS-1:0] cnt_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  // frames out, good frames and reference misses are counted but raise no interrupt
  logic     [COUNTERS-1:0] evt_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign evt[0] = i_front_evt.dc_sat;
  assign evt[1] = i_front_evt.iq_sat;
  assign evt[2] = i_front_evt.agc_sat;
  assign evt[3] = EVT_W'(i_front_evt.loop_sat);
  assign evt[4] = EVT_W'(i_derot_evt.freq_sat);
  assign evt[5] = i_derot_evt.mult_sat;
  assign evt[6] = i_mfilt_evt.out_sat;
  assign evt[7] = i_mfilt_evt.gain_sat;
  assign evt[8] = EVT_W'(i_mfilt_evt.loop_sat);
  assign evt[9] = EVT_W'(i_ictl_evt.clamp);
  assign evt[10] = EVT_W'(i_ted_evt.int_sat);
  assign evt[11] = EVT_W'(i_ted_evt.lock_gain);
  assign evt[12] = EVT_W'(i_ted_evt.lock_loss);
  assign evt[13] = EVT_W'(i_sync_evt.frame_ok);
  assign evt[14] = EVT_W'(i_sync_evt.uw_miss);
  assign evt[15] = EVT_W'(i_sync_evt.slip);
  assign evt[16] = EVT_W'(i_sync_evt.slip_drop);
  assign evt[17] = EVT_W'(i_sync_evt.hdr_fail);
  assign evt[18] = EVT_W'(i_sync_evt.hdr_mismatch);
  assign evt[19] = EVT_W'(i_sync_evt.lock_gain);
  assign evt[20] = EVT_W'(i_sync_evt.lock_loss);
  assign evt[21] = i_carrier_evt.rot_sat;
  assign evt[22] = EVT_W'(i_carrier_evt.ref_miss);
  assign evt[23] = i_demap_evt.llr_sat;
  assign evt[24] = EVT_W'(i_demap_evt.mer_done);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_nvar_sat;
  assign unused_nvar_sat = i_demap_evt.nvar_sat;
  /* verilator lint_on UNUSEDSIGNAL */
  assign evt[25] = EVT_W'(i_obuf_evt.frame_out);
  assign evt[26] = EVT_W'(i_obuf_evt.frame_drop);
  assign evt[27] = EVT_W'(i_obuf_evt.frame_abort);
  assign evt[28] = EVT_W'(i_soft_evt.frame_out);
  assign evt[29] = EVT_W'(i_soft_evt.frame_drop);
  assign evt[30] = EVT_W'(i_soft_evt.frame_abort);

  assign cnt_clear = ({COUNTERS{write && (|i_pstrb)}} & sel_cnt_r) | {COUNTERS{clear_all}};

  rdm_regs_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_evt     (evt),
      .i_clear   (cnt_clear),
      .o_cnt     (cnt),
      .o_evt_seen(evt_seen)
  );

  // interrupt
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                saturation;

  assign saturation = (|evt_seen[10:0]) | evt_seen[21] | evt_seen[23];

  assign irq_set = {
    evt_seen[14],
    evt_seen[24],
    apply,
    saturation,
    evt_seen[30],
    evt_seen[29],
    evt_seen[27],
    evt_seen[26],
    evt_seen[16],
    evt_seen[15],
    evt_seen[18],
    evt_seen[17],
    evt_seen[20],
    evt_seen[19],
    evt_seen[12],
    evt_seen[11]
  };

  assign irq_clear = (write && sel_irq_status_r) ? wbits[IRQ_BITS-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (write && sel_irq_enable_r) begin
        irq_enable_r <= (irq_enable_r & ~wmask[IRQ_BITS-1:0]) | wbits[IRQ_BITS-1:0];
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_apb_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  a_bank_moves_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      apply
  ) |-> $stable(
      bank_r
  ));

  a_no_apply_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sync_stat.lock |-> !apply);

  a_pending_clears_out_of_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r && !i_sync_stat.lock |=> !pending_r);

  a_one_hot_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sel_cfg_r, sel_cnt_r, sel_ctrl_r, sel_irq_status_r, sel_irq_enable_r}
  ));

  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    // the bank in use never changes under the synchronizer
    a_active_bank_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        bank_r
    ) == 1'(unsigned'(b)) && bank_r == 1'(unsigned'(b)) |-> $stable(
        frame_cfg_r[b]
    ));
  end
`endif

endmodule
