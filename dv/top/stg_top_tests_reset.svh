// STATE AFTER RESET

// Signal detect resets low, so a reset with no signal on the line reports no loss of signal
task automatic test_sigdet_reset(variant_e variant);
  ctrl_grp_t          defaults = ctrl_default(VARIANT);
  logic        [31:0] cdr;
  logic        [31:0] freq;
  logic        [31:0] agc;
  logic        [31:0] status;
  longint             captured;
  if (!needs(variant)) return;
  watchdog_limit = 20000;
  source = SOURCE_IDLE;
  power_on();
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(!agc[8], "signal detect low in the first window after reset");

  // Four windows with every block invalid
  wait_cycles(4 << defaults.agc_window);
  checked_snapshot(cdr, freq, agc, captured);
  expect_that(!agc[8], "signal detect low after four windows without signal");
  reg_read(REG_IRQ_STATUS, status);
  expect_that(!irq_bit(status, EV_LOS), "no LOS event after a reset without signal");
  expect_that(model_mismatches == 0, "reference model agrees on every cycle");
endtask

// DISPATCH

task automatic run_reset_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "sigdet_reset_sr": test_sigdet_reset(VARIANT_SR);
    "sigdet_reset_lr": test_sigdet_reset(VARIANT_LR);
    default: found = 1'b0;
  endcase
endtask
