Verification plan
=================

Each requirement of the interface specification is checked in simulation by a test of
``dv/tests.list``, by the concurrent assertions of the checkers bound into the RTL
(``rtl/sva``), or by a proof, and the cases still without a check are listed under Gaps.
A test is named here by its name in the list. ``make test`` runs them all,
``make test-<group>`` one group (``env``, ``ctl``, ``trim``, ``ffe``, ``adapt``, ``mlse``,
``cdr``, ``mon``, ``ser``, ``top``) and ``BUILD=build dv/run_tests.sh <name>`` a single
test once its bench is built.

We rely on three kinds of check:

* The reference model (``dv/ref``) runs next to the RTL in the top-level testbench and in
  several unit testbenches and is compared on every cycle. Where a test says that the model
  agrees, every output of the unit and every status field was equal on every cycle.
* The checkers assert the invariants of each unit in every bench that contains it,
  whatever the test does. A test that trips an assertion fails.
* Cover points (``cover property``, labels starting with ``c_``) mark the cases that the
  plan asks to see at least once. They live in the ``*_cov.sv`` modules of ``rtl/sva``,
  which are bound like the checkers and listed in ``rtl/sva_lr.f``, ``rtl/sva_sr.f``, the
  unit benches' sources in ``dv/builds.mk`` and ``dv/unit/ctl/ctl.f``. They count only in
  a build with Verilator's ``--coverage-user``; each test then writes its coverage file
  with ``+verilator+coverage+file+<file>``.

Benches
-------

.. list-table::
   :header-rows: 1

   * - bench
     - contents
     - lanes
     - group
   * - ``ctl_lr``, ``ctl_sr``
     - register file and commit controller, with a sequencer port driven by the testbench
     - 
     - ``ctl``
   * - ``trim16``
     - input trim, offset tracking, AGC and signal detect
     - 16
     - ``trim``
   * - ``ffe_lr16`` to ``ffe_sr32``
     - FFE against the model's FFE
     - 16, 32
     - ``ffe``
   * - ``mlse16``, ``mlse32``
     - MLSE against the model's MLSE
     - 16, 32
     - ``mlse``
   * - ``cdr_lr32`` to ``cdr_sr160``
     - trim, FFE, slicer and clock recovery on a channel with drift and jitter
     - 32, 160
     - ``cdr``
   * - ``adapt_lr16`` to ``adapt_sr32``; ``adapt_conv_*32``
     - adaptation engine alone; the whole core converging from the preset or a cursor-only
       FFE
     - 16, 32
     - ``adapt``
   * - ``mon32``, ``mon160``
     - SNR meter, histogram and PRBS checker
     - 32, 160
     - ``mon``
   * - ``top_lr16``, ``top_lr32``, ``top_sr32``, ``top_lr160``, ``top_sr160``
     - whole core with the channel, the APB driver, the sink and the reference model
     - 16, 32, 160
     - ``top``, ``ser``

The control benches check every register read against a model of the configuration side
(``stg_ctl_model`` in ``dv/unit/ctl/stg_ctl_tb_pkg.sv``). For the commands and the histogram
read it follows the crossing levels: an answer is taken on the ``pclk`` edge at which the
request falls while ``presetn`` is high, with the served bit and data of the last
acknowledge. From that it predicts CMD_STATUS[8], CMD_STATUS[20:16], HIST_DATA and the
snapshot registers exactly. On the DSP side it requires a not-served answer for exactly
the request that is high on the first edge with ``dsp_ready`` high after a DSP reset, a
served snapshot that is the status of one edge between the write and the acknowledge, a
served histogram count of the requested bin, and at most one command pulse or RAM read per
request. The busy bits are checked only against the commands in flight. A request that an
APB reset lowered is not followed further.

The model takes its reset values from the package defaults that the RTL uses, so a wrong
default would pass every read check. ``ctl_*_reset_table`` therefore compares every bank and
shadow word read after reset, and both DSP-side sets, with a table copied field by field
from the register map of the interface specification.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 14 40 24

   * - requirement
     - target
     - tests
     - cover points and assertions
   * - data latency, fixed and equal in every mode (cursor position, tap count,
       precoding, order options, MLSE on or off)
     - LR at most 28, SR at most 14 cycles
     - ``make test``: ``lr16_latency_lr``, ``lr32_latency_lr``, ``lr160_latency_lr``,
       ``sr32_latency_sr``, ``sr160_latency_sr`` (every mode is swept and committed)
     - ``a_tag_latency`` (trim, slicer, MLSE), ``a_mlse_tag`` (decode),
       ``a_data_latency`` (FFE), ``a_decision_rule`` (slicer), ``a_decision_latency``
       (MLSE); ``make formal``: ``decode_*``, ``ffe_*``, ``slicer``, ``mlse_*``
   * - loop latency, ``adc_data`` to ``pi_code``
     - at most 20 cycles
     - the same tests
     - 
   * - LR symbol error rate against the floating-point model, 2,000,000 symbols at about
       1e-4
     - at most 1.5 times
     - ``make test-ser``: ``ser_lr_open`` (fixed phase), ``ser_lr_p200_sj``,
       ``ser_lr_m200_sj`` (loop mode, ±200 ppm, 0.1 UI SJ), ``ser_lr_adapt_p200_sj``,
       ``ser_lr_adapt_m200_sj`` (the same with adapted taps); ``make ser-channels`` (outside
       CI, ``dv/ser_channels.list``): ``ser_channel_lr_*`` after bring-up from the nominal
       preset on the 24 and 32 dB channels at 0 and ±200 ppm with 0.1 UI SJ, counted from
       4,096 cycles after BRINGUP_DONE, where the ratio is measured and not bounded
     - ``c_cdr_wrap_up``, ``c_cdr_wrap_down``
   * - bring-up, signal detect to TRACK (``SNAP_BRINGUP``)
     - at most 2^15 cycles
     - ``make test``: ``sr160_seq_bringup_sr_0ppm``, ``sr160_seq_bringup_sr_p200``,
       ``sr160_seq_bringup_sr_m200``, the three LR ones, ``sr32_seq_bringup_sr_0ppm``,
       ``lr32_seq_bringup_lr_0ppm``; from the nominal preset on the channels of other loss
       ``*160_seq_channel_*`` (three runs a channel, which together cover 0 and ±200 ppm
       from codes 0 and 64 on each channel and every pair of them in each variant)
     - ``c_seq_*`` of the bring-up path, ``c_irq_bringup_done_set``; ``a_timer_bound``
   * - commit under traffic: no symbol slip
     - zero
     - ``sr160_inservice_commits_sr``, ``lr160_inservice_commits_lr`` (COEF bank swap, tap
       count, gear shift to a slower tracking gear, loop to manual and back, alpha, MLSE off and
       on), ``sr32_commits_sr``
       and ``lr32_commits_lr`` (every group, noiseless), ``lr32_mlse_switch_lr``,
       ``lr32_mlse_switch_lr_precode``, ``lr160_mlse_switch_lr_precode``
     - ``c_commit_<kind>_in_track``, ``c_commit_seq_*``
   * - commit under traffic: ``pi_code`` step
     - at most one code beyond the frequency path
     - the same tests, and every closed-loop test of the ``cdr`` group and of ``top``
     - ``a_step_bound``, ``a_manual_step`` (``stg_cdr_chk``) on every cycle of every bench
       with the clock recovery; ``c_cdr_gear_shift_locked``, ``c_cdr_gear_shift_ramp``
   * - commit under traffic: errors of the next 1,000 cycles
     - at most twice the steady state
     - ``sr160_inservice_commits_sr``, ``lr160_inservice_commits_lr``,
       ``sr32_adapt_shape_sr``, ``lr32_adapt_shape_lr``
     - 
   * - line level step of +2 and -2 dB in TRACK: the AGC restores the level, lock holds, no
       slip, and the error rate returns to the steady state
     - gain settled within 1,024 cycles; errors at most 1.25 times the steady state
     - ``lr160_agc_step_up``, ``lr160_agc_step_down``, ``sr160_agc_step_up``,
       ``sr160_agc_step_down``
     - 

