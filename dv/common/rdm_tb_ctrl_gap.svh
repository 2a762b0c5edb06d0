// With +gap_rule, every frame received whole before a dropout must leave clean, in order and
// without the abort flag, and every later frame must leave clean or aborted.

import "DPI-C" function longint rdm_dpi_sb_closed();
import "DPI-C" function int rdm_dpi_sb_closed_kind(input longint index);
import "DPI-C" function longint rdm_dpi_sb_closed_number(input longint index);

// kinds of closed frame, as the scoreboard gives them
localparam int CLOSED_CLEAN = 0;
localparam int CLOSED_BIT_ERRORS = 1;
localparam int CLOSED_ABORTED = 2;
localparam int CLOSED_UNMATCHED = 3;
localparam int CLOSED_STRUCTURE = 4;

bit ctl_gap_rule_on;
longint ctl_gap_low;
longint ctl_gap_first_lost;
bit ctl_gap_armed;
bit ctl_gap_reported;
int ctl_gaps;
longint ctl_gap_next;
longint ctl_gap_last_whole;
longint ctl_gap_closed;
int ctl_gap_last_kind;
longint ctl_gap_violations;
longint ctl_gap_drops;
longint ctl_gap_last_clean;
real ctl_gap_returned;
bit ctl_gap_returned_valid;

initial begin
  ctl_gap_rule_on = $test$plusargs("gap_rule");
  ctl_gap_last_kind = -1;
  ctl_gap_next = 0;
  ctl_gap_last_whole = -1;
  ctl_gap_last_clean = -1;
end

function automatic string ctl_closed_name(int kind);
  case (kind)
    CLOSED_CLEAN: return "clean";
    CLOSED_BIT_ERRORS: return "with bit errors";
    CLOSED_ABORTED: return "aborted";
    CLOSED_UNMATCHED: return "unmatched";
    default: return "with a structure error";
  endcase
endfunction

function automatic void ctl_gap_violation(string what);
  ctl_gap_violations++;
  $display("dropout rule, dropout %0d, cycle %0d: %s", ctl_gaps, cycle, what);
  fail($sformatf("dropout rule: %s", what));
endfunction

