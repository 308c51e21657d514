// Pipeline schedule of the MLSE sub-block units.
package stg_mlse_pkg;
  import stg_pkg::*;

  localparam int METRIC_STAGE = 2;  // branch metrics registered
  localparam int START_STAGE = 5;  // warm-up, lookahead and the first chain steps
  localparam int LAST_STAGE = 9;  // forward and backward metrics complete
  localparam int CORE_LAST = SUB_BLOCK - 1;
  localparam int CORE_JUMP = SUB_BLOCK / 2 - 1;  // F_7 and B_7 come from the core octets

  // CHAIN SCHEDULES
  // Two steps per stage. forward_stage(k) registers F_k: the lower chain runs F_0 to F_6
  // from W and the upper chain F_8 to F_15 from F_7. backward_stage(k) registers B_k: B_15
  // is A, the upper chain runs B_14 down to B_8 from A and the lower chain B_6 down to B_0
  // from B_7.
  function automatic int forward_stage(int k);
    if (k < CORE_JUMP) return START_STAGE + (k + 1) / 2;
    return START_STAGE + (k - CORE_JUMP + 1) / 2;
  endfunction

  function automatic int backward_stage(int k);
    if (k > CORE_JUMP) return START_STAGE + (CORE_LAST - k) / 2;
    return START_STAGE + (CORE_JUMP + 1 - k) / 2;
  endfunction

  // The map of symbol 8 takes one more step from B_8, because B_7 comes from the octet
  localparam int OWN_MAP_STAGE = backward_stage(CORE_JUMP + 1) + 1;

  // METRIC READS
  // Stage at which each unit reads the branch metrics of core symbol k, 0 when it does not.
  // The forward step to F_k reads symbol k, the backward step to B_{k-1} symbol k.
  function automatic int forward_read_stage(int k);
    if (k == CORE_JUMP) return 0;
    return forward_stage(k) - 1;
  endfunction

  function automatic int backward_read_stage(int k);
    if (k == 0) return 0;
    if (k == CORE_JUMP + 1) return OWN_MAP_STAGE - 1;
    return backward_stage(k - 1) - 1;
  endfunction

  // ORDER OF METRICS
  // Every set of values that one comparison sees lies within 126 of its smallest member: a
  // state-metric vector spreads by at most 63, and so does every row and column of a branch
  // or product matrix. The sign of the difference of the low SPREAD_W bits therefore orders
  // two such values exactly at any width, and the metrics themselves keep their full width.
  localparam int unsigned SPREAD_W = BM_W + 2;

  function automatic logic precedes(logic [SPREAD_W-1:0] left, logic [SPREAD_W-1:0] right);
    logic [SPREAD_W-1:0] difference;
    difference = left - right;
    return difference[SPREAD_W-1];
  endfunction

endpackage
