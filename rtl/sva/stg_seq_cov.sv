// Cover points of the bring-up sequencer: every state transition.
module stg_seq_cov
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic       clk_dsp,
    input logic       rst_dsp_n,
    input seq_state_e state_q,
    input seq_state_e state_next
);
  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  // START
  c_seq_idle_to_wait_signal :
  cover property (state_q == SEQ_IDLE && state_next == SEQ_WAIT_SIGNAL);
  c_seq_fail_to_wait_signal :
  cover property (state_q == SEQ_FAIL && state_next == SEQ_WAIT_SIGNAL);

  // SIGNAL AND AGC
  c_seq_wait_signal_to_agc :
  cover property (state_q == SEQ_WAIT_SIGNAL && state_next == SEQ_AGC);
  c_seq_wait_signal_to_fail :
  cover property (state_q == SEQ_WAIT_SIGNAL && state_next == SEQ_FAIL);
  c_seq_agc_to_wait_signal :
  cover property (state_q == SEQ_AGC && state_next == SEQ_WAIT_SIGNAL);
  c_seq_agc_to_acquire :
  cover property (state_q == SEQ_AGC && state_next == SEQ_ACQUIRE);
  c_seq_agc_to_reacquire :
  cover property (state_q == SEQ_AGC && state_next == SEQ_REACQUIRE);

  // ACQUISITION
  c_seq_acquire_to_wait_signal :
  cover property (state_q == SEQ_ACQUIRE && state_next == SEQ_WAIT_SIGNAL);
  c_seq_acquire_to_ffe :
  cover property (state_q == SEQ_ACQUIRE && state_next == SEQ_FFE);
  c_seq_acquire_to_fail :
  cover property (state_q == SEQ_ACQUIRE && state_next == SEQ_FAIL);

  // FFE CONVERGENCE
  c_seq_ffe_to_wait_signal :
  cover property (state_q == SEQ_FFE && state_next == SEQ_WAIT_SIGNAL);
  c_seq_ffe_to_acquire :
  cover property (state_q == SEQ_FFE && state_next == SEQ_ACQUIRE);

  // TRACKING
  c_seq_track_to_wait_signal :
  cover property (state_q == SEQ_TRACK && state_next == SEQ_WAIT_SIGNAL);
  c_seq_track_to_reacquire :
  cover property (state_q == SEQ_TRACK && state_next == SEQ_REACQUIRE);
  c_seq_track_to_fail :
  cover property (state_q == SEQ_TRACK && state_next == SEQ_FAIL);

  // RE-ACQUISITION
  c_seq_reacquire_to_wait_signal :
  cover property (state_q == SEQ_REACQUIRE && state_next == SEQ_WAIT_SIGNAL);
  c_seq_reacquire_to_track :
  cover property (state_q == SEQ_REACQUIRE && state_next == SEQ_TRACK);
  c_seq_reacquire_to_fail :
  cover property (state_q == SEQ_REACQUIRE && state_next == SEQ_FAIL);

  // MLSE ENABLE
  if (VARIANT == VARIANT_LR) begin : g_lr
    c_seq_ffe_to_mlse :
    cover property (state_q == SEQ_FFE && state_next == SEQ_MLSE);
    c_seq_mlse_to_wait_signal :
    cover property (state_q == SEQ_MLSE && state_next == SEQ_WAIT_SIGNAL);
    c_seq_mlse_to_acquire :
    cover property (state_q == SEQ_MLSE && state_next == SEQ_ACQUIRE);
    c_seq_mlse_to_track :
    cover property (state_q == SEQ_MLSE && state_next == SEQ_TRACK);
    c_seq_mlse_to_fail :
    cover property (state_q == SEQ_MLSE && state_next == SEQ_FAIL);
  end else begin : g_sr
    c_seq_ffe_to_track :
    cover property (state_q == SEQ_FFE && state_next == SEQ_TRACK);
  end

endmodule

bind stg_seq stg_seq_cov #(
    .VARIANT(VARIANT)
) u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .state_q(state_q),
    .state_next(state_next)
);
