// Unit testbench of the input trim: random blocks, sets and resets against its bound checker.
module stg_trim_tb;
  timeunit 1ns; timeprecision 1ps;

  import stg_pkg::*;

  parameter int unsigned LANES = 16;

  localparam realtime DSP_HALF = 1.506ns;
  localparam int unsigned SEED = 32'h7a1d_5eed;
  localparam int SEGMENTS = 60;

  // DUT

  logic clk_dsp = 1'b0;
  logic rst_dsp_n = 1'b0;
  logic [4:0] in_slice = '0;
  logic agc_run = 1'b0;
  logic agc_fast = 1'b0;
  logic agc_track = 1'b0;
  logic eye_valid = 1'b0;
  logic [EYE_COUNT_W-1:0] eye_closed = '0;
  logic [VGA_W-1:0] vga_code;
  logic signal_detect;
  logic [SLICES-1:0][OFS_W-1:0] offset;

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(ADC_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) out_blk ();
  stg_set_if sets ();

  stg_trim #(
      .LANES(LANES)
  ) u_dut (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_blk       (in_blk.dst),
      .in_slice     (in_slice),
      .sets         (sets.stage),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .out_blk      (out_blk.src),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .agc_settled  (),
      .offset       (offset)
  );

  always #(DSP_HALF) clk_dsp = !clk_dsp;

  // STIMULUS STATE

  string test_name;
  int unsigned seed;
  int amplitude = 0;  // peak ADC code of the random data
  int bias = 0;  // DC offset added to every sample
  int valid_percent = 100;
  int closed_low_percent = 50;  // share of detector blocks that read an open eye

  // ACTIVITY SEEN
  // The checker does the arithmetic; these counts make sure the run exercised it.
  longint valid_outputs = 0;
  longint vga_moves = 0;
  longint detect_rises = 0;
  longint detect_falls = 0;
  longint offset_moves = 0;
  longint gated_judges = 0;
  longint idle_steps = 0;
  longint follow_steps = 0;  // TRACK steps that the band alone would not take
  logic [VGA_W-1:0] vga_last;
  logic detect_last;
  logic [SLICES-1:0][OFS_W-1:0] offset_last;

  always @(posedge clk_dsp) begin
    if (rst_dsp_n) begin
      if (out_blk.valid === 1'b1) valid_outputs++;
      if (vga_code !== vga_last) vga_moves++;
      if (signal_detect === 1'b1 && detect_last === 1'b0) detect_rises++;
      if (signal_detect === 1'b0 && detect_last === 1'b1) detect_falls++;
      if (offset !== offset_last) offset_moves++;
      if (u_dut.u_track.u_agc.gated_judge === 1'b1) gated_judges++;
      if (u_dut.u_track.u_agc.idle_step === 1'b1 && u_dut.u_track.u_agc.agc_run === 1'b1)
        idle_steps++;
      if (u_dut.u_track.u_agc.following === 1'b1 && u_dut.u_track.u_agc.step === 1'b1 &&
          u_dut.u_track.u_agc.gated_judge === 1'b1 && u_dut.u_track.u_agc.gated_high === 1'b0 &&
          u_dut.u_track.u_agc.gated_low === 1'b0)
        follow_steps++;
    end
    vga_last <= vga_code;
    detect_last <= signal_detect;
    offset_last <= offset;
  end

  // The samples follow vga_code at 0.25 dB a step, so that the AGC closes a loop
  function automatic real vga_scale();
    return 10.0 ** ((real'(vga_code) - 32.0) * 0.25 / 20.0);
  endfunction

  // Inputs change half a cycle away from the sampling edge
  always @(negedge clk_dsp) begin
    in_blk.valid <= ($urandom_range(99) < valid_percent);
    in_blk.tag <= sets.work_tag;
    in_slice <= in_slice + 5'(LANES);
    agc_run <= ($urandom_range(7) != 0);
    eye_valid <= ($urandom_range(9) != 0);
    eye_closed <= EYE_COUNT_W'((closed_low_percent > $urandom_range(99)) ?
                               $urandom_range(0, 3) : $urandom_range(0, 16));
    for (int lane = 0; lane < LANES; lane++) begin
      int sample;
      sample = bias + int'(real'(int'($urandom_range(2 * amplitude)) - amplitude) * vga_scale());
      if (sample > 63) sample = 63;
      if (sample < -64) sample = -64;
      in_blk.data[lane] <= ADC_W'(sample);
    end
  end

  // Random trim fields with short AGC windows, so that many windows end in a run
  function automatic ctrl_grp_t random_ctrl();
    ctrl_grp_t ctrl = ctrl_default(VARIANT_SR);
    for (int slice = 0; slice < SLICES; slice++) begin
      ctrl.trim_gain[slice] = GAIN_W'($urandom_range(96, 200));
    end
    ctrl.ofs_track_en = ($urandom_range(3) != 0);
    ctrl.ofs_mu = 4'($urandom_range(4, 14));
    ctrl.agc_en = ($urandom_range(3) != 0);
    ctrl.agc_ungated = ($urandom_range(4) == 0);
    ctrl.agc_window = 4'($urandom_range(0, 3));
    ctrl.agc_target = 8'($urandom_range(4, 40));
    ctrl.agc_deadband = 8'($urandom_range(0, 4));
    ctrl.sd_assert = 8'($urandom_range(2, 20));
    ctrl.sd_deassert = 8'($urandom_range(1, 20));
    return ctrl;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk_dsp);
  endtask

  // Reset of one to four cycles; the sets change only while the unit is in reset
  task automatic pulse_reset();
    @(negedge clk_dsp);
    rst_dsp_n = 1'b0;
    sets.set0.ctrl = random_ctrl();
    sets.set1.ctrl = random_ctrl();
    wait_cycles($urandom_range(1, 4));
    @(negedge clk_dsp);
    rst_dsp_n = 1'b1;
  endtask

  // One segment: a reset, then traffic of one amplitude, bias and valid rate with tag flips
  task automatic run_segment();
    amplitude = $urandom_range(0, 63);
    bias = $urandom_range(0, 16) - 8;
    valid_percent = ($urandom_range(3) == 0) ? $urandom_range(0, 100) : 100;
    closed_low_percent = ($urandom_range(3) == 0) ? 0 : $urandom_range(20, 100);
    pulse_reset();
    repeat ($urandom_range(2, 6)) begin
      wait_cycles($urandom_range(20, 400));
      @(negedge clk_dsp);
      sets.work_tag = !sets.work_tag;
      // Sequencer states: the AGC state, TRACK, or any other
      case ($urandom_range(2))
        0: {agc_fast, agc_track} = 2'b10;
        1: {agc_fast, agc_track} = 2'b01;
        default: {agc_fast, agc_track} = 2'b00;
      endcase
      if ($urandom_range(3) == 0) amplitude = $urandom_range(0, 63);
    end
  endtask

  // RUN

  initial begin
    bit passed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(SEED ^ seed));
    $display("TEST %s starting: LANES %0d, seed %0d", test_name, LANES, seed);
    sets.set0 = '0;
    sets.set1 = '0;
    sets.work_tag = 1'b0;
    in_blk.valid = 1'b0;
    in_blk.tag = 1'b0;
    in_blk.data = '0;
    case (test_name)
      "random": repeat (SEGMENTS) run_segment();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(8);

    $display("valid outputs %0d, vga_code moves %0d, signal detect rises %0d and falls %0d, offset moves %0d, gated windows judged %0d, idle steps %0d, follow steps %0d",
             valid_outputs, vga_moves, detect_rises, detect_falls, offset_moves, gated_judges,
             idle_steps, follow_steps);
    passed = valid_outputs > 0 && vga_moves > 0 && detect_rises > 0 && detect_falls > 0 &&
        offset_moves > 0 && gated_judges > 0 && idle_steps > 0 && follow_steps > 0;
    if (passed) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: the run did not exercise every trim function", test_name);
      $fatal(1, "test failed");
    end
  end

endmodule
