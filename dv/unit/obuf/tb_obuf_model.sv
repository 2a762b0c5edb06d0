package tb_obuf_model_pkg;
  import rdm_pkg::*;

  localparam int ROWS = 256;

  typedef struct {
    logic [TDATA_W-1:0]   data;
    logic [SYM_CNT_W-1:0] count;
    logic                 last;
    logic                 aborted;
    logic                 leaves_row;
  } exp_beat_t;

  // transaction model of the output buffer, written from its specification
  class obuf_model;
    string name;
    int data_w;
    int used;
    bit open;
    bit stale;
    int open_id;
    int rows_left;
    bit half;
    int beat_index;
    exp_beat_t queue[$];

    int admitted;
    int dropped;
    int frames_out;
    int frames_aborted;
    int beats_out;
    bit drop_pulse;
    bit out_pulse;
    bit abort_pulse;

    function new(string name, int data_w);
      this.name   = name;
      this.data_w = data_w;
      reset();
      admitted = 0;
      dropped = 0;
      frames_out = 0;
      frames_aborted = 0;
      beats_out = 0;
    endfunction

    function void reset();
      used = 0;
      open = 0;
      stale = 0;
      open_id = 0;
      rows_left = 0;
      half = 0;
      beat_index = 0;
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

    // one clock: the input beat and the output handshake sampled before the edge
    function void step(bit in_valid, logic [TDATA_W-1:0] in_data, beat_info_t info, bit handshake,
                       logic [TDATA_W-1:0] tdata, logic [TUSER_W-1:0] tuser, bit tlast, int level,
                       bit evt_out, bit evt_drop, bit evt_abort);
      int need;
      bit admit;
      bit store;
      bit closing;
      int release_rows;
      int leave;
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
      closing = 0;
      release_rows = 0;
      need = 0;

      // admission
      if (in_valid && info.first) begin
        need = (info.beats == 0) ? 1 : (int'(info.beats) + 1) / 2;
        if (open) stale = 1;
        admit = !open && (used + need <= ROWS);
        if (admit) begin
          admitted++;
          store = 1;
          open = 1;
          open_id = info.frame_id;
          rows_left = need;
          half = 0;
          beat_index = 0;
        end else begin
          dropped++;
          drop_pulse = 1;
        end
      end else if (in_valid && open && !stale && info.frame_id == open_id
                   && (half || rows_left > 0)) begin
        store = 1;
      end

      if (store) begin
        if (!half) rows_left--;
        e.data = mask(in_data);
        e.count = info.count;
        e.last = info.last;
        e.aborted = info.last & info.aborted;
        e.leaves_row = info.last || half;
        queue.push_back(e);
        beat_index++;
        half = !(half || info.last);
        if (info.last) begin
          closing = 1;
          release_rows = rows_left;
          rows_left = 0;
          open = 0;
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
      if (used < 0 || used > ROWS) $fatal(1, "%s: model rows out of range (%0d)", name, used);
    endfunction
  endclass

endpackage
