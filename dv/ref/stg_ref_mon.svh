// Reference model of the SNR meter, the histogram and the PRBS checker.

  // MONITOR CONSTANTS

  localparam int unsigned HIST_MAX = 65535;
  localparam int unsigned PRBS_MEMORY = 31;  // received bits kept from the previous block
  localparam longint SUM_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam longint PRBS_ERRORS_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam longint PRBS_BITS_MAX = 64'h0000_FFFF_FFFF_FFFF;
  localparam int MON_HISTORY = 8192;  // edges of monitor status kept
  localparam int HIT_HISTORY = 4096;  // histogram hits kept for read bounds

  typedef struct packed {
    logic [31:0] prbs_errors;
    logic [47:0] prbs_bits;
    logic        prbs_sync;
    logic [31:0] snr_signal;
    logic [31:0] snr_error;
  } mon_status_t;

  typedef struct {
    longint number;
    int     bin;
  } hist_hit_t;

  typedef struct {
    longint number;
    longint errors;
    bit     raise;
  } prbs_count_t;

  // HISTOGRAM BIN

  function automatic int hist_bin(int y0, int y1, int first_slice, bit mode);
    int column;
    int row;
    column = (y1 + 128) >> 3;
    row = mode ? ((first_slice + 1) % SLICES) >> 1 : (y0 + 128) >> 4;
    return row * HIST_COLUMNS + column;
  endfunction

  // PRBS SEQUENCES

  // b[i] = b[i - length] ^ b[i - tap]
  function automatic void prbs_lags(input logic [1:0] poly, output int length, output int tap);
    case (poly)
      2'd0: begin
        length = 7;
        tap = 6;
      end
      2'd1: begin
        length = 15;
        tap = 14;
      end
      default: begin
        length = 31;
        tap = 28;
      end
    endcase
  endfunction

  // Continues the seed (oldest bit first) by count bits under the recurrence
  function automatic void prbs_continue(input bit seed[PRBS_MEMORY], input logic [1:0] poly,
                                        input int count, output bit expected[]);
    bit stream[];
    int length;
    int tap;
    prbs_lags(poly, length, tap);
    stream = new[PRBS_MEMORY + count];
    for (int i = 0; i < PRBS_MEMORY; i++) stream[i] = seed[i];
    for (int i = PRBS_MEMORY; i < PRBS_MEMORY + count; i++)
      stream[i] = stream[i-length] ^ stream[i-tap];
    expected = new[count];
    for (int i = 0; i < count; i++) expected[i] = stream[PRBS_MEMORY+i];
  endfunction

  typedef class stg_ref_model;

  // MONITOR MODEL

  // Stepped by the top model after every DSP edge. Each monitor takes its block at the edge on
  // which the specification makes the block's effect visible, so status[number] is the monitor
  // status after the edge that captured block number.
  class stg_ref_mon #(
      int unsigned LANES = 160,
      variant_e VARIANT = VARIANT_LR
  );
    localparam int LAT_F = int'(LAT_IN + LAT_TRIM + lat_ffe(VARIANT, LANES));
    localparam int LAT_S = LAT_F + int'(LAT_SLICER);
    localparam int LAT_D = int'(lat_data(VARIANT, LANES));
    localparam int HIST_DELAY = LAT_F + 2;
    localparam int SNR_DELAY = LAT_S + 2;
    localparam int SYNC_DELAY = LAT_D - 1;
    localparam int COUNT_DELAY = LAT_D + 1;
    localparam int BITS = 2 * LANES;

    // SNR meter
    longint snr_blocks;
    longint snr_sum_signal;
    longint snr_sum_error;
    longint snr_windows;

    // Histogram
    bit hist_counting;
    int hist[HIST_BINS];
    hist_hit_t hits[$];
    longint hist_samples;

    // PRBS checker
    bit prbs_sync;
    bit generator[PRBS_MEMORY];
    bit last_bits[PRBS_MEMORY];
    bit last_valid;
    bit loss_1;  // block j - 1 lost sync
    bit loss_2;  // block j - 2 lost sync
    prbs_count_t counts[$];
    longint prbs_checked_blocks;
    longint prbs_acquired;
    longint prbs_lost;

    // Visible status and events, by the number of the block captured on the edge
    mon_status_t status;
    mon_status_t history[longint];
    longint prbs_events[$];
    longint hist_full_events[$];
    longint los_events[$];
    longint lol_events[$];
    bit last_lock;
    bit last_signal_detect;

    function new();
      dsp_reset();
    endfunction

    function void dsp_reset();
      snr_blocks = 0;
      snr_sum_signal = 0;
      snr_sum_error = 0;
      snr_windows = 0;
      hist_counting = 1'b0;
      hits.delete();
      prbs_sync = 1'b0;
      for (int i = 0; i < PRBS_MEMORY; i++) begin
        generator[i] = 1'b0;
        last_bits[i] = 1'b0;
      end
      last_valid = 1'b0;
      loss_1 = 1'b0;
      loss_2 = 1'b0;
      counts.delete();
      status = '0;
      history.delete();
      last_lock = 1'b0;
      last_signal_detect = 1'b0;
    endfunction

    // COMMANDS, APPLIED BY THE TEST WHILE NO BLOCK IS IN FLIGHT

    function void hist_run();
      for (int bin = 0; bin < HIST_BINS; bin++) hist[bin] = 0;
      hits.delete();
      hist_samples = 0;
      hist_counting = 1'b1;
    endfunction

    function void hist_stop();
      hist_counting = 1'b0;
    endfunction

    function void prbs_clear();
      status.prbs_errors = '0;
      status.prbs_bits = '0;
    endfunction

    // ONE EDGE

    function void step(stg_ref_model#(LANES, VARIANT) model, longint number);
      stg_ref_block block;
      stg_ref_block previous;
      block = model.get(number - HIST_DELAY);
      hist_take(number, block, model.set_of(block));
      block = model.get(number - SNR_DELAY);
      snr_take(block, model.set_of(block));
      block = model.get(number - SYNC_DELAY);
      previous = model.get(number - SYNC_DELAY - 1);
      prbs_take(number, block, previous, model.set_of(block));
      prbs_count(number);

      // Loss of signal and loss of lock
      if (last_signal_detect && !model.agc.signal_detect) los_events.push_back(number);
      if (last_lock && !model.lock.lock) lol_events.push_back(number);
      last_signal_detect = model.agc.signal_detect;
      last_lock = model.lock.lock;

      history[number] = status;
      if (history.exists(number - MON_HISTORY)) history.delete(number - MON_HISTORY);
    endfunction

    // HISTOGRAM

    function void hist_take(longint number, stg_ref_block block, set_t set);
      hist_hit_t hit;
      if (!hist_counting || !block.ffe_valid) return;
      hit.number = number;
      hit.bin = hist_bin(block.y[0], block.y[1], block.first_slice, set.ctrl.hist_mode);
      if (hist[hit.bin] < HIST_MAX) hist[hit.bin]++;
      if (hist[hit.bin] == HIST_MAX) hist_full_events.push_back(number);
      hist_samples++;
      hits.push_back(hit);
      if (hits.size() > HIT_HISTORY) void'(hits.pop_front());
    endfunction

    // Count of a bin after the edge of block number, for the hits still kept
    function int hist_at(int bin, longint number);
      int count;
      count = hist[bin];
      for (int i = hits.size() - 1; i >= 0 && hits[i].number > number; i--) begin
        if (hits[i].bin == bin) count--;
      end
      return (count < 0) ? 0 : count;
    endfunction

    // Saturation can hide later hits, so a bound is only exact below the limit
    function longint hist_oldest_hit();
      return (hits.size() == 0) ? -1 : hits[0].number;
    endfunction

    // SNR METER

    function void snr_take(stg_ref_block block, set_t set);
      longint signal;
      longint error;
      int first;
      if (!block.slicer_valid) return;
      signal = 0;
      error  = 0;
      first  = ref_obs_first(LANES);
      for (int lane = first; lane < first + REF_OBS_LANES; lane++) begin
        signal += longint'(block.y[lane]) * block.y[lane];
        error  += longint'(block.slicer_err[lane]) * block.slicer_err[lane];
      end
      snr_sum_signal = clamp(snr_sum_signal + signal, 0, SUM_MAX);
      snr_sum_error = clamp(snr_sum_error + error, 0, SUM_MAX);
      if (snr_blocks >= (longint'(1) <<< set.ctrl.snr_window) - 1) begin
        status.snr_signal = 32'(snr_sum_signal);
        status.snr_error = 32'(snr_sum_error);
        snr_sum_signal = 0;
        snr_sum_error = 0;
        snr_blocks = 0;
        snr_windows++;
      end else begin
        snr_blocks++;
      end
    endfunction

    // PRBS CHECKER

    // Decoded bits of a block in transmit order, before the lane and bit order options
    function void transmit_bits(input stg_ref_block block, input stg_ref_block previous,
                                input set_t set, output bit bits[]);
      ctrl_grp_t ctrl;
      int sym_carry;
      int gray[];
      bit rel[];
      ctrl = set.ctrl;
      ctrl.lane_rev = 1'b0;
      ctrl.bit_swap = 1'b0;
      sym_carry = previous.source_valid ? previous.source_sym[LANES-1] : 0;
      decode_block(block.source_sym, block.source_flag, ctrl, sym_carry, 1'b0, 1'b0, gray, rel);
      bits = new[BITS];
      for (int lane = 0; lane < LANES; lane++) begin
        bits[2*lane]   = gray[lane][1];
        bits[2*lane+1] = gray[lane][0];
      end
    endfunction

    function void prbs_take(longint number, stg_ref_block block, stg_ref_block previous,
                            set_t set);
      bit received[];
      bit expected[];
      bit seed[PRBS_MEMORY];
      int errors;
      bit enable;
      bit checked;
      bit acquire;
      bit loss;
      prbs_count_t count;
      transmit_bits(block, previous, set, received);
      enable = set.ctrl.prbs_en;
      seed = prbs_sync ? generator : last_bits;
      prbs_continue(seed, set.ctrl.prbs_poly, BITS, expected);
      errors = 0;
      for (int i = 0; i < BITS; i++) errors += int'(received[i] != expected[i]);
      checked = enable && block.out_valid && prbs_sync;
      acquire = enable && block.out_valid && !prbs_sync && last_valid && errors == 0;
      loss = checked && errors >= PRBS_LOSS_ERRORS;

      for (int i = 0; i < PRBS_MEMORY; i++) begin
        generator[i] = expected[BITS-PRBS_MEMORY+i];
        last_bits[i] = received[BITS-PRBS_MEMORY+i];
      end
      last_valid = block.out_valid;
      if (!enable) prbs_sync = 1'b0;
      else if (loss_2) prbs_sync = 1'b0;
      else if (acquire) prbs_sync = 1'b1;
      if (acquire) prbs_acquired++;
      if (loss) prbs_lost++;
      loss_2 = loss_1;
      loss_1 = loss;
      status.prbs_sync = prbs_sync;

      if (checked) begin
        count.number = number + COUNT_DELAY - SYNC_DELAY;
        count.errors = errors;
        count.raise = errors != 0;
        counts.push_back(count);
        prbs_checked_blocks++;
      end
    endfunction

    // Checked blocks reach the counters two edges after the sync flag
    function void prbs_count(longint number);
      while (counts.size() > 0 && counts[0].number <= number) begin
        prbs_count_t count;
        count = counts.pop_front();
        status.prbs_errors = 32'(clamp(longint'(status.prbs_errors) + count.errors, 0,
                                       PRBS_ERRORS_MAX));
        status.prbs_bits = 48'(clamp(longint'(status.prbs_bits) + BITS, 0, PRBS_BITS_MAX));
        if (count.raise) prbs_events.push_back(number);
      end
    endfunction

    // SNAPSHOT MATCH

    // Latest edge in first .. last whose status equals the snapshot, or -1
    function longint snapshot_edge(mon_status_t seen, longint first, longint last);
      for (longint number = last; number >= first; number--) begin
        if (history.exists(number) && snapshot_equal(history[number], seen)) return number;
      end
      return -1;
    endfunction

    // The registers hold bits 47:16 of the bit counter
    function bit snapshot_equal(mon_status_t expected, mon_status_t seen);
      return expected.prbs_errors == seen.prbs_errors &&
          expected.prbs_bits[47:16] == seen.prbs_bits[47:16] &&
          expected.prbs_sync == seen.prbs_sync && expected.snr_signal == seen.snr_signal &&
          expected.snr_error == seen.snr_error;
    endfunction

    function mon_status_t status_at(longint number);
      if (history.exists(number)) return history[number];
      return status;
    endfunction

    function int events_between(ref longint edges[$], input longint first, input longint last);
      int found;
      found = 0;
      foreach (edges[i]) if (edges[i] >= first && edges[i] <= last) found++;
      return found;
    endfunction
  endclass
