// Cycle model of the bring-up sequencer, part of stg_ref_pkg.

// CONSTANTS
localparam int SEQ_HISTORY = 1024;  // edges of state kept for snapshot checks
localparam longint BRINGUP_MAX = (longint'(1) <<< BRINGUP_W) - 1;

typedef enum {
  SEQ_COMMIT_NONE,
  SEQ_COMMIT_ACQ,
  SEQ_COMMIT_MLSE,
  SEQ_COMMIT_TRK
} seq_commit_e;

// Sequencer state after one edge, as a snapshot would capture it
typedef struct packed {
  logic [3:0] state;
  logic [BRINGUP_W-1:0] bringup;
} seq_snap_t;

// Software grant in IDLE, FAIL and in TRACK once its commit is done
function automatic bit seq_grant_state(seq_state_e state, bit done);
  return state == SEQ_IDLE || state == SEQ_FAIL || (state == SEQ_TRACK && done);
endfunction

// States that raise sw_abort when they are left
function automatic bit seq_abort_state(seq_state_e state);
  return state == SEQ_IDLE || state == SEQ_FAIL || state == SEQ_TRACK;
endfunction

function automatic seq_commit_e seq_commit_of(seq_state_e state);
  case (state)
    SEQ_ACQUIRE, SEQ_REACQUIRE: return SEQ_COMMIT_ACQ;
    SEQ_MLSE: return SEQ_COMMIT_MLSE;
    SEQ_TRACK: return SEQ_COMMIT_TRK;
    default: return SEQ_COMMIT_NONE;
  endcase
endfunction

// Loss of signal applies in these states
function automatic bit seq_watches_signal(seq_state_e state);
  return state inside {SEQ_AGC, SEQ_ACQUIRE, SEQ_FFE, SEQ_MLSE, SEQ_TRACK, SEQ_REACQUIRE};
endfunction

class stg_ref_seq;
  variant_e variant;

  bit trace;

  // State register, values during the cycle that the next step ends
  seq_state_e state;
  seq_state_e previous;  // state left on the last transition
  longint entered;  // edge the state was entered on
  bit done;  // the commit of the present state is done
  bit trained;
  bit lock_seen;  // lock in the cycle before, for the fall
  bit start_pending;

  // Request on the sequencer port
  bit want;  // the present state still has to raise its request
  bit raised;
  bit own;  // the raised request belongs to the present state
  seq_commit_e kind;
  longint raised_edge;
  longint flip_at;  // flip edge of the raised request, -1 before its flip
  longint released_edge;  // edge the last request fell on

  // Bring-up length
  bit counting;
  longint leave_edge;
  longint bringup;

  // Events and counters since the DSP reset
  int done_events;
  int fail_events;
  int aborts;
  longint abort_edge;  // edge that ends the last sw_abort cycle
  longint state_edges[seq_state_e];  // last entry edge of each state
  seq_snap_t history[longint];  // keyed like the model's status

  // Software commit bookkeeping
  bit sw_granted;  // the pending software commit has met a grant
  seq_state_e cycle_state;  // state in the cycle the last step ended

  function new(variant_e variant_in);
    variant = variant_in;
    trace = $test$plusargs("trace_seq");
    reset();
  endfunction

  function void reset();
    state = SEQ_IDLE;
    previous = SEQ_IDLE;
    entered = 0;
    done = 1'b0;
    trained = 1'b0;
    lock_seen = 1'b0;
    start_pending = 1'b0;
    want = 1'b0;
    raised = 1'b0;
    own = 1'b0;
    kind = SEQ_COMMIT_NONE;
    raised_edge = -1;
    flip_at = -1;
    released_edge = -1;
    counting = 1'b0;
    leave_edge = -1;
    bringup = 0;
    done_events = 0;
    fail_events = 0;
    aborts = 0;
    abort_edge = -1;
    state_edges.delete();
    history.delete();
    sw_granted = 1'b0;
    cycle_state = SEQ_IDLE;
  endfunction

  // OUTPUTS OF THE PRESENT STATE

  function bit agc_run();
    return state inside {SEQ_IDLE, SEQ_AGC, SEQ_TRACK, SEQ_REACQUIRE, SEQ_FAIL};
  endfunction

  function bit agc_track();
    return state inside {SEQ_TRACK, SEQ_REACQUIRE};
  endfunction

  function bit cdr_scale();
    return state inside {SEQ_TRACK, SEQ_REACQUIRE} || trained;
  endfunction

  // A REACQUIRE entered from the AGC state follows the line at another frequency
  function bit cdr_service();
    return state == SEQ_TRACK || (state == SEQ_REACQUIRE && previous == SEQ_TRACK);
  endfunction

  function bit agc_fast();
    return state == SEQ_AGC;
  endfunction

  function bit adapt_run();
    return state inside {SEQ_IDLE, SEQ_FFE, SEQ_MLSE, SEQ_TRACK};
  endfunction

  function bit cdr_hold();
    return state == SEQ_WAIT_SIGNAL;
  endfunction

  function bit sw_grant();
    return seq_grant_state(state, done) && !raised;
  endfunction

  // The START command as the DSP side takes it on the next edge
  function void start();
    start_pending = 1'b1;
  endfunction

  // COMMITS

  // A flip on this edge belongs to the sequencer when its request was raised before the edge and
  // has not flipped yet
  function bit owns_flip(longint at);
    return raised && raised_edge < at && flip_at < 0;
  endfunction

  // The set a sequencer flip installs, from the working set before the flip
  function void commit_set(input set_t working, output set_t fresh, output group_mask_t mask);
    fresh = working;
    mask  = '0;
    case (kind)
      SEQ_COMMIT_ACQ: begin
        fresh.gear = working.ctrl.gear_acq;
        mask[GRP_GEAR] = 1'b1;
      end
      SEQ_COMMIT_TRK: begin
        fresh.gear = working.ctrl.gear_trk;
        mask[GRP_GEAR] = 1'b1;
      end
      SEQ_COMMIT_MLSE: begin
        fresh.mlse.enable = 1'b1;
        mask[GRP_MLSE] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // ONE EDGE

  function void enter(seq_state_e next, longint at);
    if (trace) $display("sequencer model: edge %0d, %s to %s", at, state.name(), next.name());
    if (seq_abort_state(state)) begin
      aborts++;
      abort_edge = at + 1;
    end
    previous = state;
    state = next;
    entered = at;
    done = 1'b0;
    own = 1'b0;
    want = seq_commit_of(next) != SEQ_COMMIT_NONE;
    state_edges[next] = at;
    if (next == SEQ_WAIT_SIGNAL || next == SEQ_FAIL) counting = 1'b0;
    if (next == SEQ_FAIL) fail_events++;
  endfunction

  // Edge number ends the cycle in which signal_detect and lock are the register values after the
  // edge before; ctrl is the working set's CTRL in that cycle
  function void step(longint at, bit signal_detect, bit lock, ctrl_grp_t ctrl,
                     bit software_pending);
    longint count;
    bit lock_fall;
    bit seq_done;
    bit own_done;
    bit finished;
    seq_state_e next;

    cycle_state = state;
    count = at - 1 - entered;
    lock_fall = lock_seen && !lock;
    lock_seen = lock;
    seq_done = raised && flip_at >= 0 && at - 1 == flip_at + longint'(DRAIN_CYCLES);
    own_done = seq_done && own;
    finished = done || own_done;
    if (software_pending && sw_grant()) sw_granted = 1'b1;
    if (!software_pending || at == abort_edge) sw_granted = 1'b0;

    // Request falls on the edge after seq_done
    if (seq_done) begin
      if (trace) $display("sequencer model: edge %0d, seq_done seen, flip at %0d", at, flip_at);
      raised = 1'b0;
      own = 1'b0;
      released_edge = at;
    end

    // Next state: loss of signal, then loss of lock, then lock or a commit done, then the timer.
    // ACQUIRE, REACQUIRE and MLSE move on only after the edge at which their commit is done, so a
    // lock that is already high moves ACQUIRE and REACQUIRE on one edge later, and MLSE leaves one
    // edge later. TRACK stays on the edge its commit is done whatever its timer.
    next = state;
    if (seq_watches_signal(state) && !signal_detect) begin
      next = SEQ_WAIT_SIGNAL;
    end else if (state == SEQ_TRACK && lock_fall) begin
      next = SEQ_REACQUIRE;
    end else if ((state == SEQ_FFE || state == SEQ_MLSE) && lock_fall) begin
      next = SEQ_ACQUIRE;
    end else begin
      case (state)
        SEQ_IDLE, SEQ_FAIL: if (start_pending) next = SEQ_WAIT_SIGNAL;
        SEQ_WAIT_SIGNAL: begin
          if (signal_detect) next = SEQ_AGC;
          else if (count >= longint'(ctrl.t_sigdet)) next = SEQ_FAIL;
        end
        SEQ_AGC: if (count >= longint'(ctrl.t_agc)) next = trained ? SEQ_REACQUIRE : SEQ_ACQUIRE;
        SEQ_ACQUIRE: begin
          if (done && lock) next = SEQ_FFE;
          else if (count >= longint'(ctrl.t_acq)) next = SEQ_FAIL;
        end
        SEQ_FFE: begin
          if (count >= longint'(ctrl.t_ffe)) next = (variant == VARIANT_LR) ? SEQ_MLSE : SEQ_TRACK;
        end
        SEQ_MLSE: begin
          if (done) next = SEQ_TRACK;
          else if (count >= longint'(ctrl.t_track)) next = SEQ_FAIL;
        end
        SEQ_TRACK: if (!finished && count >= longint'(ctrl.t_track)) next = SEQ_FAIL;
        SEQ_REACQUIRE: begin
          if (done && lock) next = SEQ_TRACK;
          else if (count >= longint'(ctrl.t_acq)) next = SEQ_FAIL;
        end
        default: ;
      endcase
    end
    start_pending = 1'b0;

    // Bring-up complete when TRACK's commit is done, also on an edge that leaves TRACK
    if (state == SEQ_TRACK && own_done) begin
      trained = 1'b1;
      done_events++;
      if (counting) begin
        bringup  = (at - leave_edge > BRINGUP_MAX) ? BRINGUP_MAX : at - leave_edge;
        counting = 1'b0;
      end
    end
    if (next == state) begin
      if (own_done) done = 1'b1;
    end else begin
      if (state == SEQ_WAIT_SIGNAL && next == SEQ_AGC) begin
        counting   = 1'b1;
        leave_edge = at;
      end
      if ((state == SEQ_IDLE || state == SEQ_FAIL) && next == SEQ_WAIT_SIGNAL) trained = 1'b0;
      enter(next, at);
    end

    // A new request waits one cycle low after the last one
    if (want && !raised && released_edge < at) begin
      want = 1'b0;
      raised = 1'b1;
      own = 1'b1;
      kind = seq_commit_of(state);
      raised_edge = at;
      flip_at = -1;
      if (trace) $display("sequencer model: edge %0d, request %s", at, kind.name());
    end

    history[at+1] = '{state: 4'(state), bringup: BRINGUP_W'(bringup)};
    if (history.exists(at + 1 - SEQ_HISTORY)) history.delete(at + 1 - SEQ_HISTORY);
  endfunction
endclass
