package rdm_demap_sync_frame_pkg;

  import rdm_pkg::*;

  // generator matrix rows typed from the frame format
  localparam logic [HDR_BITS-1:0] GOLAY_B[HDR_BITS] = '{
      12'b101000111011,
      12'b110100011101,
      12'b111010001110,
      12'b101101000111,
      12'b110110100011,
      12'b111011010001,
      12'b111101101000,
      12'b101110110100,
      12'b100111011010,
      12'b100011101101,
      12'b110001110110,
      12'b011111111111
  };

  localparam real PI = 3.14159265358979;

  function automatic logic [2*HDR_BITS-1:0] golay_encode(input logic [HDR_BITS-1:0] info);
    logic [HDR_BITS-1:0] parity;
    parity = '0;
    for (int i = 0; i < HDR_BITS; i++) begin
      for (int j = 0; j < HDR_BITS; j++) begin
        parity[i] ^= info[j] & GOLAY_B[j][i];
      end
    end
    return {parity, info};
  endfunction

  typedef struct {
    int uw_len;
    int data_len;
    bit pilot_en;
    int pilot_code;
    int modulation;
  } format_t;

  // what the generator does to one frame
  typedef struct {
    bit uw_bad;
    int hdr_errors;
    // 1 changes the modulation, 2 sets a spare bit
    int hdr_mismatch;
    int slip;
    // a found frame whose header result comes after the next search decision
    bit hdr_late;
    // data symbols added in the middle of the data field, which moves every later frame
    int stretch;
    // symbols from the frame start without signal or noise, with the input still valid
    int quiet;
  } frame_spec_t;

  localparam frame_spec_t NO_SPEC = '{
      uw_bad: 0,
      hdr_errors: 0,
      hdr_mismatch: 0,
      slip: 0,
      hdr_late: 0,
      stretch: 0,
      quiet: 0
  };

  // a frame as the synchronizer must place it
  typedef struct {
    int start;
    int id;
    bit accepted;
    bit slip;
    bit known;
    logic [2*HDR_BITS-1:0] code;
  } placed_t;

  typedef struct {
    int frame_ok;
    int uw_miss;
    int slip;
    int slip_drop;
    int hdr_fail;
    int hdr_mismatch;
    int lock_gain;
    int lock_loss;
    int cut;
  } counts_t;

  function automatic int pilot_period(format_t f);
    return 32 * (f.pilot_code + 1);
  endfunction

  function automatic int frame_length(format_t f);
    int blocks;
    blocks = f.pilot_en ? (f.data_len - 1) / pilot_period(f) : 0;
    return f.uw_len + HDR_SYMS + f.data_len + PILOT_SYMS * blocks;
  endfunction

  // field of frame index q in a frame of full length
  function automatic field_e layout(format_t f, int q);
    int r;
    int t;
    if (q < f.uw_len) return FLD_UW;
    if (q < f.uw_len + HDR_SYMS) return FLD_HDR;
    r = q - f.uw_len - HDR_SYMS;
    if (!f.pilot_en) return FLD_DATA;
    t = r % (pilot_period(f) + PILOT_SYMS);
    return (t >= pilot_period(f)) ? FLD_PILOT : FLD_DATA;
  endfunction

  class lcg;
    int unsigned state;

    function new(int unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      state = state * 32'd1664525 + 32'd1013904223;
      return state;
    endfunction

    function real uniform();
      return (real'(next() >> 8) + 0.5) / 16777216.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
    endfunction
  endclass

  class scenario;
    format_t                  fmt;
    logic        [UW_MAX-1:0] uw;
    frame_spec_t              specs          [ $];
    int                       lead_in;
    int                       tail_frames;
    int                       miss_limit;
    bit                       bank;
    real                      amp;
    real                      phase;
    real                      freq;
    real                      sigma;
    int                       late_frame;
    bit                       steady_lead;
    real                      late_sigma;
    // derotator frequency steps, in turns per symbol from symbol step_at[i] on
    int                       step_at        [ $];
    real                      step_freq      [ $];

    // generated stream
    int                       re             [ $];
    int                       im             [ $];
    int                       gen_start      [ $];

    // expected results
    placed_t                  placed         [ $];
    counts_t                  counts;
    int                       ok_spread;
    // unique-word misses allowed beyond the scenario's own, for noisy frames
    int                       miss_spread;
    field_e                   exp_field      [];
    bit                       exp_sof        [];
    bit                       exp_eof        [];
    bit                       exp_aborted    [];
    bit                       exp_hdr_known  [];
    bit                       exp_hdr_bit    [];
    int                       exp_id         [];
    int                       exp_beats[int];

    function new();
      lead_in     = 800;
      tail_frames = 3;
      miss_limit  = 3;
      bank        = 1'b0;
      amp         = 8192.0;
      phase       = 2.0;
      freq        = 0.001;
      sigma       = 0.0;
      late_frame  = -1;
      steady_lead = 1'b0;
      late_sigma  = 0.0;
      miss_spread = 0;
    endfunction

    function void set_snr(real es_n0_db);
      sigma = amp / $sqrt(2.0 * (10.0 ** (es_n0_db / 10.0)));
    endfunction

    // frequency that the derotator applies to symbol t, in turns per symbol
    function real applied(int t);
      real value;
      value = 0.0;
      foreach (step_at[i]) begin
        if (t >= step_at[i]) value = step_freq[i];
      end
      return value;
    endfunction

    function void add_frames(int count);
      repeat (count) specs.push_back(NO_SPEC);
    endfunction

    // pi/2-BPSK symbol of frame index k
    local function void bpsk(int k, bit b, output real sr, output real si);
      real sign;
      sign = b ? -1.0 : 1.0;
      if (k % 2 == 0) begin
        sr = sign / $sqrt(2.0);
        si = sign / $sqrt(2.0);
      end else begin
        sr = -sign / $sqrt(2.0);
        si = sign / $sqrt(2.0);
      end
    endfunction

    local function void qpsk(lcg rng, output real sr, output real si);
      int unsigned bits;
      bits = rng.next() >> 30;
      sr   = (bits[0] ? -1.0 : 1.0) / $sqrt(2.0);
      si   = (bits[1] ? -1.0 : 1.0) / $sqrt(2.0);
    endfunction

    function void build(int unsigned seed);
      lcg  rng;
      real sym_re[$];
      real sym_im[$];
      bit  silent[$];
      rng = new(seed);
      // the header result trails its frame by several hundred symbols
      tail_frames = 3 + 900 / frame_length(fmt);

      for (int i = 0; i < lead_in; i++) begin
        real sr;
        real si;
        qpsk(rng, sr, si);
        // an unmodulated lead-in keeps the search from false peaks on data
        if (steady_lead) begin
          sr = 1.0 / $sqrt(2.0);
          si = 1.0 / $sqrt(2.0);
        end
        sym_re.push_back(sr);
        sym_im.push_back(si);
        silent.push_back(1'b0);
      end

      for (int g = 0; g < specs.size() + tail_frames; g++) begin
        frame_spec_t                spec;
        logic        [HDR_BITS-1:0] info;
        logic        [        23:0] code;
        real                        fr         [$];
        real                        fi         [$];
        int                         data_index;
        spec = (g < specs.size()) ? specs[g] : NO_SPEC;
        gen_start.push_back(sym_re.size());

        info = {4'b0000, 5'(fmt.pilot_code), fmt.pilot_en, 2'(fmt.modulation)};
        if (spec.hdr_mismatch == 1) info[1:0] = info[1:0] ^ 2'b01;
        if (spec.hdr_mismatch == 2) info[9] = 1'b1;
        code = golay_encode(info);
        for (int e = 0; e < spec.hdr_errors; e++) begin
          code[(7*e+3)%24] = ~code[(7*e+3)%24];
        end

        data_index = 0;
        for (int q = 0; q < frame_length(fmt); q++) begin
          real sr;
          real si;
          case (layout(
              fmt, q
          ))
            FLD_UW: begin
              bpsk(q, uw[q], sr, si);
              if (spec.uw_bad && q < (2 * fmt.uw_len) / 5) begin
                sr = -sr;
                si = -si;
              end
            end
            FLD_HDR: bpsk(q, code[(q-fmt.uw_len)/4], sr, si);
            FLD_PILOT: begin
              sr = 1.0 / $sqrt(2.0);
              si = 1.0 / $sqrt(2.0);
            end
            default: begin
              qpsk(rng, sr, si);
              data_index++;
            end
          endcase
          if (layout(
                  fmt, q
              ) == FLD_DATA && data_index == fmt.data_len / 2 + 1 && spec.slip < 0) begin
            continue;
          end
          fr.push_back(sr);
          fi.push_back(si);
          if (layout(
                  fmt, q
              ) == FLD_DATA && data_index == fmt.data_len / 2 + 1) begin
            repeat ((spec.slip > 0 ? 1 : 0) + spec.stretch) begin
              qpsk(rng, sr, si);
              fr.push_back(sr);
              fi.push_back(si);
            end
          end
        end
        foreach (fr[i]) begin
          sym_re.push_back(fr[i]);
          sym_im.push_back(fi[i]);
          silent.push_back(i < spec.quiet);
        end
      end

      // channel, with the phase left by the derotator continuous across its steps
      begin
        real turns;
        turns = phase / (2.0 * PI);
        foreach (sym_re[t]) begin
          real angle;
          real noise;
          real yr;
          real yi;
          noise = sigma;
          // noise steps to its late level at the start of frame late_frame
          if (late_frame >= 0 && t >= gen_start[late_frame]) noise = late_sigma;
          angle = phase + 2.0 * PI * freq * real'(t);
          if (step_at.size() != 0) begin
            angle = 2.0 * PI * (turns - $floor(turns));
            turns = turns + freq - applied(t);
          end
          yr = amp * (sym_re[t] * $cos(angle) - sym_im[t] * $sin(angle)) + noise * rng.gauss();
          yi = amp * (sym_re[t] * $sin(angle) + sym_im[t] * $cos(angle)) + noise * rng.gauss();
          if (silent[t]) begin
            yr = 0.0;
            yi = 0.0;
          end
          re.push_back(clamp(yr));
          im.push_back(clamp(yi));
        end
      end

      model();
    endfunction

    local function int clamp(real value);
      int rounded;
      rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
      if (rounded > 32767) return 32767;
      if (rounded < -32767) return -32767;
      return rounded;
    endfunction

    // frame-level reference of the synchronizer
    local function void place(int start, bit accepted, bit slip);
      placed.push_back('{start: start, id: placed.size() % 16, accepted: accepted, slip: slip,
                         known: 1'b0, code: '0});
    endfunction

    // a decodable header makes the header symbols known, with the re-encoded bits
    local function void header_bits(frame_spec_t spec);
      logic [HDR_BITS-1:0] info;
      info = {4'b0000, 5'(fmt.pilot_code), fmt.pilot_en, 2'(fmt.modulation)};
      if (spec.hdr_mismatch == 1) info[1:0] = info[1:0] ^ 2'b01;
      if (spec.hdr_mismatch == 2) info[9] = 1'b1;
      placed[$].known = spec.hdr_errors < 4 && spec.hdr_mismatch == 0 && spec.quiet < fmt.uw_len;
      placed[$].code  = golay_encode(info);
    endfunction

    local function void header_outcome(frame_spec_t spec, output bit accepted);
      accepted = 1'b0;
      // a silent header slices to the all-zero codeword, information 0, and is a mismatch
      // also for the format it matches, because a header needs energy to pass
      if (spec.hdr_errors >= 4) begin
        counts.hdr_fail++;
      end else if (spec.hdr_mismatch != 0 || spec.quiet >= fmt.uw_len) begin
        counts.hdr_mismatch++;
      end else begin
        counts.frame_ok++;
        accepted = 1'b1;
      end
    endfunction

    local function void model();
      sync_state_e state;
      int          target;
      int          misses;
      int          length;
      bit          late;
      state = SYNC_SEARCH;
      late = 1'b0;
      target = 0;
      misses = 0;
      length = frame_length(fmt);
      counts = '{default: 0};
      ok_spread = 0;

      for (int g = 0; g < gen_start.size(); g++) begin
        frame_spec_t spec;
        bit          accepted;
        bit          tail;
        int          shift;
        tail  = g >= specs.size();
        spec  = tail ? NO_SPEC : specs[g];
        shift = gen_start[g] - target;

        if (state == SYNC_SEARCH && late) begin
          // the late failure of the frame found before cancels the acquisition,
          // so this found frame is dropped and its header makes no event
          if (spec.uw_bad) $fatal(1, "scenario: damaged unique word while searching");
          place(gen_start[g], 1'b0, 1'b0);
          header_bits(spec);
          late   = 1'b0;
          target = gen_start[g] + length;
          misses = 0;
        end else if (state == SYNC_SEARCH) begin
          if (spec.uw_bad || spec.quiet != 0) $fatal(1, "scenario: damaged unique word while searching");
          place(gen_start[g], 1'b0, 1'b0);
          header_bits(spec);
          header_outcome(spec, accepted);
          placed[$].accepted = accepted;
          if (accepted) begin
            state = SYNC_LOCK;
            counts.lock_gain++;
          end else if (spec.hdr_late) begin
            // the header result is still outstanding while the next frames come
            state = SYNC_ACQUIRE;
            late  = 1'b1;
          end
          target = gen_start[g] + length;
          misses = 0;
        end else if (spec.uw_bad || spec.quiet >= fmt.uw_len) begin
          counts.uw_miss++;
          misses++;
          if (misses >= miss_limit) begin
            if (state == SYNC_LOCK) counts.lock_loss++;
            state = SYNC_SEARCH;
          end else begin
            place(target, 1'b0, 1'b0);
            header_bits(spec);
            header_outcome(spec, accepted);
            placed[$].accepted = accepted;
            target = target + length;
          end
        end else if (shift != 0) begin
          if (shift > 1 || shift < -1)
            $fatal(1, "scenario: frame %0d is %0d symbols off", g, shift);
          // a slip counts as a miss
          counts.slip++;
          misses++;
          if (misses >= miss_limit) begin
            if (state == SYNC_LOCK) counts.lock_loss++;
            state = SYNC_SEARCH;
          end else begin
            counts.slip_drop++;
            if (placed[$].accepted) counts.slip_drop++;
            place(gen_start[g], 1'b0, 1'b1);
            header_bits(spec);
            target = gen_start[g] + length;
          end
        end else begin
          place(target, 1'b0, 1'b0);
          header_bits(spec);
          header_outcome(spec, accepted);
          placed[$].accepted = accepted;
          target = target + length;
          misses = 0;
        end
        if (tail && placed.size() != 0 && placed[$].accepted) begin
          counts.frame_ok--;
          ok_spread++;
        end
      end
      tags();
    endfunction

    // expected tag of every symbol and beats of every word
    local function void tags();
      int total;
      total       = re.size();
      exp_field   = new[total];
      exp_sof     = new[total];
      exp_eof     = new[total];
      exp_aborted = new[total];
      exp_id      = new[total];
      exp_hdr_known = new[total];
      exp_hdr_bit = new[total];
      foreach (exp_field[t]) begin
        exp_field[t] = FLD_NONE;
      end

      foreach (placed[f]) begin
        int stop;
        bit next_slip;
        int first_word;
        int last_word;
        bit seen;
        stop      = placed[f].start + frame_length(fmt);
        next_slip = 1'b0;
        if (f + 1 < placed.size()) begin
          if (placed[f+1].start < stop) stop = placed[f+1].start;
          next_slip = placed[f+1].slip;
        end
        for (int t = placed[f].start; t < stop && t < total; t++) begin
          int     q;
          int     offset;
          bit     unfinished;
          field_e field;
          q          = t - placed[f].start;
          field      = layout(fmt, q);
          offset     = 0;
          unfinished = 1'b0;
          // a pilot block that does not end before the last symbol leaves the frame, and the
          // data symbol before it is the last
          if (fmt.pilot_en && q >= fmt.uw_len + HDR_SYMS) begin
            offset = (q - fmt.uw_len - HDR_SYMS) % (pilot_period(fmt) + PILOT_SYMS);
            unfinished = t - offset + pilot_period(fmt) + PILOT_SYMS - 1 >= stop - 1;
          end
          if (field == FLD_PILOT && unfinished) continue;
          if (field == FLD_DATA && !placed[f].accepted) field = FLD_DROP;
          exp_field[t]   = field;
          if (field == FLD_HDR && placed[f].known) begin
            exp_hdr_known[t] = 1'b1;
            exp_hdr_bit[t]   = placed[f].code[(q-fmt.uw_len)/4];
          end
          exp_sof[t]     = q == 0;
          exp_eof[t]     = t == stop - 1 || (unfinished && offset == pilot_period(fmt) - 1);
          exp_aborted[t] = exp_eof[t] && placed[f].accepted && next_slip;
          exp_id[t]      = placed[f].id;
        end

        // beats from the full layout
        if (placed[f].accepted) begin
          seen      = 1'b0;
          last_word = -1;
          for (int q = 0; q < frame_length(fmt); q++) begin
            if (layout(fmt, q) == FLD_DATA) begin
              int word;
              word = (placed[f].start + q) / WORD_SYMS;
              if (!seen) begin
                first_word = word;
                exp_beats[first_word] = 0;
                seen = 1'b1;
              end
              if (word != last_word) begin
                exp_beats[first_word]++;
                last_word = word;
              end
            end
          end
        end
      end
    endfunction
  endclass

endpackage
