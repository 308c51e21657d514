module stg_top_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_pkg::*;
  import stg_tb_pkg::*;
  import stg_ref_pkg::*;

  parameter int LANES = 32;
  parameter variant_e VARIANT = VARIANT_SR;

  localparam realtime DSP_HALF = 1.506ns;
  localparam realtime APB_HALF = 2.5ns;
  localparam int PI_LATENCY = 4;  // DSP cycles from pi_code to the sampling phase
  localparam int NT = int'(ntaps(VARIANT));
  localparam int SPAN = (NT - 1 + LANES - 1) / LANES;  // FFE lookahead B in blocks
  localparam int HISTORY = 96;  // input blocks kept for latency and validity checks
  localparam int LATENCY_SEARCH = 40;

  // Direct source levels in ADC codes, also programmed as L[0..3]
  localparam int DIRECT_LEVEL[4] = '{-48, -16, 16, 48};
  localparam int STEP_ERROR = 4;  // detector step added to lanes 1 and 2 of every four

  typedef logic [LANES*ADC_W-1:0] adc_block_t;
  typedef logic [2*LANES-1:0] rx_block_t;

  typedef enum {
    SOURCE_IDLE,
    SOURCE_CHANNEL,
    SOURCE_DIRECT
  } source_e;

  // Frequency-path step and gear of one loop update, checked two edges later
  typedef struct {
    bit  manual;
    int  limit;   // allowed distance from the frequency-path step, in codes
    int  fstep;   // floor(theta + f) - floor(theta)
    real freq;    // codes per cycle
  } loop_update_t;

  // LATENCIES OF THE SPECIFICATION

  function automatic int spec_data_latency();
    if (VARIANT == VARIANT_LR) return (LANES == 16) ? 23 : 22;
    return 12;
  endfunction

  // input 1, trim 2, FFE B + 4 (LR) or B + 3 (SR), slicer 3, detector 3, loop 1, output 1
  function automatic int spec_loop_latency();
    return 1 + 2 + SPAN + ((VARIANT == VARIANT_LR) ? 4 : 3) + 3 + 3 + 1 + 1;
  endfunction

  function automatic int data_limit();
    return (VARIANT == VARIANT_LR) ? 28 : 14;
  endfunction

  localparam int LOOP_LIMIT = 20;

  // CLOCKS

  logic clk_dsp = 1'b0;
  logic pclk = 1'b0;
  bit   pclk_run = 1'b1;

  int   apb_edges = 0;

  always #(DSP_HALF) clk_dsp = !clk_dsp;

  always @(posedge pclk) apb_edges++;

  // A stopped pclk stays low and restarts with a rising edge
  initial
    forever begin
      #(APB_HALF);
      if (pclk_run || pclk) pclk = !pclk;
    end

  // DEVICE UNDER TEST

  logic                    rst_dsp_n = 1'b0;
  adc_block_t              adc_data = '0;
  logic       [       4:0] adc_slice = '0;
  logic                    adc_valid = 1'b0;
  logic       [  PI_W-1:0] pi_code;
  logic       [ VGA_W-1:0] vga_code;
  logic       [CTLE_W-1:0] ctle_code;
  rx_block_t               rx_data;
  logic                    rx_valid;
  logic       [ LANES-1:0] rx_reliability;
  logic                    irq;
  logic                    core_flip;
  logic                    core_in_tag;
  logic                    core_start;
  coef_grp_t               core_coef;  // working set of the design, not of the model
  set_t                    core_work_set;
  seq_state_e              core_seq_state;

  stg_apb_if apb (.pclk(pclk));

  if (VARIANT == VARIANT_LR) begin : g_lr
    stg_pam4rx_lr #(
        .LANES(LANES)
    ) u_dut (
        .clk_dsp       (clk_dsp),
        .rst_dsp_n     (rst_dsp_n),
        .pclk          (pclk),
        .presetn       (apb.presetn),
        .paddr         (apb.paddr),
        .psel          (apb.psel),
        .penable       (apb.penable),
        .pwrite        (apb.pwrite),
        .pwdata        (apb.pwdata),
        .pstrb         (apb.pstrb),
        .pprot         (apb.pprot),
        .prdata        (apb.prdata),
        .pready        (apb.pready),
        .pslverr       (apb.pslverr),
        .irq           (irq),
        .adc_data      (adc_data),
        .adc_slice     (adc_slice),
        .adc_valid     (adc_valid),
        .pi_code       (pi_code),
        .vga_code      (vga_code),
        .ctle_code     (ctle_code),
        .rx_data       (rx_data),
        .rx_valid      (rx_valid),
        .rx_reliability(rx_reliability)
    );
    assign core_flip = u_dut.u_core.flip;
    assign core_in_tag = u_dut.u_core.in_tag;
    assign core_start = u_dut.u_core.cmd_pulse[CMD_START];
    assign core_coef = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1.coef :
        u_dut.u_core.sets.set0.coef;
    assign core_work_set = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1 :
        u_dut.u_core.sets.set0;
    assign core_seq_state = u_dut.u_core.seq_state;
  end else begin : g_sr
    stg_pam4rx_sr #(
        .LANES(LANES)
    ) u_dut (
        .clk_dsp  (clk_dsp),
        .rst_dsp_n(rst_dsp_n),
        .pclk     (pclk),
        .presetn  (apb.presetn),
        .paddr    (apb.paddr),
        .psel     (apb.psel),
        .penable  (apb.penable),
        .pwrite   (apb.pwrite),
        .pwdata   (apb.pwdata),
        .pstrb    (apb.pstrb),
        .pprot    (apb.pprot),
        .prdata   (apb.prdata),
        .pready   (apb.pready),
        .pslverr  (apb.pslverr),
        .irq      (irq),
        .adc_data (adc_data),
        .adc_slice(adc_slice),
        .adc_valid(adc_valid),
        .pi_code  (pi_code),
        .vga_code (vga_code),
        .ctle_code(ctle_code),
        .rx_data  (rx_data),
        .rx_valid (rx_valid)
    );
    assign rx_reliability = '0;
    assign core_flip = u_dut.u_core.flip;
    assign core_in_tag = u_dut.u_core.in_tag;
    assign core_start = u_dut.u_core.cmd_pulse[CMD_START];
    assign core_coef = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1.coef :
        u_dut.u_core.sets.set0.coef;
    assign core_work_set = u_dut.u_core.sets.work_tag ? u_dut.u_core.sets.set1 :
        u_dut.u_core.sets.set0;
    assign core_seq_state = u_dut.u_core.seq_state;
  end

  // ENVIRONMENT

  string                          test_name;
  longint unsigned                seed;
  stg_tx_model                    tx;
  stg_channel_model               channel;
  stg_pi_model                    pi;
  stg_adc_model #(LANES)          adc;
  stg_pcs_sink #(LANES)           sink;
  stg_ref_model #(LANES, VARIANT) model;
  stg_rng                         direct_rng;

  // RESULTS

  int                             failures = 0;
  string                          first_failure = "";

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    if (failures <= 10) $display("[%0d] check failed: %s", cycle, reason);
  endfunction

  function automatic void expect_that(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  // CYCLE ENGINE STATE

  longint cycle = 0;  // rising clk_dsp edges so far
  source_e source = SOURCE_IDLE;
  bit dsp_reset_hold = 1'b1;
  bit drop_next = 1'b0;
  bit step_next = 1'b0;
  longint step_edge = -1;  // capture edge of the last detector step block
  longint flips_seen = 0;
  longint last_flip_edge = -1;
  bit valid_at[longint];
  int direct_symbols[longint][];

  // Output options of the working set, for the bench's own expectations
  bit cfg_precode = 1'b0;
  bit cfg_lane_rev = 1'b0;
  bit cfg_bit_swap = 1'b0;
  bit cfg_mlse = 1'b0;

  // Model comparison
  bit model_on = 1'b0;
  bit model_live = 1'b0;
  longint model_checked = 0;
  longint model_mismatches = 0;
  loop_update_t loop_updates[$];
  longint starts_written = 0;  // CMD START writes made for the model
  longint starts_taken = 0;  // START pulses of the design passed to the model

  // Phase code
  bit pi_known = 1'b0;
  logic [PI_W-1:0] pi_last;
  longint pi_unwrapped = 0;
  longint pi_change_edge = -1;
  int pi_change_step = 0;
  longint bound_checked = 0;
  longint bound_violations = 0;
  int pi_history[longint];

  // Phase wander against the channel drift, and net of the model's frequency path
  bit wander_on = 1'b0;
  real wander_rate = 0.0;  // codes per cycle
  real wander = 0.0;
  real wander_peak = 0.0;
  real net_wander = 0.0;
  real net_wander_peak = 0.0;

  // Latency search on the direct source
  bit latency_on = 1'b0;
  int latencies[$];

  // Valid table check
  bit valid_check_on = 1'b0;
  longint valid_checked = 0;
  longint valid_wrong = 0;
  longint invalid_outputs = 0;

  longint watchdog_limit = 100000;
  bit trace_loop = 1'b0;
  bit trace_agc = 1'b0;

  // BLOCK SOURCES

  function automatic int step_symbol(int lane);
    return (lane % 4 < 2) ? 3 : 0;
  endfunction

  // Random symbols on the exact levels; a step block adds a known detector output
  function automatic void direct_block(output adc_block_t data);
    int symbols[] = new[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      int sample;
      symbols[lane] = step_next ? step_symbol(lane) : direct_rng.below(4);
      sample = DIRECT_LEVEL[symbols[lane]];
      if (step_next && (lane % 4 == 1 || lane % 4 == 2)) sample += STEP_ERROR;
      data[lane*ADC_W+:ADC_W] = ADC_W'(sample);
    end
    direct_symbols[cycle+1] = symbols;
    if (step_next) step_edge = cycle + 1;
    step_next = 1'b0;
  endfunction

  function automatic void next_block(output adc_block_t data, output logic [4:0] slice,
                                     output logic valid);
    data  = '0;
    slice = '0;
    valid = 1'b0;
    case (source)
      SOURCE_CHANNEL: adc.next_block(pi_code, vga_code, ctle_code, drop_next, data, slice, valid);
      SOURCE_DIRECT: begin
        direct_block(data);
        slice = 5'(cycle * LANES);
        valid = !drop_next;
        if (drop_next) data = '0;
      end
      default: ;
    endcase
    drop_next = 1'b0;
  endfunction

  // EXPECTED OUTPUT OF THE DIRECT SOURCE

  function automatic rx_block_t direct_expected(longint block);
    /*verilator no_inline_task*/
    rx_block_t expected;
    int previous = direct_symbols[block-1][LANES-1];
    for (int lane = 0; lane < LANES; lane++) begin
      int       level = direct_symbols[block][lane];
      int       coded = cfg_precode ? (level + previous) % 4 : level;
      bit [1:0] bits = index_to_gray(coded);
      int       out_lane = cfg_lane_rev ? LANES - 1 - lane : lane;
      if (cfg_bit_swap) bits = {bits[0], bits[1]};
      expected[2*out_lane+:2] = bits;
      previous = level;
    end
    return expected;
  endfunction

  // Latency of the output block, -1 when no input block matches, -2 when several do
  function automatic int find_latency();
    /*verilator no_inline_task*/
    int found = -1;
    for (int latency = 1; latency <= LATENCY_SEARCH; latency++) begin
      longint block = cycle - latency + 1;
      if (!direct_symbols.exists(block) || !direct_symbols.exists(block - 1)) continue;
      if (rx_data === direct_expected(block)) found = (found == -1) ? latency : -2;
    end
    return found;
  endfunction

  // VALID TABLE

  function automatic bit input_valid(longint block);
    return valid_at.exists(block) ? valid_at[block] : 1'b0;
  endfunction

  function automatic bit ffe_valid(longint block);
    for (longint other = block - SPAN; other <= block + SPAN; other++)
    if (!input_valid(other)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit source_valid(longint block);
    if (VARIANT == VARIANT_LR && cfg_mlse)
      return ffe_valid(block - 1) && ffe_valid(block) && ffe_valid(block + 1);
    return ffe_valid(block - 1) && ffe_valid(block);
  endfunction

  function automatic bit output_valid(longint block);
    return source_valid(block) && (!cfg_precode || source_valid(block - 1));
  endfunction

  // OUTPUT CHECKS

  function automatic void check_loop_step();
    int delta;
    loop_update_t update;
    if (!pi_known || $isunknown(pi_code)) return;
    delta = int'(signed'(PI_W'(pi_code - pi_last)));
    pi_unwrapped += longint'(delta);
    if (wander_on) begin
      wander += real'(delta) - wander_rate;
      if (wander > wander_peak) wander_peak = wander;
      if (-wander > wander_peak) wander_peak = -wander;
    end
    if (delta != 0) begin
      pi_change_edge = cycle;
      pi_change_step = delta;
      if (trace_loop) $display("[%0d] pi_code %0d step %0d", cycle, pi_code, delta);
    end
    if (loop_updates.size() < 2) return;
    update = loop_updates.pop_front();

    // The frequency-path step comes from the model, so it means nothing once the model disagrees
    if (model_mismatches != 0) return;
    bound_checked++;
    if (update.manual ? (delta > 1 || delta < -1) :
        (delta - update.fstep > update.limit || update.fstep - delta > update.limit)) begin
      bound_violations++;
      fail($sformatf(
           "pi_code step %0d with frequency-path step %0d, %s limit %0d",
           delta,
           update.fstep,
           update.manual ? "manual" : "loop",
           update.manual ? 1 : update.limit
           ));
    end
    if (wander_on) begin
      net_wander += real'(delta) - update.freq;
      if (net_wander > net_wander_peak) net_wander_peak = net_wander;
      if (-net_wander > net_wander_peak) net_wander_peak = -net_wander;
    end
  endfunction

  function automatic void observe();
    string report;
    check_loop_step();
    pi_known = !$isunknown(pi_code);
    pi_last = pi_code;
    pi_history[cycle] = int'(pi_code);
    if (pi_history.exists(cycle - 4 * HISTORY)) pi_history.delete(cycle - 4 * HISTORY);

    if (model_on && model_live) begin
      model_checked++;
      if (!model.compare(cycle, rx_data, rx_valid, rx_reliability, pi_code, vga_code, report)) begin
        model_mismatches++;
      end else if (core_in_tag !== model.exp_in_tag) begin
        report = $sformatf("cycle %0d in_tag: expected %0d seen %0d", cycle, model.exp_in_tag,
                           core_in_tag);
        model_mismatches++;
      end else if (ctle_code !== model.exp_ctle_code) begin
        report = $sformatf("cycle %0d ctle_code: expected %0d seen %0d", cycle, model.exp_ctle_code,
                           ctle_code);
        model_mismatches++;
      end else begin
        report = "";
      end
      if (report != "" && model_mismatches == 1) fail({"reference model: ", report});
    end

    if (trace_agc && model_on && model_live) trace_agc_cycle();

    if (sink != null) sink.put(rx_data, rx_valid, rx_reliability);

    if (valid_check_on) begin
      bit expected = output_valid(cycle - spec_data_latency() + 1);
      valid_checked++;
      if (rx_valid !== expected) begin
        valid_wrong++;
        fail($sformatf(
             "rx_valid %b, valid table gives %b for the block captured on edge %0d",
             rx_valid,
             expected,
             cycle - spec_data_latency() + 1
             ));
      end
      if (rx_valid !== 1'b1) invalid_outputs++;
    end

    if (latency_on && rx_valid === 1'b1) latencies.push_back(find_latency());
  endfunction

  // With +trace_agc, one line per window end, restart or gain change of the model's AGC
  int trace_model_vga = -1;
  int trace_rtl_vga = -1;
  int trace_gated_count = 0;

  function automatic void trace_agc_cycle();
    bit show;
    show = model.agc.count == 0 || int'(model.agc.vga_code) != trace_model_vga ||
        int'(vga_code) != trace_rtl_vga ||
        (model.agc.gated_count == 0 && trace_gated_count != 0);
    if (show)
      $display("AGC [%0d] model vga %0d rtl vga %0d, mean %0d, gated %0d blocks sum %0d mean %0d, idle %0d, skip %0d, converging %0d, run %0d fast %0d track %0d",
               cycle, model.agc.vga_code, vga_code, model.agc.mean, model.agc.gated_count,
               model.agc.gated_total, model.agc.gated_mean, model.agc.idle, model.agc.skip,
               model.agc.converging, model.agc_run, model.agc_fast, model.agc_track);
    trace_model_vga = int'(model.agc.vga_code);
    trace_rtl_vga = int'(vga_code);
    trace_gated_count = int'(model.agc.gated_count);
  endfunction

  // The command crossing varies by a cycle with the phase of the two clocks, so the model takes
  // START on the edge at which the design's sequencer does
  function automatic void take_start();
    if (starts_taken == starts_written) fail("START pulse without a CMD START write");
    else starts_taken++;
    model.seq.start();
  endfunction

  // Model step for the coming edge and the loop update it implies
  function automatic void feed_model(adc_block_t data, logic [4:0] slice, logic valid, logic flip);
    loop_state_t  earlier;
    loop_update_t update;
    set_t         loop_set;
    longint       theta;
    longint       freq;
    if (!model_on) return;
    model_live = 1'b1;
    if (dsp_reset_hold) begin
      model.dsp_reset();
      loop_updates.delete();
      return;
    end
    earlier = model.loop;
    model.step(data, slice, valid, flip === 1'b1);
    loop_set = model.set_of(model.get(model.index - 1 - longint'(spec_loop_latency()) + 2));
    theta = longint'(earlier.theta);
    freq = longint'(earlier.freq);
    update.manual = loop_set.ctrl.cdr_manual;
    update.limit = (int'(loop_set.gear.pmax) + 15) / 16;
    update.fstep = int'(((theta + freq) >>> PHASE_FRAC) - (theta >>> PHASE_FRAC));
    update.freq = update.manual ? 0.0 : real'(freq) / 65536.0;
    if (trace_loop && model.get(model.index - 1 - longint'(spec_loop_latency()) + 2).pd_in != 0)
      $display(
          "[%0d] model loop: pd_in %0d, f %0d",
          cycle + 1,
          model.get(
              model.index - 1 - longint'(spec_loop_latency()) + 2
          ).pd_in,
          freq
      );
    loop_updates.push_back(update);
  endfunction

  function automatic void dsp_cycle();
    adc_block_t       data;
    logic       [4:0] slice;
    logic             valid;
    logic             flip;
    cycle++;
    flip = core_flip;
    if (flip === 1'b1) begin
      flips_seen++;
      last_flip_edge = cycle + 1;
    end
    observe();
    record_cycle();
    if (core_start === 1'b1 && model_on && !dsp_reset_hold) take_start();

    next_block(data, slice, valid);
    adc_data = data;
    adc_slice = slice;
    adc_valid = valid;
    rst_dsp_n = !dsp_reset_hold;
    valid_at[cycle+1] = valid && !dsp_reset_hold;
    if (valid_at.exists(cycle - HISTORY)) valid_at.delete(cycle - HISTORY);
    if (direct_symbols.exists(cycle - HISTORY)) direct_symbols.delete(cycle - HISTORY);
    feed_model(data, slice, valid, flip);
  endfunction

  // Outputs are read and inputs driven half a cycle away from the sampling edge
  always @(negedge clk_dsp) dsp_cycle();

  // RECORDING FOR THE GATE-LEVEL REPLAY
  // With +record=<prefix> the first +record_cycles DSP cycles are written out: every change of
  // the design's inputs and pclk with its time in ps (<prefix>.in), and on every cycle the
  // values the model expects and the APB outputs of the design (<prefix>.exp).
  string record_prefix = "";
  int record_inputs = 0;
  int record_expected = 0;
  longint record_cycles = 4000;

  initial begin
    if ($value$plusargs("record=%s", record_prefix)) begin
      void'($value$plusargs("record_cycles=%d", record_cycles));
      record_inputs   = $fopen({record_prefix, ".in"}, "w");
      record_expected = $fopen({record_prefix, ".exp"}, "w");
      if (record_inputs == 0 || record_expected == 0) $fatal(1, "cannot open %s.*", record_prefix);
      // Every input once, after the values set at time 0 and before the first clock edge
      #1ps record_input_change();
    end
  end

  function automatic void record_input_change();
    if (record_inputs == 0) return;
    $fwrite(record_inputs, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
            longint'($realtime * 1000.0), pclk, rst_dsp_n, apb.presetn, apb.paddr, apb.psel,
            apb.penable, apb.pwrite, apb.pwdata, apb.pstrb, apb.pprot, adc_data, adc_slice,
            adc_valid);
  endfunction

  always
    @(pclk, rst_dsp_n, apb.presetn, apb.paddr, apb.psel, apb.penable, apb.pwrite, apb.pwdata,
      apb.pstrb, apb.pprot, adc_data, adc_slice, adc_valid)
    record_input_change();

  function automatic void record_cycle();
    bit checked = model_on && model_live;
    if (record_expected == 0) return;
    $fwrite(record_expected, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h\n", cycle, checked,
            checked ? model.exp_rx_valid : 1'b0, checked ? model.exp_rx_data : '0,
            checked ? model.exp_rx_reliability : '0, checked ? model.exp_pi_code : '0,
            checked ? model.exp_vga_code : '0, checked ? model.exp_ctle_code : '0,
            checked ? model.exp_in_tag : 1'b0, core_work_set.mlse.enable, irq, apb.pready,
            apb.pslverr, apb.prdata);
    if (cycle >= record_cycles) begin
      $fclose(record_inputs);
      $fclose(record_expected);
      record_inputs   = 0;
      record_expected = 0;
    end
  endfunction

  always @(posedge clk_dsp)
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      finish_test();
    end

  `include "stg_top_env.svh"
  `include "stg_top_tests_ser.svh"
  `include "stg_top_tests.svh"
  `include "stg_top_tests_cdr.svh"
  `include "stg_top_tests_adapt.svh"
  `include "stg_top_tests_mon.svh"
  `include "stg_top_tests_mlse.svh"
  `include "stg_top_tests_inservice.svh"
  `include "stg_top_tests_seq.svh"
  `include "stg_top_tests_seq_exits.svh"
  `include "stg_top_tests_channels.svh"
  `include "stg_top_tests_track_noise.svh"
  `include "stg_top_tests_agc_step.svh"
  `include "stg_top_tests_freq_step.svh"

  // RUN

  initial begin
    bit found;
    apb.presetn = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sr_prbs31";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_loop = $test$plusargs("trace_loop");
    trace_agc = $test$plusargs("trace_agc");
    $display("TEST %s starting: variant %s, LANES %0d, seed %0d", test_name,
             (VARIANT == VARIANT_LR) ? "LR" : "SR", LANES, seed);
    run_seq_test(test_name, found);
    if (!found) run_seq_exit_test(test_name, found);
    if (!found) run_channel_test(test_name, found);
    if (!found) run_inservice_test(test_name, found);
    if (!found) run_track_noise_test(test_name, found);
    if (!found) run_agc_step_test(test_name, found);
    if (!found) run_freq_step_test(test_name, found);
    if (!found) run_test(test_name);
    finish_test();
  end

endmodule
