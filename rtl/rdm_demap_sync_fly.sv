module rdm_demap_sync_fly
  import rdm_pkg::*;
#(
    parameter  int POS_W = 16,
    parameter  int ACC_W = 22,
    localparam int LEN_W = 14,
    localparam int CUT_W = 3
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the flywheel reads only the length fields
    input  frame_cfg_t                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_bank,
    input  logic                               i_arm_hold,
    input  logic                               i_search,
    input  logic                               i_stop,
    input  logic                               i_check_pending,
    input  logic                               i_check_valid,
    input  logic        [      2:0]            i_check_pass,
    input  logic        [      2:0][ACC_W-1:0] i_check_mag,
    input  logic        [POS_W-1:0]            i_check_start,
    input  logic                               i_found,
    input  logic        [POS_W-1:0]            i_found_next,
    input  logic        [POS_W-1:0]            i_cut_pos,
    output logic                               o_take,
    output logic                               o_pass,
    output logic                               o_slip,
    output logic signed [      1:0]            o_shift,
    output logic        [POS_W-1:0]            o_start,
    output logic                               o_bank,
    output logic                               o_arm,
    output logic                               o_next_valid,
    output logic        [POS_W-1:0]            o_next,
    output logic        [LEN_W-1:0]            o_frame_len,
    output logic        [CUT_W-1:0]            o_before_cut
);

  localparam int PERIOD_W = 11;
  localparam int ARM_DEPTH = 4;
  localparam logic [2:0] ARM_LIMIT = 3'(ARM_DEPTH);
  localparam logic [POS_W-1:0] ONE = POS_W'(1'b1);

  typedef struct packed {
    logic [POS_W-1:0] target;
    logic             bank;
  } armed_t;

  armed_t                armed_r          [ARM_DEPTH];
  logic   [         2:0] check_skip_r;
  logic   [         2:0] armed_count_r;
  logic                  chain_valid_r;
  logic                  chain_wait_r;
  logic   [   POS_W-1:0] chain_next_r;

  // length of the next frame
  logic                  chain_len_valid;
  logic   [   LEN_W-1:0] chain_len;
  /* verilator lint_off UNUSEDSIGNAL */
  // the flywheel needs only the frame length
  logic   [PERIOD_W-1:0] chain_len_period;
  logic   [ BEATS_W-1:0] chain_len_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  arm_now;

  rdm_demap_sync_len u_chain_len (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (arm_now),
      .i_uw_len    (i_cfg.uw_len),
      .i_data_len  (i_cfg.data_len),
      .i_pilot_en  (i_cfg.pilot_en),
      .i_pilot_code(i_cfg.pilot_code),
      .i_lane      (3'd0),
      .o_valid     (chain_len_valid),
      .o_length    (chain_len),
      .o_period    (chain_len_period),
      .o_beats     (chain_len_beats)
  );

  // Check outcome for the oldest armed frame. The check engine reports the
  // start it used, which a slip decided before its window has moved.
  armed_t                             head;
  logic        [      1:0]            best;
  logic                               best_valid;
  logic signed [      1:0]            best_shift;
  logic        [POS_W-1:0]            shift_pos;
  logic        [      3:0][ACC_W-1:0] mag_pad;
  logic        [      3:0]            pass_pad;
  logic                               pass;

  // the candidate index has a fourth, unused value
  assign mag_pad = {{ACC_W{1'b0}}, i_check_mag[2], i_check_mag[1], i_check_mag[0]};
  assign pass_pad = {1'b0, i_check_pass};
  assign shift_pos = $unsigned(POS_W'(best_shift));
  assign head = armed_r[0];
  assign pass = best_valid && pass_pad[best];

  always_comb begin
    best       = 2'd0;
    best_valid = 1'b0;
    best_shift = '0;
    // the on-time candidate wins ties
    for (int round = 0; round < 2; round++) begin
      for (int e = 0; e < 3; e++) begin
        logic signed [POS_W-1:0] rel;
        rel = $signed(i_check_start + $unsigned(POS_W'(e)) - ONE - head.target);
        if ((round == 0) == (rel == 0) && rel >= -1 && rel <= 1) begin
          if (!best_valid || i_check_mag[e] > mag_pad[best]) begin
            best       = $unsigned(2'(e));
            best_valid = 1'b1;
            best_shift = 2'(rel);
          end
        end
      end
    end
  end

  assign o_take = i_check_valid && check_skip_r == '0 && armed_count_r != '0 && !i_search;
  assign o_pass = pass;
  assign o_slip = pass && best_shift != 0;
  assign o_shift = (o_take && pass) ? best_shift : 2'sd0;
  assign o_start = pass ? head.target + shift_pos : head.target;
  assign o_bank = head.bank;

  assign arm_now = chain_valid_r && !chain_wait_r && !i_check_pending && !i_arm_hold
      && !i_search && !i_stop && armed_count_r < ARM_LIMIT;

  // flywheel chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_valid_r <= 1'b0;
      chain_wait_r  <= 1'b0;
      chain_next_r  <= '0;
      armed_count_r <= '0;
    end else if (i_stop) begin
      chain_valid_r <= 1'b0;
      chain_wait_r  <= 1'b0;
      armed_count_r <= '0;
    end else begin
      logic [2:0] count;
      count = armed_count_r;

      // pop the checked frame and shift later ones by a slip
      if (o_take) begin
        for (int i = 0; i < ARM_DEPTH - 1; i++) begin
          armed_t entry;
          entry = armed_r[i+1];
          if (pass) begin
            entry.target = entry.target + shift_pos;
          end
          armed_r[i] <= entry;
        end
        count = count - 3'd1;
      end

      if (arm_now) begin
        armed_r[count[1:0]] <= '{target: chain_next_r + $unsigned(POS_W'(o_shift)), bank: i_bank};
        count = count + 3'd1;
        chain_wait_r <= 1'b1;
      end
      armed_count_r <= count;

      chain_next_r <= chain_next_r + $unsigned(
          POS_W'(o_shift)
      ) + (chain_len_valid ? POS_W'(chain_len) : '0);
      if (chain_len_valid) begin
        chain_wait_r <= 1'b0;
      end

      // a found frame starts the chain one frame length later
      if (i_found) begin
        chain_valid_r <= 1'b1;
        chain_next_r  <= i_found_next;
      end
    end
  end

  // results of checks armed before a loss of lock are discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_skip_r <= '0;
    end else if (i_stop) begin
      check_skip_r <= armed_count_r - 3'(o_take) + check_skip_r
          - 3'(i_check_valid && check_skip_r != '0);
    end else if (i_check_valid && check_skip_r != '0) begin
      check_skip_r <= check_skip_r - 3'd1;
    end
  end

  // frame length for the commit sequencer
  logic [LEN_W-1:0] frame_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_len_r <= '0;
    end else if (chain_len_valid) begin
      frame_len_r <= chain_len;
    end
  end

  assign o_arm        = arm_now;
  assign o_next_valid = chain_valid_r && !chain_wait_r && !i_search;
  assign o_next       = chain_next_r;
  assign o_frame_len  = frame_len_r;

  // undecided frames that start before a cut position, for the cut count
  always_comb begin
    o_before_cut = '0;
    for (int i = 0; i < ARM_DEPTH; i++) begin
      if (3'(unsigned'(i)) < armed_count_r && $signed(armed_r[i].target - i_cut_pos) < 0) begin
        o_before_cut = o_before_cut + CUT_W'(1'b1);
      end
    end
    if (chain_valid_r && !chain_wait_r && !i_search && $signed(chain_next_r - i_cut_pos) < 0) begin
      o_before_cut = o_before_cut + CUT_W'(1'b1);
    end
  end

`ifndef SYNTHESIS
  a_armed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_count_r <= ARM_LIMIT);
`endif

endmodule
