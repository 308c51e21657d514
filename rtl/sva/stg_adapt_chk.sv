// Assertions for the adaptation engine: bounds, holds, freeze and dropped stale updates.
module stg_adapt_chk
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned NC = adapt_coefs(VARIANT)
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic adapt_run,
    input logic level_catchup,
    input logic flip,
    input logic slc_valid,
    input logic slc_tag,
    input set_t set0,
    input set_t set1,
    input logic work_tag,
    input logic upd_valid,
    input logic upd_tag,
    input logic [UPD_SEL_W-1:0] upd_sel,
    input coef_t upd_value,
    input logic [NC-1:0][ADAPT_FRAC-1:0] frac
);

  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  localparam logic [ADAPT_FRAC-1:0] FRAC_HALF = 1 << (ADAPT_FRAC - 1);

  // COEFFICIENT RULES OF A SET
  function automatic logic is_tap(logic [UPD_SEL_W-1:0] select);
    return select < UPD_SEL_W'(NT);
  endfunction

  function automatic logic is_held(set_t set, logic [UPD_SEL_W-1:0] select);
    logic held;
    held = 1'b0;
    for (int tap = 0; tap < NT; tap++) begin
      if (select == UPD_SEL_W'(tap)) begin
        held = set.ctrl.hold_tap[tap] && (tap < int'(set.shape.ntaps));
      end
    end
    if (select == UPD_SEL_W'(UPD_FB)) begin
      held = set.ctrl.hold_fb;
    end
    if (select >= UPD_SEL_W'(UPD_LEVEL0) && select < UPD_SEL_W'(UPD_LEVEL0 + 4)) begin
      held = set.ctrl.hold_level;
    end
    return held;
  endfunction

  function automatic logic in_bounds(set_t set, logic [UPD_SEL_W-1:0] select, coef_t value);
    int v;
    int low;
    int high;
    v = int'(value);
    if (is_tap(select)) begin
      high = int'(set.ctrl.bound_tap);
      low = -high;
    end else if (select == UPD_SEL_W'(UPD_FB)) begin
      high = int'(set.ctrl.bound_fb);
      low = -high;
    end else if (select >= UPD_SEL_W'(UPD_LEVEL0 + 2)) begin
      low  = int'(set.ctrl.level_min);
      high = int'(set.ctrl.level_max);
    end else begin
      low  = -int'(set.ctrl.level_max);
      high = -int'(set.ctrl.level_min);
    end
    // Crossed bounds give the upper one
    if (low > high) begin
      low = high;
    end
    return v >= low && v <= high;
  endfunction

  function automatic coef_t coef_of(set_t set, logic [UPD_SEL_W-1:0] select);
    coef_t value;
    value = '0;
    for (int tap = 0; tap < NT; tap++) begin
      if (select == UPD_SEL_W'(tap)) begin
        value = set.coef.ffe[tap];
      end
    end
    if (select == UPD_SEL_W'(UPD_FB)) begin
      value = coef_t'(set.coef.feedback);
    end
    for (int level = 0; level < 4; level++) begin
      if (select == UPD_SEL_W'(UPD_LEVEL0 + level)) begin
        value = coef_t'(set.coef.level[level]);
      end
    end
    return value;
  endfunction

  // A held coefficient that differs between two views of the working set
  function automatic logic held_moved(set_t current, set_t earlier);
    logic moved;
    moved = 1'b0;
    for (int index = 0; index < NC; index++) begin
      logic [UPD_SEL_W-1:0] select;
      select = (index < NT) ? UPD_SEL_W'(index) : UPD_SEL_W'(UPD_FB + index - NT);
      if (is_held(current, select) && coef_of(current, select) != coef_of(earlier, select)) begin
        moved = 1'b1;
      end
    end
    return moved;
  endfunction

  // PREVIOUS CYCLE
  logic live_q;
  logic flip_q;
  set_t work_set_q;
  logic stale_q;
  set_t work_set;
  set_t upd_set;

  assign work_set = work_tag ? set1 : set0;
  assign upd_set  = upd_tag ? set1 : set0;

  always_ff @(posedge clk_dsp) begin
    live_q <= rst_dsp_n;
    flip_q <= flip;
    work_set_q <= work_set;
    stale_q <= upd_valid && (upd_tag != work_tag) && !flip;
  end

  // UPDATES
  assert property (!$isunknown(upd_valid))
  else $error("adaptation update valid unknown");

  assert property (upd_valid |-> in_bounds(upd_set, upd_sel, upd_value))
  else $error("adaptation update %0d = %0d outside its bounds", upd_sel, upd_value);

  assert property (upd_valid && is_tap(upd_sel) && (upd_sel >= UPD_SEL_W'(upd_set.shape.ntaps))
                   |-> upd_value == '0)
  else $error("adaptation update of tap %0d beyond the tap count is not zero", upd_sel);

  assert property (upd_valid |-> !is_held(upd_set, upd_sel))
  else $error("adaptation update of held coefficient %0d", upd_sel);

  assert property (upd_valid |-> !upd_set.ctrl.adapt_freeze)
  else $error("adaptation update while adapt_freeze is set");

  assert property (upd_valid |-> $past(slc_valid, LAT_ADAPT) && $past(adapt_run, LAT_ADAPT) &&
                   upd_tag == $past(slc_tag, LAT_ADAPT))
  else $error("adaptation update without a valid slicer block, or while adapt_run is low");

  // A tap beyond the tap count still writes 0 inside the catch-up
  assert property (upd_valid && (upd_sel < UPD_SEL_W'(UPD_LEVEL0)) &&
                   !(is_tap(upd_sel) && (upd_sel >= UPD_SEL_W'(upd_set.shape.ntaps)))
                   |-> !$past(level_catchup, LAT_ADAPT))
  else $error("adaptation update of tap or feedback %0d inside the level catch-up", upd_sel);

  // WORKING SET
  assert property (live_q && !flip_q |-> !held_moved(work_set, work_set_q))
  else $error("held coefficient changed in the working set");

  assert property (live_q && stale_q |-> work_set.coef == work_set_q.coef)
  else $error("adaptation update with a stale tag changed the working set");

  assert property (live_q && flip_q |-> frac == {NC{FRAC_HALF}})
  else $error("accumulator fractions not restarted at half an LSB by the flip");

endmodule

bind stg_adapt stg_adapt_chk #(
    .VARIANT(VARIANT)
) u_adapt_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .adapt_run(adapt_run),
    .level_catchup(level_catchup),
    .flip(flip),
    .slc_valid(slc_dec.valid),
    .slc_tag(slc_dec.tag),
    .set0(sets.set0),
    .set1(sets.set1),
    .work_tag(sets.work_tag),
    .upd_valid(upd.valid),
    .upd_tag(upd.tag),
    .upd_sel(upd.sel),
    .upd_value(upd.value),
    .frac(frac_ring_q)
);
