module rdm_demap_sync_coh
  import rdm_pkg::*;
  import rdm_demap_sync_pkg::*;
#(
    parameter  int POS_W  = 16,
    parameter  bit HEADER = 1'b1,
    localparam int ACC_W  = 22,
    localparam int CODE_W = 2 * HDR_BITS
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  logic        [    POS_W-1:0]            i_pos,
    input  sym_t        [WORD_SYMS-1:0]            i_y,
    input  logic        [         15:0]            i_applied,
    input  logic                                   i_drop,
    input  logic                                   i_load,
    input  logic        [    POS_W-1:0]            i_start,
    input  logic signed [          1:0]            i_shift,
    input  logic signed [         15:0]            i_omega,
    input  logic        [          1:0]            i_refine,
    input  logic                                   i_found,
    input  logic signed [         15:0]            i_found_omega,
    input  logic        [   UW_MAX-1:0]            i_uw,
    input  logic        [ UW_LEN_W-1:0]            i_uw_len,
    input  logic        [         15:0]            i_thresh,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the header instance refines the frequency
    input  logic                                   i_dec_valid,
    input  logic        [   CODE_W-1:0]            i_dec_code,
    input  logic                                   i_dec_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   o_pending,
    output logic                                   o_full,
    output logic                                   o_chk_valid,
    output logic        [          2:0]            o_chk_pass,
    output logic        [          2:0][ACC_W-1:0] o_chk_mag,
    output logic        [    POS_W-1:0]            o_chk_start,
    output logic                                   o_hdr_valid,
    output logic        [   CODE_W-1:0]            o_hdr_code,
    output logic                                   o_hdr_live,
    output logic                                   o_hdr_skip,
    output logic                                   o_omega_valid,
    output logic signed [         15:0]            o_omega
);

  localparam int OFFSETS = 3;
  localparam int PART_W = SYM_W + 3;
  localparam int MULT_W = 16;

  function automatic logic [SYM_W-1:0] mag_sym(input rail_t re, input rail_t im);
    logic [SYM_W-1:0] abs_re;
    logic [SYM_W-1:0] abs_im;
    abs_re = $unsigned(re[SYM_W-1] ? -re : re);
    abs_im = $unsigned(im[SYM_W-1] ? -im : im);
    return (abs_re > abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
  endfunction

  // frame parameters, applied shortly before the window
  typedef struct packed {
    logic [POS_W-1:0]    start;
    logic signed [15:0]  omega;
    logic [UW_MAX-1:0]   uw;
    logic [UW_LEN_W-1:0] len;
    logic [1:0]          refine;
  } frame_t;

  frame_t                     queue_r      [2];
  logic        [         1:0] count_r;
  logic        [   POS_W-1:0] cur_start_r;
  logic signed [        15:0] cur_omega_r;
  logic        [  UW_MAX-1:0] cur_uw_r;
  logic        [UW_LEN_W-1:0] cur_len_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the header instance refines the frequency
  logic        [         1:0] cur_refine_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       cur_live_r;
  logic                       apply;
  logic                       window_end;
  logic signed [   POS_W-1:0] lead;

  // a slip moves the frames whose windows have not begun
  logic        [   POS_W-1:0] shift;

  assign shift = $unsigned(POS_W'(i_shift));
  assign lead  = $signed(queue_r[0].start - i_pos);
  assign apply = i_en && !i_drop && count_r != '0 && (lead <= POS_W'(2 * WORD_SYMS));

  // A stop drops every frame and result of the old chain. A search estimate that
  // arrives late replaces the frequency of the frames armed before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_drop) begin
      count_r <= '0;
    end else begin
      logic [1:0] count;
      count = count_r;
      if (apply) begin
        queue_r[0]       <= queue_r[1];
        queue_r[0].start <= queue_r[1].start + shift;
        count = count - 2'd1;
      end else if (count_r != '0) begin
        queue_r[0].start <= queue_r[0].start + shift;
      end
      if (count_r == 2'd2 && !apply) begin
        queue_r[1].start <= queue_r[1].start + shift;
      end
      if (i_load) begin
        queue_r[count[0]] <= '{
            start: i_start + shift,
            omega: i_omega,
            uw: i_uw,
            len: i_uw_len,
            refine: i_refine
        };
        count = count + 2'd1;
      end
      if (i_found) begin
        queue_r[0].omega <= i_found_omega;
        queue_r[1].omega <= i_found_omega;
      end
      count_r <= count;
    end
  end

  // a frame is live from its start until its windows end, so reset and the
  // position wrap never replay a window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_live_r <= 1'b0;
    end else if (i_drop) begin
      cur_live_r <= 1'b0;
    end else if (apply) begin
      cur_live_r <= 1'b1;
    end else if (i_en && window_end) begin
      cur_live_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_start_r <= '0;
      cur_omega_r <= '0;
      cur_uw_r    <= '0;
      cur_len_r   <= '0;
      cur_refine_r <= '0;
    end else begin
      if (apply) begin
        cur_start_r  <= queue_r[0].start + shift;
        cur_omega_r  <= queue_r[0].omega;
        cur_uw_r     <= queue_r[0].uw;
        cur_len_r    <= queue_r[0].len;
        cur_refine_r <= queue_r[0].refine;
      end
      if (i_found) begin
        cur_omega_r <= i_found_omega;
      end
    end
  end

  assign o_pending = count_r != '0;
  assign o_full    = count_r[1];

  // frequency removal, the frame frequency less the one applied to the word
  logic signed [     15:0] omega;
  logic        [     15:0] phase_r;
  logic        [      7:0] phase1_r[WORD_SYMS];
  sym_t                    y1_r    [WORD_SYMS];
  logic        [POS_W-1:0] pos1_r;

  assign omega = (apply ? queue_r[0].omega : cur_omega_r) - $signed(i_applied);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_en) begin
      phase_r <= phase_r + $unsigned(omega <<< 3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        phase1_r[s] <= 8'((phase_r + $unsigned(16'(s) * omega)) >> 8);
        y1_r[s]     <= i_y[s];
      end
      pos1_r <= i_pos;
    end
  end

  trig_t             cos2_r [WORD_SYMS];
  trig_t             sin2_r [WORD_SYMS];
  sym_t              y2_r   [WORD_SYMS];
  logic  [POS_W-1:0] pos2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        phasor_t rotation;
        rotation = phasor(phase1_r[s]);
        cos2_r[s] <= rotation.c;
        sin2_r[s] <= rotation.s;
        y2_r[s]   <= y1_r[s];
      end
      pos2_r <= pos1_r;
    end
  end

  logic signed [PROD_W-1:0] rc3_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] is3_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] ic3_r  [WORD_SYMS];
  logic signed [PROD_W-1:0] rs3_r  [WORD_SYMS];
  logic        [ POS_W-1:0] pos3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        rc3_r[s] <= y2_r[s].re * cos2_r[s];
        is3_r[s] <= y2_r[s].im * sin2_r[s];
        ic3_r[s] <= y2_r[s].im * cos2_r[s];
        rs3_r[s] <= y2_r[s].re * sin2_r[s];
      end
      pos3_r <= pos2_r;
    end
  end

  rail_t             re4_r  [WORD_SYMS];
  rail_t             im4_r  [WORD_SYMS];
  logic  [POS_W-1:0] pos4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        re4_r[s] <= sat_rail((PROD_W + 1)'(rc3_r[s]) + (PROD_W + 1)'(is3_r[s]));
        im4_r[s] <= sat_rail((PROD_W + 1)'(ic3_r[s]) - (PROD_W + 1)'(rs3_r[s]));
      end
      pos4_r <= pos3_r;
    end
  end

  // known-symbol removal at three offsets
  logic [POS_W-1:0] frame_index[WORD_SYMS];

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      frame_index[s] = pos4_r + $unsigned(POS_W'(s)) - cur_start_r;
    end
  end

  logic first5;
  logic c0_end5;
  logic chk_end5;

  always_comb begin
    first5   = 1'b0;
    c0_end5  = 1'b0;
    chk_end5 = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (frame_index[s] == '1) begin
        first5 = cur_live_r;
      end
      if (frame_index[s] == POS_W'(cur_len_r) - POS_W'(1'b1)) begin
        c0_end5 = cur_live_r;
      end
      if (frame_index[s] == POS_W'(cur_len_r)) begin
        chk_end5 = cur_live_r;
      end
    end
  end

  assign window_end = chk_end5;

  rail_t             term_re5_r [  OFFSETS] [WORD_SYMS];
  rail_t             term_im5_r [  OFFSETS] [WORD_SYMS];
  logic  [SYM_W-1:0] mag5_r     [WORD_SYMS];
  logic              first5_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the header instance reads the end of the on-time window
  logic              c0_end5_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              chk_end5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first5_r   <= 1'b0;
      c0_end5_r  <= 1'b0;
      chk_end5_r <= 1'b0;
    end else begin
      if (i_en) begin
        first5_r   <= first5;
        c0_end5_r  <= c0_end5;
        chk_end5_r <= chk_end5;
      end
      if (i_drop) begin
        chk_end5_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int d = 0; d < OFFSETS; d++) begin
        for (int s = 0; s < WORD_SYMS; s++) begin
          logic  [POS_W-1:0] k;
          rail_t             re;
          rail_t             im;
          k = frame_index[s] + POS_W'(1'b1) - $unsigned(POS_W'(d));
          if (k[0]) begin
            re = im4_r[s];
            im = -re4_r[s];
          end else begin
            re = re4_r[s];
            im = im4_r[s];
          end
          if (cur_uw_r[k[5:0]]) begin
            re = -re;
            im = -im;
          end
          if (k < POS_W'(cur_len_r)) begin
            term_re5_r[d][s] <= re;
            term_im5_r[d][s] <= im;
          end else begin
            term_re5_r[d][s] <= '0;
            term_im5_r[d][s] <= '0;
          end
          if (d == 1) begin
            mag5_r[s] <= (k < POS_W'(cur_len_r)) ? mag_sym(re4_r[s], im4_r[s]) : '0;
          end
        end
      end
    end
  end

  // window sums
  logic signed [PART_W-1:0] part6_re_r [OFFSETS] [2];
  logic signed [PART_W-1:0] part6_im_r [OFFSETS] [2];
  logic        [PART_W-1:0] part6_mag_r[      2];
  logic                     first6_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the header instance reads the end of the on-time window
  logic                     c0_end6_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     chk_end6_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int d = 0; d < OFFSETS; d++) begin
        for (int h = 0; h < 2; h++) begin
          part6_re_r[d][h] <= (PART_W'(term_re5_r[d][4*h]) + PART_W'(term_re5_r[d][4*h+1]))
              + (PART_W'(term_re5_r[d][4*h+2]) + PART_W'(term_re5_r[d][4*h+3]));
          part6_im_r[d][h] <= (PART_W'(term_im5_r[d][4*h]) + PART_W'(term_im5_r[d][4*h+1]))
              + (PART_W'(term_im5_r[d][4*h+2]) + PART_W'(term_im5_r[d][4*h+3]));
        end
      end
      for (int h = 0; h < 2; h++) begin
        part6_mag_r[h] <= (PART_W'(mag5_r[4*h]) + PART_W'(mag5_r[4*h+1]))
            + (PART_W'(mag5_r[4*h+2]) + PART_W'(mag5_r[4*h+3]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first6_r   <= 1'b0;
      c0_end6_r  <= 1'b0;
      chk_end6_r <= 1'b0;
    end else begin
      if (i_en) begin
        first6_r   <= first5_r;
        c0_end6_r  <= c0_end5_r;
        chk_end6_r <= chk_end5_r;
      end
      if (i_drop) begin
        chk_end6_r <= 1'b0;
      end
    end
  end

  logic signed [ACC_W-1:0] acc_re_r    [OFFSETS];
  logic signed [ACC_W-1:0] acc_im_r    [OFFSETS];
  logic        [ACC_W-1:0] acc_mag_r;
  logic signed [ACC_W-1:0] acc_re_nxt  [OFFSETS];
  logic signed [ACC_W-1:0] acc_im_nxt  [OFFSETS];
  logic        [ACC_W-1:0] acc_mag_nxt;

  always_comb begin
    for (int d = 0; d < OFFSETS; d++) begin
      acc_re_nxt[d] = (first6_r ? ACC_W'(0) : acc_re_r[d])
          + (ACC_W'(part6_re_r[d][0]) + ACC_W'(part6_re_r[d][1]));
      acc_im_nxt[d] = (first6_r ? ACC_W'(0) : acc_im_r[d])
          + (ACC_W'(part6_im_r[d][0]) + ACC_W'(part6_im_r[d][1]));
    end
    acc_mag_nxt = (first6_r ? '0 : acc_mag_r) + (ACC_W'(part6_mag_r[0]) + ACC_W'(part6_mag_r[1]));
  end

  // accumulators and snapshots at the window ends
  logic signed [ ACC_W-1:0] snap_re_r    [OFFSETS];
  logic signed [ ACC_W-1:0] snap_im_r    [OFFSETS];
  logic        [MULT_W-1:0] snap_mag_r;
  logic        [ POS_W-1:0] snap_start_r;
  logic                     chk_end7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      acc_re_r  <= acc_re_nxt;
      acc_im_r  <= acc_im_nxt;
      acc_mag_r <= acc_mag_nxt;
      if (chk_end6_r) begin
        snap_re_r <= acc_re_nxt;
        snap_im_r <= acc_im_nxt;
        snap_mag_r <= acc_mag_nxt[ACC_W-1:ACC_W-MULT_W];
        snap_start_r <= cur_start_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_end7_r <= 1'b0;
    end else if (i_drop) begin
      chk_end7_r <= 1'b0;
    end else if (i_en) begin
      chk_end7_r <= chk_end6_r;
    end
  end

  // check metric, which a window without energy never passes
  logic [ ACC_W-1:0] abs_re8_r  [OFFSETS];
  logic [ ACC_W-1:0] abs_im8_r  [OFFSETS];
  logic [MULT_W-1:0] energy8_r;
  logic [ ACC_W-1:0] mag9_r     [OFFSETS];
  logic [MULT_W-1:0] energy9_r;
  logic [ ACC_W-1:0] mag10_r    [OFFSETS];
  logic [      31:0] limit10_r;
  logic              silent10_r;
  logic [       3:0] chk_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_end_r <= '0;
    end else if (i_drop) begin
      chk_end_r <= '0;
    end else if (i_en) begin
      chk_end_r <= {chk_end_r[2:0], chk_end7_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int d = 0; d < OFFSETS; d++) begin
        abs_re8_r[d] <= $unsigned(snap_re_r[d][ACC_W-1] ? -snap_re_r[d] : snap_re_r[d]);
        abs_im8_r[d] <= $unsigned(snap_im_r[d][ACC_W-1] ? -snap_im_r[d] : snap_im_r[d]);
        mag9_r[d] <= (abs_re8_r[d] > abs_im8_r[d]) ? abs_re8_r[d] + (abs_im8_r[d] >> 1)
            : abs_im8_r[d] + (abs_re8_r[d] >> 1);
        mag10_r[d] <= mag9_r[d];
      end
      energy8_r  <= snap_mag_r;
      energy9_r  <= energy8_r;
      limit10_r  <= i_thresh * energy9_r;
      silent10_r <= energy9_r == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chk_valid <= 1'b0;
    end else begin
      o_chk_valid <= i_en && !i_drop && chk_end_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && chk_end_r[3]) begin
      for (int d = 0; d < OFFSETS; d++) begin
        o_chk_pass[d] <= !silent10_r && {mag10_r[d][ACC_W-1:ACC_W-MULT_W], 16'h0000} >= limit10_r;
        o_chk_mag[d]  <= mag10_r[d];
      end
      o_chk_start <= snap_start_r;
    end
  end

  // header combining
  if (HEADER) begin : g_header
    rdm_demap_sync_hdr #(
        .POS_W(POS_W)
    ) u_hdr (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_en         (i_en),
        .i_pos        (pos4_r),
        .i_re         (re4_r),
        .i_im         (im4_r),
        .i_frame_index(frame_index),
        .i_live       (cur_live_r),
        .i_start      (cur_start_r),
        .i_len        (cur_len_r),
        .i_omega      (cur_omega_r),
        .i_refine     (cur_refine_r),
        .i_term_re    (term_re5_r[1]),
        .i_term_im    (term_im5_r[1]),
        .i_first      (first6_r),
        .i_ref_end    (c0_end6_r),
        .i_ref_re     ($signed(acc_re_nxt[1][ACC_W-1:ACC_W-MULT_W])),
        .i_ref_im     ($signed(acc_im_nxt[1][ACC_W-1:ACC_W-MULT_W])),
        .i_dec_valid  (i_dec_valid),
        .i_dec_code   (i_dec_code),
        .i_dec_ok     (i_dec_ok),
        .o_hdr_valid  (o_hdr_valid),
        .o_hdr_code   (o_hdr_code),
        .o_hdr_live   (o_hdr_live),
        .o_hdr_skip   (o_hdr_skip),
        .o_omega_valid(o_omega_valid),
        .o_omega      (o_omega)
    );
  end else begin : g_no_header
    assign o_hdr_valid   = 1'b0;
    assign o_hdr_code    = '0;
    assign o_hdr_live    = 1'b0;
    assign o_hdr_skip    = 1'b0;
    assign o_omega_valid = 1'b0;
    assign o_omega       = '0;
  end

`ifndef SYNTHESIS
  // a frame must be active before its first window symbol, S - 1
  a_window_not_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply |-> lead >= 1);
  a_drop_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> !i_load);
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !count_r[1] || apply);
  a_chk_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chk_valid |=> !o_chk_valid);
`endif

endmodule
