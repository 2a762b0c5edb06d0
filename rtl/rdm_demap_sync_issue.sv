module rdm_demap_sync_issue
  import rdm_pkg::*;
  import rdm_demap_sync_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_decide,
    input  decision_t          i_decide_info,
    input  logic               i_cancel,
    input  logic               i_cut,
    input  logic               i_header_take,
    input  logic signed [15:0] i_applied,
    input  logic               i_atan_valid,
    input  logic signed [15:0] i_atan_angle,
    input  logic               i_refine_valid,
    input  logic signed [15:0] i_refine_omega,
    output decision_t          o_decision,
    output logic               o_old,
    output logic signed [15:0] o_omega,
    output logic               o_header_load,
    output logic signed [15:0] o_header_omega,
    output issue_t             o_head,
    output logic               o_head_valid
);

  localparam int ISSUE_DEPTH = 8;
  localparam logic [3:0] ISSUE_LIMIT = 4'(ISSUE_DEPTH);

  decision_t          decision_r;
  logic               decision_cancel_r;
  logic               decision_old_r;
  logic signed [15:0] omega_r;
  issue_t             issue_r           [ISSUE_DEPTH];
  logic        [ 3:0] issue_count_r;

  // decision of the last frame
  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      decision_r <= i_decide_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_cancel_r <= 1'b0;
    end else if (i_decide) begin
      decision_cancel_r <= 1'b0;
    end else if (i_cancel) begin
      decision_cancel_r <= 1'b1;
    end
  end

  // frequency estimate, from the search peak or refined by each header, and
  // kept with the applied frequency added
  logic               decide_lock_r;
  logic signed [15:0] search_applied_r;
  logic signed [15:0] search_omega;

  always_ff @(posedge i_clk) begin
    if (i_decide && i_decide_info.search) begin
      search_applied_r <= i_applied;
    end
  end

  assign search_omega = i_atan_angle + search_applied_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      omega_r <= '0;
    end else if (i_atan_valid) begin
      omega_r <= search_omega;
    end else if (i_refine_valid) begin
      omega_r <= i_refine_omega;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_lock_r <= 1'b0;
    end else begin
      decide_lock_r <= i_decide && !i_decide_info.search;
    end
  end

  assign o_header_load  = i_atan_valid || decide_lock_r;
  assign o_header_omega = i_atan_valid ? search_omega : omega_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_count_r <= '0;
    end else begin
      logic   [3:0] count;
      issue_t       next_issue[ISSUE_DEPTH];
      count = issue_count_r;
      for (int i = 0; i < ISSUE_DEPTH; i++) begin
        next_issue[i] = issue_r[i];
      end
      if (i_header_take) begin
        for (int i = 0; i < ISSUE_DEPTH - 1; i++) begin
          next_issue[i] = issue_r[i+1];
          next_issue[i].ignore = issue_r[i+1].ignore || i_cancel;
        end
        count = count - 4'd1;
      end
      if (o_header_load) begin
        next_issue[count[2:0]] = '{
            start: decision_r.start,
            id: decision_r.id,
            search: decision_r.search,
            ignore: decision_r.slip || decision_cancel_r || i_cancel,
            old: decision_old_r,
            bank: decision_r.bank
        };
        count = count + 4'd1;
      end
      if (i_cut) begin
        for (int i = 0; i < ISSUE_DEPTH; i++) begin
          next_issue[i].old = 1'b1;
        end
      end
      for (int i = 0; i < ISSUE_DEPTH; i++) begin
        issue_r[i] <= next_issue[i];
      end
      issue_count_r <= count;
    end
  end

  // frames decided before the last cut
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_old_r <= 1'b0;
    end else if (i_cut) begin
      decision_old_r <= 1'b1;
    end else if (i_decide) begin
      decision_old_r <= 1'b0;
    end
  end

  assign o_decision   = decision_r;
  assign o_old        = decision_old_r;
  assign o_omega      = omega_r;
  assign o_head       = issue_r[0];
  assign o_head_valid = issue_count_r != '0;

`ifndef SYNTHESIS
  a_issue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_count_r <= ISSUE_LIMIT);
`endif

endmodule
