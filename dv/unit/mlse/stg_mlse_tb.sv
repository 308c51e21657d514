// Unit testbench of the MLSE against the forward-backward model and a plain Viterbi.
module stg_mlse_tb;
  import stg_pkg::*;
  import stg_ref_pkg::*;

  parameter int unsigned LANES = 16;

  localparam int LATENCY = int'(LAT_MLSE);
  localparam int LANE_COUNT = int'(LANES);
  localparam int RESET_QUIET = LATENCY + 1;  // invalid outputs after a reset edge
  localparam int SUB_BLOCKS = int'(LANES / SUB_BLOCK);
  localparam int OUT_W = SYM_W + 1;  // {flag, sym}
  localparam int HISTORY_DEPTH = 64;
  localparam int unsigned SEED = 32'h0b1e_5eed;

  // Symbols of the tie pattern: a +3 run, two tied middle paths, +3 again
  localparam int TIE_RUN = 96;
  localparam int TIE_OUTER = 48;
  localparam int TIE_MIDDLE = 0;
  localparam int NO_TIE = -1000;

  // BENCH RECORDS

  class stg_mlse_record;
    bit valid;
    bit tag;
    int y[];
    set_t set;
    bit expect_valid;
    int expect_sym[];
    bit expect_flag[];
    int tie_position;  // first symbol of a tie pattern, negative when it began a block earlier
  endclass

  // One planned cycle with the set writes that go with it
  class stg_mlse_item;
    bit reset;
    bit valid;
    bit tag;
    int y[];
    int tie_position;
    bit write[2];
    set_t set[2];
  endclass

  // DUT

  logic clk_dsp;
  logic rst_dsp_n;
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(OUT_W)
  ) out_blk ();
  stg_set_if sets ();

  stg_mlse #(
      .LANES(LANES)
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
  stg_mlse_record history[longint];
  set_t drive_set[2];
  stg_mlse_item plan[$];
  stg_mlse_item pending;  // set writes for the next planned cycle
  set_t plan_set[2];
  int plan_last_tag[2];
  stg_ref_viterbi viterbi;
  int checked_blocks;
  int checked_invalid;
  int checked_ties;
  int viterbi_windows;
  int viterbi_disagreements;
  int saturated_windows;

  function automatic void fail(string reason);
    /*verilator no_inline_task*/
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

  // SETS

  function automatic int random_between(int low, int high);
    /*verilator no_inline_task*/
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Levels in order with alpha in [alpha_low, alpha_high], the rest of the set random
  function automatic set_t channel_set(int alpha_low, int alpha_high);
    /*verilator no_inline_task*/
    set_t set;
    int   outer;
    int   inner;
    set = set_default(VARIANT_LR);
    for (int j = 0; j < NT_MAX; j++) set.coef.ffe[j] = COEF_W'($urandom);
    outer = random_between(30, 100);
    inner = outer / 3 + random_between(-3, 3);
    set.coef.level[0] = LEVEL_W'(-outer + random_between(-4, 4));
    set.coef.level[1] = LEVEL_W'(-inner + random_between(-2, 2));
    set.coef.level[2] = LEVEL_W'(inner + random_between(-2, 2));
    set.coef.level[3] = LEVEL_W'(outer + random_between(-4, 4));
    set.coef.feedback = FB_W'(random_between(alpha_low, alpha_high));
    set.coef.mlse_rel_thr = 8'($urandom_range(0, 40));
    set.coef.slicer_margin = 8'($urandom);
    set.mlse.enable = 1'($urandom);
    return set;
  endfunction

  function automatic set_t random_set();
    /*verilator no_inline_task*/
    set_t set;
    set = channel_set(0, 127);
    set.coef.level = 32'($urandom);
    set.coef.feedback = FB_W'($urandom);
    set.coef.mlse_rel_thr = 8'($urandom);
    return set;
  endfunction

  function automatic set_t tie_set();
    /*verilator no_inline_task*/
    set_t set;
    set = channel_set(0, 127);
    set.coef.feedback = 8'sd127;
    set.coef.level[0] = -8'sd48;
    set.coef.level[1] = -8'sd16;
    set.coef.level[2] = 8'sd16;
    set.coef.level[3] = 8'sd48;
    set.coef.mlse_rel_thr = 8'd4;
    return set;
  endfunction

  // A set may change once every block of its tag has left the unit
  function automatic bit set_idle(bit tag);
    /*verilator no_inline_task*/
    return plan_last_tag[tag] + LATENCY + 1 < plan.size();
  endfunction

  function automatic void write_set(bit tag, set_t set);
    /*verilator no_inline_task*/
    pending.write[tag] = 1'b1;
    pending.set[tag] = set;
    plan_set[tag] = set;
  endfunction

  function automatic void apply_writes(stg_mlse_item item);
    /*verilator no_inline_task*/
    for (int tag = 0; tag < 2; tag++) begin
      if (!item.write[tag]) continue;
      if (last_tag_block[tag] + LATENCY + 1 >= edge_count + 1) begin
        fail($sformatf(
             "bench: set %0d rewritten while block %0d is in flight", tag, last_tag_block[tag]));
      end
      drive_set[tag] = item.set[tag];
      if (tag == 1) sets.set1 = item.set[tag];
      else sets.set0 = item.set[tag];
    end
  endfunction

  // CHECKING

  function automatic void viterbi_check(stg_mlse_record previous, stg_mlse_record record,
                                        stg_mlse_record next, longint number);
    /*verilator no_inline_task*/
    for (int first = 0; first < LANE_COUNT; first += SUB_BLOCK) begin
      int window[MLSE_WINDOW];
      int sym[SUB_BLOCK];
      bit flag[SUB_BLOCK];
      bit disagree;
      bit saturated;
      string reason;
      mlse_gather(previous.y, record.y, next.y, first, window);
      for (int i = 0; i < SUB_BLOCK; i++) begin
        sym[i]  = record.expect_sym[first+i];
        flag[i] = record.expect_flag[first+i];
      end
      reason = viterbi.check_window(window, record.set.coef, sym, flag, disagree);
      if (reason != "")
        fail($sformatf(
             "block %0d sub-block %0d: model against Viterbi: %s", number, first / SUB_BLOCK, reason
             ));
      viterbi_windows++;
      if (disagree) viterbi_disagreements++;

      // Every branch metric saturated gives the largest path metric
      saturated = 1'b1;
      for (int n = 0; n < MLSE_WINDOW; n++) begin
        for (int s = 0; s < LEVELS; s++) begin
          for (int t = 0; t < LEVELS; t++) begin
            if (branch_metric(window[n], branch_ref(record.set.coef, s, t)) != BM_MAX) begin
              saturated = 1'b0;
            end
          end
        end
      end
      if (saturated) saturated_windows++;
    end
  endfunction

  function automatic void expect_block(longint number);
    /*verilator no_inline_task*/
    stg_mlse_record record;
    stg_mlse_record previous;
    stg_mlse_record next;
    if (!history.exists(number) || !history.exists(number - 1) || !history.exists(number + 1)) begin
      return;
    end
    record = history[number];
    previous = history[number-1];
    next = history[number+1];
    record.expect_valid = previous.valid && record.valid && next.valid;
    mlse_block(previous.y, record.y, next.y, record.set.coef, record.expect_sym,
               record.expect_flag);
    if (record.expect_valid) viterbi_check(previous, record, next, number);
  endfunction

  // Hand-worked decisions around a tie pattern starting at symbol position. Two sub-blocks
  // decide independently, so a pair split by a core boundary takes the lowest level on both sides.
  function automatic void check_tie(longint number, stg_mlse_record record);
    /*verilator no_inline_task*/
    int position;
    bit split;
    position = record.tie_position;
    split = (position + LANE_COUNT) % SUB_BLOCK == SUB_BLOCK - 1;
    for (int lane = position; lane < position + 3; lane++) begin
      int expected;
      int seen;
      if (lane < 0 || lane >= LANE_COUNT) continue;
      if (lane == position) expected = 1;
      else if (lane == position + 1) expected = split ? 1 : 2;
      else expected = 3;
      seen = int'(out_blk.data[lane][SYM_W-1:0]);
      if (seen != expected) begin
        fail($sformatf(
             "block %0d tie at lane %0d: lane %0d expected %0d seen %0d",
             number,
             position,
             lane,
             expected,
             seen
             ));
      end
    end
    checked_ties++;
  endfunction

  function automatic void check_output();
    /*verilator no_inline_task*/
    longint number;
    stg_mlse_record record;
    bit expect_valid;
    number = edge_count - LATENCY + 1;
    record = history.exists(number) ? history[number] : null;
    expect_valid = record != null && record.expect_valid && last_reset_edge < number - 1;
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
      int sym;
      bit flag;
      sym  = int'(out_blk.data[lane][SYM_W-1:0]);
      flag = out_blk.data[lane][SYM_W];
      if (sym != record.expect_sym[lane] || flag != record.expect_flag[lane]) begin
        fail($sformatf(
             "edge %0d block %0d lane %0d: expected sym %0d flag %0d, seen sym %0d flag %0d",
             edge_count,
             number,
             lane,
             record.expect_sym[lane],
             record.expect_flag[lane],
             sym,
             flag
             ));
        return;
      end
    end
    if (record.tie_position != NO_TIE) check_tie(number, record);
    checked_blocks++;
  endfunction

  // PLAN AND DRIVER

  // Tests plan their cycles as data and one driver loop holds the only wait. Verilator inlines
  // every call of a timed task into the initial coroutine, which then takes too long to compile.
  function automatic void cycle(bit reset, bit valid, bit tag, int y[], int tie_position);
    /*verilator no_inline_task*/
    pending.reset = reset;
    pending.valid = valid;
    pending.tag = tag;
    pending.y = y;
    pending.tie_position = tie_position;
    if (!reset) plan_last_tag[tag] = plan.size();
    plan.push_back(pending);
    pending = new();
  endfunction

  // Checks the outputs after the last edge, then drives the block for the next edge
  task automatic run_plan();
    /*verilator no_inline_task*/
    foreach (plan[index]) begin
      stg_mlse_item item;
      stg_mlse_record record;
      longint number;
      item = plan[index];
      @(negedge clk_dsp);
      check_output();
      apply_writes(item);
      number = edge_count + 1;
      record = new();
      record.valid = item.valid && !item.reset;
      record.tag = item.tag;
      record.y = item.y;
      record.set = drive_set[item.tag];
      record.tie_position = item.tie_position;
      history[number] = record;
      if (history.exists(number - HISTORY_DEPTH)) history.delete(number - HISTORY_DEPTH);
      if (!item.reset) last_tag_block[item.tag] = number;
      rst_dsp_n = !item.reset;
      in_blk.valid = item.valid;
      in_blk.tag = item.tag;
      sets.work_tag = item.tag;
      for (int lane = 0; lane < LANES; lane++) in_blk.data[lane] = Y_W'(item.y[lane]);
      expect_block(number - 1);
      plan[index] = null;
    end
  endtask

  // STIMULUS

  typedef enum int {
    STIM_RANDOM,
    STIM_CHANNEL,
    STIM_RAILS,
    STIM_GRID,
    STIM_BURST
  } stim_e;

  int channel_previous;
  int run_level;
  int run_left;

  function automatic int sat_y(int value);
    /*verilator no_inline_task*/
    return int'(sat_signed(value, Y_W));
  endfunction

  function automatic int noise(int size);
    /*verilator no_inline_task*/
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += random_between(-size, size);
    return sum / 2;
  endfunction

  // Next PAM4 symbol, with long runs of an outer level now and then
  function automatic int next_symbol();
    /*verilator no_inline_task*/
    if (run_left > 0) begin
      run_left--;
      return run_level;
    end
    if ($urandom_range(0, 99) == 0) begin
      run_left  = $urandom_range(20, 120);
      run_level = ($urandom_range(0, 1) == 1) ? 3 : 0;
    end
    return $urandom_range(0, 3);
  endfunction

  function automatic void make_block(input stim_e kind, input set_t set, output int y[]);
    /*verilator no_inline_task*/
    y = new[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      int sym;
      case (kind)
        STIM_RANDOM:
        y[lane] = ($urandom_range(0, 9) == 0) ? (($urandom_range(0, 1) == 1) ? 127 : -128) :
            $signed(8'($urandom));
        STIM_RAILS: y[lane] = ($urandom_range(0, 1) == 1) ? 127 : -128;
        STIM_GRID: y[lane] = 16 * random_between(-8, 7);
        default: begin
          int size;
          bit edge_lane;
          sym = next_symbol();
          size = 6;
          edge_lane = lane % SUB_BLOCK <= 1 || lane % SUB_BLOCK >= SUB_BLOCK - 2;
          if (kind == STIM_BURST && edge_lane) size = 40;
          y[lane] = sat_y(branch_ref(set.coef, channel_previous, sym) + noise(size));
          channel_previous = sym;
        end
      endcase
    end
  endfunction

  function automatic void stim_cycle(stim_e kind, int invalid_percent, bit tag);
    /*verilator no_inline_task*/
    int y[];
    bit valid;
    make_block(kind, plan_set[tag], y);
    valid = $urandom_range(0, 99) >= invalid_percent;
    cycle(1'b0, valid, tag, y, NO_TIE);
  endfunction

  function automatic void drain(bit tag);
    /*verilator no_inline_task*/
    int y[];
    y = new[LANES];
    repeat (LATENCY + 3) begin
      for (int lane = 0; lane < LANES; lane++) y[lane] = $signed(8'($urandom));
      cycle(1'b0, 1'b0, tag, y, NO_TIE);
    end
  endfunction

  // TESTS

  typedef enum int {
    SETS_RANDOM,
    SETS_CHANNEL,
    SETS_TIE,
    SETS_ANY_ALPHA
  } sets_e;

  function automatic set_t traffic_set(sets_e kind);
    /*verilator no_inline_task*/
    case (kind)
      SETS_RANDOM: return random_set();
      SETS_CHANNEL: return channel_set(0, 127);
      SETS_TIE: return tie_set();
      default: return channel_set(-128, 127);
    endcase
  endfunction

  // Traffic with a flip every few blocks; the idle set is rewritten when it has drained
  function automatic void run_traffic(stim_e kind, int blocks, int invalid_percent,
                                      sets_e kind_of_set);
    /*verilator no_inline_task*/
    bit tag;
    tag = 1'b0;
    write_set(1'b0, traffic_set(kind_of_set));
    write_set(1'b1, traffic_set(kind_of_set));
    for (int block = 0; block < blocks; block++) begin
      if ($urandom_range(0, 11) == 0) begin
        if (set_idle(!tag)) write_set(!tag, traffic_set(kind_of_set));
        tag = !tag;
      end
      stim_cycle(kind, invalid_percent, tag);
    end
    drain(tag);
  endfunction

  // Saturated metrics and the largest path metrics
  function automatic void test_long_run();
    /*verilator no_inline_task*/
    set_t set;
    int y[];
    y = new[LANES];
    set = channel_set(0, 127);
    set.coef.level[0] = -8'sd20;
    set.coef.level[1] = -8'sd10;
    set.coef.level[2] = 8'sd10;
    set.coef.level[3] = 8'sd20;
    set.coef.feedback = 8'sd64;
    write_set(1'b1, set);
    for (int segment = 0; segment < 12; segment++) begin
      int rail;
      rail = (segment % 2 == 0) ? 127 : -128;
      for (int block = 0; block < 4 * SUB_BLOCKS + 6; block++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          y[lane] = (segment % 3 == 2 && $urandom_range(0, 7) == 0) ? -rail - 1 : rail;
        end
        cycle(1'b0, 1'b1, 1'b1, y, NO_TIE);
      end
    end
    drain(1'b1);
    write_set(1'b0, channel_set(-128, 127));
    for (int block = 0; block < 400; block++) stim_cycle(STIM_CHANNEL, 2, 1'b0);
    drain(1'b0);
  endfunction

  // The tie pattern at every lane, every other block, so it meets every sub-block and block edge
  function automatic void test_tie_pairs();
    /*verilator no_inline_task*/
    int y[];
    write_set(1'b1, tie_set());
    y = new[LANES];
    for (int lane = 0; lane < LANES; lane++) y[lane] = TIE_RUN;
    repeat (2) cycle(1'b0, 1'b1, 1'b1, y, NO_TIE);
    for (int round = 0; round < 3; round++) begin
      for (int position = 0; position < LANE_COUNT; position++) begin
        int tail[];
        tail = new[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          y[lane] = TIE_RUN;
          tail[lane] = TIE_RUN;
        end
        for (int i = 0; i < 3; i++) begin
          int value;
          value = (i == 1) ? TIE_MIDDLE : TIE_OUTER;
          if (position + i < LANE_COUNT) y[position+i] = value;
          else tail[position+i-LANE_COUNT] = value;
        end
        cycle(1'b0, 1'b1, 1'b1, y, position);
        cycle(1'b0, 1'b1, 1'b1, tail, position - LANE_COUNT);
      end
    end
    for (int lane = 0; lane < LANES; lane++) y[lane] = TIE_RUN;
    repeat (2) cycle(1'b0, 1'b1, 1'b1, y, NO_TIE);
    drain(1'b1);
  endfunction

  // Tags alternate every block, so warm-up and lookahead come from blocks of the other set
  function automatic void test_alternate();
    /*verilator no_inline_task*/
    for (int round = 0; round < 6; round++) begin
      drain(1'b1);
      write_set(1'b0, channel_set(-128, 127));
      drain(1'b0);
      write_set(1'b1, channel_set(-128, 127));
      for (int block = 0; block < 150; block++) stim_cycle(STIM_CHANNEL, 3, 1'(block));
    end
    drain(1'b0);
  endfunction

  // Reliability thresholds at both ends of their range
  function automatic void test_thresholds();
    /*verilator no_inline_task*/
    set_t set;
    for (int round = 0; round < 8; round++) begin
      set = channel_set(0, 127);
      set.coef.mlse_rel_thr = (round % 2 == 0) ? 8'd0 : 8'd255;
      if (round >= 4) set.coef.mlse_rel_thr = 8'($urandom_range(1, 255));
      drain(1'b0);
      write_set(1'b1, set);
      for (int block = 0; block < 100; block++) stim_cycle(STIM_CHANNEL, 3, 1'b1);
      drain(1'b1);
      write_set(1'b0, set);
    end
  endfunction

  // A valid block on the first edge after every reset, with valid blocks held in reset
  function automatic void test_reset_valid();
    /*verilator no_inline_task*/
    int y[];
    y = new[LANES];
    write_set(1'b1, channel_set(0, 127));
    for (int round = 0; round < 40; round++) begin
      repeat (1 + round % 3) begin
        for (int lane = 0; lane < LANES; lane++) y[lane] = $signed(8'($urandom));
        cycle(1'b1, 1'b1, 1'b1, y, NO_TIE);
      end
      repeat (3 + round % (2 * LATENCY)) stim_cycle(STIM_CHANNEL, 0, 1'b1);
    end
    drain(1'b1);
  endfunction

  // Single and repeated reset cycles in the middle of traffic
  function automatic void test_reset();
    /*verilator no_inline_task*/
    bit tag;
    int y[];
    y   = new[LANES];
    tag = 1'b0;
    write_set(1'b1, channel_set(0, 127));
    for (int burst = 0; burst < 40; burst++) begin
      int length;
      int traffic;
      length  = (burst % 4 == 0) ? $urandom_range(2, 6) : 1;
      traffic = $urandom_range(1, 3 * LATENCY);
      repeat (traffic) stim_cycle(STIM_CHANNEL, 5, tag);
      repeat (length) begin
        for (int lane = 0; lane < LANES; lane++) y[lane] = $signed(8'($urandom));
        cycle(1'b1, 1'b1, tag, y, NO_TIE);
      end
      if ($urandom_range(0, 2) == 0) begin
        drain(tag);
        write_set(!tag, channel_set(0, 127));
        tag = !tag;
      end
    end
    repeat (3 * LATENCY) stim_cycle(STIM_CHANNEL, 5, tag);
    drain(tag);
  endfunction

  // MAIN

  initial begin
    int unsigned seed;
    failure = "";
    edge_count = 0;
    last_reset_edge = 0;
    checked_blocks = 0;
    checked_invalid = 0;
    checked_ties = 0;
    viterbi_windows = 0;
    viterbi_disagreements = 0;
    saturated_windows = 0;
    channel_previous = 0;
    run_left = 0;
    run_level = 0;
    viterbi = new();
    last_tag_block[0] = -HISTORY_DEPTH;
    last_tag_block[1] = -HISTORY_DEPTH;
    plan_last_tag[0] = -HISTORY_DEPTH;
    plan_last_tag[1] = -HISTORY_DEPTH;
    pending = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Reset with both sets at their defaults
    drive_set[0] = set_default(VARIANT_LR);
    drive_set[1] = set_default(VARIANT_LR);
    plan_set = drive_set;
    sets.set0 = drive_set[0];
    sets.set1 = drive_set[1];
    sets.work_tag = 1'b0;
    rst_dsp_n = 1'b0;
    in_blk.valid = 1'b0;
    in_blk.tag = 1'b0;
    in_blk.data = '0;
    begin
      int y[];
      y = new[LANES];
      repeat (3) cycle(1'b1, 1'b0, 1'b0, y, NO_TIE);
    end

    case (test_name)
      "random": run_traffic(STIM_RANDOM, 3000, 5, SETS_RANDOM);
      "channel": run_traffic(STIM_CHANNEL, 3000, 5, SETS_CHANNEL);
      "rails": run_traffic(STIM_RAILS, 1500, 5, SETS_RANDOM);
      "long_run": test_long_run();
      "ties": run_traffic(STIM_GRID, 2000, 5, SETS_TIE);
      "tie_pairs": test_tie_pairs();
      "boundary": run_traffic(STIM_BURST, 3000, 3, SETS_ANY_ALPHA);
      "invalid": run_traffic(STIM_CHANNEL, 3000, 40, SETS_CHANNEL);
      "alternate": test_alternate();
      "thresholds": test_thresholds();
      "reset": test_reset();
      "reset_valid": test_reset_valid();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run_plan();

    // Coverage the test exists for
    if (failure == "" && checked_blocks == 0) fail("no valid block was checked");
    if (failure == "" && test_name == "long_run" && saturated_windows == 0) begin
      fail("no window with every branch metric saturated");
    end
    if (failure == "" && test_name == "tie_pairs" && checked_ties != 6 * LANE_COUNT) begin
      fail($sformatf("%0d of %0d tie blocks checked", checked_ties, 6 * LANE_COUNT));
    end
    if (failure == "" && (test_name == "ties" || test_name == "tie_pairs") &&
        viterbi_disagreements == 0) begin
      fail("no window where the Viterbi path and the decisions differ at equal cost");
    end
    $display("%0d valid and %0d invalid blocks checked at LANES %0d", checked_blocks,
             checked_invalid, LANES);
    $display("%0d windows against the Viterbi, %0d with another minimum-cost path",
             viterbi_windows, viterbi_disagreements);
    if (failure == "") begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s", test_name, failure);
      $fatal(1, "test failed");
    end
  end

endmodule
