package rdm_tb_pkg;

  import rdm_tb_regs_pkg::*;

  // channel, frame builder and floating-point receiver
  import "DPI-C" function void rdm_dpi_chan_set(
    input string key,
    input real   value
  );
  import "DPI-C" function void rdm_dpi_frame_set(
    input string  key,
    input longint value
  );
  import "DPI-C" function void rdm_dpi_start();
  import "DPI-C" function void rdm_dpi_set_esn0(
    input real esn0_db,
    input int  noise_en
  );
  import "DPI-C" function void rdm_dpi_sample(
    output int re,
    output int im
  );
  import "DPI-C" function longint rdm_dpi_samples();
  import "DPI-C" function real rdm_dpi_theory_ber(input real esn0_db);
  import "DPI-C" function real rdm_dpi_esn0_for_ber(input real ber);
  import "DPI-C" function longint rdm_dpi_tx_frames();
  import "DPI-C" function int rdm_dpi_frame_length();
  import "DPI-C" function real rdm_dpi_frx_get(input string key);
  import "DPI-C" function void rdm_dpi_frx_clear();

  import "DPI-C" function void rdm_dpi_frame_apply();
  import "DPI-C" function void rdm_dpi_phase_step(
    input longint frame,
    input int     position,
    input real    radians
  );
  import "DPI-C" function int rdm_dpi_phase_step_done();
  import "DPI-C" function void rdm_dpi_fade(input real gain);
  import "DPI-C" function void rdm_dpi_level_set(input real gain);
  import "DPI-C" function real rdm_dpi_symbols_at(input real t);
  import "DPI-C" function longint rdm_dpi_frame_first_symbol(input longint number);

  // mer of the final soft symbols against the channel's symbols
  import "DPI-C" function void rdm_dpi_mer_sym(
    input int re,
    input int im,
    input int field,
    input int eof
  );
  import "DPI-C" function void rdm_dpi_mer_clear();
  import "DPI-C" function real rdm_dpi_mer_get(input string key);

  // llr scoreboard
  import "DPI-C" function int rdm_dpi_beat(
    input bit [255:0] tdata,
    input int count,
    input int last,
    input int aborted
  );
  import "DPI-C" function void rdm_dpi_sb_clear();
  import "DPI-C" function void rdm_dpi_sb_restart();
  import "DPI-C" function longint rdm_dpi_sb_get(input string key);
  import "DPI-C" function void rdm_dpi_sb_verbose(input int on);
  import "DPI-C" function void rdm_dpi_sb_cut();
  import "DPI-C" function int rdm_dpi_reg_offset(input string name);

  // timing error against the channel
  import "DPI-C" function void rdm_dpi_instant(input real t);
  import "DPI-C" function void rdm_dpi_timing_clear();
  import "DPI-C" function real rdm_dpi_timing_get(input string key);

  // demapper model
  import "DPI-C" function void rdm_dpi_dm_reset();
  import "DPI-C" function void rdm_dpi_dm_sym(
    input int s,
    input int re,
    input int im,
    input int field,
    input int eof,
    input int aborted,
    input int frame_id,
    input int modulation
  );
  import "DPI-C" function int rdm_dpi_dm_word(
    input int beats,
    input int mer_win,
    input int nvar_override,
    input int nvar,
    input int ring1,
    input int ring2,
    input int has_apsk
  );
  import "DPI-C" function int rdm_dpi_dm_llr(
    input int j,
    input int b
  );
  import "DPI-C" function int rdm_dpi_dm_soft(
    input int j,
    input int rail
  );
  import "DPI-C" function int rdm_dpi_dm_get(input string key);
  import "DPI-C" function int rdm_dpi_mod_point(
    input int modulation,
    input int label,
    input int ring1,
    input int ring2,
    input int rail
  );
  import "DPI-C" function int rdm_dpi_cma_radius(
    input int modulation,
    input int ring1,
    input int ring2
  );

  // fixed-point unit models, one call per clock with the unit's inputs
  import "DPI-C" function int rdm_dpi_front(
    input int lanes,
    input int rst_n,
    input bit [127:0] cfg,
    input int restart,
    input int valid,
    input bit [383:0] vec,
    output bit [383:0] out_vec
  );
  import "DPI-C" function int rdm_dpi_derot(
    input int lanes,
    input int rst_n,
    input bit [127:0] cfg,
    input int fll,
    input int rescale,
    input int rescale_shift,
    input int valid,
    input bit [383:0] vec,
    output bit [383:0] out_vec,
    output int out_freq
  );
  import "DPI-C" function int rdm_dpi_mfilt(
    input int lanes,
    input int rst_n,
    input bit [447:0] cfg,
    input int valid,
    input bit [383:0] vec,
    input int freq,
    output bit [383:0] out_vec,
    output int out_freq
  );
  import "DPI-C" function int rdm_dpi_mfilt_gain();
  import "DPI-C" function int rdm_dpi_ictl(
    input int lanes,
    input int win,
    input int rst_n,
    input bit [63:0] step,
    input int valid,
    input bit [63:0] corr,
    input int dropout,
    input int sw,
    input bit [63:0] sw_step,
    input int sw_strobe,
    output int count,
    output int parity,
    output bit [63:0] base,
    output bit [255:0] mu,
    output int vec_seq,
    output int strobe_cnt,
    output int clamp,
    output bit [63:0] wsum,
    output int switch_done
  );
  import "DPI-C" function int rdm_dpi_interp(
    input int lanes,
    input int rst_n,
    input int valid,
    input bit [383:0] vec,
    input int freq,
    input int place_valid,
    input int count,
    input int parity,
    input bit [63:0] base,
    input bit [255:0] mu,
    output int out_count,
    output int out_parity,
    output bit [511:0] out_pts,
    output int out_freq
  );
  import "DPI-C" function longint rdm_dpi_ted(
    input int lanes,
    input int rst_n,
    input bit [191:0] cfg,
    input int hold,
    input int dropout_start,
    input int dropout_active,
    input int valid,
    input int count,
    input int parity,
    input bit [511:0] pts,
    input bit [63:0] wsum
  );
  import "DPI-C" function int rdm_dpi_compact(
    input int word_pts,
    input int rst_n,
    input int dropout_start,
    input int valid,
    input int count,
    input int parity,
    input bit [511:0] pts,
    input int freq,
    output bit [511:0] out_pts,
    output int out_freq
  );

  // equalizer model, one call per clock with the unit's port values
  import "DPI-C" function int rdm_dpi_eq(
    input int rst_n,
    input int valid,
    input bit [511:0] pts,
    input bit [127:0] tags,
    input int beats,
    input bit [63:0] cfg,
    input int mod0,
    input int mod1,
    input int uw_len0,
    input int uw_len1,
    input longint uw0,
    input longint uw1,
    input int ring1,
    input int ring2,
    input int timing_lock,
    input int frame_lock,
    input int level_steady,
    input int level_mark,
    input longint mer_sig,
    input longint mer_err,
    input int mer_done,
    input int dropout_start,
    input int dropout_active,
    input int loss_mark,
    input int track_phase,
    output bit [255:0] out_syms,
    output bit [127:0] out_tags
  );
  import "DPI-C" function int rdm_dpi_eq_get(input string key);

  // tracking section model, one call per clock with the unit's port values
  import "DPI-C" function int rdm_dpi_track(
    input int rst_n,
    input int valid,
    input bit [255:0] syms,
    input bit [127:0] tags,
    input int beats,
    input bit [31:0] cfg,
    input int mod0,
    input int mod1,
    input int uw_len0,
    input int uw_len1,
    input longint uw0,
    input longint uw1,
    input int ring1,
    input int ring2,
    input int has_apsk,
    input int dropout_start,
    input int dropout_active,
    output bit [255:0] out_syms,
    output bit [127:0] out_tags
  );
  import "DPI-C" function int rdm_dpi_track_get(input string key);

  // carrier feedforward model, one call per clock with the unit's port values, and its
  // output words in order
  import "DPI-C" function int rdm_dpi_ff(
    input int rst_n,
    input int valid,
    input bit [511:0] pts,
    input int word_pts,
    input int freq,
    input longint step,
    input bit [127:0] tags,
    input int beats,
    input longint banks[10],
    input int ff_enable,
    input int amp_enable,
    input int amp_target,
    input int interp_en,
    input int slip_en,
    input int slip_limit
  );
  import "DPI-C" function int rdm_dpi_ff_pop(
    output bit [511:0] pts,
    output bit [127:0] tags
  );
  import "DPI-C" function longint rdm_dpi_ff_get(input string key);
  // frames that rdm_carrier closes before its loop confirmed the frequency or for a loud word
  import "DPI-C" function int rdm_dpi_carrier_mark(
    input int rst_n,
    input int in_valid,
    input int in_sof,
    input int in_ids,
    input int in_loud,
    input int in_framed,
    input int enable,
    input int clear,
    input int confirmed,
    input int recheck,
    input int recheck_pass,
    input int recheck_fail,
    input int out_valid,
    input int out_eof,
    input int out_ids
  );

  // mismatch bookkeeping per unit boundary
  class rdm_boundary;
    string  name;
    longint checked;
    longint mismatches;

    function new(string name);
      this.name = name;
    endfunction

    function void compare(bit ok, string detail);
      checked++;
      if (!ok) begin
        mismatches++;
        if (mismatches <= 5) $display("%s: mismatch %0d: %s", name, mismatches, detail);
      end
    endfunction

    function void report();
      $display("boundary %-8s %0d outputs checked, %0d mismatches", name, checked, mismatches);
    endfunction
  endclass

  int unsigned errors;

  // the testbench map, written from the interface document, against the software header
  function automatic void check_register_map();
    string names[$];
    logic [15:0] offsets[$];
    names = '{
        "ID",
        "BUILD",
        "CTRL",
        "COMMIT_STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "LOCK",
        "TED_KP",
        "TED_KI",
        "TED_COMP",
        "TED_CTRL",
        "MFILT_COEF_0",
        "FRAME_UW_LO",
        "FRAME_UW_HI",
        "FRAME_LEN",
        "FRAME_MODE",
        "CNT_BASE"
    };
    offsets = '{
        REG_ID,
        REG_BUILD,
        REG_CTRL,
        REG_COMMIT_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_LOCK,
        REG_TED_KP,
        REG_TED_KI,
        REG_TED_COMP,
        REG_TED_CTRL,
        REG_MFILT_COEF_0,
        REG_FRAME_UW_LO,
        REG_FRAME_UW_HI,
        REG_FRAME_LEN,
        REG_FRAME_MODE,
        REG_CNT_BASE
    };
    foreach (names[i]) begin
      int header;
      header = rdm_dpi_reg_offset(names[i]);
      if (header != int'(offsets[i]))
        fail($sformatf(
             "register %s at 0x%04h, software header has 0x%04h", names[i], offsets[i], header));
    end
  endfunction

  // errors are counted and the run ends with a fatal, so every check reports
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [%0t] %s", $time, msg);
  endfunction

  // output buffer admission model and port order, where a record is a beat or a pad of
  // zero beats
  class rdm_obuf_model;
    typedef struct {
      logic [255:0] data;
      logic [4:0] user;
      logic last;
      int pad;
      bit row_end;
    } record_t;

    localparam int DROPOUT_WAIT = 1024;

    int rows;

    rdm_boundary check;
    record_t queue[$];
    int used;
    int used_before;
    bit open;
    logic [rdm_pkg::FRAME_ID_W-1:0] open_id;
    int open_left;
    int open_rows;
    int open_records;
    int open_counts[$];
    int open_beat;
    bit open_layout_ok;
    int pad_counts[$];
    int dropout_count;
    longint admitted;
    longint dropped;
    longint checked;
    longint frames_out;
    longint frames_aborted;

    function new(string name, int rows);
      check = new(name);
      this.rows = rows;
      reset();
    endfunction

    function void reset();
      queue.delete();
      used = 0;
      admitted = 0;
      dropped = 0;
      frames_out = 0;
      frames_aborted = 0;
      open = 1'b0;
      dropout_count = 0;
      pad_counts.delete();
    endfunction

    // symbol count of every beat of a frame in full: each data segment between pilot blocks
    // starts at the lane of the frame's first data symbol
    function void layout_counts(rdm_pkg::frame_layout_t layout);
      int data_left;
      open_counts.delete();
      data_left = int'(layout.data_len);
      while (data_left > 0) begin
        int left, lane;
        left = (layout.segment == 0 || int'(layout.segment) > data_left) ? data_left
            : int'(layout.segment);
        data_left -= left;
        lane = int'(layout.lane);
        while (left > 0) begin
          int c;
          c = 8 - lane < left ? 8 - lane : left;
          open_counts.push_back(c);
          left -= c;
          lane = 0;
        end
      end
    endfunction

    function void store(record_t b);
      b.row_end = 1'b0;
      queue.push_back(b);
      open_records++;
      // a row ends with its second record or with the frame's last one
      if (open_records % 2 == 0 || b.last) queue[$].row_end = 1'b1;
    endfunction

    // the frame closes, its unused rows return at once
    function void close();
      open = 1'b0;
      used -= open_rows - (open_records + 1) / 2;
    endfunction

    // each zero beat has the count of its place in the frame's layout
    function void pad();
      record_t b;
      for (int k = 0; k < open_left; k++)
        pad_counts.push_back(open_beat + k < open_counts.size() ? open_counts[open_beat+k] : 8);
      b.data = '0;
      b.user = {1'b1, 4'd8};
      b.last = 1'b1;
      b.pad  = open_left;
      store(b);
      close();
    endfunction

    // start of a clock, the used count that admission sees
    function void clock_start();
      used_before = used;
    endfunction

    // a beat taken at the port, a pad record leaves as zero beats with tlast and the abort
    // flag on the last
    function void port(logic [255:0] data, logic [4:0] user, logic last, longint cycle);
      record_t b;
      bit last_of_record;
      if (queue.size() == 0) begin
        check.compare(1'b0, $sformatf("cycle %0d beat on the port with none stored", cycle));
        return;
      end
      b = queue[0];
      last_of_record = b.pad <= 1;
      checked++;
      if (b.pad > 0) begin
        b.user = {last_of_record, 4'(pad_counts.size() > 0 ? pad_counts[0] : 0)};
        if (pad_counts.size() > 0) void'(pad_counts.pop_front());
      end
      check.compare(data === b.data && user === b.user
                    && last === (last_of_record ? b.last : 1'b0), $sformatf(
                    "cycle %0d port beat user %h last %b data %h, model user %h last %b data %h",
                    cycle, user, last, data[63:0], b.user, b.last, b.data[63:0]));
      if (last_of_record) begin
        if (b.last) frames_out++;
        if (b.last && b.user[4]) frames_aborted++;
        void'(queue.pop_front());
        if (b.row_end) used--;
      end else begin
        queue[0].pad--;
      end
    endfunction

    // input side of one clock, with the dropout state of the clock
    function void input_clock(bit valid, logic [255:0] data, rdm_pkg::beat_info_t info,
                              rdm_pkg::frame_layout_t layout, bit dropout_start,
                              bit dropout_active);
      if (dropout_start) dropout_count = 0;
      if (valid) begin
        record_t b;
        b.data = data;
        b.user = {info.aborted & info.last, info.count};
        b.last = info.last;
        b.pad  = 0;
        if (info.first) begin
          int need;
          if (open) pad();
          need = (info.beats == 0) ? 1 : (int'(info.beats) + 1) / 2;
          if (used_before + need <= rows) begin
            used += need;
            open = 1'b1;
            open_id = info.frame_id;
            open_left = info.beats == 0 ? 1 : int'(info.beats);
            open_rows = need;
            open_records = 0;
            layout_counts(layout);
            open_beat = 0;
            open_layout_ok = 1'b1;
            admitted++;
          end else begin
            dropped++;
          end
        end
        if (open && info.frame_id == open_id) begin
          if (info.last && info.aborted && (open_left > 1 || info.count == 0)) begin
            pad();
          end else begin
            open_left--;
            if (open_beat >= open_counts.size() || int'(info.count) != open_counts[open_beat])
              open_layout_ok = 1'b0;
            open_beat++;
            if (!info.last && open_left == 0) b.user[4] = 1'b1;
            if (open_left == 0) b.last = 1'b1;
            store(b);
            // a whole frame checks the layout that cut frames are completed with
            if (b.last && !b.user[4])
              check.compare(open_layout_ok && open_beat == open_counts.size(), $sformatf(
                            "frame %0d: %0d beats against a layout of %0d, counts %s", open_id,
                            open_beat, open_counts.size(),
                            open_layout_ok ? "as laid out" : "off the layout"));
            if (b.last) close();
          end
        end
      end else if (open && dropout_count == DROPOUT_WAIT) begin
        pad();
      end
      if (!dropout_active) dropout_count = 0;
      else if (dropout_count < DROPOUT_WAIT) dropout_count++;
    endfunction
  endclass

  class rdm_apb_driver;
    virtual rdm_apb_if vif;

    function new(virtual rdm_apb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    // called just after an edge, so the setup phase takes the next cycle
    task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= wdata;
      vif.pstrb   <= write ? strb : 4'h0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      err   = vif.pslverr;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic write(input logic [15:0] addr, input logic [31:0] data);
      logic [31:0] rdata;
      bit err;
      access (1'b1, addr, data, 4'hF, rdata, err);
      if (err) fail($sformatf("apb write 0x%04h = 0x%08h gave PSLVERR", addr, data));
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data);
      bit err;
      access (1'b0, addr, '0, 4'h0, data, err);
      if (err) fail($sformatf("apb read 0x%04h gave PSLVERR", addr));
    endtask

    task automatic check(input logic [15:0] addr, input logic [31:0] expected);
      logic [31:0] data;
      read(addr, data);
      if (data !== expected)
        fail($sformatf("apb read 0x%04h = 0x%08h, expected 0x%08h", addr, data, expected));
    endtask
  endclass

  class rdm_smp_driver;
    virtual rdm_smp_if vif;
    int lanes;
    int gap_percent;
    bit enable;
    bit hold_low;
    longint unsigned vectors;
    int unsigned seed;

    function new(virtual rdm_smp_if vif, int lanes, int unsigned seed);
      this.vif = vif;
      this.lanes = lanes;
      this.seed = seed;
      gap_percent = 0;
      enable = 1'b0;
      hold_low = 1'b0;
      vectors = 0;
    endfunction

    function void idle();
      vif.valid = 1'b0;
      vif.re    = '0;
      vif.im    = '0;
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        if (enable && !hold_low && ($urandom(seed) % 100) >= gap_percent) begin
          logic [15:0][11:0] re, im;
          re = '0;
          im = '0;
          vif.index <= rdm_dpi_samples();
          for (int l = 0; l < lanes; l++) begin
            int r, i;
            rdm_dpi_sample(r, i);
            re[l] = 12'(r);
            im[l] = 12'(i);
          end
          vif.valid <= 1'b1;
          vif.re    <= re;
          vif.im    <= im;
          vectors++;
        end else begin
          vif.valid <= 1'b0;
          vif.re    <= 'x;
          vif.im    <= 'x;
        end
        seed = seed * 1103515245 + 12345;
      end
    endtask
  endclass

  // axi4-stream sink with random ready and scheduled long stalls
  class rdm_axis_sink;
    virtual rdm_axis_if vif;
    string name;
    int ready_percent;
    int stall_left;
    bit check_llr;
    longint beats;
    longint frames;
    longint aborts;
    int unsigned rng;

    function new(virtual rdm_axis_if vif, string name, bit check_llr, int unsigned seed);
      this.vif = vif;
      this.name = name;
      this.check_llr = check_llr;
      ready_percent = 100;
      stall_left = 0;
      beats = 0;
      frames = 0;
      aborts = 0;
      rng = seed;
    endfunction

    function void stall(int cycles);
      stall_left = cycles;
    endfunction

    task automatic run();
      vif.tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          beats++;
          if (vif.tlast) frames++;
          if (vif.tlast && vif.tuser[4]) aborts++;
          if (check_llr)
            void'(rdm_dpi_beat(
                vif.tdata, int'(vif.tuser[3:0]), int'(vif.tlast), int'(vif.tuser[4])
            ));
        end
        rng = rng * 1664525 + 1013904223;
        if (stall_left > 0) begin
          stall_left--;
          vif.tready <= 1'b0;
        end else begin
          vif.tready <= (rng >> 8) % 100 < ready_percent;
        end
      end
    endtask
  endclass

endpackage
