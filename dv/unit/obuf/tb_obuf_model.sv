package tb_obuf_model_pkg;
  import rdm_pkg::*;

  typedef struct {
    logic [TDATA_W-1:0]   data;
    logic [SYM_CNT_W-1:0] count;
    logic                 last;
    logic                 aborted;
    logic                 leaves_row;
  } exp_beat_t;

  // symbol count of every beat of a frame, from its first data lane, data length and pilot
  // spacing: each segment between pilot blocks starts at the first lane
  function automatic void layout_counts(frame_layout_t layout, ref int counts[$]);
    int data_left;
    counts.delete();
    data_left = int'(layout.data_len);
    while (data_left > 0) begin
      int left;
      int lane;
      left = (layout.segment == 0 || int'(layout.segment) > data_left) ? data_left
          : int'(layout.segment);
      data_left -= left;
      lane = int'(layout.lane);
      while (left > 0) begin
        int c;
        c = (8 - lane < left) ? 8 - lane : left;
        counts.push_back(c);
        left -= c;
        lane = 0;
      end
    end
  endfunction

  // transaction model of the output buffer, written from its specification
  class obuf_model;
    string name;
    int rows;
    int data_w;
    int dropout_wait;
    int used;
    bit open;
    int open_id;
    int beats_left;
    int rows_left;
    bit half;
    int wait_count;
    exp_beat_t queue[$];
    int open_counts[$];
    int open_beat;

    int admitted;
    int dropped;
    int frames_out;
    int frames_aborted;
    int frames_padded;
    int beats_out;
    int max_used;
    bit drop_pulse;
    bit out_pulse;
    bit abort_pulse;

    function new(string name, int rows, int data_w, int dropout_wait);
      this.name = name;
      this.rows = rows;
      this.data_w = data_w;
      this.dropout_wait = dropout_wait;
      reset();
      admitted = 0;
      dropped = 0;
      frames_out = 0;
      frames_aborted = 0;
      frames_padded = 0;
      beats_out = 0;
      max_used = 0;
    endfunction

    function void reset();
      used = 0;
      open = 0;
      open_id = 0;
      beats_left = 0;
      rows_left = 0;
      half = 0;
      wait_count = 0;
      queue.delete();
      drop_pulse  = 0;
      out_pulse   = 0;
      abort_pulse = 0;
    endfunction

    function logic [TDATA_W-1:0] mask(logic [TDATA_W-1:0] data);
      logic [TDATA_W-1:0] m;
      m = '0;
      for (int b = 0; b < data_w; b++) m[b] = data[b];
      return data & m;
    endfunction

    // zero beats for the beats a cut frame has left, each with the count of its place in the
    // layout (8 past its end); the last closes the frame and its row
    function void push_pad(int beats);
      exp_beat_t e;
      frames_padded++;
      for (int k = 0; k < beats; k++) begin
        e.data = '0;
        e.count = open_beat + k < open_counts.size() ? SYM_CNT_W'(open_counts[open_beat+k])
            : SYM_CNT_W'(WORD_SYMS);
        e.last = k == beats - 1;
        e.aborted = k == beats - 1;
        e.leaves_row = k == beats - 1;
        queue.push_back(e);
      end
    endfunction

    // close the open frame with a pad record in its next slot
    function int close_open();
      int release_rows;
      if (!half) rows_left--;
      push_pad(beats_left);
      release_rows = rows_left;
      rows_left = 0;
      open = 0;
      half = 0;
      return release_rows;
    endfunction

    // one clock: the inputs and the output handshake sampled before the edge
    function void step(bit in_valid, logic [TDATA_W-1:0] in_data, beat_info_t info,
                       frame_layout_t layout, dropout_t dropout, bit handshake, logic [TDATA_W-1:0] tdata,
                       logic [TUSER_W-1:0] tuser, bit tlast, int level, bit evt_out,
                       bit evt_drop, bit evt_abort);
      int need;
      int declared;
      int left_now;
      bit admit;
      bit store;
      int release_rows;
      int leave;
      bit ends;
      bit cut;
      exp_beat_t e;

      if (level != 2 * used) $fatal(1, "%s: level %0d, model %0d", name, level, 2 * used);
      if (evt_drop != drop_pulse)
        $fatal(1, "%s: frame_drop %0b, model %0b", name, evt_drop, drop_pulse);
      if (evt_out != out_pulse) $fatal(1, "%s: frame_out %0b, model %0b", name, evt_out, out_pulse);
      if (evt_abort != abort_pulse) begin
        $fatal(1, "%s: frame_abort %0b, model %0b", name, evt_abort, abort_pulse);
      end

      drop_pulse = 0;
      out_pulse = 0;
      abort_pulse = 0;
      admit = 0;
      store = 0;
      release_rows = 0;
      need = 0;

      // a first beat or the end of the dropout wait closes the open frame first
      if (open && ((in_valid && info.first) || (!in_valid && wait_count == dropout_wait))) begin
        release_rows += close_open();
      end

      if (dropout.start) wait_count = 1;
      else if (!dropout.active) wait_count = 0;
      else if (wait_count < dropout_wait) wait_count++;

      // admission
      declared = (info.beats == 0) ? 1 : int'(info.beats);
      if (in_valid && info.first) begin
        need = (declared + 1) / 2;
        admit = used + need <= rows;
        if (admit) begin
          admitted++;
          store = 1;
          open = 1;
          open_id = info.frame_id;
          beats_left = declared;
          rows_left = need;
          half = 0;
          layout_counts(layout, open_counts);
          open_beat = 0;
        end else begin
          dropped++;
          drop_pulse = 1;
        end
      end else if (in_valid && open && info.frame_id == open_id) begin
        store = 1;
      end

      if (store) begin
        left_now = beats_left;
        if (!half) rows_left--;
        beats_left--;
        cut = info.last && info.aborted && (left_now != 1 || info.count == 0);
        ends = info.last || left_now == 1;
        if (cut) begin
          push_pad(left_now);
        end else begin
          open_beat++;
          e.data = mask(in_data);
          e.count = info.count;
          e.last = ends;
          e.aborted = ends && (info.aborted || !info.last);
          e.leaves_row = ends || half;
          queue.push_back(e);
        end
        half = !(half || cut || ends);
        if (cut || ends) begin
          release_rows += rows_left;
          rows_left = 0;
          open = 0;
          half = 0;
        end
      end

      // output
      leave = 0;
      if (handshake) begin
        if (queue.size() == 0) $fatal(1, "%s: beat on the port with none expected", name);
        e = queue.pop_front();
        if (tdata !== e.data) begin
          $fatal(1, "%s: tdata %h, expected %h", name, tdata, e.data);
        end
        if (tuser !== {e.aborted, e.count}) begin
          $fatal(1, "%s: tuser %h, expected %h", name, tuser, {e.aborted, e.count});
        end
        if (tlast !== e.last) $fatal(1, "%s: tlast %b, expected %b", name, tlast, e.last);
        beats_out++;
        if (e.leaves_row) leave = 1;
        if (e.last) begin
          frames_out++;
          out_pulse = 1;
          if (e.aborted) begin
            frames_aborted++;
            abort_pulse = 1;
          end
        end
      end

      used = used + (admit ? need : 0) - release_rows - leave;
      if (used < 0 || used > rows) $fatal(1, "%s: model rows out of range (%0d)", name, used);
      if (used > max_used) max_used = used;
    endfunction
  endclass

endpackage
