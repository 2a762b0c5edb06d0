module rdm_demap_sync_ctrl
  import rdm_pkg::*;
  import rdm_demap_sync_pkg::*;
#(
    parameter  int POS_W  = 16,
    localparam int SUM_W  = 18,
    localparam int IDS    = 1 << FRAME_ID_W,
    localparam int CODE_W = 2 * HDR_BITS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [           3:0] i_miss_limit,
    input  logic                         i_bank,
    input  logic                         i_cut,
    input  logic        [     POS_W-1:0] i_cut_pos,
    input  logic                         i_golay_valid,
    input  logic        [  HDR_BITS-1:0] i_golay_info,
    input  logic        [    CODE_W-1:0] i_golay_code,
    input  logic                         i_golay_ok,
    input  logic                         i_golay_live,
    input  logic                         i_skip,
    /* verilator lint_off UNUSEDSIGNAL */
    // the bank of the header frame selects i_head_cfg outside
    input  issue_t                       i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header check reads the length and the header fields
    input  frame_cfg_t                   i_head_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_check_take,
    input  logic                         i_check_ok,
    input  logic                         i_check_slip,
    input  logic        [     POS_W-1:0] i_check_target,
    input  logic                         i_check_bank,
    input  logic                         i_search_hit,
    input  logic        [     POS_W-1:0] i_search_start,
    input  logic signed [     SUM_W-1:0] i_search_re,
    input  logic signed [     SUM_W-1:0] i_search_im,
    output sync_state_e                  o_state,
    output logic                         o_decide,
    output decision_t                    o_decide_info,
    output logic signed [     SUM_W-1:0] o_decide_re,
    output logic signed [     SUM_W-1:0] o_decide_im,
    output logic                         o_cancel,
    output logic                         o_lose,
    output logic                         o_header_take,
    output sync_evt_t                    o_evt,
    output logic        [       IDS-1:0] o_done,
    output logic        [       IDS-1:0] o_accept,
    output logic        [       IDS-1:0] o_known,
    output logic        [       IDS-1:0] o_hdr_done,
    output logic        [    CODE_W-1:0] o_code        [IDS],
    output logic        [FRAME_ID_W-1:0] o_last_id,
    output logic        [  HDR_BITS-1:0] o_last_header
);

  typedef logic signed [SUM_W-1:0] sum_t;

  sync_state_e                  state_r;
  logic        [           3:0] miss_r;
  logic        [           3:0] hdr_miss_r;
  logic        [FRAME_ID_W-1:0] next_id_r;
  logic        [FRAME_ID_W-1:0] last_id_r;
  logic        [  HDR_BITS-1:0] last_header_r;
  logic        [       IDS-1:0] done_r;
  logic        [       IDS-1:0] accept_r;
  logic        [       IDS-1:0] known_r;
  logic        [       IDS-1:0] hdr_done_r;
  logic        [    CODE_W-1:0] code_r        [IDS];
  logic                         header_take;
  logic                         header_pop;
  logic                         cancel;
  logic                         lose;
  logic                         decide;
  decision_t                    decide_info;
  sum_t                         decide_re;
  sum_t                         decide_im;

  sync_state_e                  state_nxt;
  logic        [           3:0] miss_nxt;
  logic        [           3:0] hdr_miss_nxt;
  logic                         header_count;
  logic                         header_lose;
  sync_evt_t                    evt;
  logic                         header_ok;
  logic                         header_match;
  logic        [           3:0] miss_limit;
  logic        [     POS_W-1:0] header_end;
  logic                         header_cut;

  assign header_end = i_head.start + POS_W'(i_head_cfg.uw_len) + $unsigned(POS_W'(HDR_SYMS));
  assign header_cut = i_head.old && $signed(header_end - i_cut_pos) > 0;
  assign header_take = i_golay_valid && i_head_valid;
  assign header_pop = header_take || (i_skip && i_head_valid);
  assign header_match = i_golay_info[1:0] == 2'(i_head_cfg.modulation)
      && i_golay_info[2] == i_head_cfg.pilot_en && i_golay_info[7:3] == i_head_cfg.pilot_code
      && i_golay_info[HDR_BITS-1:8] == '0 && i_golay_live;
  assign header_ok = i_golay_ok && header_match;
  assign miss_limit = (i_miss_limit == '0) ? 4'd1 : i_miss_limit;

  // Headers of flywheel frames count in lock, because a window that holds no unique word can
  // still pass the check at a low check_thresh.
  assign header_count = header_take && !i_head.ignore && !header_cut && !i_head.search
      && state_r == SYNC_LOCK;

  always_comb begin
    state_nxt = state_r;
    miss_nxt = miss_r;
    hdr_miss_nxt = hdr_miss_r;
    header_lose = 1'b0;
    evt = '0;
    cancel = 1'b0;
    lose = 1'b0;
    decide = 1'b0;
    decide_info = '{
        start: '0,
        id: next_id_r,
        bank: i_bank,
        search: 1'b0,
        slip: 1'b0,
        refine: 2'd0
    };
    decide_re = '0;
    decide_im = '0;

    // header results, while a given-up header decides nothing
    if (header_take && !i_head.ignore && !header_cut) begin
      if (!i_golay_ok) begin
        evt.hdr_fail = 1'b1;
      end else if (!header_match) begin
        evt.hdr_mismatch = 1'b1;
      end else begin
        evt.frame_ok = 1'b1;
      end
      if (i_head.search && state_r == SYNC_ACQUIRE) begin
        if (header_ok) begin
          state_nxt     = SYNC_LOCK;
          evt.lock_gain = 1'b1;
        end else begin
          state_nxt = SYNC_SEARCH;
          cancel    = 1'b1;
        end
      end
    end

    // header count in lock
    if (header_count) begin
      if (header_ok) begin
        hdr_miss_nxt = '0;
      end else if (hdr_miss_r + 4'd1 >= miss_limit) begin
        header_lose   = 1'b1;
        lose          = 1'b1;
        evt.lock_loss = 1'b1;
        state_nxt     = SYNC_SEARCH;
      end else begin
        hdr_miss_nxt = hdr_miss_r + 4'd1;
      end
    end

    // unique-word check at the flywheel position
    if (i_check_take && !cancel && !header_lose) begin
      if (i_check_ok && !i_check_slip) begin
        miss_nxt = '0;
        decide = 1'b1;
        decide_info.start = i_check_target;
        decide_info.bank = i_check_bank;
        decide_info.refine = REFINE_LOCK;
      end else begin
        evt.uw_miss = !i_check_ok;
        evt.slip    = i_check_slip;
        if (miss_r + 4'd1 >= miss_limit) begin
          lose = 1'b1;
          if (state_r == SYNC_LOCK) begin
            evt.lock_loss = 1'b1;
          end
          state_nxt = SYNC_SEARCH;
        end else begin
          miss_nxt = miss_r + 4'd1;
          decide = 1'b1;
          decide_info.start = i_check_target;
          decide_info.bank = i_check_bank;
          decide_info.slip = i_check_slip;
          if (i_check_slip) begin
            evt.slip_drop = 1'b1;
          end
        end
      end
    end

    // search
    if (state_r == SYNC_SEARCH && i_search_hit) begin
      decide             = 1'b1;
      decide_info.start  = i_search_start;
      decide_info.search = 1'b1;
      decide_info.refine = REFINE_FULL;
      decide_re          = i_search_re;
      decide_im          = i_search_im;
      state_nxt          = SYNC_ACQUIRE;
      miss_nxt           = '0;
    end

    // a dropout or a decimation change ends every frame in progress
    if (i_cut) begin
      decide        = 1'b0;
      lose          = 1'b1;
      state_nxt     = SYNC_SEARCH;
      miss_nxt      = '0;
      evt.uw_miss   = 1'b0;
      evt.slip      = 1'b0;
      evt.slip_drop = 1'b0;
      evt.lock_gain = 1'b0;
      evt.lock_loss = state_r == SYNC_LOCK;
    end

    if (state_nxt != SYNC_LOCK) begin
      hdr_miss_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SYNC_SEARCH;
      miss_r        <= '0;
      hdr_miss_r    <= '0;
      next_id_r     <= '0;
      last_id_r     <= '0;
      last_header_r <= '0;
      done_r        <= '0;
      accept_r      <= '0;
      known_r       <= '0;
      hdr_done_r    <= '0;
    end else begin
      state_r <= state_nxt;
      miss_r <= miss_nxt;
      hdr_miss_r <= hdr_miss_nxt;
      if (decide) begin
        next_id_r             <= next_id_r + 1'b1;
        last_id_r             <= next_id_r;
        done_r[next_id_r]     <= decide_info.slip;
        accept_r[next_id_r]   <= 1'b0;
        known_r[next_id_r]    <= 1'b0;
        hdr_done_r[next_id_r] <= 1'b0;
      end
      if (header_pop) begin
        known_r[i_head.id]    <= header_take && header_ok && !header_cut;
        hdr_done_r[i_head.id] <= 1'b1;
      end
      if (header_pop && !i_head.ignore) begin
        done_r[i_head.id]   <= 1'b1;
        accept_r[i_head.id] <= header_take && header_ok && !header_cut;
      end
      if (header_take && i_golay_ok) begin
        last_header_r <= i_golay_info;
      end
      if (cancel) begin
        // frames placed after the failed acquisition are dropped
        for (int i = 0; i < IDS; i++) begin
          if ($unsigned(
                  FRAME_ID_W'(i)
              ) - i_head.id != '0 && $unsigned(
                  FRAME_ID_W'(i)
              ) - i_head.id < next_id_r - i_head.id) begin
            done_r[i]   <= 1'b1;
            accept_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_take) begin
      code_r[i_head.id] <= i_golay_code;
    end
  end


  assign o_state       = state_r;
  assign o_decide      = decide;
  assign o_decide_info = decide_info;
  assign o_decide_re   = decide_re;
  assign o_decide_im   = decide_im;
  assign o_cancel      = cancel;
  assign o_lose        = lose;
  assign o_header_take = header_pop;
  assign o_evt         = evt;
  assign o_done        = done_r;
  assign o_accept      = accept_r;
  assign o_known       = known_r;
  assign o_hdr_done    = hdr_done_r;
  assign o_code        = code_r;
  assign o_last_id     = last_id_r;
  assign o_last_header = last_header_r;

`ifndef SYNTHESIS
  a_decision_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide [* 8]);
  a_header_lose_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_lose |-> state_r == SYNC_LOCK
      && !cancel);
  a_cancel_in_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |-> state_r == SYNC_ACQUIRE);
  a_skip_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skip |-> i_head_valid
      && !i_golay_valid);
`endif

endmodule
