package rdm_tb_regs_pkg;

  // identification and control
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_COMMIT_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;

  localparam logic [31:0] CTRL_COMMIT = 32'h1;
  localparam logic [31:0] CTRL_CNT_CLEAR = 32'h2;
  localparam logic [31:0] COMMIT_PENDING = 32'h1;
  localparam logic [31:0] COMMIT_DONE = 32'h2;

  localparam logic [31:0] ID_VALUE = 32'h52444D02;
  localparam logic [31:0] BUILD_GATEWAY = 32'h00000310;
  localparam logic [31:0] BUILD_TELEMETRY = 32'h00000404;

  // status
  localparam logic [15:0] REG_LOCK = 16'h0100;
  localparam logic [15:0] REG_SYNC_HEADER = 16'h0104;
  localparam logic [15:0] REG_TED_INTEG_LO = 16'h011C;
  localparam logic [15:0] REG_TED_INTEG_HI = 16'h0120;
  localparam logic [15:0] REG_MER_SIG = 16'h012C;
  localparam logic [15:0] REG_MER_ERR = 16'h0130;
  localparam logic [15:0] REG_NVAR_EST = 16'h0134;
  localparam logic [15:0] REG_OBUF_LEVEL = 16'h0138;
  localparam logic [15:0] REG_FLL_FREQ_EST = 16'h013C;
  localparam logic [15:0] REG_FLL_STATE = 16'h0140;
  localparam logic [15:0] REG_TRACK_EST = 16'h0144;
  localparam logic [15:0] REG_TRACK_UW_ERR = 16'h0148;
  localparam logic [15:0] REG_EQ_STATE = 16'h014C;
  localparam logic [15:0] REG_EQ_TAP = 16'h0150;
  localparam logic [15:0] REG_FRONT_GEAR_STATE = 16'h0154;

  // configuration
  localparam logic [15:0] REG_FRONT_CTRL = 16'h0200;
  localparam logic [15:0] REG_FRONT_AGC = 16'h020C;
  localparam logic [15:0] REG_FRONT_GEAR = 16'h0210;
  localparam logic [15:0] REG_DEROT_FREQ = 16'h0220;
  localparam logic [15:0] REG_ICTL_STEP_LO = 16'h0240;
  localparam logic [15:0] REG_ICTL_STEP_HI = 16'h0244;
  localparam logic [15:0] REG_TED_KP = 16'h0260;
  localparam logic [15:0] REG_TED_KI = 16'h0264;
  localparam logic [15:0] REG_TED_COMP = 16'h0268;
  localparam logic [15:0] REG_TED_CTRL = 16'h026C;
  localparam logic [15:0] REG_TED_LOCK = 16'h0270;
  localparam logic [15:0] REG_MFILT_AGC_CTRL = 16'h0280;
  localparam logic [15:0] REG_MFILT_AGC = 16'h0284;
  localparam logic [15:0] REG_MFILT_COEF_0 = 16'h0300;
  localparam logic [15:0] REG_SYNC_THRESH = 16'h0380;
  localparam logic [15:0] REG_SYNC_CTRL = 16'h0384;
  localparam logic [15:0] REG_FRAME_UW_LO = 16'h03A0;
  localparam logic [15:0] REG_FRAME_UW_HI = 16'h03A4;
  localparam logic [15:0] REG_FRAME_LEN = 16'h03A8;
  localparam logic [15:0] REG_FRAME_MODE = 16'h03AC;
  localparam logic [15:0] REG_CARRIER_CTRL = 16'h03C0;
  localparam logic [15:0] REG_DEMAP_CTRL = 16'h03E0;
  localparam logic [15:0] REG_DEMAP_RING = 16'h03E4;
  localparam logic [15:0] REG_EQ_CTRL = 16'h0400;
  localparam logic [15:0] REG_EQ_RADIUS = 16'h0404;
  localparam logic [15:0] REG_EQ_TAP_SEL = 16'h0408;
  localparam logic [15:0] REG_TRACK_CTRL = 16'h0420;
  localparam logic [15:0] REG_TRACK_GAIN = 16'h0424;
  localparam logic [15:0] REG_FLL_CTRL = 16'h0440;
  localparam logic [15:0] REG_FLL_GAIN = 16'h0444;
  localparam logic [15:0] REG_FLL_LIMIT = 16'h0448;

  // reset values of the registers that the tests change and restore
  localparam logic [31:0] EQ_CTRL_RESET = 32'h00069A00;
  localparam logic [31:0] DEMAP_RING_RESET = 32'h45002900;

  // event counters, counter n at 0x1000 + 4n
  localparam logic [15:0] REG_CNT_BASE = 16'h1000;
  localparam int CNT_SYNC_FRAME_OK = 13;
  localparam int CNT_SYNC_UW_MISS = 14;
  localparam int CNT_SYNC_SLIP = 15;
  localparam int CNT_SYNC_HDR_FAIL = 17;
  localparam int CNT_SYNC_HDR_MISM = 18;
  localparam int CNT_SYNC_LOCK_LOSS = 20;
  localparam int CNT_OBUF_FRAME_OUT = 25;
  localparam int CNT_OBUF_FRAME_DROP = 26;
  localparam int CNT_OBUF_FRAME_ABORT = 27;
  localparam int CNT_SOFT_FRAME_OUT = 28;
  localparam int CNT_SOFT_FRAME_DROP = 29;
  localparam int CNT_CARRIER_REF_MISS = 22;
  localparam int CNT_DEMAP_LLR_SAT = 23;
  localparam int CNT_FLL_STAGE = 34;
  localparam int CNT_TRACK_SLIP = 35;
  localparam int CNT_TRACK_SLIP_ABORT = 36;
  localparam int CNT_EQ_RESTART = 38;
  localparam int CNT_EQ_UW_RESTART = 39;

  function automatic logic [15:0] cnt_addr(int n);
    return REG_CNT_BASE + 16'(4 * n);
  endfunction

endpackage
