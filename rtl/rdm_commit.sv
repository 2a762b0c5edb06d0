module rdm_commit
  import rdm_pkg::*;
#(
    parameter  int LANES           = GW_LANES,
    parameter  int FRONT_LAT       = 6,
    parameter  int DECIM_BASE_LAT  = 1,
    parameter  int DECIM_STAGE_LAT = 6,
    parameter  int DEROT_LAT       = 11,
    parameter  int MFILT_LAT       = 10,
    parameter  int HOLD_VECTORS    = 64,
    localparam int COUNT_W         = $clog2(LANES + 1),
    localparam int LEN_W           = 14
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_req,
    input  logic                          i_sync_lock,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the active level ends a commit in flight
    input  dropout_t                      i_dropout,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   STEP_W-1:0] i_step,
    input  logic          [   STEP_W-1:0] i_step_active,
    input  decim_cfg_t                    i_decim,
    input  decim_cfg_t                    i_decim_active,
    input  logic                          i_bank,
    input  logic                          i_spare_free,
    input  logic                          i_next_sym_valid,
    input  logic          [         31:0] i_next_sym,
    input  logic          [    LEN_W-1:0] i_frame_len,
    input  logic                          i_arm,
    input  logic          [         31:0] i_arm_sym,
    input  logic                          i_out_valid,
    input  logic          [         31:0] i_out_sym,
    input  logic          [WORD_SYMS-1:0] i_out_flush,
    input  logic                          i_place_valid,
    input  logic          [         31:0] i_strobe_cnt,
    input  logic          [  COUNT_W-1:0] i_count,
    input  logic                          i_parity,
    input  logic                          i_switch_done,
    output commit_apply_t                 o_apply,
    output logic                          o_apply_now,
    output logic                          o_ictl_switch,
    output logic          [   STEP_W-1:0] o_switch_step,
    output logic          [         31:0] o_switch_strobe,
    output logic                          o_decim_flush,
    output logic                          o_rescale,
    output logic signed   [          3:0] o_rescale_shift,
    output logic                          o_ted_hold,
    output logic                          o_sync_cut,
    output logic                          o_arm_hold,
    output commit_stat_t                  o_stat
);

  localparam int REM_W = 20;
  localparam int SAMPLE_W = REM_W + 3;
  localparam int THRESH_W = 16;
  localparam int HOLD_W = $clog2(HOLD_VECTORS + 1);
  localparam int UP_LAT = FRONT_LAT + DECIM_BASE_LAT + DECIM_STAGE_LAT * DECIM_STAGES
      + DEROT_LAT + MFILT_LAT;
  // A placement on the ports reaches the units four clocks later, through the remain and
  // samples registers, the apply register and the load of the active set in rdm_regs. The
  // derotator reads its settings in the clock of its vector, one clock before the matched
  // filter and the first stage of the front end, so its threshold takes one vector more.
  localparam int APPLY_LAT = 4;
  localparam int DEROT_EARLY = 1;
  localparam logic [31:0] LEAD = $unsigned((UP_LAT + 5) * LANES);
  localparam int MFILT_CLOCKS = MFILT_LAT + APPLY_LAT;
  localparam int DEROT_CLOCKS = MFILT_LAT + DEROT_LAT + APPLY_LAT + DEROT_EARLY;
  localparam logic [THRESH_W-1:0] FRONT_AT = $unsigned(
      THRESH_W'((MFILT_LAT + DEROT_LAT + FRONT_LAT + DECIM_BASE_LAT + APPLY_LAT) * LANES)
  );
  localparam logic [THRESH_W-1:0] DECIM_STEP = $unsigned(THRESH_W'(DECIM_STAGE_LAT * LANES));
  localparam int SYM_COUNT_W = $clog2(WORD_SYMS + 1);
  localparam logic signed [31:0] LANES_SIGNED = LANES;
  localparam commit_apply_t ONLY_OTHER = '{other: 1'b1, default: 1'b0};

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FIND   = 3'd1,
    ST_FLIGHT = 3'd2,
    ST_HOLD   = 3'd3,
    ST_DRAIN  = 3'd4
  } state_e;

  // request and mapping state
  state_e state_r;
  logic   pending_r;
  logic   done_r;
  logic   finish_r;
  logic   decim_change;
  logic   start;
  logic   immediate;
  logic   bank_settle;

  // A commit starts only once no word of the inactive bank is left in the chain. The bank
  // flips at the end of the strobe clock and the spare flag follows one clock later, so the
  // flag is not trusted in the strobe clock and the one after it.
  logic   settle_r;

  assign bank_settle = o_apply.bank || settle_r;
  assign decim_change = i_decim.stages != i_decim_active.stages;
  assign start = (pending_r || i_req) && (state_r == ST_IDLE) && i_spare_free && !bank_settle;

  // out of lock or with a new decimation every group applies at once
  assign immediate = !i_sync_lock || decim_change;

  // on-time strobe of symbol s
  // A dropout can leave an on-time instant without its mid-symbol partner or coast an odd
  // number of instants, so the on-time strobe of symbol s is 2s plus a skew that moves by
  // one at each such break in the alternation of the placed instants.
  logic        next_parity_r;
  logic [31:0] skew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_parity_r <= 1'b0;
      skew_r        <= '0;
    end else if (i_place_valid && i_count != '0) begin
      next_parity_r <= i_parity ^ i_count[0];
      if (i_parity && !next_parity_r) skew_r <= skew_r + 32'd1;
      if (!i_parity && next_parity_r) skew_r <= skew_r - 32'd1;
    end
  end

  // strobes placed so far and the target search
  logic [31:0] target_strobe;
  logic [31:0] placed;
  logic [31:0] threshold_r;
  logic [31:0] target_r;
  logic too_close;
  logic armed_past;
  logic find_done;

  assign target_strobe = {target_r[30:0], 1'b0} + skew_r;
  assign placed = i_strobe_cnt + 32'(i_count);
  assign too_close = $signed(target_strobe - threshold_r) < 0;
  assign armed_past = $signed(target_r - i_next_sym) < 0;
  assign find_done = (state_r == ST_FIND) && i_next_sym_valid && !armed_past && !too_close
      && !(i_arm && i_arm_sym == target_r);

  // groups still to apply in flight
  commit_apply_t left_r;
  commit_apply_t fire;
  logic bank_wait_r;
  logic bank_from_r;

  // upstream timing from the strobes left before the target
  logic signed [31:0] left_strobes;
  logic [REM_W-1:0] remain;
  logic [REM_W-1:0] remain_r;
  logic [SAMPLE_W-1:0] samples_r;
  logic settled_r;
  logic [2:0] stages;
  logic [THRESH_W-1:0] mfilt_at;
  logic [THRESH_W-1:0] derot_at;
  logic [THRESH_W-1:0] front_at;

  assign left_strobes = $signed(target_strobe - placed);
  assign remain = left_strobes[31] ? '0
      : (|left_strobes[31:REM_W]) ? {REM_W{1'b1}} : left_strobes[REM_W-1:0];
  assign stages = i_decim_active.stages;

  // With 2^k clocks per vector the first vector that a unit takes with the new set is the first
  // one at or after the given clock count, so the count is rounded up to whole vectors.
  localparam logic [THRESH_W-1:0] LANES_W = $unsigned(THRESH_W'(LANES));

  function automatic logic [THRESH_W-1:0] whole_vectors(input logic [THRESH_W-1:0] clocks,
                                                        input logic [2:0] k);
    logic [THRESH_W-1:0] vectors;
    vectors = (clocks + (THRESH_W'(1'b1) << k) - THRESH_W'(1'b1)) >> k;
    return vectors * LANES_W;
  endfunction

  assign mfilt_at = whole_vectors($unsigned(THRESH_W'(MFILT_CLOCKS)), stages);
  assign derot_at = whole_vectors($unsigned(THRESH_W'(DEROT_CLOCKS)), stages);
  assign front_at = (FRONT_AT + DECIM_STEP * THRESH_W'(stages)) >> stages;

  // samples left, floor(remain * H), one stage after the remain stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REM_W+STEP_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = (REM_W + STEP_W)'(remain_r) * (REM_W + STEP_W)'(i_step_active);

  always_ff @(posedge i_clk) begin
    remain_r  <= remain;
    samples_r <= SAMPLE_W'(product >> FRAC_W);
  end

  // The first flight clock still sees samples of a target candidate that the search
  // may have replaced, so the thresholds count from the second one on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= state_r == ST_FLIGHT;
    end
  end

  // symbols of the output word, flush symbols left out
  logic [SYM_COUNT_W-1:0] out_syms;

  always_comb begin
    out_syms = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      out_syms = out_syms + SYM_COUNT_W'(!i_out_flush[s]);
    end
  end

  always_comb begin
    fire = '0;
    if (state_r == ST_FLIGHT) begin
      if (settled_r && samples_r <= SAMPLE_W'(mfilt_at)) fire.mfilt = left_r.mfilt;
      if (settled_r && samples_r <= SAMPLE_W'(derot_at)) fire.derot = left_r.derot;
      if (settled_r && samples_r <= SAMPLE_W'(front_at)) begin
        fire.front = left_r.front;
        fire.decim = left_r.decim;
      end
      if (i_switch_done) begin
        fire.front = left_r.front;
        fire.decim = left_r.decim;
        fire.derot = left_r.derot;
        fire.mfilt = left_r.mfilt;
        fire.ted   = left_r.ted;
      end
      if (bank_wait_r == 1'b0 && left_r.bank && i_next_sym == target_r && !i_arm) begin
        fire.bank = 1'b1;
      end

      // a timing slip can move the chain past the target, and the bank then
      // changes at the next frame, behind the dropped slip frame
      if (bank_wait_r == 1'b0 && left_r.bank && armed_past) begin
        fire.bank = 1'b1;
      end
      if (left_r == ONLY_OTHER && i_out_valid && $signed(
              i_out_sym + 32'(out_syms) - target_r
          ) > 0) begin
        fire.other = 1'b1;
      end
      if (!i_sync_lock || i_dropout.active) begin
        fire = left_r;
      end
    end
  end

  // switch request to rdm_ictl
  // The request leaves on its next value, one clock ahead of switch_r, and rdm_ictl registers
  // it. That keeps the port off the placement path of the controller without moving the
  // switch by a clock.
  logic switch_r;
  logic switch_nxt;

  always_comb begin
    switch_nxt = switch_r;
    if (find_done && i_sync_lock && !i_dropout.active) switch_nxt = 1'b1;
    if ((state_r == ST_FLIGHT) && (fire.ted || i_switch_done)) switch_nxt = 1'b0;
  end

  assign o_ictl_switch = switch_nxt;

  // the chain is held at the target until the new bank is in place
  assign o_arm_hold = (state_r == ST_FLIGHT) && (left_r.bank || bank_wait_r)
      && (i_next_sym == target_r);

  // decimation hold
  logic [HOLD_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      pending_r       <= 1'b0;
      done_r          <= 1'b0;
      finish_r        <= 1'b0;
      left_r          <= '0;
      bank_wait_r     <= 1'b0;
      bank_from_r     <= 1'b0;
      hold_r          <= '0;
      settle_r        <= 1'b0;
      threshold_r     <= '0;
      target_r        <= '0;
      o_apply         <= '0;
      o_apply_now     <= 1'b0;
      switch_r        <= 1'b0;
      o_switch_step   <= '0;
      o_switch_strobe <= '0;
      o_decim_flush   <= 1'b0;
      o_rescale       <= 1'b0;
      o_rescale_shift <= '0;
      o_sync_cut      <= 1'b0;
    end else begin
      o_apply       <= '0;
      o_apply_now   <= 1'b0;
      o_decim_flush <= 1'b0;
      o_rescale     <= 1'b0;
      o_sync_cut    <= 1'b0;
      finish_r      <= 1'b0;
      switch_r      <= switch_nxt;
      settle_r      <= o_apply.bank;

      // an immediate commit shows done one clock after its start, so done always rises again
      if (finish_r) done_r <= 1'b1;

      if (i_req) begin
        pending_r <= 1'b1;
        done_r    <= 1'b0;
      end

      case (state_r)
        ST_IDLE: begin
          if (start) begin
            pending_r     <= 1'b0;
            done_r        <= 1'b0;
            o_switch_step <= i_step;
            if (immediate) begin
              o_apply     <= '1;
              o_apply_now <= 1'b1;
              if (decim_change) begin
                o_decim_flush <= 1'b1;
                o_rescale <= 1'b1;
                o_rescale_shift <= $signed(
                    {1'b0, i_decim.stages}
                ) - $signed(
                    {1'b0, i_decim_active.stages}
                );
                hold_r <= HOLD_W'(HOLD_VECTORS);
                state_r <= ST_HOLD;
              end else begin
                finish_r <= 1'b1;
              end
              o_sync_cut <= i_sync_lock || decim_change;
            end else begin
              threshold_r <= placed + LEAD;
              target_r    <= i_next_sym;
              state_r     <= ST_FIND;
            end
          end
        end

        ST_FIND: begin
          if (!i_sync_lock || i_dropout.active) begin
            o_apply     <= '1;
            o_apply_now <= 1'b1;
            done_r      <= !(pending_r || i_req);
            state_r     <= ST_IDLE;
          end else if (find_done) begin
            o_switch_strobe <= target_strobe;
            left_r          <= '1;
            bank_from_r     <= i_bank;
            state_r         <= ST_FLIGHT;
          end else if (i_next_sym_valid && armed_past) begin
            target_r <= i_next_sym;
          end else if (i_next_sym_valid && too_close) begin
            target_r <= target_r + 32'(i_frame_len);
          end else if (i_arm && i_arm_sym == target_r) begin
            target_r <= target_r + 32'(i_frame_len);
          end
        end

        ST_FLIGHT: begin
          o_apply     <= fire;
          o_apply_now <= !i_sync_lock || i_dropout.active;
          left_r      <= left_r & ~fire;
          if (fire.bank) bank_wait_r <= 1'b1;
          if (bank_wait_r && i_bank != bank_from_r) bank_wait_r <= 1'b0;
          if ((left_r & ~fire) == '0) begin
            bank_wait_r <= 1'b0;
            if (!i_sync_lock || i_dropout.active) begin
              done_r  <= !(pending_r || i_req);
              state_r <= ST_IDLE;
            end else begin
              state_r <= ST_DRAIN;
            end
          end
        end

        // the frames before the target still read the old bank until they reach the demapper
        ST_DRAIN: begin
          if (i_spare_free && !bank_settle) begin
            done_r  <= !(pending_r || i_req);
            state_r <= ST_IDLE;
          end
        end

        ST_HOLD: begin
          if (i_place_valid && hold_r != '0) hold_r <= hold_r - 1'b1;
          if (hold_r == '0) begin
            done_r  <= !(pending_r || i_req);
            state_r <= ST_IDLE;
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_ted_hold = state_r == ST_HOLD;

  assign o_stat = '{pending: pending_r, in_flight: state_r != ST_IDLE, done: done_r};

`ifndef SYNTHESIS
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FLIGHT || state_r == ST_DRAIN |-> !(o_stat.done));

  a_start_spare_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_spare_free);

  a_apply_groups_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FLIGHT |-> (fire & ~left_r) == '0);

  a_target_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FLIGHT && left_r.bank && i_sync_lock |-> !(i_arm && i_arm_sym == target_r));

  a_switch_before_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      switch_r
  ) |-> left_strobes > LANES_SIGNED);

  a_switch_step_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_r && $past(
      switch_r
  ) |-> $stable(
      o_switch_step
  ));

  a_switch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ictl_switch |-> (state_r != ST_IDLE));

  a_bank_flip_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      bank_wait_r
  ) |-> ##[1:8] !bank_wait_r);
`endif

endmodule
