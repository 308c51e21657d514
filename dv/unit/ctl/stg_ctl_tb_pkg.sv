`timescale 1ps / 1ps
package stg_ctl_tb_pkg;
  import stg_pkg::*;
  import stg_reg_words_pkg::*;
  export stg_reg_words_pkg::*;

  // TIMING
  // Clock periods in ps, set at time 0 from +DSP_PERIOD_PS and +PCLK_PERIOD_PS
  realtime dsp_period = 3012.0;
  realtime apb_period = 5000.0;

  // Request seen by the DSP side to flip, upper bound in DSP cycles with a granted sequencer
  localparam int unsigned COPY_LATENCY_MAX = 16;

  // APB reset or abort to the last edge at which a commit may still flip, in DSP cycles
  localparam int unsigned CANCEL_GRACE = 6;

  // Ports of the command and histogram handshakes: the commands, then the histogram read
  localparam int unsigned HS_PORTS = CMDS + 1;
  localparam int unsigned HIST_PORT = CMDS;

  // DSP edges after an APB reset within which a forgotten request may still be served
  localparam int unsigned FORGOTTEN_DSP_MAX = SYNC_STAGES + 4;

  // Pclk and DSP edges after the later reset release by which the block must be ready. The
  // second raise of each flag adds four edges of each clock per crossing, eight in all.
  localparam int unsigned READY_PCLK_MAX = 24;
  localparam int unsigned READY_DSP_MAX = 24;

  // Last access phase, in pclk edges from the release edge, that still sees the flag handshake
  localparam int unsigned NOT_READY_PCLK = 3;

  typedef logic [31:0] word_t;

  typedef enum int {
    SRC_SW,
    SRC_SEQ
  } commit_source_e;

  // Register classes of an address
  typedef enum int {
    REG_KIND_UNMAPPED,
    REG_KIND_RO,
    REG_KIND_COMMIT,
    REG_KIND_CMD,
    REG_KIND_IRQ_STATUS,
    REG_KIND_IRQ_ENABLE,
    REG_KIND_HIST_ADDR,
    REG_KIND_BANK,
    REG_KIND_CTRL
  } reg_kind_e;

  // Every failed check of the testbench, in order
  string failures[$];

  function automatic void bench_error(string text);
    failures.push_back($sformatf("[%0t] %s", $realtime, text));
  endfunction

  function automatic word_t apply_strobe(word_t old, word_t data, logic [3:0] strobe);
    word_t merged;
    merged = old;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic word_t strobe_zero(word_t data, logic [3:0] strobe);
    return apply_strobe('0, data, strobe);
  endfunction

  function automatic reg_kind_e reg_kind(logic [ADDR_W-1:0] byte_addr);
    logic [ADDR_W-1:0] addr;
    addr = {byte_addr[ADDR_W-1:2], 2'b00};
    case (addr)
      REG_ID, REG_CONFIG, REG_COMMIT_STATUS, REG_CMD_STATUS, REG_HIST_DATA, REG_SNAP_BRINGUP:
      return REG_KIND_RO;
      REG_COMMIT: return REG_KIND_COMMIT;
      REG_CMD: return REG_KIND_CMD;
      REG_IRQ_STATUS: return REG_KIND_IRQ_STATUS;
      REG_IRQ_ENABLE: return REG_KIND_IRQ_ENABLE;
      REG_HIST_ADDR: return REG_KIND_HIST_ADDR;
      default: ;
    endcase
    if (addr >= REG_SNAP_CDR && addr <= REG_SNAP_SNR_ERR) return REG_KIND_RO;
    if (addr >= REG_SNAP_OFFSET && addr < REG_SNAP_OFFSET + 4 * SLICES) return REG_KIND_RO;
    if (addr >= REG_BANK0 && addr < REG_BANK1 + 4 * BANK_WORDS) return REG_KIND_BANK;
    if (addr >= REG_CTRL && addr < REG_CTRL + 4 * CTRL_WORDS) return REG_KIND_CTRL;
    return REG_KIND_UNMAPPED;
  endfunction

  // Bank groups of a commit mask
  function automatic bit has_bank_group(group_mask_t mask);
    return mask[GRP_COEF] | mask[GRP_SHAPE] | mask[GRP_MLSE] | mask[GRP_GEAR];
  endfunction

  function automatic group_mask_t effective_mask(group_mask_t mask, variant_e variant);
    group_mask_t kept;
    kept = mask;
    if (variant == VARIANT_SR) kept[GRP_MLSE] = 1'b0;
    return kept;
  endfunction

  function automatic set_t set_from_parts(bank_t bank, ctrl_grp_t ctrl);
    set_t set;
    set.coef  = bank.coef;
    set.shape = bank.shape;
    set.mlse  = bank.mlse;
    set.gear  = bank.gear;
    set.ctrl  = ctrl;
    return set;
  endfunction

  // Epoch length of a set in bits
  function automatic int unsigned epoch_bits(set_t set);
    return (set.ctrl.epoch_log2 < 4) ? 4 : int'(set.ctrl.epoch_log2);
  endfunction

  // Working-set write of one adaptation update
  function automatic set_t apply_update(set_t set, logic [UPD_SEL_W-1:0] select, coef_t value);
    set_t updated;
    updated = set;
    if (select < NT_MAX) updated.coef.ffe[select] = value;
    else if (select == UPD_FB) updated.coef.feedback = value[FB_W-1:0];
    else if (select < UPD_LEVEL0 + 4) updated.coef.level[select-UPD_LEVEL0] = value[LEVEL_W-1:0];
    return updated;
  endfunction

  // Group names of the first differing group, for messages
  function automatic string set_diff(set_t seen, set_t expected);
    string text;
    coef_t seen_tap;
    coef_t expected_tap;
    text = "";
    if (seen.coef !== expected.coef) begin
      text = {text, " COEF"};
      for (int tap = 0; tap < NT_MAX; tap++) begin
        seen_tap = seen.coef.ffe[tap];
        expected_tap = expected.coef.ffe[tap];
        if (seen_tap !== expected_tap)
          text = {text, $sformatf(" (tap %0d %0d, expected %0d)", tap, seen_tap, expected_tap)};
      end
      if (seen.coef.feedback !== expected.coef.feedback)
        text = {
          text,
          $sformatf(" (feedback %0d, expected %0d)", seen.coef.feedback, expected.coef.feedback)
        };
      if (seen.coef.level !== expected.coef.level)
        text = {
          text, $sformatf(" (levels 0x%08h, expected 0x%08h)", seen.coef.level, expected.coef.level)
        };
    end
    if (seen.shape !== expected.shape) text = {text, " SHAPE"};
    if (seen.mlse !== expected.mlse)
      text = {text, $sformatf(" MLSE (%b, expected %b)", seen.mlse, expected.mlse)};
    if (seen.gear !== expected.gear)
      text = {text, $sformatf(" GEAR (0x%07h, expected 0x%07h)", seen.gear, expected.gear)};
    if (seen.ctrl !== expected.ctrl) text = {text, " CTRL"};
    return (text == "") ? " none" : text;
  endfunction

  // Status pattern: every field is a function of one DSP cycle count
  function automatic status_t status_pattern(logic [31:0] count);
    status_t status;
    status.pi_code = count[6:0];
    status.freq = count[FREQ_W-1:0];
    status.lock = count[0];
    status.gear_trk = count[1];
    status.vga_code = count[5:0];
    status.signal_detect = count[2];
    status.seq_state = count[3:0];
    status.work_tag = count[0];
    status.flip_count = count[15:0];
    for (int slice = 0; slice < int'(SLICES); slice++) begin
      status.offset[slice] = OFS_W'(count + 32'(slice) * 32'd97);
    end
    status.prbs_errors = count;
    status.prbs_bits_hi = count ^ 32'ha5a5_a5a5;
    status.prbs_sync = count[3];
    status.snr_signal = count * 32'd3;
    status.snr_error = ~count;
    status.bringup_cycles = count[BRINGUP_W-1:0] ^ 20'h5_a5a5;
    return status;
  endfunction

  // Snapshot register of a status
  function automatic word_t snap_word(status_t status, logic [ADDR_W-1:0] addr);
    word_t value;
    int slice;
    value = '0;
    case (addr)
      REG_SNAP_CDR: begin
        value[PI_W-1:0] = status.pi_code;
        value[8] = status.lock;
        value[9] = status.gear_trk;
      end
      REG_SNAP_FREQ: value = 32'(status.freq);
      REG_SNAP_AGC: begin
        value[VGA_W-1:0] = status.vga_code;
        value[8] = status.signal_detect;
      end
      REG_SNAP_SET: begin
        value[15:0] = status.flip_count;
        value[16] = status.work_tag;
        value[23:20] = status.seq_state;
        value[24] = status.prbs_sync;
      end
      REG_SNAP_PRBS_ERR: value = status.prbs_errors;
      REG_SNAP_PRBS_BITS: value = status.prbs_bits_hi;
      REG_SNAP_SNR_SIG: value = status.snr_signal;
      REG_SNAP_SNR_ERR: value = status.snr_error;
      REG_SNAP_BRINGUP: value[BRINGUP_W-1:0] = status.bringup_cycles;
      default: begin
        slice = int'((addr - REG_SNAP_OFFSET) >> 2);
        value = 32'(signed'(status.offset[slice]));
      end
    endcase
    return value;
  endfunction

  function automatic bit is_snap_addr(logic [ADDR_W-1:0] addr);
    return (addr >= REG_SNAP_CDR && addr <= REG_SNAP_SNR_ERR) || addr == REG_SNAP_BRINGUP ||
        (addr >= REG_SNAP_OFFSET && addr < REG_SNAP_OFFSET + 4 * SLICES);
  endfunction

  // Bits of a status register that must read 0
  function automatic word_t reserved_bits(logic [ADDR_W-1:0] addr);
    case (addr)
      REG_IRQ_STATUS: return ~32'h0000_007f;
      REG_CMD_STATUS: return ~32'h001f_011f;
      REG_HIST_DATA: return ~32'hc000_ffff;
      REG_SNAP_CDR: return ~32'h0000_037f;
      REG_SNAP_AGC: return ~32'h0000_013f;
      REG_SNAP_SET: return ~32'h01f1_ffff;
      REG_SNAP_BRINGUP: return ~32'h000f_ffff;
      default: return '0;
    endcase
  endfunction

  // Histogram answer of the testbench RAM model
  function automatic logic [15:0] hist_pattern(logic [8:0] addr, logic [15:0] salt);
    return 16'(addr) * 16'd37 + 16'd11 ^ salt;
  endfunction

  // COMMIT RECORDS
  class stg_ctl_commit;
    int id;
    commit_source_e source;
    group_mask_t mask;  // effective mask
    bit bank_select;
    set_t fresh;  // masked groups to be copied
    realtime accepted;
    longint request_cycle;  // DSP cycle that first sampled the request, -1 before
    longint copy_cycle;  // DSP cycle of the visible copy, -1 if not seen
    realtime copy_time;
    bit cancelled;  // may no longer flip after cancel_deadline
    realtime cancel_deadline;
    bit abort_allowed;  // a DSP reset or sequencer abort makes ABORTED legal
    bit flipped;
    longint flip_cycle;
    realtime flip_time;
    bit ended;

    function new(int id, commit_source_e source, group_mask_t mask, bit bank_select, set_t fresh,
                 realtime accepted);
      this.id = id;
      this.source = source;
      this.mask = mask;
      this.bank_select = bank_select;
      this.fresh = fresh;
      this.accepted = accepted;
      request_cycle = -1;
      copy_cycle = -1;
      copy_time = 0;
      cancelled = 0;
      cancel_deadline = 0;
      abort_allowed = 0;
      flipped = 0;
      flip_cycle = -1;
      flip_time = 0;
      ended = 0;
    endfunction

    function bit may_flip(realtime now);
      return !flipped && !ended && (!cancelled || now <= cancel_deadline);
    endfunction

    function bit done_legal(realtime now);
      return flipped && (now >= flip_time + DRAIN_CYCLES * dsp_period);
    endfunction
  endclass

  // MODEL
  class stg_ctl_model;
    variant_e variant;
    int unsigned lanes;

    // Configuration side
    bank_words_t bank[2];
    ctrl_words_t shadow;
    logic [EVENTS-1:0] irq_enable;
    bit active_valid;
    bit active_bank;
    bit active_clear_pending;  // a DSP reset is not yet seen by the configuration side
    bit bank_locked[2];
    bit shadow_locked;
    commit_result_e result;
    group_mask_t last_mask;
    stg_ctl_commit inflight;  // software commit not yet seen to end
    bit busy_tail;  // busy may still be high after the end of a commit
    bit commit_forgotten;  // an APB reset lowered the request of a commit in flight
    longint commit_ack_pclk;  // last pclk edge that sampled the commit acknowledge high
    bit result_known;
    stg_ctl_commit unresolved;  // ended before its result was read
    bit reset_after_unresolved;  // a DSP reset came after that end
    logic [8:0] hist_addr;
    logic [15:0] hist_salt;
    logic [DSP_EVENTS-1:0] pulse_since_apb;
    logic [DSP_EVENTS-1:0] pulse_since_dsp;
    bit commit_event_possible;
    logic [CMDS-1:0] cmd_busy_possible;
    int snap_state;  // 0 registers at reset, 1 pattern of snap_count
    logic [31:0] snap_count;

    // Command and histogram answers, configuration side
    bit port_busy[HS_PORTS];  // accepted, answer not yet taken
    bit port_forgotten[HS_PORTS];  // lowered by an APB reset before its answer
    logic [CMDS-1:0] not_served;  // CMD_STATUS[20:16]
    bit snap_done;  // CMD_STATUS[8]
    word_t hist_data;  // HIST_DATA
    bit prev_port_req[HS_PORTS];
    int served_count[HS_PORTS];
    int refused_count[HS_PORTS];
    bit last_served[HS_PORTS];  // outcome of the last answer taken

    // Command and histogram answers, DSP side
    bit deciding;  // the receivers wait for the first DONE edge after a DSP reset
    bit refuse_due[HS_PORTS];  // request high on that edge
    bit refuse_unsure;  // an APB reset came just before that edge
    bit answered[HS_PORTS];  // an acknowledge rose for the request held
    bit answered_before_reset[HS_PORTS];  // and a DSP reset followed it
    bit answer_served[HS_PORTS];
    status_t answer_status;
    logic [15:0] answer_hist;
    logic [31:0] request_count[HS_PORTS];  // status count at the acceptance
    int port_actions[HS_PORTS];  // command pulses or RAM reads since then, up to a DSP reset
    bit prev_port_ack[HS_PORTS];
    bit prev_dsp_ready;
    longint apb_reset_dsp;  // DSP edges at the last APB reset

    // Commit bookkeeping
    stg_ctl_commit commits[$];
    int next_id;
    int done_count;
    int aborted_count;

    // Reset timing seen from the configuration side
    bit apb_running;
    bit dsp_running;
    longint pclk_edges;
    longint dsp_edges;
    longint apb_release_edge;  // pclk edge that first sampled presetn high
    longint dsp_release_pclk;  // pclk edges at the DSP reset release
    longint dsp_release_dsp;  // DSP edges at the DSP reset release
    longint dsp_reset_start_pclk;  // pclk edges at the first DSP edge that sampled reset
    bit dsp_reset_seen_once;
    longint apb_release_dsp;  // DSP edges at the APB reset release

    // Sequencer state the boundary check needs, kept by the testbench
    longint seq_grant_since;  // cycle sw_grant last rose, -1 while low
    bit seq_busy;  // a sequencer commit is outstanding

    // DSP side
    set_t dsp_set[2];
    bit work_tag;
    longint cycle;
    logic [15:0] epoch;
    bit drain_active;
    longint drain_end;
    set_t frozen;
    bit started;
    bit prev_commit_req;
    longint ready_drain_end;  // an APB reset waits for the drain that ends here
    logic prev_flip;
    logic prev_seq_flip;
    int kept_updates;
    int stale_updates;
    int flip_updates;
    int flip_count;
    int copy_count;

    function new(variant_e variant, int unsigned lanes);
      this.variant = variant;
      this.lanes = lanes;
      next_id = 0;
      done_count = 0;
      aborted_count = 0;
      pclk_edges = 0;
      dsp_edges = 0;
      commit_forgotten = 0;
      commit_ack_pclk = -1000;
      apb_release_edge = 0;
      dsp_release_pclk = 0;
      dsp_release_dsp = 0;
      dsp_reset_start_pclk = 0;
      dsp_reset_seen_once = 0;
      apb_release_dsp = 0;
      apb_reset_dsp = -FORGOTTEN_DSP_MAX;
      deciding = 0;
      refuse_unsure = 0;
      prev_dsp_ready = 0;
      for (int port = 0; port < HS_PORTS; port++) begin
        refuse_due[port] = 0;
        answered[port] = 0;
        answered_before_reset[port] = 0;
        answer_served[port] = 0;
        request_count[port] = '0;
        port_actions[port] = 0;
        prev_port_ack[port] = 0;
        prev_port_req[port] = 0;
        port_busy[port] = 0;
        served_count[port] = 0;
        refused_count[port] = 0;
        last_served[port] = 0;
      end
      apb_running = 0;
      dsp_running = 0;
      started = 0;
      pulse_since_dsp = '0;
      kept_updates = 0;
      stale_updates = 0;
      flip_updates = 0;
      flip_count = 0;
      copy_count = 0;
      cycle = 0;
      ready_drain_end = 0;
      prev_flip = 1'b0;
      prev_seq_flip = 1'b0;
      seq_grant_since = 0;
      seq_busy = 0;
      reset_apb_state();
      reset_dsp_state();
    endfunction

    function void error(string text);
      bench_error(text);
    endfunction

    // RESETS
    function void reset_apb_state();
      bank_t default_bank;
      default_bank = bank_default(variant);
      bank[0] = bank_to_words(default_bank, variant);
      bank[1] = bank_to_words(default_bank, variant);
      shadow = ctrl_to_words(ctrl_default(variant));
      irq_enable = '0;
      active_valid = 0;
      active_bank = 0;
      active_clear_pending = 0;
      bank_locked[0] = 0;
      bank_locked[1] = 0;
      shadow_locked = 0;
      result = RESULT_NONE;
      last_mask = '0;
      inflight = null;
      busy_tail = 0;
      result_known = 1;
      unresolved = null;
      hist_addr = '0;
      pulse_since_apb = pulse_since_dsp;
      commit_event_possible = 0;
      cmd_busy_possible = '0;
      snap_state = 0;
      snap_count = '0;
      not_served = '0;
      snap_done = 0;
      hist_data = '0;
      for (int port = 0; port < HS_PORTS; port++) begin
        port_forgotten[port] = port_busy[port];
        port_busy[port] = 0;
      end
    endfunction

    function void reset_dsp_state();
      pulse_since_dsp = '0;
      dsp_set[0] = set_default(variant);
      dsp_set[1] = set_default(variant);
      work_tag = 0;
      epoch = '0;
      drain_active = 0;
      drain_end = 0;
      frozen = dsp_set[1];
      prev_commit_req = 0;
    endfunction

    // Called at the pclk edge that first samples presetn low
    function void apb_reset_start();
      if (drain_active) ready_drain_end = drain_end;
      foreach (commits[index]) begin
        if (!commits[index].flipped && !commits[index].ended && !commits[index].cancelled &&
            commits[index].source == SRC_SW) begin
          commits[index].cancelled = 1;
          commits[index].cancel_deadline = $realtime + CANCEL_GRACE * dsp_period;
        end
      end
      if (inflight != null) commit_forgotten = 1;
      apb_reset_dsp = dsp_edges;
      reset_apb_state();
    endfunction

    // Called at the first DSP edge that samples rst_dsp_n low
    function void dsp_reset_start();
      foreach (commits[index]) begin
        if (!commits[index].ended) begin
          commits[index].abort_allowed = 1;
          if (!commits[index].flipped) begin
            commits[index].cancelled = 1;
            commits[index].cancel_deadline = $realtime;
          end
        end
      end
      if (active_valid) active_clear_pending = 1;
      if (unresolved != null) reset_after_unresolved = 1;
      dsp_reset_start_pclk = pclk_edges;
      dsp_reset_seen_once  = 1;
    endfunction

    // Sequencer abort of a granted software commit that has not flipped
    function void sequencer_abort();
      foreach (commits[index]) begin
        if (!commits[index].ended && !commits[index].flipped && commits[index].source == SRC_SW)
        begin
          commits[index].abort_allowed = 1;
          if (!commits[index].cancelled) begin
            commits[index].cancelled = 1;
            commits[index].cancel_deadline = $realtime + dsp_period;
          end
        end
      end
    endfunction

    // COMMAND AND HISTOGRAM ANSWERS
    function string port_name(int port);
      return (port == HIST_PORT) ? "histogram read" : $sformatf("command %0d", port);
    endfunction

    // Effect of an accepted CMD or HIST_ADDR write on its access edge
    function void port_accept(int port, logic [31:0] count);
      port_busy[port] = 1;
      port_forgotten[port] = 0;
      answered[port] = 0;
      answered_before_reset[port] = 0;
      port_actions[port] = 0;
      request_count[port] = count;
      if (port == HIST_PORT) hist_data[31:30] = 2'b00;
      else not_served[port] = 1'b0;
      if (port == CMD_SNAPSHOT) snap_done = 0;
    endfunction

    // Configuration side after a pclk edge: a request that falls while presetn is high has
    // taken the answer of the last acknowledge
    function void port_pclk(logic [HS_PORTS-1:0] request);
      for (int port = 0; port < HS_PORTS; port++) begin
        if (request[port] && !prev_port_req[port] && !port_busy[port])
          error($sformatf("%s raised with no write accepted", port_name(port)));
        if (!request[port] && prev_port_req[port] && apb_running) begin
          if (!port_busy[port]) error($sformatf("%s fell with none accepted", port_name(port)));
          else if (!answered[port])
            error($sformatf("%s fell before an acknowledge", port_name(port)));
          else port_take(port);
        end
        prev_port_req[port] = request[port];
      end
    endfunction

    function void port_take(int port);
      port_busy[port]   = 0;
      last_served[port] = answer_served[port];
      if (answer_served[port]) begin
        served_count[port]++;
        if (port == HIST_PORT) hist_data = {2'b10, 14'd0, answer_hist};
        if (port == CMD_SNAPSHOT) begin
          snap_done  = 1;
          snap_state = 1;
          snap_count = answer_status.prbs_errors;
        end
      end else begin
        refused_count[port]++;
        if (port == HIST_PORT) hist_data[31:30] = 2'b11;
        else not_served[port] = 1'b1;
      end
    endfunction

    // DSP side after a DSP edge. A receiver refuses exactly the request that is high on the
    // first DONE edge after a DSP reset and serves every other one once.
    function void port_dsp(bit rst_sampled, bit dsp_ready, logic [HS_PORTS-1:0] request,
                           logic [HS_PORTS-1:0] ack, logic [HS_PORTS-1:0] served, status_t status,
                           logic [15:0] hist, logic [CMDS-1:0] pulses, bit ram_read,
                           logic [31:0] count);
      bit recent_apb_reset;
      logic [31:0] captured;
      if (!rst_sampled) begin
        deciding = 1;
        prev_dsp_ready = 0;
        for (int port = 0; port < HS_PORTS; port++) begin
          if (answered[port]) answered_before_reset[port] = 1;
          port_actions[port]  = 0;
          prev_port_ack[port] = 0;
        end
        return;
      end
      recent_apb_reset = (dsp_edges - apb_reset_dsp <= longint'(FORGOTTEN_DSP_MAX));

      // First DONE edge
      if (dsp_ready && !prev_dsp_ready && deciding) begin
        deciding = 0;
        refuse_unsure = recent_apb_reset;
        for (int port = 0; port < HS_PORTS; port++) refuse_due[port] = request[port];
      end
      prev_dsp_ready = dsp_ready;

      // Command pulses and RAM reads: at most one per request, none for a forgotten one
      // after its synchronizer has emptied
      for (int port = 0; port < HS_PORTS; port++) begin
        if ((port == HIST_PORT) ? ram_read : (port != CMD_SNAPSHOT && pulses[port])) begin
          if (port_busy[port] || (port_forgotten[port] && recent_apb_reset)) begin
            port_actions[port]++;
            if (port_actions[port] > 1)
              error($sformatf("%s served %0d times", port_name(port), port_actions[port]));
          end else begin
            error($sformatf("%s served with no request", port_name(port)));
          end
        end
      end

      // Acknowledges
      for (int port = 0; port < HS_PORTS; port++) begin
        if (ack[port] && !prev_port_ack[port]) begin
          if (port_forgotten[port] && !port_busy[port]) begin
            refuse_due[port] = 0;
          end else if (!port_busy[port]) begin
            error($sformatf("%s acknowledged with no request", port_name(port)));
          end else begin
            if (answered[port] && !answered_before_reset[port])
              error($sformatf("%s acknowledged twice", port_name(port)));
            if (!refuse_unsure && served[port] && refuse_due[port])
              error($sformatf(
                    "%s high on the first DONE edge after a DSP reset answered as served",
                    port_name(
                        port
                    )
                    ));
            if (!refuse_unsure && !served[port] && !refuse_due[port])
              error($sformatf(
                    "%s answered as not served with no DSP reset before it", port_name(port)));
            if (served[port] && port == CMD_SNAPSHOT) begin
              captured = status.prbs_errors;
              if (status !== status_pattern(captured))
                error($sformatf("snapshot returned is no status of one edge (count %0d)", captured
                      ));
              else if (captured < request_count[port] || captured > count)
                error($sformatf(
                      "snapshot of count %0d outside the request window %0d to %0d",
                      captured,
                      request_count[port],
                      count
                      ));
            end
            if (served[port] && port == HIST_PORT && hist !== hist_pattern(hist_addr, hist_salt))
              error($sformatf(
                    "histogram read served with 0x%04h for bin %0d, expected 0x%04h",
                    hist,
                    hist_addr,
                    hist_pattern(
                        hist_addr, hist_salt
                    )
                    ));
            if (port != CMD_SNAPSHOT && served[port] && port_actions[port] != 1)
              error($sformatf(
                    "%s answered as served after %0d actions since the last DSP reset",
                    port_name(
                        port
                    ),
                    port_actions[port]
                    ));
            if (port != CMD_SNAPSHOT && !served[port] && port_actions[port] != 0)
              error($sformatf(
                    "%s answered as not served but served after the DSP reset", port_name(port)));
            answered[port] = 1;
            answered_before_reset[port] = 0;
            answer_served[port] = served[port];
            if (port == CMD_SNAPSHOT) answer_status = status;
            if (port == HIST_PORT) answer_hist = hist;
            refuse_due[port] = 0;
          end
        end
        prev_port_ack[port] = ack[port];
      end
    endfunction

    // READY WINDOWS
    function bit ready_never();
      if (!apb_running) return 1;
      if (pclk_edges - apb_release_edge < NOT_READY_PCLK) return 1;
      if (!dsp_running && pclk_edges - dsp_reset_start_pclk >= 3) return 1;
      if (dsp_reset_seen_once && dsp_running && pclk_edges - dsp_release_pclk < 2 &&
          dsp_release_pclk - dsp_reset_start_pclk >= 3)
        return 1;
      return 0;
    endfunction

    function bit ready_sure();
      if (!apb_running || !dsp_running) return 0;
      if (pclk_edges - apb_release_edge < READY_PCLK_MAX) return 0;
      if (dsp_edges - apb_release_dsp < READY_DSP_MAX) return 0;
      if (pclk_edges - dsp_release_pclk < READY_PCLK_MAX) return 0;
      if (dsp_edges - dsp_release_dsp < READY_DSP_MAX) return 0;
      if (cycle < ready_drain_end + READY_DSP_MAX) return 0;
      return 1;
    endfunction

    // COMMIT END
    // Applies the end of the in-flight commit with the result seen, checking that it may end now
    function void end_inflight(commit_result_e seen_result);
      if (inflight == null) return;
      if (seen_result == RESULT_DONE) begin
        if (!inflight.flipped)
          error($sformatf("commit %0d reported DONE without a flip of its values", inflight.id));
        else if (!inflight.done_legal($realtime))
          error($sformatf(
                "commit %0d reported DONE %0.1f DSP cycles after its flip",
                inflight.id,
                ($realtime - inflight.flip_time) / dsp_period
                ));
        if (has_bank_group(inflight.mask)) begin
          active_valid = 1;
          active_bank  = inflight.bank_select;
          if (inflight.abort_allowed) active_clear_pending = 1;
        end
        done_count++;
      end else begin
        count_undone_end(inflight, seen_result);
      end
      result = seen_result;
      result_known = 1;
      release_inflight();
    endfunction

    // A lock was seen released, or a new COMMIT accepted, before the result was read
    function void end_inflight_unknown();
      if (inflight == null) return;
      if (!end_legal_now())
        error($sformatf("commit %0d seen ended before it may end", inflight.id));
      unresolved = inflight;
      reset_after_unresolved = 0;
      result_known = 0;
      release_inflight();
    endfunction

    function void release_inflight();
      inflight.ended = 1;
      last_mask = inflight.mask;
      bank_locked[0] = 0;
      bank_locked[1] = 0;
      shadow_locked = 0;
      inflight = null;
      busy_tail = 1;
    endfunction

    // An ABORTED end is counted, and a NONE end is an error
    function void count_undone_end(stg_ctl_commit commit, commit_result_e seen_result);
      if (seen_result == RESULT_ABORTED) begin
        if (!commit.abort_allowed)
          error($sformatf(
                "commit %0d reported ABORTED with no DSP reset or sequencer abort", commit.id));
        aborted_count++;
      end else begin
        error($sformatf("commit %0d ended with result NONE", commit.id));
      end
    endfunction

    // Settles the result and active bank of an end seen without its result
    function void resolve_end(commit_result_e seen_result);
      if (unresolved == null) return;
      if (seen_result == RESULT_DONE) begin
        if (!unresolved.flipped)
          error($sformatf("commit %0d reported DONE without a flip of its values", unresolved.id));
        if (has_bank_group(unresolved.mask)) begin
          active_valid = 1;
          active_bank = unresolved.bank_select;
          active_clear_pending = unresolved.abort_allowed || reset_after_unresolved;
        end
        done_count++;
      end else begin
        count_undone_end(unresolved, seen_result);
      end
      result = seen_result;
      result_known = 1;
      unresolved = null;
      reset_after_unresolved = 0;
    endfunction

    // The active bank may differ from the model until an unresolved end is settled
    function bit active_unsure(int index);
      if (active_clear_pending && active_valid && active_bank == index) return 1;
      if (unresolved != null && has_bank_group(unresolved.mask) && unresolved.flipped) return 1;
      return 0;
    endfunction

    // The DSP side may still refuse a commit that an APB reset forgot, and a commit is in
    // flight while its synchronized acknowledge is high
    function bit forgotten_ack_crossing();
      return commit_forgotten && pclk_edges - commit_ack_pclk <= SYNC_STAGES + 1;
    endfunction

    function bit end_legal_now();
      if (inflight == null) return 0;
      return inflight.done_legal($realtime) || inflight.abort_allowed;
    endfunction

    // COMMIT_STATUS
    function void check_commit_status(word_t data);
      bit busy;
      commit_result_e seen_result;
      bit seen_active_valid;
      bit seen_active_bank;
      bit seen_ready;
      bit [2:0] seen_locks;
      bit [2:0] model_locks;
      group_mask_t seen_mask;
      busy = data[0];
      seen_result = commit_result_e'(data[2:1]);
      seen_active_valid = data[3];
      seen_active_bank = data[4];
      seen_ready = data[5];
      seen_locks = data[8:6];
      seen_mask = data[13:9];
      if (data[31:14] != 0) error($sformatf("COMMIT_STATUS reserved bits set: 0x%08h", data));

      // Ready
      if (seen_ready && ready_never()) error("COMMIT_STATUS.ready high inside the flag handshake");
      if (!seen_ready && ready_sure()) error("COMMIT_STATUS.ready low long after both resets");

      // End of the in-flight commit, seen as busy low or the locks released
      if (inflight != null && (!busy || seen_locks == 0)) begin
        if (!end_legal_now())
          error($sformatf(
                "commit %0d seen ended (status 0x%08h) before it may end", inflight.id, data));
        end_inflight(seen_result);
      end

      // Result of an end seen before this read
      if (!result_known) resolve_end(seen_result);

      // DSP reset seen by the configuration side
      if (active_clear_pending) begin
        if (!seen_active_valid) begin
          active_valid = 0;
          active_clear_pending = 0;
        end else if (!active_valid) begin
          error("COMMIT_STATUS.active_valid set with no bank committed");
        end else if (dsp_running && pclk_edges - dsp_release_pclk > READY_PCLK_MAX) begin
          error("COMMIT_STATUS.active_valid still set after a DSP reset");
          active_valid = 0;
          active_clear_pending = 0;
        end
      end

      model_locks = {shadow_locked, bank_locked[1], bank_locked[0]};
      if (seen_locks != model_locks)
        error(
            $sformatf(
            "COMMIT_STATUS locks (shadow, bank 1, bank 0) %b, expected %b", seen_locks, model_locks
            ));
      if (seen_result != result)
        error($sformatf("COMMIT_STATUS.result %0d, expected %0d", seen_result, result));
      if (inflight == null) begin
        if (busy && !busy_tail && !forgotten_ack_crossing())
          error("COMMIT_STATUS.busy high with no commit in flight");
        if (seen_mask != last_mask)
          error($sformatf("COMMIT_STATUS mask 0x%02h, expected 0x%02h", seen_mask, last_mask));
      end else if (seen_mask != last_mask && seen_mask != inflight.mask) begin
        error($sformatf(
              "COMMIT_STATUS mask 0x%02h during commit %0d of mask 0x%02h",
              seen_mask,
              inflight.id,
              inflight.mask
              ));
      end
      if (!busy) busy_tail = 0;
      if (!active_clear_pending) begin
        if (seen_active_valid != active_valid)
          error($sformatf(
                "COMMIT_STATUS.active_valid %b, expected %b", seen_active_valid, active_valid));
        if (active_valid && seen_active_bank != active_bank)
          error($sformatf("COMMIT_STATUS active bank %b, expected %b", seen_active_bank, active_bank
                ));
      end
    endfunction

    // Outcome of a bank write: 1 PSLVERR, 0 accepted, -1 either
    function int bank_write_blocked(int index);
      bit may_end;
      may_end = end_legal_now();
      if (bank_locked[index]) return may_end ? -1 : 1;
      if (active_unsure(index)) return -1;
      if (inflight != null && may_end && inflight.flipped && has_bank_group(inflight.mask))
        return -1;
      return (active_valid && active_bank == index) ? 1 : 0;
    endfunction

    function int shadow_write_blocked();
      if (shadow_locked && end_legal_now()) return -1;
      return shadow_locked ? 1 : 0;
    endfunction

    // Outcome of a COMMIT write: 1 PSLVERR, 0 accepted, -1 either
    function int commit_write_blocked(group_mask_t mask, bit bank_select);
      group_mask_t kept;
      int ready;
      int busy;
      int active;
      kept = effective_mask(mask, variant);
      if (kept == 0) return 1;
      ready = ready_sure() ? 1 : (ready_never() ? 0 : -1);
      if (inflight != null) busy = end_legal_now() ? -1 : 1;
      else busy = (busy_tail || forgotten_ack_crossing()) ? -1 : 0;
      // The end of a flipped commit may have moved the active bank either way
      if (!has_bank_group(kept)) active = 0;
      else if (active_unsure(bank_select)) active = -1;
      else if (inflight != null && busy == -1 && inflight.flipped && has_bank_group(inflight.mask))
        active = -1;
      else active = (active_valid && active_bank == bank_select) ? 1 : 0;
      if (ready == 0 || busy == 1 || active == 1) return 1;
      if (ready == 1 && busy == 0 && active == 0) return 0;
      return -1;
    endfunction

    // Bookkeeping of an accepted COMMIT write
    function stg_ctl_commit accept_commit(group_mask_t mask, bit bank_select);
      stg_ctl_commit record;
      group_mask_t kept;
      set_t fresh;
      kept = effective_mask(mask, variant);
      if (inflight != null) end_inflight_unknown();
      busy_tail = 0;
      commit_forgotten = 0;
      fresh = set_from_parts(bank_from_words(bank[bank_select], variant), ctrl_from_words(shadow));
      record = new(next_id++, SRC_SW, kept, bank_select, fresh, $realtime);
      commits.push_back(record);
      inflight = record;
      commit_event_possible = 1;
      if (has_bank_group(kept)) bank_locked[bank_select] = 1;
      if (kept[GRP_CTRL]) shadow_locked = 1;
      return record;
    endfunction

    function stg_ctl_commit sequencer_commit(group_mask_t mask, gear_grp_t gear, bit mlse_enable);
      stg_ctl_commit record;
      set_t fresh;
      fresh = set_default(variant);
      fresh.gear = gear;
      fresh.mlse.enable = mlse_enable;
      record = new(next_id++, SRC_SEQ, mask, 0, fresh, $realtime);
      commits.push_back(record);
      return record;
    endfunction

    // REGISTER ACCESS CHECKS
    function word_t config_value();
      word_t value;
      value = '0;
      value[15:0] = lanes[15:0];
      value[20:16] = 5'(ntaps(variant));
      value[24] = (variant == VARIANT_SR);
      return value;
    endfunction

    function int bank_index(logic [ADDR_W-1:0] addr);
      return (addr >= REG_BANK1) ? 1 : 0;
    endfunction

    function int word_index(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] base);
      return int'((addr - base) >> 2);
    endfunction

    // Checks a read whose value is fully determined by the model; others return 0
    function bit check_plain_read(logic [ADDR_W-1:0] byte_addr, word_t data, logic slverr);
      logic [ADDR_W-1:0] addr;
      word_t expected;
      reg_kind_e kind;
      addr = {byte_addr[ADDR_W-1:2], 2'b00};
      kind = reg_kind(addr);
      if (kind == REG_KIND_UNMAPPED) begin
        if (slverr !== 1'b1) error($sformatf("read of unmapped 0x%03h without PSLVERR", addr));
        return 1;
      end
      if (slverr !== 1'b0) begin
        error($sformatf("read of 0x%03h returned PSLVERR", addr));
        return 1;
      end
      case (kind)
        REG_KIND_COMMIT, REG_KIND_CMD, REG_KIND_IRQ_ENABLE, REG_KIND_HIST_ADDR, REG_KIND_BANK,
            REG_KIND_CTRL:
        ;
        default: begin
          if (addr == REG_ID) expected = ID_VALUE;
          else if (addr == REG_CONFIG) expected = config_value();
          else if (addr == REG_COMMIT_STATUS) begin
            check_commit_status(data);
            return 1;
          end else begin
            check_status_read(addr, data);
            return 1;
          end
        end
      endcase
      case (kind)
        REG_KIND_COMMIT, REG_KIND_CMD: expected = '0;
        REG_KIND_IRQ_ENABLE: expected = 32'(irq_enable);
        REG_KIND_HIST_ADDR: expected = 32'(hist_addr);
        REG_KIND_BANK:
        expected = bank[bank_index(addr)][word_index(addr, bank_index(addr)?REG_BANK1 : REG_BANK0)];
        REG_KIND_CTRL: expected = shadow[word_index(addr, REG_CTRL)];
        default: ;
      endcase
      if (data !== expected)
        error($sformatf("read of 0x%03h returned 0x%08h, expected 0x%08h", addr, data, expected));
      return 1;
    endfunction

    // Status registers whose value depends on crossings: only what must hold at any time
    function void check_status_read(logic [ADDR_W-1:0] addr, word_t data);
      word_t expected;
      logic [EVENTS-1:0] possible;
      if ((data & reserved_bits(addr)) != 0)
        error($sformatf("read of 0x%03h returned reserved bits: 0x%08h", addr, data));
      if (addr == REG_IRQ_STATUS) begin
        possible = {pulse_since_apb | pulse_since_dsp, commit_event_possible};
        if ((data[EVENTS-1:0] & ~possible) != 0)
          error($sformatf(
                "IRQ_STATUS 0x%02h has bits with no event (possible 0x%02h)",
                data[EVENTS-1:0],
                possible
                ));
      end else if (addr == REG_CMD_STATUS) begin
        if ((data[CMDS-1:0] & ~cmd_busy_possible) != 0)
          error($sformatf("CMD_STATUS busy 0x%02h with no command in flight", data[CMDS-1:0]));
        cmd_busy_possible &= data[CMDS-1:0];
        if (data[8] !== snap_done)
          error($sformatf("CMD_STATUS[8] %b, expected %b", data[8], snap_done));
        if (data[16+:CMDS] !== not_served)
          error($sformatf(
                "CMD_STATUS not served 0x%02h, expected 0x%02h", data[16+:CMDS], not_served));
      end else if (addr == REG_HIST_DATA) begin
        if (data !== hist_data)
          error($sformatf("HIST_DATA 0x%08h, expected 0x%08h", data, hist_data));
      end else if (is_snap_addr(addr)) begin
        expected = (snap_state == 0) ? '0 : snap_word(status_pattern(snap_count), addr);
        if (data != expected)
          error($sformatf(
                "snapshot register 0x%03h reads 0x%08h, expected 0x%08h", addr, data, expected));
      end
    endfunction

    // Checks a write to a bank, the shadow, IRQ_ENABLE or a read-only or unmapped address
    function bit check_plain_write(logic [ADDR_W-1:0] byte_addr, word_t data, logic [3:0] strobe,
                                   logic slverr);
      logic [ADDR_W-1:0] addr;
      reg_kind_e kind;
      int blocked;
      int index;
      int word;
      addr = {byte_addr[ADDR_W-1:2], 2'b00};
      kind = reg_kind(addr);
      case (kind)
        REG_KIND_UNMAPPED, REG_KIND_RO: begin
          if (slverr !== 1'b1) error($sformatf("write to 0x%03h without PSLVERR", addr));
          return 1;
        end
        REG_KIND_IRQ_ENABLE: begin
          if (slverr !== 1'b0) error("write to IRQ_ENABLE returned PSLVERR");
          irq_enable = apply_strobe(32'(irq_enable), data, strobe);
          return 1;
        end
        REG_KIND_BANK: begin
          index = bank_index(addr);
          word = word_index(addr, index ? REG_BANK1 : REG_BANK0);
          blocked = bank_write_blocked(index);
        end
        REG_KIND_CTRL: begin
          index = -1;
          word = word_index(addr, REG_CTRL);
          blocked = shadow_write_blocked();
        end
        default: return 0;
      endcase
      if (blocked == 1 && slverr !== 1'b1)
        error($sformatf(
              "write to 0x%03h accepted while %s",
              addr,
              (index < 0) ? "the shadow is locked" : "the bank is active or locked"
              ));
      else if (blocked == 0 && slverr !== 1'b0)
        error($sformatf("write to 0x%03h returned PSLVERR", addr));
      if (slverr === 1'b0) begin
        if (blocked == -1 && index >= 0 && bank_locked[index]) end_inflight_unknown();
        if (blocked == -1 && index < 0 && shadow_locked) end_inflight_unknown();
        if (index >= 0 && active_clear_pending && active_valid && active_bank == index) begin
          active_valid = 0;
          active_clear_pending = 0;
        end
        if (index < 0)
          shadow[word] = apply_strobe(shadow[word], data, strobe) & ctrl_field_mask() [word];
        else
          bank[index][word] = apply_strobe(
              bank[index][word], data, strobe
          ) & bank_field_mask(
              variant
          ) [word];
      end
      return 1;
    endfunction


    // DSP SIDE
    // One DSP cycle: inputs sampled at the edge, outputs seen after it
    function void dsp_cycle(bit rst_sampled, bit upd_valid, bit upd_tag,
                            logic [UPD_SEL_W-1:0] upd_sel, coef_t upd_value, bit commit_req,
                            bit seq_req, set_t seen_set0, set_t seen_set1, bit seen_tag,
                            bit seen_flip, bit seen_seq_flip);
      set_t seen[2];
      set_t working;
      set_t expected;
      bit flipped;
      bit boundary;
      int unsigned bits;
      stg_ctl_commit match;
      string reason;
      seen[0] = seen_set0;
      seen[1] = seen_set1;
      dsp_edges++;

      if (!rst_sampled) begin
        if (dsp_running || !started) dsp_reset_start();
        dsp_running = 0;
        started = 1;
        cycle++;
        reset_dsp_state();
        if (seen_tag !== 1'b0) error("work_tag not 0 in DSP reset");
        if (seen[0] !== dsp_set[0] || seen[1] !== dsp_set[1])
          error($sformatf(
                "sets not at their defaults in DSP reset:%s /%s",
                set_diff(
                    seen[0], dsp_set[0]
                ),
                set_diff(
                    seen[1], dsp_set[1]
                )
                ));
        prev_flip = seen_flip;
        prev_seq_flip = seen_seq_flip;
        return;
      end
      if (!dsp_running) begin
        dsp_release_pclk = pclk_edges;
        dsp_release_dsp  = dsp_edges;
      end
      dsp_running = 1;
      if (!started) return;
      cycle++;

      epoch++;

      // Request first seen by the DSP side
      if (commit_req && !prev_commit_req) begin
        foreach (commits[index]) begin
          if (commits[index].source == SRC_SW && commits[index].request_cycle < 0 &&
              !commits[index].ended && !commits[index].cancelled)
            commits[index].request_cycle = cycle;
        end
      end
      prev_commit_req = commit_req;

      working = dsp_set[work_tag];
      bits = epoch_bits(working);
      boundary = (epoch & 16'((1 << bits) - 1)) == 0;
      flipped = (seen_tag !== work_tag);

      // Flip outputs are high in the cycle that ends with the flip edge
      if (prev_flip !== flipped)
        error($sformatf(
              "flip output %b in the cycle before an edge where the tag %s",
              prev_flip,
              flipped ? "flipped" : "held"
              ));
      if (prev_seq_flip !== flipped)
        error($sformatf(
              "seq.flip %b in the cycle before an edge where the tag %s",
              prev_seq_flip,
              flipped ? "flipped" : "held"
              ));
      prev_flip = seen_flip;
      prev_seq_flip = seen_seq_flip;

      if (flipped) begin
        flip_count++;
        if (!boundary)
          error($sformatf("flip at epoch count 0x%04h, not a boundary of %0d bits", epoch, bits));
        if (upd_valid && upd_tag == work_tag) flip_updates++;

        // Find the commit the new set belongs to
        match = null;
        for (int index = commits.size() - 1; index >= 0; index--) begin
          if (commits[index].may_flip($realtime)) begin
            expected = set_merge(working, commits[index].fresh, commits[index].mask);
            if (seen[!work_tag] === expected) begin
              match = commits[index];
              break;
            end
          end
        end
        if (match == null) begin
          reason = "";
          foreach (commits[index]) begin
            if (commits[index].may_flip($realtime)) begin
              expected = set_merge(working, commits[index].fresh, commits[index].mask);
              reason = {
                reason,
                $sformatf(
                    " commit %0d differs in%s",
                    commits[index].id,
                    set_diff(
                        seen[!work_tag], expected
                    )
                )
              };
            end
          end
          if (reason == "") reason = " no commit may flip";
          error({"flip does not match a pending commit:", reason});
        end else begin
          match.flipped = 1;
          if (match.cancelled) ready_drain_end = cycle + DRAIN_CYCLES;
          match.flip_cycle = cycle;
          match.flip_time  = $realtime;
          if (match.copy_cycle >= 0 && cycle - match.copy_cycle < COPY_WAIT)
            error($sformatf("flip %0d cycles after the copy", cycle - match.copy_cycle));
          if (match.request_cycle >= 0 && cycle - match.request_cycle < SYNC_STAGES + COPY_WAIT)
            error($sformatf("flip %0d cycles after the request", cycle - match.request_cycle));
        end
        if (seen[work_tag] !== working)
          error($sformatf(
                "draining set changed on the flip edge:%s", set_diff(seen[work_tag], working)));
        frozen = working;
        drain_active = 1;
        drain_end = cycle + DRAIN_CYCLES;
        dsp_set[!work_tag] = seen[!work_tag];
        work_tag = seen_tag;
        return;
      end

      // Missed boundary
      if (boundary) begin
        foreach (commits[index]) begin
          if (commits[index].may_flip(
                  $realtime
              ) && !commits[index].cancelled && commits[index].source == SRC_SW &&
                  commits[index].request_cycle >= 0 &&
                  commits[index].request_cycle + COPY_LATENCY_MAX <= cycle &&
                  seq_grant_since >= 0 && seq_grant_since + COPY_LATENCY_MAX <= cycle && !seq_busy)
            error($sformatf(
                  "commit %0d missed the epoch boundary at count 0x%04h", commits[index].id, epoch
                  ));
        end
      end

      // Adaptation update into the working set
      if (upd_valid) begin
        if (upd_tag == work_tag) begin
          working = apply_update(working, upd_sel, upd_value);
          kept_updates++;
        end else begin
          stale_updates++;
        end
      end
      dsp_set[work_tag] = working;
      if (seen[work_tag] !== working)
        error($sformatf("working set differs:%s", set_diff(seen[work_tag], working)));

      // Draining and free set
      if (drain_active && cycle > drain_end) drain_active = 0;
      if (drain_active) begin
        if (seen[!work_tag] !== frozen)
          error($sformatf(
                "draining set changed during the drain:%s", set_diff(seen[!work_tag], frozen)));
      end else if (seen[!work_tag] !== dsp_set[!work_tag]) begin
        check_copy(seen[!work_tag], commit_req || seq_req);
      end
      dsp_set[!work_tag] = seen[!work_tag];
    endfunction

    // Change of the free set: must be the copy of a pending commit
    function void check_copy(set_t seen_free, bit request_high);
      set_t old_free;
      bit found;
      string reason;
      old_free = dsp_set[!work_tag];
      found = 0;
      foreach (commits[index]) begin
        if (commits[index].may_flip(
                $realtime
            ) && commits[index].copy_cycle < 0 &&
                (commits[index].request_cycle >= 0 || commits[index].source == SRC_SEQ)) begin
          if (set_merge(seen_free, commits[index].fresh, commits[index].mask) === seen_free) begin
            commits[index].copy_cycle = cycle;
            commits[index].copy_time  = $realtime;
            copy_count++;
            found = 1;
            break;
          end
        end
      end
      if (!found) begin
        reason = "";
        foreach (commits[index]) begin
          if (!commits[index].ended && !commits[index].flipped)
            reason = {
              reason,
              $sformatf(
                  "; commit %0d source %0d copied at %0d cancelled %b",
                  commits[index].id,
                  commits[index].source,
                  commits[index].copy_cycle,
                  commits[index].cancelled
              )
            };
          if (commits[index].may_flip($realtime) && commits[index].copy_cycle < 0)
            reason = {
              reason,
              $sformatf(
                  "; commit %0d differs in%s",
                  commits[index].id,
                  set_diff(
                      seen_free, set_merge(seen_free, commits[index].fresh, commits[index].mask)
                  )
              )
            };
        end
        error($sformatf(
              "free set changed outside a copy:%s%s", set_diff(seen_free, old_free), reason));
      end
    endfunction

    // Counts kept by the testbench edges
    function void pclk_edge(bit presetn_sampled);
      pclk_edges++;
      if (!presetn_sampled) begin
        if (apb_running) apb_reset_start();
        apb_running = 0;
      end else begin
        if (!apb_running) begin
          apb_release_edge = pclk_edges;
          apb_release_dsp  = dsp_edges;
        end
        apb_running = 1;
      end
    endfunction
  endclass

endpackage
