module rdm_demap_sync_tag
  import rdm_pkg::*;
#(
    parameter int POS_W = 16,
    parameter int REACH = 0,
    localparam int LEN_W = 14,
    localparam int PERIOD_W = 11,
    localparam int DEPTH = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_en,
    input  logic     [          POS_W-1:0] i_pos,
    input  logic     [WORD_SYMS+REACH-1:0] i_flush,
    input  logic                           i_push,
    input  logic     [          POS_W-1:0] i_start,
    input  logic     [     FRAME_ID_W-1:0] i_id,
    input  logic                           i_bank,
    input  logic     [       UW_LEN_W-1:0] i_uw_len,
    input  logic                           i_pilot_en,
    input  logic     [       PERIOD_W-1:0] i_period,
    input  logic     [          LEN_W-1:0] i_length,
    input  logic     [        BEATS_W-1:0] i_beats,
    input  logic                           i_slip,
    input  logic                           i_old,
    input  logic                           i_cut,
    input  logic     [          POS_W-1:0] i_cut_pos,
    input  logic     [(1<<FRAME_ID_W)-1:0] i_done,
    input  logic     [(1<<FRAME_ID_W)-1:0] i_accept,
    input  logic     [(1<<FRAME_ID_W)-1:0] i_hdr_done,
    input  logic     [(1<<FRAME_ID_W)-1:0] i_known,
    input  logic     [     2*HDR_BITS-1:0] i_code    [1<<FRAME_ID_W],
    output sym_tag_t [      WORD_SYMS-1:0] o_tags,
    output logic     [        BEATS_W-1:0] o_beats,
    output logic                           o_abort,
    output logic                           o_late,
    output logic     [                2:0] o_cut
);

  typedef struct packed {
    logic [POS_W-1:0]      start;
    logic [FRAME_ID_W-1:0] id;
    logic                  bank;
    logic [UW_LEN_W-1:0]   uw_len;
    logic                  pilot_en;
    logic [PERIOD_W-1:0]   period;
    logic [LEN_W-1:0]      length;
    logic [BEATS_W-1:0]    beats;
  } frame_t;

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int INDEX_W = $clog2(DEPTH);
  localparam logic [POS_W-1:0] HDR_END = POS_W'(HDR_SYMS);
  localparam logic [POS_W-1:0] BLOCK = POS_W'(PILOT_SYMS);

  // a frame that a cut crosses ends just before the cut and is marked aborted
  typedef struct packed {
    logic   keep;
    logic   cut;
    frame_t frame;
  } trim_t;

  function automatic trim_t trim(input frame_t frame, input logic [POS_W-1:0] cut_pos);
    trim_t result;
    logic [POS_W-1:0] room;
    room = cut_pos - frame.start;
    result.frame = frame;
    result.keep = !room[POS_W-1] && (room != '0);
    result.cut = result.keep && (room < POS_W'(frame.length));
    if (result.cut) begin
      result.frame.length = LEN_W'(room);
    end
    return result;
  endfunction

  // frames waiting for the output
  frame_t               queue_r       [DEPTH];
  logic   [  DEPTH-1:0] queue_slip_r;
  logic   [  DEPTH-1:0] queue_cut_r;
  logic   [COUNT_W-1:0] count_r;
  frame_t               cur_r;
  logic                 cur_cut_r;
  logic                 cur_open_r;
  logic   [  POS_W-1:0] period_base_r;
  logic   [  POS_W-1:0] cut_pos_r;

  logic                 next_valid;
  frame_t               next;
  logic   [  POS_W-1:0] next_lead;
  logic                 start_here;
  logic   [        2:0] start_lane;

  assign next_valid = count_r != '0;
  assign next       = queue_r[0];
  assign next_lead  = next.start - i_pos;
  assign start_here = next_valid && (next_lead < $unsigned(POS_W'(WORD_SYMS)));
  assign start_lane = next_lead[2:0];

  // Symbols of the current frame before the next start. The frame index of
  // lane 0 is counted in a register, so the tags do not wait for i_pos.
  logic [POS_W-1:0] cur_pos_r;
  logic [POS_W-1:0] cur_end;
  logic [POS_W-1:0] data_base;
  logic [POS_W-1:0] cycle;
  logic [POS_W-1:0] block_end;
  logic             block_whole;
  logic             accepted;

  assign data_base   = POS_W'(cur_r.uw_len) + HDR_END;
  assign cycle       = POS_W'(cur_r.period) + BLOCK;
  assign block_end   = data_base + period_base_r + cycle;
  assign block_whole = block_end < cur_end;
  assign accepted    = i_accept[cur_r.id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_pos_r <= '0;
    end else if (i_en) begin
      cur_pos_r <= start_here ? $unsigned(POS_W'(WORD_SYMS)) - POS_W'(start_lane) :
          cur_pos_r + $unsigned(POS_W'(WORD_SYMS));
    end
  end

  always_comb begin
    cur_end = POS_W'(cur_r.length);
    if (next_valid && (next.start - cur_r.start) < cur_end) begin
      cur_end = next.start - cur_r.start;
    end
  end

  // per-symbol tags
  sym_tag_t [WORD_SYMS-1:0] tags;
  logic     [  BEATS_W-1:0] beats;
  logic                     abort;
  logic                     late;
  logic     [    POS_W-1:0] period_base_nxt;
  logic     [    POS_W-1:0] ahead;

  always_comb begin
    beats = '0;
    abort = 1'b0;
    late = 1'b0;
    period_base_nxt = period_base_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic [POS_W-1:0] q;
      logic [POS_W-1:0] offset;
      logic in_pilot;
      logic pilot_cut;
      logic before_cut;
      logic [4:0] code_bit;
      code_bit = '0;
      tags[s] = '{
          field: FLD_NONE,
          sof: 1'b0,
          eof: 1'b0,
          aborted: 1'b0,
          frame_id: '0,
          bank: 1'b0,
          hdr_known: 1'b0,
          hdr_bit: 1'b0
      };
      q = cur_pos_r + $unsigned(POS_W'(s));
      // offset from the start of the current pilot cycle, at most one cycle ahead
      offset = q - data_base - period_base_r;
      in_pilot = cur_r.pilot_en && q >= data_base && offset >= POS_W'(cur_r.period)
          && offset < cycle;
      pilot_cut = in_pilot && !block_whole;
      before_cut = cur_r.pilot_en && !block_whole && q >= data_base
          && offset == POS_W'(cur_r.period) - POS_W'(1'b1);
      if (start_here && $unsigned(3'(s)) >= start_lane) begin
        // a frame trimmed by a cut can end in the word it starts in
        if (LEN_W'($unsigned(3'(s)) - start_lane) < next.length) begin
          tags[s].field    = FLD_UW;
          tags[s].sof      = $unsigned(3'(s)) == start_lane;
          tags[s].frame_id = next.id;
          tags[s].bank     = next.bank;
          if (LEN_W'($unsigned(3'(s)) - start_lane) == next.length - LEN_W'(1'b1)) begin
            tags[s].eof     = 1'b1;
            tags[s].aborted = 1'b1;
          end
        end
      end else if (cur_open_r && q < cur_end) begin
        tags[s].frame_id = cur_r.id;
        tags[s].bank     = cur_r.bank;
        if (q < POS_W'(cur_r.uw_len)) begin
          tags[s].field = FLD_UW;
        end else if (q < data_base) begin
          tags[s].field = FLD_HDR;
          code_bit = 5'((q - POS_W'(cur_r.uw_len)) >> 2);
          tags[s].hdr_known = i_known[cur_r.id];
          tags[s].hdr_bit = i_known[cur_r.id] && i_code[cur_r.id][code_bit];
          if (!i_hdr_done[cur_r.id]) begin
            late = 1'b1;
          end
        end else if (pilot_cut) begin
          // A pilot block that does not end before the last symbol of the frame (cut or slip)
          // is left out of the frame, so that no reference is started that never ends and no
          // pilot symbol is counted as data. The frame then ends at the symbol before it.
          tags[s].frame_id = '0;
          tags[s].bank     = 1'b0;
        end else begin
          if (in_pilot) begin
            tags[s].field = FLD_PILOT;
          end else begin
            tags[s].field = accepted ? FLD_DATA : FLD_DROP;
            if (!i_done[cur_r.id]) begin
              late = 1'b1;
            end
          end
          if (q == data_base && accepted) begin
            beats = cur_r.beats;
          end
        end
        // the next start can also end a frame in its unique word or header
        if ((q + POS_W'(1'b1) == cur_end || before_cut) && !pilot_cut) begin
          tags[s].eof     = 1'b1;
          tags[s].aborted = cur_cut_r || (accepted && next_valid && queue_slip_r[0]);
          abort           = tags[s].aborted && !cur_cut_r;
        end
        if (cur_cut_r && q + POS_W'(1'b1) == cur_end && !pilot_cut) begin
          tags[s].eof     = 1'b1;
          tags[s].aborted = 1'b1;
        end
      end
    end

    // A frame that ends on a flush symbol, or close enough before one that the equalizer filters
    // its last symbols with padding, was not received whole and is closed as aborted.
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (tags[s].eof && i_flush[s+:REACH+1] != '0) begin
        tags[s].aborted = 1'b1;
      end
    end

    ahead = cur_pos_r + $unsigned(POS_W'(WORD_SYMS)) - data_base - period_base_r;
    if (cur_open_r && cur_pos_r + $unsigned(POS_W'(WORD_SYMS)) >= data_base && ahead >= cycle) begin
      period_base_nxt = period_base_r + cycle;
    end
  end

  // frame bookkeeping
  logic closing;

  assign closing = cur_open_r && cur_pos_r + $unsigned(POS_W'(WORD_SYMS)) >= cur_end;

  logic [POS_W-1:0] cut_now;

  assign cut_now = i_cut ? i_cut_pos : cut_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pos_r <= '0;
    end else if (i_cut) begin
      cut_pos_r <= i_cut_pos;
    end
  end

  // frames newly trimmed by a cut, for the cut count
  logic [2:0] cut_frames_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      cur_open_r   <= 1'b0;
      cur_cut_r    <= 1'b0;
      cut_frames_r <= '0;
    end else begin
      logic   [COUNT_W-1:0] count;
      frame_t               entry        [DEPTH];
      logic   [  DEPTH-1:0] entry_slip;
      logic   [  DEPTH-1:0] entry_cut;
      frame_t               current;
      logic                 current_cut;
      logic                 current_open;
      trim_t                trimmed;
      logic   [COUNT_W-1:0] kept;
      logic   [        2:0] newly;

      count = count_r;
      newly = '0;
      current = cur_r;
      current_cut = cur_cut_r;
      current_open = cur_open_r;
      for (int i = 0; i < DEPTH; i++) begin
        entry[i] = queue_r[i];
        entry_slip[i] = queue_slip_r[i];
        entry_cut[i] = queue_cut_r[i];
      end

      // output side
      if (i_en && start_here) begin
        current = next;
        current_cut = queue_cut_r[0];
        current_open = 1'b1;
        for (int i = 0; i < DEPTH - 1; i++) begin
          entry[i] = queue_r[i+1];
          entry_slip[i] = queue_slip_r[i+1];
          entry_cut[i] = queue_cut_r[i+1];
        end
        count = count - COUNT_W'(1'b1);
      end else if (i_en && closing) begin
        current_open = 1'b0;
      end

      // new frame record, trimmed when it was decided before a cut
      if (i_push) begin
        trimmed = trim(
          '{
              start: i_start,
              id: i_id,
              bank: i_bank,
              uw_len: i_uw_len,
              pilot_en: i_pilot_en,
              period: i_period,
              length: i_length,
              beats: i_beats
          },
          cut_now
        );
        if (!(i_old || i_cut) || trimmed.keep) begin
          entry[count[INDEX_W-1:0]] = trimmed.frame;
          entry_slip[count[INDEX_W-1:0]] = i_slip;
          entry_cut[count[INDEX_W-1:0]] = (i_old || i_cut) && trimmed.cut;
          if ((i_old || i_cut) && trimmed.cut) newly = newly + 3'd1;
          if (!(i_old || i_cut)) begin
            entry[count[INDEX_W-1:0]].length = i_length;
          end
          count = count + COUNT_W'(1'b1);
        end
      end

      // a cut trims the open frame and every queued one, and removes those that
      // start at or after it
      if (i_cut) begin
        if (current_open) begin
          trimmed = trim(current, i_cut_pos);
          if (trimmed.cut && !current_cut) newly = newly + 3'd1;
          current = trimmed.frame;
          current_cut = current_cut || trimmed.cut;
        end
        kept = '0;
        for (int i = 0; i < DEPTH; i++) begin
          trimmed = trim(entry[i], i_cut_pos);
          if (COUNT_W'(unsigned'(i)) < count && trimmed.keep) begin
            kept = kept + COUNT_W'(1'b1);
          end
          if (COUNT_W'(unsigned'(i)) < count && trimmed.cut && !entry_cut[i]) begin
            newly = newly + 3'd1;
          end
          entry[i] = trimmed.frame;
          entry_cut[i] = entry_cut[i] || trimmed.cut;
        end
        count = kept;
      end

      count_r <= count;
      cut_frames_r <= newly;
      cur_r <= current;
      cur_cut_r <= current_cut;
      cur_open_r <= current_open;
      for (int i = 0; i < DEPTH; i++) begin
        queue_r[i] <= entry[i];
        queue_slip_r[i] <= entry_slip[i];
        queue_cut_r[i] <= entry_cut[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_base_r <= '0;
    end else if (i_en) begin
      period_base_r <= start_here ? '0 : period_base_nxt;
    end
  end


  assign o_tags  = tags;
  assign o_beats = beats;
  assign o_abort = abort;
  assign o_late  = late;
  assign o_cut   = cut_frames_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < $unsigned(
      COUNT_W'(DEPTH)
  ) || (i_en && start_here));
  a_one_start_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> $onehot0(
      {
        tags[7].sof,
        tags[6].sof,
        tags[5].sof,
        tags[4].sof,
        tags[3].sof,
        tags[2].sof,
        tags[1].sof,
        tags[0].sof
      }
  ));

  // an eof always lies on a symbol of its frame
  logic [WORD_SYMS-1:0] eof_outside;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      eof_outside[s] = tags[s].eof && tags[s].field == FLD_NONE;
    end
  end

  a_eof_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> eof_outside == '0);

  a_frame_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && cur_open_r |-> cur_pos_r == i_pos - cur_r.start);
  a_frames_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && next_valid |-> next_lead < 16'h8000);
`endif

endmodule