The level step tests bring the link up by the sequencer from the nominal preset at +200 ppm
with 0.1 UI of sinusoidal jitter, with the configuration of the bring-up tests (AGC on with the
target of the nominal channel, adaptation with its reset steps). In TRACK they switch on the
noise of the list's ``+noise_rms``, chosen for a symbol error rate near 1e-3, and after 4,096
cycles count the errors of 8,192 cycles as the steady state. The line level then steps, and
the check is as follows.

* The first ``vga_code`` change after the step goes in the direction that restores the level,
  and so does the net change.
* The gain has settled within 1,024 cycles of the step, the specification's time for the AGC to
  close 4 dB. It has settled from the change after which every code is within one of the final
  code. Over the checked window below, the mean ``|x|`` of lanes 0 to 15 at the ADC, which
  the bench takes from the samples it drives, lies within ``agc_target ± agc_deadband`` (up to
  one code above, because the AGC truncates its mean).
* Lock holds from the noise to the end: no fall of the model's lock, no LOL event, every
  snapshot (one per 1,024 cycles) reads lock and the tracking gear, and the model's sequencer
  stays in TRACK.
* The sink stays aligned at the delay it found in TRACK, and the reference model agrees on
  every cycle.
* The 8,192 cycles that start 1,024 cycles after the step hold at most 1.25 times the errors of
  the steady-state window, which must hold at least 500. With about 1,000 errors a window, the
  ratio of two equal windows has a standard deviation of about 4.5 percent, or 6.3 percent when
  the errors come in pairs, so the limit lies about four deviations above one.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - invariant
     - tests
     - assertions and cover points
   * - after lock the output equals the transmitted symbols at one constant delay
     - the sink of the top-level testbench, armed after lock in every closed-loop test,
       fails on a change of delay: ``*160_cdr_*``, ``*_inservice_*``, ``*_seq_*``,
       ``ser_*`` (no sink slip in 2,000,000 symbols); ``*160_cdr_*_slip`` check that a
       forced slip ends lock
     - ``c_cdr_gear_shift_locked``
   * - no datapath cycle sees a mixed coefficient set
     - ``ctl_*_commit_groups``, ``ctl_*_drain``, ``ctl_*_back_to_back``, ``ffe_*_alternate``,
       ``mlse*_alternate``, ``*32_commits_*``, ``*_latency_*``; the reference model takes
       only the flip and START edges from the RTL and processes every block with the set
       of its tag
     - ``a_tag_latency`` (trim, slicer, MLSE), ``a_mlse_tag`` (decode), ``a_drain``,
       ``a_working_stable``, ``a_update_coef_only``, ``a_tag_flip``, ``a_tag_flipped``
       (commit controller); ``make formal``: ``commit``
   * - adaptation never leaves its bounds
     - ``adapt_*_rails``, ``sr32_adapt_bounds_sr``, ``lr32_adapt_bounds_lr``, and every
       test that adapts
     - the bound assertion of ``stg_adapt_chk`` on every update; ``c_adapt_clamp_low``,
       ``c_adapt_clamp_high``, ``c_adapt_zero_tap``

Formal
------

