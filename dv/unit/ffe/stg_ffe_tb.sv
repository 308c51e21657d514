// Unit testbench of the FFE against the reference model.
module stg_ffe_tb;
  import stg_pkg::*;
  import stg_ref_pkg::*;

  parameter int unsigned LANES = 16;
  parameter variant_e VARIANT = VARIANT_LR;

  localparam int SPAN = int'(ffe_span(VARIANT, LANES));
  localparam int LATENCY = int'(lat_ffe(VARIANT, LANES));
  localparam int TAPS = int'(ntaps(VARIANT));
  localparam int RESET_QUIET = SPAN + LATENCY;  // invalid outputs after a reset edge
  localparam int SEGMENT = LATENCY + SPAN + 3;  // blocks per shape in the sweep
  localparam int HISTORY_DEPTH = 64;
  localparam int unsigned SEED = 32'h0ffe_5eed;

  // BENCH RECORDS

  class stg_ffe_record;
    bit valid;
    bit tag;
    int data[];
    set_t set;
    bit expect_valid;
    int expect_y[];
  endclass

  // DUT

  logic clk_dsp;
  logic rst_dsp_n;
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) out_blk ();
  stg_set_if sets ();

  stg_ffe #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) dut (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk(in_blk),
      .sets(sets),
      .out_blk(out_blk)
  );

  initial begin
    clk_dsp = 1'b0;
    forever #5 clk_dsp = !clk_dsp;
  end

  // SCOREBOARD STATE

  string test_name;
  string failure;
  longint edge_count;
  longint last_reset_edge;
  longint last_tag_block[2];
  stg_ffe_record history[longint];
  set_t drive_set[2];
  int checked_blocks;
  int checked_invalid;
  int shape_checked[int];

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
  endfunction

  always @(posedge clk_dsp) begin
    edge_count <= edge_count + 1;
    if (!rst_dsp_n) last_reset_edge <= edge_count + 1;
  end

  // Outputs stay invalid while blocks from before a reset could still be in flight
  assert property (@(posedge clk_dsp) !rst_dsp_n |=> !out_blk.valid [* RESET_QUIET])
  else
    fail($sformatf("edge %0d: valid output within %0d cycles of a reset", edge_count, RESET_QUIET));

  // STIMULUS HELPERS

  function automatic int random_sample(int rail_percent);
    if ($urandom_range(0, 99) < rail_percent) return ($urandom_range(0, 1) == 1) ? 127 : -128;
    return $signed(8'($urandom));
  endfunction

  function automatic set_t random_set(int ntap, int main, int rail_percent);
    set_t set;
    set = set_default(VARIANT);
    for (int j = 0; j < NT_MAX; j++) begin
      if ($urandom_range(0, 99) < rail_percent) begin
        set.coef.ffe[j] = ($urandom_range(0, 1) == 1) ? 9'sd255 : -9'sd256;
      end else begin
        set.coef.ffe[j] = COEF_W'($urandom);
      end
    end
    set.coef.feedback = FB_W'($urandom);
    set.coef.level = 32'($urandom);
    set.shape.ntaps = 5'(ntap);
    set.shape.main = 5'(main);
    return set;
  endfunction

  function automatic set_t random_shape_set(int rail_percent);
    return random_set($urandom_range(1, TAPS), $urandom_range(0, TAPS - 1), rail_percent);
  endfunction

  // A set may change once every block of its tag has left the unit
  function automatic bit set_idle(bit tag);
    return last_tag_block[tag] + LATENCY < edge_count + 1;
  endfunction

  function automatic void write_set(bit tag, set_t set);
    if (!set_idle(tag)) begin
      fail($sformatf(
           "bench: set %0d rewritten while block %0d is in flight", tag, last_tag_block[tag]));
    end
    drive_set[tag] = set;
    if (tag) sets.set1 = set;
    else sets.set0 = set;
  endfunction

  // CHECKING

  function automatic void expect_block(longint number);
    stg_ffe_record record;
    int window[];
    if (!history.exists(number)) return;
    record = history[number];
    record.expect_valid = 1'b1;
    window = new[(2 * SPAN + 1) * LANES];
    for (int offset = -SPAN; offset <= SPAN; offset++) begin
      stg_ffe_record other;
      other = history.exists(number + offset) ? history[number+offset] : null;
      if (other == null || !other.valid) record.expect_valid = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        window[(offset+SPAN)*LANES+lane] = (other != null && other.valid) ? other.data[lane] : 0;
      end
    end
    ffe_block(window, LANES, SPAN, record.set, record.expect_y);
  endfunction

  function automatic void check_output();
    longint number;
    stg_ffe_record record;
    bit expect_valid;
    number = edge_count - LATENCY + 1;
    record = history.exists(number) ? history[number] : null;
    expect_valid = record != null && record.expect_valid && last_reset_edge < number - SPAN;
    if (out_blk.valid !== expect_valid) begin
      fail($sformatf(
           "edge %0d block %0d: valid expected %0d seen %0d",
           edge_count,
           number,
           expect_valid,
           out_blk.valid
           ));
      return;
    end
    if (record == null || last_reset_edge >= number) return;
    if (out_blk.tag !== record.tag) begin
      fail($sformatf(
           "edge %0d block %0d: tag expected %0d seen %0d",
           edge_count,
           number,
           record.tag,
           out_blk.tag
           ));
      return;
    end
    if (!expect_valid) begin
      checked_invalid++;
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int seen;
      seen = $signed(out_blk.data[lane]);
      if (seen != record.expect_y[lane]) begin
        fail($sformatf(
             "edge %0d block %0d lane %0d (N %0d, M %0d): expected %0d seen %0d",
             edge_count,
             number,
             lane,
             record.set.shape.ntaps,
             record.set.shape.main,
             record.expect_y[lane],
             seen
             ));
        return;
      end
    end
    checked_blocks++;
    shape_checked[int'(record.set.shape.ntaps)*32+int'(record.set.shape.main)] = 1;
  endfunction

  // ONE CYCLE

  // Checks the outputs after the last edge, then drives the block for the next edge
  task automatic cycle(bit reset, bit valid, bit tag, int data[]);
    /*verilator no_inline_task*/
    stg_ffe_record record;
    longint number;
    @(negedge clk_dsp);
    check_output();
    number = edge_count + 1;
    record = new();
    record.valid = valid && !reset;
    record.tag = tag;
    record.data = data;
    record.set = drive_set[tag];
    history[number] = record;
    if (history.exists(number - HISTORY_DEPTH)) history.delete(number - HISTORY_DEPTH);
    if (!reset) last_tag_block[tag] = number;
    rst_dsp_n = !reset;
    in_blk.valid = valid;
    in_blk.tag = tag;
    sets.work_tag = tag;
    for (int lane = 0; lane < LANES; lane++) in_blk.data[lane] = SAMPLE_W'(data[lane]);
    expect_block(number - SPAN);
  endtask

  task automatic random_cycle(bit reset, int invalid_percent, int rail_percent, bit tag);
    /*verilator no_inline_task*/
    int data  [];
    bit valid;
    data  = new[LANES];
    valid = $urandom_range(0, 99) >= invalid_percent;
    for (int lane = 0; lane < LANES; lane++) data[lane] = random_sample(rail_percent);
    cycle(reset, valid, tag, data);
  endtask

  task automatic drain(bit tag);
    /*verilator no_inline_task*/
    repeat (LATENCY + SPAN + 2) random_cycle(1'b0, 100, 0, tag);
  endtask

  // TESTS

  // Every tap count and cursor position, one shape per segment, alternating sets
  task automatic test_shapes();
    /*verilator no_inline_task*/
    bit tag;
    tag = 1'b0;
    for (int ntap = 1; ntap <= TAPS; ntap++) begin
      for (int main = 0; main < TAPS; main++) begin
        tag = !tag;
        write_set(tag, random_set(ntap, main, 5));
        // The last blocks of a segment are valid, so that every shape is checked at least once
        for (int block = 0; block < SEGMENT; block++) begin
          random_cycle(1'b0, (block < SEGMENT - 2 * SPAN - 1) ? 3 : 0, 5, tag);
        end
      end
    end
    drain(tag);
    for (int ntap = 1; ntap <= TAPS; ntap++) begin
      for (int main = 0; main < TAPS; main++) begin
        if (!shape_checked.exists(ntap * 32 + main)) begin
          fail($sformatf("no valid block checked at N %0d M %0d", ntap, main));
        end
      end
    end
  endtask

  // Random shapes and flips; a set is rewritten only when it has drained
  task automatic test_random(int blocks, int invalid_percent, int rail_percent);
    /*verilator no_inline_task*/
    bit tag;
    tag = 1'b0;
    for (int block = 0; block < blocks; block++) begin
      if ($urandom_range(0, 9) == 0) begin
        if (set_idle(!tag) && $urandom_range(0, 1) == 1) begin
          write_set(!tag, random_shape_set(rail_percent));
        end
        tag = !tag;
      end
      random_cycle(1'b0, invalid_percent, rail_percent, tag);
    end
    drain(tag);
  endtask

  // Tags alternate every block, so neighbours always come from the other set
  task automatic test_alternate();
    /*verilator no_inline_task*/
    for (int round = 0; round < 8; round++) begin
      drain(1'b1);
      write_set(1'b0, random_shape_set(5));
      drain(1'b0);
      write_set(1'b1, random_shape_set(5));
      for (int block = 0; block < 200; block++) random_cycle(1'b0, 5, 5, 1'(block));
    end
    drain(1'b0);
  endtask

  // Single and repeated reset cycles in the middle of traffic
  task automatic test_reset();
    /*verilator no_inline_task*/
    bit tag;
    tag = 1'b0;
    for (int burst = 0; burst < 40; burst++) begin
      int length;
      int traffic;
      length  = (burst % 4 == 0) ? $urandom_range(2, 6) : 1;
      traffic = $urandom_range(1, 3 * LATENCY);
      repeat (traffic) random_cycle(1'b0, 5, 5, tag);
      repeat (length) random_cycle(1'b1, 0, 5, tag);
      if ($urandom_range(0, 2) == 0) begin
        drain(tag);
        write_set(!tag, random_shape_set(5));
        tag = !tag;
      end
    end
    repeat (3 * LATENCY) random_cycle(1'b0, 5, 5, tag);
    drain(tag);
  endtask

  // MAIN

  initial begin
    int unsigned seed;
    failure = "";
    edge_count = 0;
    last_reset_edge = 0;
    checked_blocks = 0;
    checked_invalid = 0;
    last_tag_block[0] = -HISTORY_DEPTH;
    last_tag_block[1] = -HISTORY_DEPTH;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Reset with both sets at their defaults
    drive_set[0] = set_default(VARIANT);
    drive_set[1] = set_default(VARIANT);
    sets.set0 = drive_set[0];
    sets.set1 = drive_set[1];
    sets.work_tag = 1'b0;
    rst_dsp_n = 1'b0;
    in_blk.valid = 1'b0;
    in_blk.tag = 1'b0;
    in_blk.data = '0;
    repeat (3) random_cycle(1'b1, 0, 0, 1'b0);

    case (test_name)
      "shapes": test_shapes();
      "random": test_random(4000, 10, 5);
      "invalid": test_random(3000, 45, 5);
      "rails": test_random(2000, 5, 60);
      "alternate": test_alternate();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (failure == "" && checked_blocks == 0) fail("no valid block was checked");
    if (failure == "" && checked_invalid == 0 && test_name != "shapes") begin
      fail("no invalid block was checked");
    end
    $display("%0d valid and %0d invalid blocks checked at LANES %0d, %s", checked_blocks,
             checked_invalid, LANES, VARIANT.name());
    if (failure == "") begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s", test_name, failure);
      $fatal(1, "test failed");
    end
  end

endmodule
