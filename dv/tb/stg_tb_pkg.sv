package stg_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  // SYMBOL MAPPING

  localparam int PI_STEPS = 128;
  localparam int ADC_SLICES = 32;
  localparam int ADC_BITS = 7;
  localparam int ADC_MIN = -64;
  localparam int ADC_MAX = 63;

  // Gray bits {00,01,11,10} map to level index 0..3 (-3,-1,+1,+3)
  function automatic int gray_to_index(bit [1:0] bits);
    case (bits)
      2'b00:   return 0;
      2'b01:   return 1;
      2'b11:   return 2;
      default: return 3;
    endcase
  endfunction

  function automatic bit [1:0] index_to_gray(int index);
    case (index & 3)
      0:       return 2'b00;
      1:       return 2'b01;
      2:       return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  function automatic int index_to_level(int index);
    return 2 * index - 3;
  endfunction

  function automatic real vga_gain(bit [5:0] vga_code);
    return 10.0 ** ((real'(int'(vga_code)) - 32.0) * 0.25 / 20.0);
  endfunction

  function automatic longint floor_to_int(real value);
    return longint'($floor(value));
  endfunction

  typedef struct {
    longint   number;  // position in the transmitted stream
    bit [1:0] bits;    // MSB transmitted first
    int       index;   // level index on the line, after the precoder
  } tx_symbol_t;

  typedef enum {
    PATTERN_PRBS7,
    PATTERN_PRBS15,
    PATTERN_PRBS31,
    PATTERN_RANDOM,
    PATTERN_USER
  } pattern_e;

  // RANDOM SOURCE

  // SplitMix64 with a private state per object. Results then depend neither
  // on the simulator's global generator nor on the order of construction.
  class stg_rng;
    local longint unsigned state;
    local bit              have_spare;
    local real             spare;

    function new(longint unsigned seed);
      state = seed;
      have_spare = 0;
    endfunction

    function longint unsigned next64();
      longint unsigned mixed;
      state += 64'h9e37_79b9_7f4a_7c15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mixed ^ (mixed >> 31);
    endfunction

    // uniform in [0, 1)
    function real uniform();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction

    function int below(int limit);
      return int'(next64() % longint'(limit));
    endfunction

    // Box-Muller, second value kept for the next call
    function real gaussian();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
      angle = 2.0 * 3.141592653589793 * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  // TRANSMITTER

  class stg_tx_model;
    pattern_e   pattern;
    bit         precode;
    bit [1:0]   user_symbols[$];  // repeated for PATTERN_USER
    tx_symbol_t sent[$];          // drained by the PCS sink
    bit         keep_sent;
    int         line_indices[$];  // drained by the sample dump
    bit         keep_line_indices;
    longint     count;
    bit         error_at[longint];  // pattern bits to invert, by transmitted bit number
    longint     errors_sent;

    local real        fir_taps[$];
    local int         fir_main;
    local bit [30:0]  lfsr;
    local int         prbs_length;
    local int         prbs_tap;
    local stg_rng     rng;
    local int         precoder_state;
    local int         user_position;
    local real        window[$];  // line levels, oldest first
    local tx_symbol_t ahead[$];   // symbols generated for the FIR lookahead

    function new(pattern_e kind = PATTERN_PRBS31, longint unsigned seed = 1, bit use_precoder = 0);
      pattern = kind;
      precode = use_precoder;
      keep_sent = 1;
      keep_line_indices = 0;
      count = 0;
      rng = new(seed);
      precoder_state = 0;
      user_position = 0;
      errors_sent = 0;
      select_recurrence(pattern);
      // A small seed would start the LFSR in a long run of zeros
      lfsr = 31'(rng.next64());
      lfsr &= (31'h7fff_ffff >> (31 - prbs_length));
      if (lfsr == 0) lfsr = '1;
      set_fir('{1.0}, 0);
    endfunction

    // Taps are earliest first: tap j multiplies symbol m + main - j
    function void set_fir(real taps[$], int main);
      if (count != 0 || ahead.size() > 0) $fatal(1, "tx FIR changed after the first symbol");
      if (main < 0 || main >= taps.size()) $fatal(1, "tx FIR main tap %0d out of range", main);
      fir_taps = taps;
      fir_main = main;
      window.delete();
      for (int i = 0; i < taps.size() - 1 - main; i++) window.push_back(0.0);
    endfunction

    // Length and tap of the PRBS recurrence of a pattern; PRBS31 serves the random pattern too
    local function void select_recurrence(pattern_e kind);
      case (kind)
        PATTERN_PRBS7: begin
          prbs_length = 7;
          prbs_tap = 6;
        end
        PATTERN_PRBS15: begin
          prbs_length = 15;
          prbs_tap = 14;
        end
        default: begin
          prbs_length = 31;
          prbs_tap = 28;
        end
      endcase
    endfunction

    // b(k) = b(k - length) ^ b(k - tap)
    function bit next_bit();
      bit fresh;
      if (pattern == PATTERN_RANDOM) return bit'(rng.next64() >> 63);
      fresh = lfsr[prbs_length-1] ^ lfsr[prbs_tap-1];
      lfsr = {lfsr[29:0], fresh};
      return fresh;
    endfunction

    local function tx_symbol_t make_symbol();
      tx_symbol_t symbol;
      if (pattern == PATTERN_USER) begin
        if (user_symbols.size() == 0) $fatal(1, "PATTERN_USER without symbols");
        symbol.bits = user_symbols[user_position];
        user_position = (user_position + 1) % user_symbols.size();
      end else begin
        symbol.bits[1] = next_bit();
        symbol.bits[0] = next_bit();
      end
      symbol.number = count + longint'(ahead.size());
      invert_marked(symbol);
      symbol.index = gray_to_index(symbol.bits);

      // 1/(1+D) mod 4 on the level index
      if (precode) begin
        symbol.index = (symbol.index - precoder_state + 4) % 4;
        precoder_state = symbol.index;
      end
      return symbol;
    endfunction

    // Continues the bit stream under another PRBS recurrence from the bits already sent, so the
    // symbol numbering, and with it the PCS sink's alignment, carries on
    function void set_pattern(pattern_e kind);
      pattern = kind;
      select_recurrence(kind);
      if ((lfsr & (31'h7fff_ffff >> (31 - prbs_length))) == 0) lfsr[0] = 1'b1;
    endfunction

    // ERROR INJECTION

    // Bit 2m is the first transmitted bit (MSB) of symbol m and bit 2m + 1 the second. An
    // inverted pattern bit goes through the precoder, so the receiver decodes exactly this bit
    // wrong whether precoding is on or off.
    function void inject_error(longint bit_number);
      if (bit_number < 2 * (count + longint'(ahead.size())))
        $fatal(1, "tx error at bit %0d, already transmitted", bit_number);
      error_at[bit_number] = 1'b1;
    endfunction

    function longint next_free_bit();
      return 2 * (count + longint'(ahead.size()));
    endfunction

    local function void invert_marked(ref tx_symbol_t symbol);
      for (int position = 0; position < 2; position++) begin
        longint bit_number = 2 * symbol.number + longint'(position);
        if (!error_at.exists(bit_number)) continue;
        symbol.bits[1-position] = !symbol.bits[1-position];
        error_at.delete(bit_number);
        errors_sent++;
      end
    endfunction

    // Line value of the next symbol after the FIR
    function real next_level();
      real value;
      while (ahead.size() <= fir_main) begin
        tx_symbol_t symbol = make_symbol();
        ahead.push_back(symbol);
        window.push_back(real'(index_to_level(symbol.index)));
      end

      value = 0.0;
      for (int j = 0; j < fir_taps.size(); j++) value += fir_taps[j] * window[fir_taps.size()-1-j];
      void'(window.pop_front());

      if (keep_sent) sent.push_back(ahead[0]);
      if (keep_line_indices) line_indices.push_back(ahead[0].index);
      void'(ahead.pop_front());
      count++;
      return value;
    endfunction
  endclass

  // CHANNEL

  class stg_channel_model;
    real    ppm;           // receive clock slower by this much
    real    rj_rms;        // UI
    real    sj_amplitude;  // UI
    real    sj_frequency;  // cycles per symbol
    real    sj_last;       // jitter of the last sample, UI
    real    noise_rms;     // ADC codes
    real    phase_offset;  // UI added to every sampling instant, a jump moves it
    real    amplitude;     // line scale before the VGA, 0 switches the signal off
    longint sample_count;

    local stg_tx_model tx;
    local real         pulse[];
    local int          samples_per_ui;
    local int          start_ui;
    local int          span_ui;
    local stg_rng      jitter_rng;
    local stg_rng      noise_rng;
    local real         history[];
    local longint      history_mask;
    local longint      next_symbol;
    local longint      drift_whole;
    local real         drift_fraction;
    local real         sj_phase;

    function new(stg_tx_model source, string table_path, longint unsigned seed = 1);
      int ring;
      tx = source;
      load(table_path);
      ppm = 0.0;
      rj_rms = 0.0;
      sj_amplitude = 0.0;
      sj_frequency = 0.0;
      sj_last = 0.0;
      noise_rms = 0.0;
      phase_offset = 0.0;
      amplitude = 1.0;
      jitter_rng = new(seed ^ 64'h6a09_e667_f3bc_c908);
      noise_rng = new(seed ^ 64'hbb67_ae85_84ca_a73b);

      // Ring of two spans leaves room for time to step back by jitter or PI
      ring = 1;
      while (ring < 2 * span_ui) ring *= 2;
      history = new[ring];
      history_mask = longint'(ring) - 1;
      next_symbol = 0;
      sample_count = 0;
      drift_whole = 0;
      drift_fraction = 0.0;
      sj_phase = 0.0;
    endfunction

    local function void load(string path);
      int     file;
      string  line;
      string  key;
      int     value;
      int     points;
      int     filled;
      real    sample;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open pulse table %s", path);
      points = -1;
      filled = 0;
      while ($fgets(line, file) > 0) begin
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if (points < 0 || filled == points) begin
          if ($sscanf(line, "%s %d", key, value) != 2) $fatal(1, "%s: bad line '%s'", path, line);
          if (key == "samples_per_ui") samples_per_ui = value;
          else if (key == "start_ui") start_ui = value;
          else if (key == "points") begin
            points = value;
            pulse = new[points];
          end else $fatal(1, "%s: unknown key %s", path, key);
        end else begin
          if ($sscanf(line, "%f", sample) != 1) $fatal(1, "%s: bad value '%s'", path, line);
          pulse[filled++] = sample;
        end
      end
      $fclose(file);
      if (points <= 0 || filled != points || samples_per_ui <= 0 || points % samples_per_ui != 0)
        $fatal(1, "%s: malformed pulse table", path);
      span_ui = points / samples_per_ui;
    endfunction

    // Line level of symbol m; the transmitter is silent before symbol 0
    local function real level_of(longint symbol);
      if (symbol < 0) return 0.0;
      if (symbol < next_symbol - longint'(history.size()))
        $fatal(1, "channel time moved back beyond the symbol history (symbol %0d)", symbol);
      while (next_symbol <= symbol) begin
        history[next_symbol&history_mask] = tx.next_level();
        next_symbol++;
      end
      return history[symbol&history_mask];
    endfunction

    // Noiseless value at time whole + fraction (transmit UI)
    function real value_at(longint whole, real fraction);
      longint base;
      real    position;
      int     point;
      real    weight;
      real    sum;
      base = whole + floor_to_int(fraction);
      position = (fraction - $floor(fraction)) * samples_per_ui;
      point = int'(floor_to_int(position));
      weight = position - point;

      // A fraction just below zero can round up to a whole UI
      if (point >= samples_per_ui) begin
        base++;
        point = 0;
        weight = 0.0;
      end

      // symbol m meets table row i = base - m - start_ui
      sum = 0.0;
      for (int i = 0; i < span_ui; i++) begin
        int  index = i * samples_per_ui + point;
        real next = (index + 1 < pulse.size()) ? pulse[index+1] : 0.0;
        sum += level_of(base - longint'(start_ui) - longint'(i)) * ((1.0 - weight) * pulse[index] + weight * next);
      end
      return sum;
    endfunction

    // Sampling time gained on the transmitter so far, UI, with the phase offset
    function real drift_ui();
      return real'(drift_whole) + drift_fraction + phase_offset;
    endfunction

    // Receive sample n at n*(1 + ppm) + phase + offset + jitter, after the VGA gain
    function real next_sample(longint phase_codes, real gain);
      longint whole;
      real    fraction;
      real    value;
      whole = sample_count + drift_whole + (phase_codes >>> 7);
      fraction = drift_fraction + real'(phase_codes & (longint'(PI_STEPS) - 1)) / PI_STEPS;
      fraction += phase_offset;
      if (rj_rms != 0.0) fraction += rj_rms * jitter_rng.gaussian();
      sj_last = (sj_amplitude != 0.0) ? sj_amplitude * $sin(2.0 * 3.141592653589793 * sj_phase) : 0.0;
      fraction += sj_last;
      value = amplitude * gain * value_at(whole, fraction);
      if (noise_rms != 0.0) value += noise_rms * noise_rng.gaussian();

      // Drift and SJ phase advance as integer plus fraction so that long
      // runs at 300 ppm keep full resolution.
      sample_count++;
      drift_fraction += ppm * 1.0e-6;
      drift_whole += floor_to_int(drift_fraction);
      drift_fraction -= $floor(drift_fraction);
      sj_phase += sj_frequency;
      sj_phase -= $floor(sj_phase);
      return value;
    endfunction
  endclass

  // PHASE INTERPOLATOR

  class stg_pi_model;
    int     latency;  // DSP cycles
    longint phase;    // unwrapped, 1/128 UI

    local bit [6:0] pipe[$];
    local bit [6:0] applied;

    function new(int delay_cycles = 4);
      latency = delay_cycles;
      phase = 0;
      applied = 0;
      for (int i = 0; i < latency; i++) pipe.push_back(7'd0);
    endfunction

    // Call once per cycle with pi_code; returns the phase of this cycle's block
    function longint step(bit [6:0] code);
      bit [6:0]          arriving;
      logic signed [6:0] change;
      pipe.push_back(code);
      arriving = pipe.pop_front();

      // Signed 7-bit difference, so 127 -> 0 is one step later
      change = arriving - applied;
      applied = arriving;
      phase += longint'(change);
      return phase;
    endfunction
  endclass

  // ADC

  class stg_adc_model #(
      int LANES = 32
  );
    real    slice_offset[ADC_SLICES];  // codes
    real    slice_gain  [ADC_SLICES];
    int     first_slice;               // slice of sample 0
    longint blocks;

    local stg_channel_model channel;
    local stg_pi_model      pi;
    local stg_rng           filler;

    function new(stg_channel_model source, stg_pi_model interpolator, longint unsigned seed = 1);
      channel = source;
      pi = interpolator;
      filler = new(seed ^ 64'h3c6e_f372_fe94_f82b);
      first_slice = 0;
      blocks = 0;
      foreach (slice_offset[s]) begin
        slice_offset[s] = 0.0;
        slice_gain[s] = 1.0;
      end
    endfunction

    // Uniform offsets in +/-offset_max codes and gains in 1 +/- gain_spread
    function void scatter_slices(longint unsigned seed, real offset_max, real gain_spread);
      stg_rng rng = new(seed);
      foreach (slice_offset[s]) begin
        slice_offset[s] = offset_max * (2.0 * rng.uniform() - 1.0);
        slice_gain[s] = 1.0 + gain_spread * (2.0 * rng.uniform() - 1.0);
      end
    endfunction

    function int slice_of(longint sample);
      return int'((sample + longint'(first_slice)) % longint'(ADC_SLICES));
    endfunction

    function int quantize(real value);
      longint code = floor_to_int(value + 0.5);
      if (code < longint'(ADC_MIN)) return ADC_MIN;
      if (code > longint'(ADC_MAX)) return ADC_MAX;
      return int'(code);
    endfunction

    // One DSP cycle. A dropped block still takes its samples from the
    // channel, and its lanes carry filler codes so that a design that uses
    // an invalid block shows errors. ctle_code is accepted and ignored,
    // because the pulse tables already contain the CTLE at its default.
    function void next_block(input bit [6:0] pi_code, input bit [5:0] vga_code,
                             input bit [3:0] ctle_code, input bit drop,
                             output logic [LANES*ADC_BITS-1:0] data, output logic [4:0] slice,
                             output logic valid);
      longint phase = pi.step(pi_code);
      real    gain = vga_gain(vga_code);
      slice = 5'(slice_of(channel.sample_count));
      for (int lane = 0; lane < LANES; lane++) begin
        int  s = slice_of(channel.sample_count);
        real value = channel.next_sample(phase, gain);
        int  code = quantize(slice_gain[s] * value + slice_offset[s]);
        if (drop) code = filler.below(ADC_MAX - ADC_MIN + 1) + ADC_MIN;
        data[lane*ADC_BITS+:ADC_BITS] = ADC_BITS'(code);
      end
      valid = !drop;
      blocks++;
    endfunction
  endclass

  // PCS SINK

  class stg_pcs_sink #(
      int LANES = 32
  );
    bit     lane_reverse;
    bit     bit_swap;
    longint min_delay;          // search window, output minus transmit symbol number
    longint max_delay;
    int     confirm_blocks;     // matching blocks before counting starts
    int     max_search_blocks;  // valid blocks searched before giving up
    longint slip_window;        // symbols searched around the delay after a burst
    bit     report_errors;      // 0 turns slip and alignment errors into notes

    bit     armed;
    bit     aligned;
    bit     gave_up;
    longint delay;
    longint cycles;
    longint symbols;
    longint symbol_errors;
    longint bit_errors;
    longint flagged;
    longint flagged_wrong;
    longint unflagged_wrong;
    longint slips;
    longint searched_blocks;

    local stg_tx_model tx;
    local bit [1:0]    expected[$];
    local longint      expected_base;
    local longint      candidate;
    local int          confirmed;
    local longint      slip_candidate;
    local bit          slip_pending;

    function new(stg_tx_model source);
      tx = source;
      lane_reverse = 0;
      bit_swap = 0;
      min_delay = -2048;
      max_delay = 64 * LANES + 2048;
      confirm_blocks = 2;
      max_search_blocks = 1000;
      slip_window = 16;
      report_errors = 1;
      armed = 1;
      aligned = 0;
      gave_up = 0;
      cycles = 0;
      expected_base = 0;
      confirmed = 0;
      slip_pending = 0;
      clear_counts();
    endfunction

    function void clear_counts();
      symbols = 0;
      symbol_errors = 0;
      bit_errors = 0;
      flagged = 0;
      flagged_wrong = 0;
      unflagged_wrong = 0;
      slips = 0;
      searched_blocks = 0;
    endfunction

    local function bit [1:0] received(logic [2*LANES-1:0] data, int position);
      int       lane = lane_reverse ? LANES - 1 - position : position;
      bit [1:0] symbol = data[2*lane+:2];
      return bit_swap ? {symbol[0], symbol[1]} : symbol;
    endfunction

    local function bit reliability_of(logic [LANES-1:0] reliability, int position);
      return reliability[lane_reverse ? LANES - 1 - position : position];
    endfunction

    // Wrong symbols of a block at one delay, or -1 when the transmit symbols
    // are not available. Stops counting past limit.
    local function int mismatches(logic [2*LANES-1:0] data, longint first, longint shift, int limit);
      int wrong = 0;
      longint start = first - shift - expected_base;
      if (start < 0 || start + longint'(LANES) > longint'(expected.size())) return -1;
      for (int j = 0; j < LANES && wrong <= limit; j++)
        if (received(data, j) != expected[start+j]) wrong++;
      return wrong;
    endfunction

    local function longint search(logic [2*LANES-1:0] data, longint first, longint low, longint high,
                                  longint skip, int limit);
      for (longint shift = low; shift <= high; shift++) begin
        int wrong;
        if (shift == skip) continue;
        wrong = mismatches(data, first, shift, limit);
        if (wrong >= 0 && wrong <= limit) return shift;
      end
      return high + 1;
    endfunction

    // One DSP cycle of the receiver output
    function void put(logic [2*LANES-1:0] data, logic valid, logic [LANES-1:0] reliability = '0);
      longint first = cycles * LANES;
      int     limit = LANES / 8;
      cycles++;

      while (tx.sent.size() > 0) expected.push_back(tx.sent.pop_front().bits);
      if (!armed || valid !== 1'b1 || gave_up) return;

      if (!aligned) begin
        // Periodic patterns align to the smallest matching delay
        if (confirmed == 0) begin
          candidate = search(data, first, min_delay, max_delay, max_delay + 1, limit);
          if (candidate <= max_delay) confirmed = 1;
        end else if (mismatches(data, first, candidate, limit) inside {[0 : limit]}) begin
          confirmed++;
        end else begin
          confirmed = 0;
        end
        if (confirmed > confirm_blocks) begin
          aligned = 1;
          delay = candidate;
        end
        searched_blocks++;
        if (!aligned && searched_blocks >= longint'(max_search_blocks)) begin
          gave_up = 1;
          complain($sformatf("no alignment in %0d valid blocks", searched_blocks));
        end
        prune(first - max_delay);
        return;
      end

      count_block(data, first, reliability);
      track_slip(data, first);
      prune(first - delay - slip_window - longint'(LANES));
    endfunction

    local function void count_block(logic [2*LANES-1:0] data, longint first, logic [LANES-1:0] reliability);
      longint start = first - delay - expected_base;
      if (start < 0 || start + longint'(LANES) > longint'(expected.size()))
        $fatal(1, "PCS sink: transmit symbols missing at delay %0d", delay);
      for (int j = 0; j < LANES; j++) begin
        bit [1:0] difference = received(data, j) ^ expected[start+j];
        bit       flag = reliability_of(reliability, j) === 1'b1;
        symbols++;
        flagged += flag;
        if (difference != 0) begin
          symbol_errors++;
          bit_errors += longint'(difference[1]) + longint'(difference[0]);
          if (flag) flagged_wrong++;
          else unflagged_wrong++;
        end
      end
    endfunction

    // A burst that a nearby delay cures is a slip. It must hold for the next
    // valid block too, or an error event on a pattern could pass for one.
    local function void track_slip(logic [2*LANES-1:0] data, longint first);
      int limit = LANES / 16;
      if (slip_pending) begin
        slip_pending = 0;
        if (mismatches(data, first, slip_candidate, limit) inside {[0 : limit]} &&
            mismatches(data, first, delay, LANES / 4) > LANES / 4) begin
          slips++;
          complain($sformatf("symbol slip, delay %0d -> %0d at output symbol %0d", delay, slip_candidate,
                             first));
          delay = slip_candidate;
          return;
        end
      end
      if (mismatches(data, first, delay, LANES / 4) > LANES / 4) begin
        slip_candidate = search(data, first, delay - slip_window, delay + slip_window, delay, limit);
        slip_pending = slip_candidate <= delay + slip_window;
      end
    endfunction

    local function void prune(longint oldest);
      while (expected_base < oldest && expected.size() > 0) begin
        void'(expected.pop_front());
        expected_base++;
      end
    endfunction

    local function void complain(string message);
      if (report_errors) $error("PCS sink: %s", message);
      else $display("PCS sink note: %s", message);
    endfunction

    function void report(string name = "PCS sink");
      if (!aligned) begin
        complain($sformatf("%s never aligned (%0d valid blocks searched)", name, searched_blocks));
        return;
      end
      $display("%s: delay %0d symbols, %0d symbols, %0d symbol errors, %0d bit errors, %0d flagged, %0d flagged wrong, %0d unflagged wrong, %0d slips",
               name, delay, symbols, symbol_errors, bit_errors, flagged, flagged_wrong,
               unflagged_wrong, slips);
    endfunction
  endclass

  // SAMPLE DUMP

  // Text file for the floating-point model: header lines, then per block
  // "B valid slice s0 .. s(LANES-1)" and "T p p .." with the line level
  // indices transmitted since the previous line.
  class stg_sample_dump #(
      int LANES = 32
  );
    local int          file;
    local stg_tx_model tx;

    function new(string path, stg_tx_model source, stg_adc_model #(LANES) adc = null);
      tx = source;
      tx.keep_line_indices = 1;
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write sample dump %s", path);
      $fdisplay(file, "lanes %0d", LANES);
      $fdisplay(file, "precode %0d", tx.precode);
      if (adc != null) begin
        $fwrite(file, "slice_offset");
        foreach (adc.slice_offset[s]) $fwrite(file, " %0.6f", adc.slice_offset[s]);
        $fwrite(file, "\nslice_gain");
        foreach (adc.slice_gain[s]) $fwrite(file, " %0.6f", adc.slice_gain[s]);
        $fwrite(file, "\n");
      end
    endfunction

    function void put(logic [LANES*ADC_BITS-1:0] data, logic [4:0] slice, logic valid);
      $fwrite(file, "B %0d %0d", valid, slice);
      for (int lane = 0; lane < LANES; lane++)
        $fwrite(file, " %0d", int'(signed'(data[lane*ADC_BITS+:ADC_BITS])));
      $fwrite(file, "\nT");
      while (tx.line_indices.size() > 0) $fwrite(file, " %0d", tx.line_indices.pop_front());
      $fwrite(file, "\n");
    endfunction

    function void close();
      if (file != 0) $fclose(file);
      file = 0;
    endfunction
  endclass

  // TAP FILES

  class stg_taps_file;
    int  taps;
    int  main;
    int  pi_code;
    int  feedback;
    int  levels[4];
    int  coefficients[$];
    real weights[$];       // unquantized, 64 = 1.0
    int  tx_main;
    real tx_fir[$];

    function new(string path);
      int    file;
      string line;
      string key;
      string rest;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open tap file %s", path);
      taps = -1;
      while ($fgets(line, file) > 0) begin
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", key) != 1) continue;
        rest = line.substr(key.len(), line.len() - 1);
        case (key)
          "taps":     void'($sscanf(rest, "%d", taps));
          "main":     void'($sscanf(rest, "%d", main));
          "pi_code":  void'($sscanf(rest, "%d", pi_code));
          "feedback": void'($sscanf(rest, "%d", feedback));
          "levels":
          if ($sscanf(rest, "%d %d %d %d", levels[0], levels[1], levels[2], levels[3]) != 4)
            $fatal(1, "%s: bad levels", path);
          "coefficients": split_ints(rest, coefficients);
          "weights": split_reals(rest, weights);
          "tx_fir": begin
            real values[$];
            split_reals(rest, values);
            tx_main = int'(values.pop_front());
            tx_fir = values;
          end
          default: $fatal(1, "%s: unknown key %s", path, key);
        endcase
      end
      $fclose(file);
      if (taps <= 0 || coefficients.size() != taps || tx_fir.size() == 0)
        $fatal(1, "%s: malformed tap file", path);
    endfunction

    local function void split_reals(string text, ref real values[$]);
      int  start = 0;
      real value;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == " " || text[i] == "\n") begin
          if (i > start && $sscanf(text.substr(start, i - 1), "%f", value) == 1) values.push_back(value);
          start = i + 1;
        end
      end
    endfunction

    local function void split_ints(string text, ref int values[$]);
      real numbers[$];
      split_reals(text, numbers);
      foreach (numbers[i]) values.push_back(int'(numbers[i]));
    endfunction
  endclass

endpackage