The proofs run with SymbiYosys under ``make formal``, one row per proof and task. The proof
files are ``dv/formal/*.sby`` with their ``*_fv.sv`` harnesses, and README.rst, Formal
proofs, gives the kind, depth and status of each.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - property
     - ``make formal`` row
     - assertions
   * - commit atomicity: a set changes only by the copy, the flip or an accepted update,
       the flip moves every group of the mask on one edge, and the draining set is frozen
     - ``commit``
     - ``a_set0_atomic``, ``a_set1_atomic``, ``a_set_writers``, ``a_flip_whole``,
       ``a_flip_epoch``, ``a_tag_flip``, ``a_in_tag``, ``a_age_drain``
   * - equal path latency: the decode reads the slicer and the MLSE a fixed number of
       cycles back, with precoding and the order options
     - ``decode_lr``, ``decode_sr``
     - ``a_valid``, ``a_data``, ``a_reliability``
   * - equal path latency: the FFE window presents every block on the same cycle for every
       main cursor and tap count, with the taps of its set read on one edge
     - ``ffe_lr16``, ``ffe_lr32``, ``ffe_sr16``
     - ``a_valid``, ``a_tag``, ``a_window``, ``a_coef``
   * - equal path latency: the slicer decides every sample LAT_SLICER cycles after it
       entered, and the MLSE puts out the valid rule and tag of every block and the
       decisions of a marked block LAT_MLSE cycles after it entered
     - ``slicer``, ``mlse_control``, ``mlse_data``
     - ``a_valid``, ``a_tag``, ``a_sym``, ``a_err``, ``a_flag`` (slicer), ``a_valid``,
       ``a_tag`` (``mlse_control``), ``a_data`` (``mlse_data``)
   * - phase-code step bound for any detector input, gear and ramp
     - ``cdr_loop``
     - ``a_step_bound``, ``a_manual_step``, ``a_pi_code``
   * - sequencer progress: every timed state ends within its timer, and a sequencer
       request is started within a drain
     - ``seq``
     - ``a_state_bound``, ``a_timer``, ``a_request_wait``, ``a_seq_runs``
   * - four-phase handshakes and event crossing with either reset alone
     - ``cdc``
     - ``a_req_rise_ready``, ``a_ack_rise_ready``, ``a_ack_once``, ``a_clear_once``
   * - in-reset flag and request handshakes of the register file and the commit controller
       under any resets, on a synchronizer that may resolve a bit one edge late
     - ``regs_cdc_safety``, ``regs_cdc_answers``, ``regs_cdc_answers_bmc``,
       ``regs_cdc_progress``, ``regs_cdc_cover``, ``regs_cdc_cover_long``
     - every reset seen, no loss, no duplicate taken, none served in reset (proved); no
       stale acknowledge and served answer (false, HS-17); not-served answer, answer data,
       no duplicate served, active bank and progress (undecided); every cover point
       reached

The input register and the trim are not proved. The MLSE data proof covers noiseless blocks
with one marked block only, and the FFE proof covers the window select, not the multiply
lanes behind it, which have no mode input. The latency tests sweep every mode in simulation.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - case
     - tests
     - cover points
   * - an adaptation update to a coefficient being committed, on the cycle before, on and
       after the flip
     - ``ctl_*_upd_flip``, ``adapt_*_flips``, ``sr32_adapt_flip_sr``, ``lr32_adapt_flip_lr``
     - ``c_upd_before_flip_coef``, ``c_upd_on_flip_coef``, ``c_upd_after_flip_coef`` and
       the ``_carry`` three (COEF not in the mask)
   * - MLSE enable while a warm-up or lookahead overlap spans the flip
     - ``lr32_mlse_switch_lr``, ``lr32_mlse_switch_lr_precode``,
       ``lr160_mlse_switch_lr_precode``, ``lr160_inservice_commits_lr``
     - ``c_mlse_on_lookahead_span``, ``c_mlse_on_warmup_span``,
       ``c_mlse_off_lookahead_span``, ``c_mlse_off_warmup_span``
   * - loss of signal in the middle of FFE convergence and in TRACK
     - ``sr160_seq_los_sr``, ``lr160_seq_los_lr``, ``sr32_seq_los_sr``, ``lr32_seq_los_lr``;
       in FFE on the harder channel of other loss of each variant,
       ``sr160_seq_los_channel_sr_15db`` and ``lr160_seq_los_channel_lr_32db``
     - ``c_seq_ffe_to_wait_signal``, ``c_seq_track_to_wait_signal``, ``c_irq_los_set``
   * - every error exit of the sequencer: loss of signal in AGC, ACQUIRE, MLSE and
       REACQUIRE, loss of lock in FFE and MLSE, the timers of ACQUIRE, MLSE, TRACK's commit
       and REACQUIRE
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr`` (no MLSE)
     - ``c_seq_<from>_to_<to>`` of these exits
   * - a software commit written in WAIT_SIGNAL that waits through the whole first bring-up,
       and commits of every kind in FAIL
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
     - ``c_commit_waits_in_<state>``, ``c_commit_<kind>_in_fail``
   * - a histogram readout during a clear, HIST_RUN during a clear, HIST_RUN and HIST_STOP
       on one cycle
     - ``mon32_hist_commands``
     - ``c_hist_read_clearing``, ``c_hist_run_clearing``, ``c_hist_run_and_stop``
   * - a gear shift during a phase-code wrap at +200 ppm, and in the other direction
     - ``sr160_cdr_sr_wrap``, ``lr160_cdr_lr_wrap`` (+200 ppm); ``cdr_*32_gear_ramp``
     - ``c_cdr_gear_shift_wrap_up``, ``c_cdr_gear_shift_wrap_down``
   * - a commit that completes with the configuration clock stopped, and a sequencer
       commit requested while it is stopped
     - ``ctl_*_pclk_stop_commit``, ``sr32_commits_sr``, ``lr32_commits_lr``,
       ``sr160_inservice_pclk_sr``, ``lr160_inservice_pclk_lr``
     - ``c_commit_flip_pclk_stopped``, ``c_commit_done_pclk_stopped``,
       ``c_commit_seq_done_pclk_stopped``
   * - each reset alone in mid-traffic, with an access in the first cycle after it
     - ``sr32_reset_apb_sr``, ``sr32_reset_dsp_sr``, ``lr32_reset_apb_lr``,
       ``lr32_reset_dsp_lr``, ``*32_mon_reset_*``, ``*160_seq_reset_*``,
       ``lr32_seq_reset_lr``, ``ctl_*_apb_reset_*``, ``ctl_*_dsp_reset_*``
     - ``c_reset_dsp_alone``, ``c_reset_dsp_first_block``, ``c_reset_dsp_first_access``,
       ``c_reset_apb_alone``, ``c_reset_apb_first_access``

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - feature
     - tests
     - checker and cover points
   * - register access, byte strobes, reset values, reserved bits
     - ``ctl_*_reg_access``, ``ctl_*_reset_table``, ``ctl_*_random``, ``regs_header``
     - ``stg_apb_regs_chk``
   * - PSLVERR on every misuse
     - ``ctl_*_pslverr``, ``ctl_*_back_to_back``, ``ctl_*_cmd``, ``ctl_*_hist``,
       ``ctl_*_dsp_reset_*``
     - ``c_pslverr_*`` (14 causes)
   * - commits: groups, bank locking, copy, flip on an epoch boundary, drain, result
     - ``ctl_*_commit_groups``, ``ctl_*_drain``, ``ctl_*_back_to_back``,
       ``ctl_*_apb_reset_copy``, ``ctl_*_apb_reset_far_epoch``
     - ``stg_commit_ctrl_chk``, ``stg_apb_regs_chk``; ``c_commit_cancel_apb_reset``,
       ``c_commit_drain_apb_reset``
   * - commits against the sequencer: grant, wait, abort
     - ``ctl_*_seq_grant``, ``ctl_*_seq_abort``, ``ctl_*_seq_commit``,
       ``*160_inservice_abort_*``, ``*160_inservice_order_*``, ``*160_seq_fail_*``,
       ``*32_seq_exits_*``
     - ``stg_seq_chk``; ``c_commit_waits_in_*``, ``c_commit_abort_*``,
       ``c_commit_seq_and_sw_same_cycle``, ``c_commit_<kind>_in_<state>``
   * - in-reset flags and handshakes, each reset alone
     - ``ctl_*_dsp_reset_done``, ``ctl_*_dsp_reset_mid``, ``ctl_*_dsp_reset_inflight``,
       ``ctl_*_apb_reset_done``, ``ctl_*_apb_reset_mid``, ``*32_reset_*``
     - ``stg_ctl_cdc_chk`` (unit bench); ``c_reset_*``
   * - two DSP resets within a synchronizer delay with START or a commit raised between
       them (refused, commit ABORTED), APB resets during the DSP flag handshake (START
       served once ready)
     - ``ctl_*_dsp_reset_twice_start``, ``ctl_*_dsp_reset_twice_commit``,
       ``ctl_*_apb_reset_dsp_handshake``
     - ``stg_ctl_cdc_chk``; the flag and returned-value assertions of
       ``stg_commit_ctrl_chk`` and ``stg_apb_regs_chk``
   * - SNAPSHOT and histogram read across a DSP reset: the reset falls while the request
       crosses, while the acknowledge is high, after the answer is taken and after the
       handshake has ended; a request written while the reset is held and just after its
       release; the first request after each recovery
     - ``ctl_*_snapshot_dsp_reset``, ``ctl_*_hist_dsp_reset``
     - the answers of the control-bench model; ``a_snapshot_kept``, ``a_hist_data_kept``,
       ``a_refused_snapshot``, ``a_refused_hist``
   * - interrupts and events across a stopped ``pclk``
     - ``ctl_*_irq_set_clear``, ``ctl_*_pclk_stop_events``, ``*32_mon_irq_*``
     - ``c_irq_<source>_set``, ``c_irq_<source>_clear``, ``c_irq_set_wins_clear``
   * - commands and snapshot
     - ``ctl_*_cmd``, ``ctl_*_snapshot``
     - ``a_snapshot``
   * - input trim, offset tracking by the mean, AGC, signal detect
     - ``trim16_random``, ``*_offset_*``, ``*_agc_*``, ``*_sigdet_*``, ``cdr_*_agc_up``,
       ``cdr_*_agc_down``, ``cdr_*_sigdet``
     - ``stg_trim_chk``
   * - FFE of every tap count and cursor position, invalid blocks, saturation
     - ``ffe_*_shapes``, ``ffe_*_random``, ``ffe_*_invalid``, ``ffe_*_rails``,
       ``ffe_*_alternate``, ``ffe_*_reset``
     - ``stg_ffe_chk``
   * - slicer and speculative DFE
     - ``sr*_sr_prbs31``, ``lr*_lr_prbs31_slicer``, ``cdr_sr*``
     - ``stg_slicer_chk``
   * - MLSE, ties, block boundaries, reliability
     - ``mlse*_random``, ``mlse*_channel``, ``mlse*_rails``, ``mlse*_long_run``,
       ``mlse*_ties``, ``mlse*_tie_pairs``, ``mlse*_boundary``, ``mlse*_invalid``,
       ``mlse*_thresholds``, ``mlse*_reset``, ``mlse*_reset_valid``, ``*_lr_prbs31_mlse``,
       ``*_mlse_precode_noise_lr``, ``*_mlse_alpha_lr``
     - ``stg_mlse_chk``; ``c_mlse_*``
   * - decode: precoding, Gray, lane and bit order, invalid blocks
     - ``*_valid_drop_*``, ``*_latency_*``, ``*_inservice_order_*``
     - ``stg_decode_chk``
   * - clock recovery: acquisition, escape, slips, hold, tracking under jitter
     - ``cdr_*_acquire_*``, ``cdr_*_escape``, ``cdr_*_slip``, ``cdr_*_hold``,
       ``cdr_*_track_jitter*``, ``cdr_*_track_gear``, ``*160_cdr_*``
     - ``stg_cdr_chk``; ``c_cdr_*``
   * - adaptation: order, correlation, leakage, holds, freeze, tags and flips, convergence
     - ``adapt_*_random``, ``adapt_*_flips``, ``adapt_*_rails``, ``adapt_conv_*``,
       ``*_adapt_*``; the convergence rules in bring-up from the nominal preset on the
       channels of other loss, ``*160_seq_channel_*``
     - ``stg_adapt_chk``; ``c_adapt_*``, ``c_upd_*``
   * - SNR meter
     - ``mon*_snr_windows``, ``mon32_snr_saturate``, ``*32_mon_snr_*``
     - ``stg_snr_chk``
   * - histogram, readout while counting
     - ``mon32_hist_back_to_back``, ``mon32_hist_reads``, ``mon32_hist_saturate``,
       ``mon*_hist_mode1``, ``mon32_hist_commands``, ``*32_mon_hist_*``, ``ctl_*_hist``
     - ``stg_hist_chk``; ``c_hist_*``
   * - PRBS checker, every polynomial locking and losing lock
     - ``mon*_prbs7``, ``mon32_prbs15``, ``mon*_prbs31``, ``mon*_prbs_loss``,
       ``mon32_prbs7_loss``, ``mon32_prbs15_loss``, ``*_mon_prbs*``
     - ``stg_prbs_chk``; ``c_prbs*``
   * - bring-up sequencer: every state and transition, loss of signal and of lock, fail
     - ``*_seq_bringup_*``, ``*_seq_los_*``, ``*_seq_fail_*``, ``*_seq_reset_*``,
       ``*32_seq_exits_*``, ``*160_inservice_*``
     - ``stg_seq_chk``; ``c_seq_*``

Design review
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - row
     - tests
     - cover points
   * - DR-1
     - ``*160_cdr_*_p200ppm``, ``*160_cdr_*_m200ppm``, ``ser_lr_p200_sj``, ``ser_lr_m200_sj``
     - 
   * - DR-2
     - ``*_adapt_preset_*``, ``*_adapt_cursor_*``, ``*160_adapt_loop_*``,
       ``ser_lr_adapt_*``
     - 
   * - DR-3
     - ``ffe_*_shapes``, ``lr16_latency_lr``, ``lr16_lr_prbs31_slicer``
     - 
   * - DR-4
     - ``*_mlse_precode_noise_lr``, ``lr32_valid_drop_lr_mlse_precode``
     - 
   * - DR-5
     - ``sr160_offset_sr``, ``lr160_offset_lr``
     - 
   * - DR-6
     - ``ctl_*_dsp_reset_*``, ``ctl_*_apb_reset_*``, ``*32_reset_*``
     - ``c_reset_*``
   * - DR-7
     - ``*160_inservice_order_*``
     - ``c_commit_waits_in_*``, ``c_commit_seq_and_sw_same_cycle``
   * - DR-8
     - ``*32_commits_*``, every ``*_cdr_*`` acquisition
     - ``c_commit_loop_in_idle``, ``c_commit_manual_in_idle``
   * - DR-9
     - ``ctl_*_pclk_stop_events``, ``*32_mon_irq_*``
     - ``c_irq_<source>_set``
   * - DR-10
     - ``*_valid_drop_*``
     - 
   * - DR-11
     - ``*160_cdr_*_p100ppm`` to ``*160_cdr_*_m300ppm``, ``cdr_*160_acquire_*_sj``,
       ``*_seq_bringup_*``
     - 
   * - DR-12
     - ``make timing`` (no simulation)
     - 
   * - DR-13
     - ``*160_inservice_abort_*``
     - ``c_commit_abort_leaving_track``
   * - DR-14
     - ``*160_cdr_*_slip``, ``cdr_*_slip``
     - 
   * - DR-15
     - ``cdr_*32_escape``, ``*160_cdr_*_0ppm``
     - ``c_cdr_gear_shift_ramp``
   * - DR-16
     - ``*_seq_los_*``, ``cdr_*_hold``
     - ``c_seq_*_to_wait_signal``, ``c_seq_agc_to_reacquire``
   * - DR-17
     - ``cdr_*32_gear_ramp``, ``*160_cdr_*_wrap``
     - ``c_cdr_gear_shift_ramp``, ``c_cdr_gear_shift_wrap_up``
   * - SR-1
     - ``ctl_*_dsp_reset_inflight``
     - 
   * - SR-2
     - ``ctl_*_apb_reset_far_epoch``
     - ``c_commit_cancel_apb_reset``, ``c_commit_drain_apb_reset``
   * - SR-3
     - ``sr160_cdr_sr_step``, ``ref_selftest``
     - 
   * - SR-4
     - ``*32_adapt_shape_*``
     - ``c_adapt_zero_tap``
   * - SR-5
     - ``*160_seq_fail_*``
     - ``c_commit_abort_leaving_fail``, ``c_commit_<kind>_in_fail``
   * - SR-6
     - ``mlse*_ties``, ``mlse*_tie_pairs``
     - 
   * - HS-1, HS-3, HS-4
     - ``ctl_*_dsp_reset_twice_*``, ``ctl_*_dsp_reset_mid``, ``ctl_*_dsp_reset_inflight``,
       ``regs_cdc_safety``
     - ``c_refuse``
   * - HS-2, HS-5, HS-16
     - ``ctl_*_dsp_reset_twice_start``, ``ctl_*_apb_reset_dsp_handshake``,
       ``regs_cdc_answers`` (undecided), ``regs_cdc_answers_bmc`` (fails on HS-17)
     - ``c_apb_ready_first``
   * - HS-6, HS-11
     - ``regs_cdc_safety``
     - 
   * - HS-7, HS-14
     - ``regs_header``, ``ctl_*_snapshot_dsp_reset``, ``ctl_*_hist_dsp_reset``, every
       ``ctl_*`` test (model of CMD_STATUS, HIST_DATA and the snapshot registers)
     - 
   * - HS-8, HS-10, HS-12, HS-13
     - ``regs_cdc_safety``, ``regs_cdc_answers``, ``regs_cdc_progress``
     - ``c_torn``, ``c_done_twice``
   * - HS-9
     - every test that binds ``stg_commit_ctrl_chk``
     - 
   * - HS-15
     - ``make regs-cdc-cost``
     - 
   * - HS-17
     - ``regs_cdc_answers_bmc`` (fails)
     - 
   * - TG-1
     - ``*160_inservice_commits_*``, ``cdr_*160_track_gear`` (phase error of the second gear
       at most twice that of the first)
     - ``c_cdr_gear_shift_locked``
   * - TG-2, TG-4
     - none (known issues)
     - 
   * - TG-3
     - ``cdr_*32_noise_hold_*``, ``*_cdr_noise_track_*``
     - 
   * - TG-5
     - ``*160_seq_channel_*``, ``*160_inservice_commits_*``; ``make ser-channels``
     - 

Cover points
------------

Every cover point is a ``cover property`` whose label is its name. Verilator 5.052 merges
the cover points of a generate loop into one entry, so each point is written out on its
own.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - module (bound into)
     - points
     - case
   * - ``stg_seq_cov`` (``stg_seq``)
     - ``c_seq_<from>_to_<to>``
     - every transition of the sequencer, 23 in LR and 19 in SR
   * - ``stg_core_cov`` (``stg_pam4rx_core``)
     - ``c_commit_<kind>_in_<state>``
     - a software commit flips while the sequencer is in IDLE, TRACK or FAIL, the only
       states that grant it. The kinds are ``coef`` (COEF bank swap), ``shape`` (tap count
       changes), ``mlse_on``, ``mlse_off`` (LR), ``gear`` (gear changes), ``manual`` and
       ``loop`` (``cdr_manual`` set or cleared)
   * - 
     - ``c_commit_seq_gear_in_acquire``, ``_in_reacquire``, ``_in_track``,
       ``c_commit_seq_mlse_on``
     - the sequencer's own commits flip in the states that raise them
   * - 
     - ``c_commit_waits_in_<state>``, ``c_commit_waits_in_track_commit``
     - a software commit waits ungranted in each state of bring-up, and in TRACK before
       TRACK's own commit is done
   * - 
     - ``c_commit_abort_leaving_idle``, ``_track``, ``_fail``
     - the sequencer leaves a grant state while a software commit waits for its grant or
       its flip
   * - 
     - ``c_commit_seq_and_sw_same_cycle``
     - a sequencer commit starts while a software request is pending
   * - 
     - ``c_commit_flip_pclk_stopped``, ``c_commit_done_pclk_stopped``,
       ``c_commit_seq_done_pclk_stopped``
     - a software commit flips or ends, or a sequencer commit ends, with no ``pclk`` edge
       for 8 DSP cycles
   * - 
     - ``c_reset_dsp_alone``, ``c_reset_apb_alone``
     - one reset falls while the other domain runs and ``rx_valid`` is high
   * - 
     - ``c_reset_dsp_first_block``, ``c_reset_dsp_first_access``,
       ``c_reset_apb_first_access``
     - a valid ADC block on the first edge after the DSP reset, and the setup phase of an
       access on the first ``pclk`` edge after either reset
   * - ``stg_commit_ctrl_cov`` (``stg_commit_ctrl``)
     - ``c_upd_before_flip_coef``, ``c_upd_on_flip_coef``, ``c_upd_after_flip_coef`` and
       the same with ``_carry``
     - an adaptation update on the cycle before, on and after the flip, with COEF in the
       mask (replaced) and without it (carried over)
   * - 
     - ``c_commit_cancel_apb_reset``, ``c_commit_drain_apb_reset``,
       ``c_commit_abort_waiting``, ``c_commit_abort_ungranted``
     - an APB reset cancels a commit before its flip or meets its drain; an abort reaches
       a commit after and before its grant
   * - ``stg_apb_regs_cov`` (``stg_apb_regs``)
     - ``c_pslverr_<cause>``
     - every cause of PSLVERR: unmapped read and write, read-only register, COMMIT while
       busy, not ready, with an empty mask or the active bank, CMD while busy or not
       ready, HIST_ADDR while busy or not ready, a write to the active bank, to a locked
       bank or to the locked shadow
   * - 
     - ``c_irq_<source>_set``, ``c_irq_<source>_clear``, ``c_irq_set_wins_clear``
     - each of the seven IRQ_STATUS bits rises and falls; a W1C that meets a new event
       leaves the bit set
   * - ``stg_mlse_cov`` (``stg_mlse``)
     - ``c_mlse_on_lookahead_span``, ``c_mlse_on_warmup_span`` and the ``off`` pair
     - the MLSE enable of the block's set differs from that of the lookahead block after it
       or the warm-up block before it
   * - ``stg_cdr_cov`` (``stg_cdr``)
     - ``c_cdr_wrap_up``, ``c_cdr_wrap_down``
     - ``pi_code`` wraps from 127 to 0 and from 0 to 127
   * - 
     - ``c_cdr_gear_shift_wrap_up``, ``c_cdr_gear_shift_wrap_down``,
       ``c_cdr_gear_shift_locked``, ``c_cdr_gear_shift_ramp``
     - the gear read by the loop changes within 32 cycles of a wrap in each direction,
       while locked, and during an escape ramp
   * - ``stg_hist_cov`` (``stg_hist``)
     - ``c_hist_read_counting``, ``c_hist_read_same_bin``, ``c_hist_read_deferred``,
       ``c_hist_read_waits``, ``c_hist_read_clearing``, ``c_hist_deferred_merge``
     - a readout served while counting, on the bin being updated, by deferring a sample,
       after waiting, during a clear, and a deferred hit merged with a new sample
   * - 
     - ``c_hist_run_clearing``, ``c_hist_stop_clearing``, ``c_hist_run_and_stop``,
       ``c_hist_full``
     - the commands during a clear and together, and a saturated bin
   * - ``stg_prbs_cov`` (``stg_prbs``)
     - ``c_prbs7_lock``, ``c_prbs7_loss`` and the same for 15 and 31,
       ``c_prbs_disable_in_sync``, ``c_prbs_clear_in_sync``
     - each polynomial acquires and loses sync on 32 errors; disable and CLEAR in sync
   * - ``stg_adapt_cov`` (``stg_adapt``)
     - ``c_adapt_clamp_low``, ``c_adapt_clamp_high``, ``c_adapt_zero_tap``
     - an update held at its lower or upper bound, and a disabled tap written as zero

The table gives the tests that hit each point in one run of the 32-lane benches
``top_sr32``, ``top_lr32``, ``mon32`` and ``ctl_lr`` built with ``--coverage-user`` added
to ``VFLAGS`` (``make BUILD=build/cov VFLAGS=... build/cov/<bench>/V<top>``), every test of
``dv/tests.list`` on those benches run with its own coverage file and read back from it.
``lr32_seq_los_lr`` (a known failure) stopped before it wrote its file. The 160-lane tests,
``ctl_sr`` and the ``cdr``, ``mlse``, ``ffe``, ``trim`` and ``adapt`` unit benches were not
built with coverage. A point hit in one variant counts as hit; the points of the LR-only
blocks were counted in ``top_lr32``.

The rows of the 26 points that no test of ``make test`` hit then were filled later from the
coverage files of the tests added for them (``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``,
``mon32_hist_commands`` and ``cdr_*32_gear_ramp``), each run alone. The other rows were not
measured again. ``c_cdr_gear_shift_ramp`` needs a gear change on the ramp's own tag, which
only the clock-recovery unit testbench can drive. In the product a gear changes with a flip,
and the first block of the new tag ends the ramp.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover point
     - tests that hit it
   * - ``c_seq_idle_to_wait_signal``
     - ``lr32_seq_abort_start_lr``, ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr`` and 8 more
   * - ``c_seq_fail_to_wait_signal``
     - ``lr32_seq_abort_start_lr``, ``lr32_seq_fail_lr``, ``sr32_seq_abort_start_sr`` and 1 more
   * - ``c_seq_wait_signal_to_agc``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr`` and 6 more
   * - ``c_seq_wait_signal_to_fail``
     - ``lr32_seq_abort_start_lr``, ``lr32_seq_fail_lr``, ``sr32_seq_abort_start_sr`` and 1 more
   * - ``c_seq_agc_to_wait_signal``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_agc_to_acquire``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr`` and 6 more
   * - ``c_seq_agc_to_reacquire``
     - ``sr32_seq_los_sr``
   * - ``c_seq_acquire_to_wait_signal``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_acquire_to_ffe``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr`` and 6 more
   * - ``c_seq_acquire_to_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_ffe_to_wait_signal``
     - ``sr32_seq_los_sr``
   * - ``c_seq_ffe_to_acquire``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_track_to_wait_signal``
     - ``sr32_seq_los_sr``
   * - ``c_seq_track_to_reacquire``
     - ``sr32_inservice_abort_sr``, ``sr32_inservice_order_sr``
   * - ``c_seq_track_to_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_reacquire_to_wait_signal``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_reacquire_to_track``
     - ``sr32_inservice_abort_sr``, ``sr32_inservice_order_sr``, ``sr32_seq_los_sr``
   * - ``c_seq_reacquire_to_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_seq_ffe_to_mlse``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr``
   * - ``c_seq_mlse_to_wait_signal``
     - ``lr32_seq_exits_lr``
   * - ``c_seq_mlse_to_acquire``
     - ``lr32_seq_exits_lr``
   * - ``c_seq_mlse_to_track``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr``
   * - ``c_seq_mlse_to_fail``
     - ``lr32_seq_exits_lr``
   * - ``c_seq_ffe_to_track``
     - ``sr32_inservice_abort_sr``, ``sr32_inservice_order_sr``, ``sr32_seq_bringup_sr_0ppm`` and 3 more
   * - ``c_commit_coef_in_idle``
     - ``lr32_adapt_bounds_lr``, ``lr32_adapt_cursor_lr``, ``lr32_adapt_flip_lr`` and 56 more
   * - ``c_commit_coef_in_track``
     - ``sr32_inservice_abort_sr``
   * - ``c_commit_coef_in_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_shape_in_idle``
     - ``lr32_adapt_shape_lr``, ``lr32_commits_lr``, ``lr32_latency_lr`` and 3 more
   * - ``c_commit_shape_in_track``
     - not hit
   * - ``c_commit_shape_in_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_gear_in_idle``
     - ``lr32_cdr_lr_slip``, ``lr32_commits_lr``, ``lr32_latency_lr`` and 4 more
   * - ``c_commit_gear_in_track``
     - ``sr32_inservice_order_sr``
   * - ``c_commit_gear_in_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_manual_in_idle``
     - ``lr32_adapt_bounds_lr``, ``lr32_adapt_cursor_lr``, ``lr32_adapt_flip_lr`` and 54 more
   * - ``c_commit_manual_in_track``
     - not hit
   * - ``c_commit_manual_in_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_loop_in_idle``
     - ``lr32_cdr_lr_slip``, ``lr32_commits_lr``, ``lr32_mlse_alpha_lr`` and 17 more
   * - ``c_commit_loop_in_track``
     - not hit
   * - ``c_commit_loop_in_fail``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_seq_gear_in_acquire``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr`` and 6 more
   * - ``c_commit_seq_gear_in_reacquire``
     - ``sr32_inservice_abort_sr``, ``sr32_inservice_order_sr``, ``sr32_seq_los_sr``
   * - ``c_commit_seq_gear_in_track``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr`` and 6 more
   * - ``c_commit_seq_and_sw_same_cycle``
     - ``sr32_inservice_order_sr``
   * - ``c_commit_waits_in_wait_signal``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_waits_in_agc``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_waits_in_acquire``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_waits_in_ffe``
     - ``lr32_seq_exits_lr``, ``sr32_seq_exits_sr``
   * - ``c_commit_waits_in_reacquire``
     - ``sr32_inservice_order_sr``
   * - ``c_commit_waits_in_track_commit``
     - ``sr32_inservice_order_sr``
   * - ``c_commit_abort_leaving_idle``
     - ``lr32_seq_abort_start_lr``, ``sr32_seq_abort_start_sr``
   * - ``c_commit_abort_leaving_track``
     - ``sr32_inservice_abort_sr``
   * - ``c_commit_abort_leaving_fail``
     - ``lr32_seq_abort_start_lr``, ``sr32_seq_abort_start_sr``
   * - ``c_commit_mlse_on_in_idle``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_lr_prbs31_mlse`` and 5 more
   * - ``c_commit_mlse_on_in_track``
     - not hit
   * - ``c_commit_mlse_on_in_fail``
     - ``lr32_seq_exits_lr``
   * - ``c_commit_mlse_off_in_idle``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_mlse_switch_lr`` and 1 more
   * - ``c_commit_mlse_off_in_track``
     - not hit
   * - ``c_commit_mlse_off_in_fail``
     - ``lr32_seq_exits_lr``
   * - ``c_commit_seq_mlse_on``
     - ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr``, ``lr32_seq_reset_lr``
   * - ``c_commit_waits_in_mlse``
     - ``lr32_seq_exits_lr``
   * - ``c_commit_flip_pclk_stopped``
     - ``lr32_commits_lr``, ``sr32_commits_sr``
   * - ``c_commit_done_pclk_stopped``
     - ``lr32_commits_lr``, ``sr32_commits_sr``
   * - ``c_commit_seq_done_pclk_stopped``
     - not hit
   * - ``c_reset_dsp_alone``
     - ``lr32_mon_reset_lr``, ``lr32_reset_dsp_lr``, ``lr32_seq_abort_start_lr`` and 10 more
   * - ``c_reset_dsp_first_block``
     - ``lr32_mon_reset_lr``, ``lr32_reset_dsp_lr``, ``lr32_seq_reset_lr`` and 3 more
   * - ``c_reset_dsp_first_access``
     - ``lr32_mon_reset_lr``, ``lr32_reset_dsp_lr``, ``lr32_seq_reset_lr`` and 3 more
   * - ``c_reset_apb_alone``
     - ``lr32_mon_reset_lr``, ``lr32_reset_apb_lr``, ``lr32_seq_reset_lr`` and 3 more
   * - ``c_reset_apb_first_access``
     - ``lr32_mon_reset_lr``, ``lr32_reset_apb_lr``, ``lr32_seq_reset_lr`` and 3 more
   * - ``c_upd_before_flip_coef``
     - ``ctl_lr_commit_groups``, ``ctl_lr_drain``, ``ctl_lr_random`` and 3 more
   * - ``c_upd_before_flip_carry``
     - ``ctl_lr_commit_groups``, ``ctl_lr_upd_flip``, ``lr32_adapt_bounds_lr`` and 9 more
   * - ``c_upd_on_flip_coef``
     - ``ctl_lr_commit_groups``, ``ctl_lr_drain``, ``ctl_lr_random`` and 3 more
   * - ``c_upd_on_flip_carry``
     - ``ctl_lr_commit_groups``, ``ctl_lr_random``, ``ctl_lr_upd_flip`` and 11 more
   * - ``c_upd_after_flip_coef``
     - ``ctl_lr_drain``, ``ctl_lr_upd_flip``, ``lr32_adapt_flip_lr`` and 1 more
   * - ``c_upd_after_flip_carry``
     - ``ctl_lr_random``, ``lr32_adapt_bounds_lr``, ``lr32_adapt_shape_lr`` and 9 more
   * - ``c_commit_cancel_apb_reset``
     - ``ctl_lr_apb_reset_copy``, ``ctl_lr_apb_reset_far_epoch``, ``ctl_lr_apb_reset_mid`` and 2 more
   * - ``c_commit_abort_waiting``
     - ``ctl_lr_seq_abort``, ``lr32_seq_abort_start_lr``, ``sr32_inservice_abort_sr`` and 1 more
   * - ``c_commit_abort_ungranted``
     - ``ctl_lr_seq_abort``
   * - ``c_commit_drain_apb_reset``
     - ``ctl_lr_apb_reset_mid``
   * - ``c_pslverr_unmapped_read``
     - ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_pslverr_unmapped_write``
     - ``ctl_lr_pslverr``
   * - ``c_pslverr_read_only``
     - ``ctl_lr_pslverr``
   * - ``c_pslverr_commit_busy``
     - ``ctl_lr_back_to_back``, ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_pslverr_commit_not_ready``
     - ``ctl_lr_apb_reset_done``, ``ctl_lr_apb_reset_mid``, ``ctl_lr_dsp_reset_done`` and 7 more
   * - ``c_pslverr_commit_empty_mask``
     - ``ctl_lr_pslverr``
   * - ``c_pslverr_commit_active_bank``
     - ``ctl_lr_back_to_back``, ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_pslverr_cmd_busy``
     - ``ctl_lr_cmd``, ``ctl_lr_random``
   * - ``c_pslverr_cmd_not_ready``
     - ``ctl_lr_pslverr``, ``lr32_mon_reset_lr``, ``lr32_seq_reset_lr`` and 2 more
   * - ``c_pslverr_hist_busy``
     - ``ctl_lr_hist``, ``ctl_lr_random``
   * - ``c_pslverr_hist_not_ready``
     - ``ctl_lr_pslverr``, ``lr32_mon_reset_lr``, ``sr32_mon_reset_sr``
   * - ``c_pslverr_bank_active``
     - ``ctl_lr_back_to_back``, ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_pslverr_bank_locked``
     - ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_pslverr_shadow_locked``
     - ``ctl_lr_pslverr``, ``ctl_lr_random``
   * - ``c_irq_commit_set``
     - ``ctl_lr_apb_reset_copy``, ``ctl_lr_apb_reset_done``, ``ctl_lr_apb_reset_far_epoch`` and 73 more
   * - ``c_irq_commit_clear``
     - ``ctl_lr_apb_reset_far_epoch``, ``ctl_lr_commit_groups``, ``ctl_lr_random`` and 22 more
   * - ``c_irq_los_set``
     - ``ctl_lr_irq_set_clear``, ``ctl_lr_pclk_stop_events``, ``ctl_lr_random`` and 16 more
   * - ``c_irq_los_clear``
     - ``ctl_lr_irq_set_clear``, ``ctl_lr_pclk_stop_events``, ``ctl_lr_random`` and 13 more
   * - ``c_irq_lol_set``
     - ``ctl_lr_random``, ``lr32_cdr_lr_slip``, ``lr32_mlse_precode_noise_lr`` and 8 more
   * - ``c_irq_lol_clear``
     - ``ctl_lr_random``, ``lr32_cdr_lr_slip``, ``lr32_mon_hist_lr`` and 5 more
   * - ``c_irq_bringup_done_set``
     - ``ctl_lr_random``, ``lr32_seq_bringup_lr_0ppm``, ``lr32_seq_fail_lr`` and 7 more
   * - ``c_irq_bringup_done_clear``
     - ``ctl_lr_random``, ``sr32_inservice_abort_sr``, ``sr32_inservice_order_sr`` and 1 more
   * - ``c_irq_bringup_fail_set``
     - ``ctl_lr_random``, ``lr32_seq_abort_start_lr``, ``lr32_seq_fail_lr`` and 2 more
   * - ``c_irq_bringup_fail_clear``
     - ``ctl_lr_random``, ``lr32_seq_fail_lr``, ``sr32_seq_fail_sr``
   * - ``c_irq_prbs_set``
     - ``ctl_lr_irq_set_clear``, ``ctl_lr_pclk_stop_events``, ``ctl_lr_random`` and 10 more
   * - ``c_irq_prbs_clear``
     - ``ctl_lr_irq_set_clear``, ``ctl_lr_pclk_stop_events``, ``ctl_lr_random`` and 2 more
   * - ``c_irq_hist_full_set``
     - ``ctl_lr_random``, ``lr32_mon_hist_lr``, ``sr32_mon_hist_sr``
   * - ``c_irq_hist_full_clear``
     - ``ctl_lr_random``, ``lr32_mon_hist_lr``, ``sr32_mon_hist_sr``
   * - ``c_irq_set_wins_clear``
     - ``ctl_lr_commit_groups``, ``ctl_lr_irq_set_clear``, ``ctl_lr_pclk_stop_events`` and 23 more
   * - ``c_mlse_on_lookahead_span``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_lr_prbs31_mlse`` and 8 more
   * - ``c_mlse_on_warmup_span``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_lr_prbs31_mlse`` and 8 more
   * - ``c_mlse_off_lookahead_span``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_mlse_switch_lr`` and 1 more
   * - ``c_mlse_off_warmup_span``
     - ``lr32_commits_lr``, ``lr32_latency_lr``, ``lr32_mlse_switch_lr`` and 1 more
   * - ``c_cdr_wrap_up``
     - ``lr32_cdr_lr_slip``, ``lr32_seq_bringup_lr_0ppm``, ``sr32_adapt_bounds_sr`` and 25 more
   * - ``c_cdr_wrap_down``
     - ``lr32_adapt_bounds_lr``, ``lr32_adapt_cursor_lr``, ``lr32_adapt_flip_lr`` and 53 more
   * - ``c_cdr_gear_shift_locked``
     - ``lr32_cdr_lr_slip``, ``lr32_commits_lr``, ``lr32_latency_lr`` and 12 more
   * - ``c_cdr_gear_shift_wrap_up``
     - not hit
   * - ``c_cdr_gear_shift_wrap_down``
     - not hit
   * - ``c_cdr_gear_shift_ramp``
     - ``cdr_lr32_gear_ramp``, ``cdr_sr32_gear_ramp``
   * - ``c_hist_read_counting``
     - ``lr32_mon_hist_lr``, ``mon32_hist_reads``, ``sr32_mon_hist_sr``
   * - ``c_hist_read_same_bin``
     - ``mon32_hist_reads``
   * - ``c_hist_read_deferred``
     - ``lr32_mon_hist_lr``, ``mon32_hist_reads``, ``sr32_mon_hist_sr``
   * - ``c_hist_read_waits``
     - ``lr32_mon_hist_lr``, ``sr32_mon_hist_sr``
   * - ``c_hist_read_clearing``
     - ``mon32_hist_commands``
   * - ``c_hist_deferred_merge``
     - ``mon32_hist_reads``
   * - ``c_hist_run_clearing``
     - ``mon32_hist_commands``
   * - ``c_hist_stop_clearing``
     - ``mon32_hist_mode1``
   * - ``c_hist_run_and_stop``
     - ``mon32_hist_commands``
   * - ``c_hist_full``
     - ``lr32_mon_hist_lr``, ``mon32_hist_saturate``, ``sr32_mon_hist_sr``
   * - ``c_prbs7_lock``
     - ``lr32_mon_prbs7_lr``, ``mon32_prbs7``, ``mon32_prbs7_loss`` and 1 more
   * - ``c_prbs7_loss``
     - ``lr32_mon_prbs7_lr``, ``mon32_prbs7_loss``, ``sr32_mon_prbs7_sr``
   * - ``c_prbs15_lock``
     - ``lr32_mon_prbs15_lr``, ``mon32_prbs15``, ``mon32_prbs15_loss`` and 1 more
   * - ``c_prbs15_loss``
     - ``lr32_mon_prbs15_lr``, ``mon32_prbs15_loss``, ``sr32_mon_prbs15_sr``
   * - ``c_prbs31_lock``
     - ``lr32_mon_irq_lr``, ``lr32_mon_prbs31_lr``, ``lr32_mon_reset_lr`` and 5 more
   * - ``c_prbs31_loss``
     - ``lr32_mon_prbs31_lr``, ``mon32_prbs_loss``, ``sr32_mon_prbs31_sr``
   * - ``c_prbs_disable_in_sync``
     - ``lr32_mon_prbs15_lr``, ``lr32_mon_prbs31_lr``, ``lr32_mon_prbs7_lr`` and 6 more
   * - ``c_prbs_clear_in_sync``
     - ``lr32_mon_prbs15_lr``, ``lr32_mon_prbs31_lr``, ``lr32_mon_prbs7_lr`` and 8 more
   * - ``c_adapt_clamp_low``
     - ``lr32_adapt_bounds_lr``, ``sr32_adapt_bounds_sr``
   * - ``c_adapt_clamp_high``
     - ``lr32_adapt_bounds_lr``, ``sr32_adapt_bounds_sr``
   * - ``c_adapt_zero_tap``
     - ``lr32_adapt_shape_lr``, ``sr32_adapt_shape_sr``

Gaps
----

These cases of the plan have no test, or no test that hits their cover point in the benches
measured above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - state
   * - a software commit of each kind flipping in TRACK
     - only ``*160_inservice_commits_*`` commit every kind in TRACK, and the 160-lane
       benches were not built with coverage. At 32 lanes that test fails its own rule that the
       reference window hold 50 errors, so it is not in the list at that size
   * - a gear shift on a phase-code wrap at -200 ppm (the wrap from 0 to 127)
     - no test. ``*160_cdr_*_wrap`` cover +200 ppm only and were not measured; at 32
       lanes no gear shift of that test lands on a wrap in its 48 tries
   * - a sequencer commit ending with ``pclk`` stopped
     - only ``*160_inservice_pclk_*``, not measured; the 32-lane run of that test fails
       its error-window rule
   * - loss of signal during an escape ramp (design review DR-16)
     - no test
   * - the hold of adapted taps in REACQUIRE (design review DR-13)
     - not observed; the in-service abort tests freeze the adaptation engine
   * - the 160-lane tests and the ``ser`` group
     - not run with coverage; their cover points are counted from the 32-lane benches only
   * - the MLSE latency on noisy blocks
     - simulation only (``a_decision_latency``); the blocks of ``mlse_data`` are
       noiseless
