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
    input  frame_cfg_t  [      1:0]            i_frame_cfg,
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
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (arm_now),
      .i_cfg   (i_frame_cfg),
      .i_bank  (i_bank),
      .i_lane  (3'd0),
      .o_valid (chain_len_valid),
      .o_length(chain_len),
      .o_period(chain_len_period),
      .o_beats (chain_len_beats)
  );

  // Check outcome for the oldest armed frame. The check engine reports the
  // start it used, which a slip decided before its window has moved.
  armed_t                  head;
  logic signed [POS_W-1:0] lead;
  logic        [      1:0] best;
  logic                    best_valid;
  logic signed [      1:0] best_shift;
  logic                    pass;
  logic                    greater_01;
  logic                    greater_10;
  logic                    greater_12;
  logic                    greater_20;
  logic                    greater_21;

  assign head = armed_r[0];
  assign lead = $signed(i_check_start - head.target);

  assign greater_01 = i_check_mag[0] > i_check_mag[1];
  assign greater_10 = i_check_mag[1] > i_check_mag[0];
  assign greater_12 = i_check_mag[1] > i_check_mag[2];
  assign greater_20 = i_check_mag[2] > i_check_mag[0];
  assign greater_21 = i_check_mag[2] > i_check_mag[1];

  // Candidate e lies at lead + e - 1 from the target, and only those within one
  // symbol count. The candidate at the target wins ties, then the earlier one.
  always_comb begin
    best       = 2'd0;
    best_valid = 1'b1;
    case (lead)
      POS_W'(0): begin
        if (greater_01) begin
          best = greater_20 ? 2'd2 : 2'd0;
        end else begin
          best = greater_21 ? 2'd2 : 2'd1;
        end
      end
      POS_W'(1): best = greater_10 ? 2'd1 : 2'd0;
      POS_W'(2): best = 2'd0;
      -POS_W'(1): best = greater_12 ? 2'd1 : 2'd2;
      -POS_W'(2): best = 2'd2;
      default: best_valid = 1'b0;
    endcase
  end

  assign best_shift = 2'(lead) + $signed(best) - 2'sd1;
  assign pass = best_valid && i_check_pass[best];

  // target positions one symbol either side, formed ahead of the outcome
  logic [POS_W-1:0] armed_early[ARM_DEPTH];
  logic [POS_W-1:0] armed_late [ARM_DEPTH];

  for (genvar i = 0; i < ARM_DEPTH; i++) begin : g_armed
    assign armed_early[i] = armed_r[i].target - ONE;
    assign armed_late[i]  = armed_r[i].target + ONE;
  end

  function automatic logic [POS_W-1:0] shifted(
      input logic signed [1:0] shift, input logic [POS_W-1:0] early, input logic [POS_W-1:0] middle,
      input logic [POS_W-1:0] late);
    case (shift)
      2'sd1:   return late;
      -2'sd1:  return early;
      default: return middle;
    endcase
  endfunction

  // a stop also empties the check engine, so every result belongs to the oldest armed frame
  assign o_take = i_check_valid;
  assign o_pass = pass;
  assign o_slip = pass && best_shift != 0;
  assign o_shift = (o_take && pass) ? best_shift : 2'sd0;
  assign o_start = shifted(pass ? best_shift : 2'sd0, armed_early[0], head.target, armed_late[0]);
  assign o_bank = head.bank;

  assign arm_now = chain_valid_r && !chain_wait_r && !i_check_pending && !i_arm_hold
      && !i_search && !i_stop && armed_count_r < ARM_LIMIT;

  // next start of the chain with the length and either slip direction
  logic [POS_W-1:0] chain_step;
  logic [POS_W-1:0] chain_base;
  logic [POS_W-1:0] chain_base_early;
  logic [POS_W-1:0] chain_base_late;
  logic [POS_W-1:0] chain_next_early;
  logic [POS_W-1:0] chain_next_late;

  assign chain_step       = chain_len_valid ? POS_W'(chain_len) : '0;
  assign chain_base       = chain_next_r + chain_step;
  assign chain_base_early = chain_next_r + chain_step - ONE;
  assign chain_base_late  = chain_next_r + chain_step + ONE;
  assign chain_next_early = chain_next_r - ONE;
  assign chain_next_late  = chain_next_r + ONE;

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
          entry.target = shifted(o_shift, armed_early[i+1], armed_r[i+1].target, armed_late[i+1]);
          armed_r[i] <= entry;
        end
        count = count - 3'd1;
      end

      if (arm_now) begin
        armed_r[count[1:0]] <= '{
            target: shifted(o_shift, chain_next_early, chain_next_r, chain_next_late),
            bank: i_bank
        };
        count = count + 3'd1;
        chain_wait_r <= 1'b1;
      end
      armed_count_r <= count;

      chain_next_r  <= shifted(o_shift, chain_base_early, chain_base, chain_base_late);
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
  a_result_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_valid |-> armed_count_r != '0
      && !i_search);
`endif

endmodule