// Received whole means that the last symbol and the lookahead of the receive filters came in
// before the first lost sample, with the last vector before the gap lost as well: the held
// vector is discarded on a dropout. One symbol period is added so that no frame on the edge
// is judged.
function automatic real ctl_gap_margin();
  real scale;
  scale = real'(1 << ctl_stages);
  return scale * (28.0 + 2.0 * real'(LANES)) + 9.0 * (scale - 1.0) + rdm_ctrl_symbol_period();
endfunction

function automatic longint ctl_gap_whole(real first_lost);
  for (longint n = rdm_dpi_tx_frames() - 2; n >= 0; n--) begin
    longint next_first;
    next_first = rdm_dpi_frame_first_symbol(n + 1);
    if (next_first < 0) return -1;
    if (rdm_ctrl_symbol_time(next_first - 1) + ctl_gap_margin() < first_lost) return n;
  end
  return -1;
endfunction

// first frame that the channel began after the input returned from the last gap, with the
// spans of the receive filters refilled, or the next frame to begin
function automatic longint ctl_gap_begun_after(real returned);
  longint first;
  first = rdm_dpi_tx_frames();
  for (longint n = rdm_dpi_tx_frames() - 1; n >= 0; n--) begin
    longint symbol;
    symbol = rdm_dpi_frame_first_symbol(n);
    if (symbol < 0 || rdm_ctrl_symbol_time(symbol) - ctl_gap_margin() < returned) break;
    first = n;
  end
  return first;
endfunction

function automatic void ctl_gap_start();
  longint last;
  if (ctl_gap_next <= ctl_gap_last_whole)
    ctl_gap_violation($sformatf("frames %0d to %0d, received whole before the last dropout, never left",
                                ctl_gap_next, ctl_gap_last_whole));
  ctl_gaps++;
  last = rdm_dpi_sb_get("last_number");
  ctl_gap_next = last + 1;
  ctl_gap_last_whole = -1;

  // Frames that the last gap hit were never received whole. At low symbol rates a gap spans
  // several frames and the next gap can come before any frame after it has left.
  if (ctl_gap_returned_valid) begin
    longint first;
    first = ctl_gap_begun_after(ctl_gap_returned);
    if (first > ctl_gap_next) ctl_gap_next = first;
  end

  // judged only when the block was delivering clean frames up to the gap
  if (ctl_gap_last_kind == CLOSED_CLEAN) ctl_gap_last_whole = ctl_gap_whole(real'(ctl_gap_first_lost));
  $display("dropout rule, dropout %0d at converter sample %0d: last frame out %0d, frames %0d to %0d received whole",
           ctl_gaps, ctl_gap_first_lost, last, ctl_gap_next, ctl_gap_last_whole);
endfunction

// Frames received whole that never left, of which those the output buffer dropped whole in a
// stall are allowed. The drops are pooled over gaps, because a stall can drop frames that the
// next gap then finds missing.
function automatic void ctl_gap_missing(longint last, string next);
  longint count;
  count = last - ctl_gap_next + 1;
  if (count > ctl_gap_drops)
    ctl_gap_violation($sformatf("frames %0d to %0d, received whole before the gap, did not leave (%s, %0d dropped at the buffer)",
                                ctl_gap_next, last, next, ctl_gap_drops));
  ctl_gap_drops = count > ctl_gap_drops ? 0 : ctl_gap_drops - count;
  ctl_gap_next = last + 1;
endfunction

function automatic void ctl_gap_frame(int kind, longint number);
  bit judged;
  longint previous;
  judged = ctl_gap_next <= ctl_gap_last_whole;
  previous = ctl_gap_next - 1 > ctl_gap_last_clean ? ctl_gap_next - 1 : ctl_gap_last_clean;
  if (kind < 0) begin
    ctl_gap_violation("a closed frame fell out of the scoreboard's history");
    return;
  end
  if (judged) begin
    if (kind == CLOSED_CLEAN && number == ctl_gap_next) begin
      ctl_gap_next++;
    end else if (kind == CLOSED_CLEAN && number > ctl_gap_next) begin
      ctl_gap_missing(number > ctl_gap_last_whole ? ctl_gap_last_whole : number - 1,
                      $sformatf("next clean frame %0d", number));
      if (number <= ctl_gap_last_whole) ctl_gap_next = number + 1;
    end else if (kind == CLOSED_ABORTED && number > ctl_gap_last_whole) begin
      ctl_gap_missing(ctl_gap_last_whole, $sformatf("aborted frame from %0d", number));
    end else begin
      ctl_gap_violation($sformatf("frame %0d, received whole before the gap, left %s (scoreboard frame %0d)",
                                  ctl_gap_next, ctl_closed_name(kind), number));
      ctl_gap_next++;
    end
  end else if (ctl_gaps > 0 && kind != CLOSED_CLEAN && kind != CLOSED_ABORTED) begin
    ctl_gap_violation($sformatf("a frame after the gap left %s (scoreboard frame %0d)",
                                ctl_closed_name(kind), number));
  end

  // frames skipped outside the rule take their share of the drops
  if (kind == CLOSED_CLEAN) begin
    if (!judged && previous >= 0 && number > previous + 1)
      ctl_gap_drops = ctl_gap_drops > number - previous - 1 ? ctl_gap_drops - (number - previous - 1) : 0;
    ctl_gap_last_clean = number;
  end
  ctl_gap_last_kind = kind;
endfunction

// gaps at the input port longer than the programmed limit
always @(posedge clk) begin
  if (!rst_n) begin
    ctl_gap_low = 0;
    ctl_gap_armed = 1'b0;
    ctl_gap_reported = 1'b0;
  end else if (ctl_gap_rule_on) begin
    if (u_dut.u_top.u_obuf.o_evt.frame_drop) ctl_gap_drops++;
    if (smp_if.valid) begin
      if (ctl_gap_reported) begin
        ctl_gap_returned = real'(smp_if.index);
        ctl_gap_returned_valid = 1'b1;
      end
      ctl_gap_low = 0;
      ctl_gap_armed = 1'b1;
      ctl_gap_reported = 1'b0;
      ctl_gap_first_lost = smp_if.index + LANES;
    end else if (ctl_gap_armed && !ctl_gap_reported) begin
      ctl_gap_low++;
      if (ctl_dropout_limit != 0 && ctl_gap_low > ctl_dropout_limit) begin
        ctl_gap_reported = 1'b1;
        ctl_gap_start();
      end
    end
  end
end

// frames closed at the port, read between clock edges so that every close is in
always @(negedge clk) begin
  if (ctl_gap_rule_on) begin
    while (ctl_gap_closed < rdm_dpi_sb_closed()) begin
      ctl_gap_frame(rdm_dpi_sb_closed_kind(ctl_gap_closed), rdm_dpi_sb_closed_number(ctl_gap_closed));
      ctl_gap_closed++;
    end
  end
end
