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
   * - ``ffe_lr16``, ``ffe_lr32``, ``ffe_sr16``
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
   * - ``adapt_lr16``, ``adapt_lr32``, ``adapt_sr32``, ``adapt_lr160``, ``adapt_sr160``;
       ``adapt_conv_*32``
     - adaptation engine alone; the whole core converging from the preset or a cursor-only
       FFE
     - 16, 32, 160; 32
     - ``adapt``
   * - ``mon32``, ``mon160``
     - SNR meter, histogram and PRBS checker
     - 32, 160
     - ``mon``
   * - ``top_lr16``, ``top_sr16``, ``top_lr32``, ``top_sr32``, ``top_lr160``, ``top_sr160``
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
APB reset lowered is not followed further, except that COMMIT_STATUS.busy may read 1 while
the refusal of a forgotten commit crosses back, because a commit is in flight while its
synchronized acknowledge is high.

``stg_ctl_fresh_chk`` carries own flag answered and quiet at the APB seen of the
``regs_cdc_fresh`` proof into the control benches (``a_apb_own_flag``, ``a_dsp_own_flag``,
``a_apb_seen_quiet``). It tags every flag sample with the reset count of the flag's side
and follows the tag through both synchronizer stages and the seen register, keeping the old
tag where a first stage did not take the last sample. On the single raise the replay of
``ctl_*_apb_reset_twice_start`` fails ``a_dsp_own_flag`` twice and ``a_apb_own_flag`` once,
at the DONE edges the design review gives for HS-17 and HS-19.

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
       ``sr160_agc_step_down``, ``sr160_agc_step_up_seed2``, ``lr16_agc_step_up``,
       ``lr16_agc_step_down``; in the clock-recovery testbench ``cdr_lr160_level_step`` and
       ``cdr_sr160_level_step`` (+2 and -2 dB with the AGC, no slip counted, lock on every
       cycle, no sink slip)
     - ``a_slip_classified`` (``stg_cdr_chk``, the checker's own run classifier)
   * - repeated line level steps in TRACK (+2, -2, +2 and -2 dB): after lock the output
       equals the transmitted symbols at one constant delay, and no step leaves the link in
       REACQUIRE or FAIL
     - one delay, no slip; TRACK with lock at the end
     - ``sr160_agc_steps_gap7000_seed*``, ``lr160_agc_steps_gap3000_seed*``,
       ``lr16_agc_steps_gap6000_seed*``, ``lr16_agc_steps_gap12000_seed*``; with the feedback
       tap held at 23 ``sr160_agc_steps_gap7000_fb23_hold_seed1`` and at 40
       ``sr160_agc_steps_gap7000_fb40_hold_seed1``, at 16 lanes held at 0
       ``sr16_agc_steps_gap7000_fb0_hold_seed*`` and at 40
       ``sr16_agc_steps_gap7000_fb40_hold_seed1``; with steps timed from the
       return to TRACK ``lr160_agc_steps_gap3000_entry10_seed1``,
       ``lr160_agc_steps_gap3000_entry50_seed*`` and ``lr160_agc_steps_gap3000_entry150_seed*``
     - 
   * - change of the line's frequency in TRACK (+200 to -100 and to +100 ppm): lock falls,
       REACQUIRE locks with the adapted taps frozen, and the link returns to TRACK without
       BRINGUP_FAIL, after which the output equals the transmitted symbols at one delay
     - REACQUIRE within 2,048 cycles of the step, TRACK within ``t_acq``, no wrong symbol in
       4,000 cycles, ``f`` within ``lock_f_thr`` of the line
     - ``lr160_freq_step_m100``, ``lr160_freq_step_p100``, ``sr160_freq_step_m100``,
       ``sr160_freq_step_p100``, ``lr16_freq_step_m1000``, ``sr16_freq_step_m1000``; after a
       half-UI phase jump at an unchanged frequency ``lr16_reacquire_jump_half_ui`` and
       ``sr16_reacquire_jump_half_ui``
     - 

The level step tests bring the link up by the sequencer from the nominal preset at +200 ppm
with 0.1 UI of sinusoidal jitter, with the configuration of the bring-up tests (AGC on with the
target of the nominal channel, adaptation with its reset steps). In TRACK they switch on the
noise of the list's ``+noise_rms``, chosen for a symbol error rate near 1e-3, and after 4,096
cycles count the errors of 8,192 cycles as the steady state. At 16 lanes the noise is 3.6 codes
rms in LR and 4.1 in SR (rates near 5e-3), so that the steady-state window still holds its 500
errors. With ``+lock_window`` the bench commits that lock window in TRACK before the noise and
requires lock and alignment four windows later. The line level then steps, and the check is as
follows.

* The first ``vga_code`` change after the step goes in the direction that restores the level,
  and so does the net change.
* The gain has settled within 1,024 cycles of the step, the specification's time for the AGC to
  close 4 dB. It has settled from the change after which every code is within one of the final
  code. Over the checked window below, the mean ``|x|`` of lanes 0 to 15 at the ADC, which
  the bench takes from the samples it drives, lies within ``agc_target ± agc_deadband`` (up to
  one code above, because the AGC truncates its mean).
* Lock holds from the noise to the end: no fall of the model's lock, no LOL event, every
  snapshot (one per 1,024 cycles) reads lock and the tracking gear, the model's sequencer
  stays in TRACK, and the model counts no slip. The model agrees with the RTL on every cycle,
  so its slip count stands for the RTL's, which no port shows.
* The sink compares every block from the noise to the end with PRBS31 and its counts are
  never cleared. It counts no symbol slip, ends at the delay it found in TRACK, and sees no
  block with more than ``LANES / 8`` wrong symbols (20 at 160 lanes, its own match limit),
  which noise at these error rates does not reach.
* The 8,192 cycles that start 1,024 cycles after the step hold at most 1.25 times the errors of
  the steady-state window, which must hold at least 500. With about 1,000 errors a window, the
  ratio of two equal windows has a standard deviation of about 4.5 percent, or 6.3 percent when
  the errors come in pairs, so the limit lies about four deviations above one.

The repeated steps (``agc_steps``) run on a raised-cosine line without ISI at the symbol
points, 1 + 0.5D in LR (``pulse_*_rc.txt`` and ``taps_*_rc.txt`` from
``dv/scripts/gen_rc_line.py``). With the main tap preset to 128 at the reset cursor, the FFE
output levels are the reset levels of the variant. The noise is on from the signal, the jitter
is 0.05 UI with a period of 625 cycles, and the phase interpolator applies a code two cycles
after it leaves ``pi_code`` (``+pi_latency=2``). CTRL keeps its reset values except for the AGC
(on, target 25 in LR and 32 in SR), adaptation (on), ``t_agc`` 1,024, ``t_ffe`` 2,048 (4,096 at
16 lanes) and ``lock_window`` 7 at 16 lanes. At 16 lanes both gear presets also have ``kp`` and
``ki`` three lower. The first step comes ``+step_gap`` cycles after BRINGUP_DONE and each later
one the same gap after the one before. The sink is armed at BRINGUP_DONE and must compare every
block to the end at one delay, the link must end in TRACK with lock, BRINGUP_FAIL must never be
raised and the model must agree. Lock falls, cycles out of TRACK, the model's slips, the
``vga_code`` path and the blocks above ``LANES / 8`` wrong symbols are reported for each level
and are not judged.

Two options of ``agc_steps`` set up conditions that the raised-cosine line does not reach by
itself:

* ``+feedback=N`` presets the feedback tap to N in place of the value in the taps file, and
  ``+hold_fb`` sets ``hold_fb`` so the adaptation leaves it at N. On this line the SR DFE tap
  adapts to a few codes from 0, and the option gives the SR detector's first sum the feedback
  term of a larger tap (23 and 40 in the test list) while the level is off its reference.
  On this line a held tap also moves the outer references by ``96 * h / 128`` from the
  levels, past half the level spacing (32) at 43, so from 41 on the bring-up fails on some
  seeds and from 45 on every one: at 160 lanes 41 and 42 fail on 3 and 4 of 8 seeds, 45, 50
  and 60 on all 8, each without BRINGUP_DONE, while the output keeps its delay on every run
  that comes up (23 on 16 seeds, 40 on 8, 41 on 5 and 42 on 4). At 16 lanes, with the line,
  noise and gap of the 160-lane runs, the output slips whatever the tap: held at 0 and at 23
  on every seed (4 and 8), without the option on 4 of 4, at 40 on 5 of 8 (seeds 2, 5, 6, 7
  and 8). Held at 0 or 23 the link leaves TRACK 235 or 236 cycles after the first -2 dB step
  and 187 or 188 after the second, stays in REACQUIRE with ``vga_code`` unchanged to the next
  step, and the sink counts 11 to 13 symbol slips each time (delay 184 to 158, 159 or 160 over
  the run), as in the 16-lane LR runs without the option. At 40 the level that ends in
  REACQUIRE is that of one -2 dB step, or with seed 8 of the second +2 dB step. Held at 60 it
  does not come up.
* ``+step_after_entry=D`` times a step from the return to TRACK. After a step that takes the link
  out of TRACK, the next one comes D cycles after the model's sequencer re-enters TRACK, or two
  gaps after the step if the link is not back by then. The model's state is used because it is
  available on every cycle and the snapshots check it against the RTL. A step that leaves the
  link in TRACK is followed at the gap. With a short D the step can arrive before TRACK's GEAR
  commit of the tracking gear has flipped, while the acquisition gear and its frequency aid are
  still in use.

Each level also reports the feedback tap (first, last and range) and the cycles at which the link
first left TRACK and last re-entered it.

The frequency step (``freq_step``) brings the link up on the raised-cosine lines of
``agc_steps``, with their CTRL and ``lock_window`` 7 at both sizes, 0.6 codes rms of noise from
the signal and no jitter. 600 cycles after BRINGUP_DONE, with the sink at one delay and no
wrong symbol since BRINGUP_DONE, the line's frequency changes to ``+fstep_ppm`` from the next
block on. The channel integrates its offset sample by sample, so the sampling time bends
without a jump. The check is as follows.

* LOL is raised and the design's sequencer enters REACQUIRE within 2,048 cycles of the step.
* REACQUIRE returns to TRACK within ``t_acq``, BRINGUP_DONE follows, and the link never
  enters FAIL.
* The design's working taps do not change in REACQUIRE from its fourth cycle on. Updates of
  blocks that left the slicer in TRACK can land up to ``LAT_ADAPT`` edges into REACQUIRE.
  Bank 0 still reads as written at the end.
* A fresh sink takes the transmitted symbols from the return on and compares from the
  BRINGUP_DONE that follows, seen on ``irq``, because TRACK is reached when its commit is
  done. The bring-up tests start their sink at the same point. Lock can rise while the mean
  closed count is still up to ``lock_eye_thr``, so the blocks between lock and that commit
  are not compared. The sink must align within 16 cycles of BRINGUP_DONE and then compare
  every block of a 4,000-cycle tail at one delay with no wrong symbol, while the link stays
  in TRACK.
* SNAP_FREQ at the end lies within ``lock_f_thr`` of the line's new frequency. The same bound
  is checked before the step.

The reference model is compared on every cycle, after the step as before it, and the final
snapshots are checked against it. The test reports the state path, the cycles from the step to
LOL, REACQUIRE, lock and BRINGUP_DONE, the model's slips (and how many of them stepped ``f``)
and the net move of the output in symbols.

The 16-lane lines run at +2,000 to -1,000 ppm, ten times the 160-lane offsets, which gives the
same phase codes per cycle as 160 lanes at +200 to -100 ppm. ``+fstep_jump_ui`` adds a phase
jump at the step. With it and an unchanged frequency lock falls and returns, so the jump lines
observe the hold of adapted taps in REACQUIRE.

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
files are ``dv/formal/*.sby`` with their ``*_fv.sv`` harnesses, and each task runs in its own
folder under ``build/formal``. The target fails on any status but PASS, unless
``dv/known_failures.list`` names the task as ``formal_<task>`` and its status is FAIL or an
undecided TIMEOUT. Such a task is reported as a known failure and not counted as proved.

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
   * - equal path latency: the FFE window presents every block to every lane group on the
       same cycle for every main cursor and tap count, with the taps of its set read on one
       edge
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
     - ``seq_lr``, ``seq_sr``
     - ``a_state_bound``, ``a_timer``, ``a_request_wait``, ``a_seq_runs``
   * - sequencer exits ranked as loss of signal, loss of lock, lock or commit done, then
       the timer, in every state, and BRINGUP_DONE and the bring-up length taken on the edge
       at which TRACK's commit is done, whatever state that edge enters
     - ``seq_lr``, ``seq_sr``
     - ``a_exit_order``, ``a_bringup_done``, ``a_bringup_length``, ``a_bringup_held``
   * - four-phase handshakes and event crossing with either reset alone
     - ``cdc``
     - ``a_req_rise_ready``, ``a_ack_rise_ready``, ``a_ack_once``, ``a_clear_once``
   * - in-reset flag and request handshakes of the register file and the commit controller
       under any resets, on a synchronizer that may resolve a bit one edge late
     - ``regs_cdc_safety``, ``regs_cdc_forgotten``, ``regs_cdc_fresh``,
       ``regs_cdc_stale_*`` (one task a port), ``regs_cdc_answers``,
       ``regs_cdc_answers_bmc``, ``regs_cdc_progress``, ``regs_cdc_cover``,
       ``regs_cdc_cover_long``
     - every reset seen, no loss, no duplicate taken, none served in reset, own flag
       answered, quiet at the APB seen and no stale acknowledge (proved); served and
       not-served answers, answer data, no duplicate served, active bank and progress
       (undecided, the answer properties bounded to depth 40 without a failure); every
       cover point reached

The input register and the trim are not proved. The MLSE data proof covers noiseless blocks
with one marked block only, and the FFE proof covers the window select, not the multiply
lanes behind it, which have no mode input. The latency tests sweep every mode in simulation.

.. csv-table:: Tasks of ``make formal``
   :header: "task", "engine, depth", "model and assumptions", "status"
   :widths: 18 16 50 16

   "``commit``", "k-induction, 4", "stg_commit_ctrl alone (LR) with free sequencer, adaptation
   and configuration inputs. The input register tags blocks as the top level does, and each
   stage reads a block's set within ``DRAIN_CYCLES`` of its entry", "PASS"
   "``seq_lr``, ``seq_sr``", "k-induction, 4", "stg_seq with the real stg_commit_ctrl. START,
   signal detect, lock, adaptation and the configuration side are free", "PASS"
   "``cdc``", "``abc pdr``", "stg_hs_send, stg_hs_recv, stg_event_cdc_src and
   stg_event_cdc_dst on two free clocks, with free resets after each domain's first edge in
   reset. The in-reset flag logic is a copy of the RTL's in the wrapper", "PASS"
   "``regs_cdc_safety``", "``abc pdr``", "stg_apb_regs and stg_commit_ctrl through
   ``dv/formal/stg_regs_cdc_flat.sv`` on two free clocks with free resets. Every
   synchronizer is ``dv/formal/stg_sync_2ff_fv.sv``, whose first stage may keep a changing
   bit one more edge. APB accesses go to CMD, COMMIT, HIST_ADDR and COMMIT_STATUS with free
   data, the sequencer's grant and abort are free and the DSP-side sets are a cut point",
   "PASS"
   "``regs_cdc_answers``", "``abc pdr``, 180 s", "as ``regs_cdc_safety``", "TIMEOUT, known
   failure"
   "``regs_cdc_answers_bmc``", "``abc bmc3``, 40", "as ``regs_cdc_safety``", "FAIL at step 36
   (HS-17), known failure"
   "``regs_cdc_progress``", "``abc pdr``, 180 s", "as ``regs_cdc_safety``, and each clock
   rises at least once in every 3 global steps with no further reset. Both sides are ready
   within 153 steps ((40 + 11) x 3) of the last reset and a command is answered within 33
   steps ((6 + 5) x 3)", "TIMEOUT, known failure"
   "``regs_cdc_cover``", "cover, 30", "as ``regs_cdc_safety``", "every point reached by step
   29"
   "``regs_cdc_cover_long``", "cover, 60", "as ``regs_cdc_safety``, with both clocks toggling
   on every step, which only narrows the environment", "every point reached by step 46"
   "``cdr_loop``", "k-induction, 20", "stg_cdr_loop alone with ``pmax`` <= 16. The gear,
   ``pd_in``, the ramp, the slips and manual mode are free on every cycle", "PASS"
   "``decode_lr``, ``decode_sr``", "k-induction, 16", "stg_decode at 2 lanes. Both sets hold
   still and the tag changes freely from block to block", "PASS"
   "``ffe_lr16``, ``ffe_lr32``, ``ffe_sr16``", "k-induction, 8", "stg_ffe_window alone. Taps,
   main cursor and tap count change freely within their ranges", "PASS"
   "``slicer``", "k-induction, 8", "stg_slicer at 16 lanes on noiseless blocks (levels -96,
   -32, 32 and 96, feedback tap 0), margin and tags free", "PASS"
   "``mlse_control``", "k-induction, 4", "stg_mlse at 16 lanes, valid and tags free", "PASS"
   "``mlse_data``", "k-induction of 14 frames, basecase to 16", "stg_mlse at 16 lanes with
   the slicer proof's levels and alpha 0. One marked block on a free cycle holds a + k x s
   in lane k", "PASS"

The status column is that of the last ``make formal``. The MLSE data induction checks only
the step of 14 frames (LAT_MLSE + 2, ``-t 0:13:16`` in ``dv/formal/mlse.sby``). Output block
b depends on blocks b - 1 to b + 1, so every shorter step has a counterexample that starts
from a free pipeline. The basecase runs to depth 16, which covers the first active check at
step 15. ``dv/formal/vcd_table.py TRACE SIGNAL...`` prints a counterexample as a table, one
row per time stamp.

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
   * - TRACK's commit done on the edge at which its timer expires, with t_track swept from
       three edges below that tie to one above it, after a bring-up that sets SNAP_BRINGUP
     - ``lr32_seq_track_tie_lr``, ``sr32_seq_track_tie_sr``
     - 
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
   * - an event raised again 1 to 47 DSP edges after the edge of its W1C, with ``pclk``
       stopped after that access and with ``pclk`` at a sixteenth of ``clk_dsp``. An event
       within four edges of the W1C edge (``IRQ_CLEAR_FREE_EDGES``) may be lost, and every
       later one must set its bit and ``irq``
     - ``ctl_*_w1c_pclk_stop``, ``ctl_*_w1c_pclk_run_pclk_div16``,
       ``*32_mon_irq_w1c_pclk_stop_*``
     - ``c_irq_set_wins_clear``
   * - each reset alone in mid-traffic, with an access in the first cycle after it
     - ``sr32_reset_apb_sr``, ``sr32_reset_dsp_sr``, ``lr32_reset_apb_lr``,
       ``lr32_reset_dsp_lr``, ``*32_mon_reset_*``, ``*160_seq_reset_*``,
       ``lr32_seq_reset_lr``, ``ctl_*_apb_reset_*``, ``ctl_*_dsp_reset_*``; a DSP reset of
       exactly one edge with the PRBS checker in sync, ``mon32_prbs_reset_one``
     - ``c_reset_dsp_alone``, ``c_reset_dsp_first_block``, ``c_reset_dsp_first_access``,
       ``c_reset_apb_alone``, ``c_reset_apb_first_access``
   * - SR line level step of +2 dB in TRACK at 16 lanes, every check of the level step
     - ``sr16_agc_step_up``
     - 
   * - SR line level step of -2 dB in TRACK at 16 lanes, every check of the level step
     - ``sr16_agc_step_down``
     - 
   * - SR line level step of +2 dB after a commit of 128-block lock windows (``lock_window``
       7) in TRACK: lock holds and the output stays at one delay
     - ``sr160_agc_step_up_lockwin128``
     - 
   * - SR line level step of -2 dB after a commit of 128-block lock windows in TRACK: lock
       holds and the output stays at one delay
     - ``sr160_agc_step_down_lockwin128``
     - 
   * - SR line level step of -2 dB with the channel and simulator seed 3: no slip while
       locked and lock holds
     - ``sr160_agc_step_down_seed3``
     - 
   * - LR line level step of -2 dB in TRACK, the data rule alone (``+step_checks=data``): the
       output stays at one delay with no sink slip and every block compared from the step. The
       full test stays in the suite.
     - ``lr160_agc_step_down_data``
     - 
   * - LR line level step of +2 dB in TRACK, the data rule alone, with the full test kept
     - ``lr160_agc_step_up_data``
     - 
   * - SR line level step of -2 dB with seed 3, the data rule alone, with the full test kept
     - ``sr160_agc_step_down_data``
     - 
   * - LR line level step of -2 dB at 16 lanes, the data rule alone, with the full test kept
     - ``lr16_agc_step_down_data``
     - 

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
   * - both ends of the clock range of the specification: ``pclk`` at the frequency of
       ``clk_dsp`` (a third of a period apart, so that no edges coincide) and at one
       sixteenth of it, set by ``+PCLK_PERIOD_PS`` and ``+PCLK_PHASE_PS``
     - ``ctl_lr_dsp_reset_mid``, ``ctl_lr_apb_reset_mid``, ``ctl_lr_commit_groups`` and
       ``ctl_lr_apb_reset_dsp_handshake``, each with the suffix ``_pclk_equal`` and
       ``_pclk_div16``
     - ``stg_ctl_cdc_chk``; ``c_commit_cancel_apb_reset`` is not hit at the equal end
   * - two APB resets a synchronizer delay or more apart, then a commit once
       COMMIT_STATUS.ready reads 1. The ready bit may fall once more after its first rise,
       and ``commit_start`` then retries the refused COMMIT once ready reads 1 again
     - ``ctl_*_apb_reset_twice_commit``, ``ctl_lr_apb_reset_twice_commit_pclk_equal``
     - ``stg_ctl_cdc_chk``, ``stg_ctl_fresh_chk``. The test prints how often ready fell
       again: never at the nominal clocks and twice with ``pclk`` at the frequency of
       ``clk_dsp`` (seed 1)
   * - two APB resets close together, a START forgotten in the second and START written
       again once ready: the clocks, resets and writes of the ``regs_cdc_answers_bmc``
       counterexample step by step, with the first synchronizer stages that the trace
       resolves one edge late put back to their old value after the edge
     - ``ctl_*_apb_reset_twice_start``. On a copy of the tree with the single raise it
       failed in both variants: the START written after the second APB reset was read as
       not served in CMD_STATUS and never pulsed. With the two raises the replayed write of
       the forgotten START returns PSLVERR, so the test checks that the START written once
       ready is served once
     - ``stg_ctl_cdc_chk``; the answers of the control-bench model
   * - an APB reset that forgets a COMMIT taken just after a DSP reset, refused by the DSP
       side on the edge at which the new APB flag has crossed: the ``regs_cdc_fresh``
       counterexample of a copy of the tree whose ``apb_rst_seen`` does not wait for quiet
       receivers, replayed step by step like the one above, with ``pclk`` outside the clock
       range of the specification
     - ``ctl_*_apb_reset_refusal``. On that copy it failed in both variants on its own check
       and on ``a_apb_seen_quiet`` at step 75, while COMMIT_STATUS and the next commit were
       as on the tree
     - ``stg_ctl_fresh_chk``; the answers of the control-bench model
   * - SNAPSHOT and histogram read across a DSP reset: the reset falls while the request
       crosses, while the acknowledge is high, after the answer is taken and after the
       handshake has ended; a request written while the reset is held and just after its
       release; the first request after each recovery
     - ``ctl_*_snapshot_dsp_reset``, ``ctl_*_hist_dsp_reset``
     - the answers of the control-bench model; ``a_snapshot_kept``, ``a_hist_data_kept``,
       ``a_refused_snapshot``, ``a_refused_hist``
   * - interrupts and events across a stopped ``pclk``; an event raised 1 to 47 DSP cycles
       after a W1C while ``pclk`` is stopped or at a sixteenth of ``clk_dsp``
     - ``ctl_*_irq_set_clear``, ``ctl_*_pclk_stop_events``, ``ctl_*_pclk_stop_clear*``,
       ``ctl_*_w1c_pclk_*``, ``*32_mon_irq_*``
     - ``c_irq_<source>_set``, ``c_irq_<source>_clear``, ``c_irq_set_wins_clear``,
       ``a_clear_launch``, ``a_clear_edge`` (formal ``cdc``)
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
   * - clock recovery in service: slips kept from the aid in lock, isolated, after a slip
       on the other side and as the second of a train, the aid from the third slip and on
       either side once a train is aided, a train ended by a gain change, the escape held by
       a live train, and a change of the line's frequency followed by a re-acquisition
     - ``cdr_*32_service``, ``cdr_*32_service_train``, ``cdr_*160_service_freq_step``
     - ``a_train_aid``, ``a_escape_held``, ``a_escape_free``, ``a_service_aid_off``,
       ``a_integrator_recurrence``; ``c_cdr_service_*``, ``c_cdr_train_gain_clear``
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

The last column of each table in ``doc/design_review.rst`` gives the tests, proofs and cover
points that cover the finding.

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
   * - 
     - ``c_cdr_service_slip_kept``, ``c_cdr_service_train_first``,
       ``c_cdr_service_train_second``, ``c_cdr_service_slip_aided``,
       ``c_cdr_train_gain_clear``, ``c_cdr_service_escape_train``
     - in service with the acquisition gear, a slip in lock, a slip out of lock kept as the
       first or the second of a train, an aided slip out of lock, a gain change that ends a
       live train with ``A`` = 0, and an escape window held by a live train alone (lock 0,
       no level hold)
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

``make coverage`` fails on a point that no run hits, unless ``dv/coverage_gaps.list`` names
it with its reason. The coverage file of each test in ``build/coverage`` shows which points
it hit. ``c_cdr_gear_shift_ramp`` needs a gear change on the ramp's own tag, which only the
clock-recovery unit testbench can drive.

Builds and CI
-------------

A bench is one ``vbuild`` line of ``dv/builds.mk`` (name, top module, parameters, sources)
and serves every line of ``dv/tests.list`` that names its binary. Every test is a make
target of its own and starts as soon as its bench is built.

* Every target uses one job per core unless ``-j`` is given, and the C++ compiles of all
  benches share those jobs. ``make test`` starts the five 160-lane benches
  (``CHAIN_BENCHES`` in the ``Makefile``, longest first) first, each in a make of its own,
  so that their compiles and tests follow their Verilation at once. In one make they would
  wait until every other bench had started to build.
* The test tasks carry ``/*verilator no_inline_task*/``, which keeps each task a function
  of its own. Inlined into the initial block, the 16-lane LR top level had one function of
  587,000 lines that gcc built in about 6 GB.
* Every bench links ``dv/tb/stg_main.cpp``, so a failed check ends the run with exit
  status 1 and the coverage of a failing run is still written. Precompiled headers and
  objects are removed after each link, which keeps a full build under about 2 GB.
* The compiles go through ccache when it is installed, with the cache in ``build/ccache``.
  The model class of a bench is defined for the simulation main alone
  (``dv/tb/stg_main.mk``), so Verilator's runtime files compile once for each set of
  flags, and a mutant copy shares the cache of the main build.
* Benches with long runs build at ``-O1``. ``top_lr16`` and ``mon160`` build at ``-O0``,
  because their short runs cost less than the extra compile time.
* ``make bench-times`` prints the Verilation, compile and run times of the last build.
  ``.ci/run`` ends each step with its wall time and the CPU time of everything it ran.

.. csv-table:: Bench builds, wall and CPU seconds (``make bench-times``, clean-clone ``.ci/run`` on six cores, not rerun on this tree)
   :header: "bench", "tests", "longest function, lines", "Verilation", "C++ compile", "test runs"

   "``adapt_conv_lr32``", "2", "11,836", "34, 33", "209, 216", "23, 23"
   "``adapt_conv_sr32``", "2", "8,143", "18, 17", "109, 110", "10, 10"
   "``adapt_lr32``", "3", "11,550", "1, 1", "40, 42", "10, 10"
   "``adapt_sr32``", "3", "6,488", "0, 0", "40, 40", "10, 10"
   "``cdr_lr160``", "10", "35,920", "29, 29", "198, 199", "186, 180"
   "``cdr_lr32``", "20", "7,951", "10, 9", "131, 129", "157, 154"
   "``cdr_sr160``", "10", "35,920", "19, 18", "151, 151", "172, 167"
   "``cdr_sr32``", "20", "8,602", "7, 6", "119, 119", "148, 145"
   "``ctl_lr``", "23", "5,868", "2, 2", "57, 55", "16, 16"
   "``ctl_sr``", "23", "5,868", "2, 2", "61, 61", "15, 15"
   "``env``", "1", "4,734", "0, 0", "56, 54", "36, 35"
   "``ffe_lr16``", "6", "4,922", "2, 2", "55, 56", "3, 3"
   "``ffe_lr32``", "6", "4,922", "3, 3", "55, 60", "4, 4"
   "``ffe_sr16``", "6", "3,001", "1, 1", "49, 51", "1, 1"
   "``mlse16``", "12", "10,069", "11, 10", "88, 88", "88, 87"
   "``mlse32``", "12", "10,069", "14, 13", "104, 104", "169, 167"
   "``mon160``", "4", "4,064", "392, 380", "57, 55", "0, 0"
   "``mon32``", "12", "3,741", "9, 9", "50, 49", "4, 4"
   "``ref``", "1", "109,399", "7, 7", "115, 111", "19, 19"
   "``regs_header``", "1", "5,868", "1, 1", "50, 51", "0, 0"
   "``top_lr16``", "2", "17,189", "22, 22", "283, 330", "9, 9"
   "``top_lr160``", "45", "35,408", "507, 492", "400, 691", "1421, 1395"
   "``top_lr32``", "33", "17,189", "45, 43", "332, 386", "210, 204"
   "``top_sr160``", "36", "36,967", "408, 399", "191, 277", "543, 529"
   "``top_sr32``", "33", "10,056", "23, 22", "213, 237", "115, 112"
   "``trim16``", "1", "1,857", "1, 1", "44, 44", "0, 0"

Coverage
--------

Every bench is built with ``--coverage-line`` and ``--coverage-user``, and every run writes
``build/coverage/<test>.dat``. ``make coverage`` builds nothing. It merges the runs of the
last ``make test`` per variant with ``verilator_coverage`` (a bench named for one variant
counts for that variant only) and sums the lines and branches hit over the instances of
every file of the shipped RTL (``rtl/stg_pam4rx_lr.f`` or ``rtl/stg_pam4rx_sr.f`` without
``rtl/sva``). It fails under 90 percent of the lines or branches of either variant, on a
cover point that no run hits unless ``dv/coverage_gaps.list`` names it, on a shipped file
without coverage points and on a missing or unparsed coverage file. Every exclusion is a
line of ``dv/coverage_exclusions.txt`` with its reason.

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault. ``make mutants`` applies it to a
copy of the tree, builds only the benches of the tests that ``dv/mutants/unit_tests.txt``
gives for its unit, with the flags and the compiler cache of the main build, and runs those
tests in order until one fails. A unit's first test is the one that killed most of its rows
in the last run. A row is killed only when a test fails, and a build error or a time-out is
reported as not run. Rows in ``dv/formal/equivalent_mutants.list`` are reported as proved
and rows in ``dv/mutants/waived.list`` as waived, without a run. A row whose line has moved
is followed from the commit that added it, so the clone needs its history.
``dv/formal/mutant_eqy.sh`` (eqy) and ``dv/formal/mutant_equiv.sh`` (Yosys equivalence
passes) prove rows equivalent and run outside CI.

.. csv-table:: Outcome of each row
   :header: "id", "unit", "outcome"
   :widths: 8 18 74

   "M01", "``stg_apb_regs``", "killed by ``ctl_lr_reg_access``"
   "M02", "``stg_apb_regs``", "killed by ``ctl_lr_reg_access``"
   "M03", "``stg_apb_regs``", "killed by ``ctl_lr_reg_access``"
   "M04", "``stg_apb_regs``", "killed by ``ctl_lr_pslverr``"
   "M05", "``stg_commit_ctrl``", "killed by ``ctl_lr_reg_access``"
   "M07", "``stg_commit_ctrl``", "killed by ``ctl_lr_pslverr``"
   "M08", "``stg_commit_ctrl``", "killed by ``ctl_lr_seq_commit``"
   "M09", "``stg_trim``", "killed by ``trim16_random``"
   "M10", "``stg_trim``", "killed by ``trim16_random``"
   "M11", "``stg_trim``", "killed by ``trim16_random``"
   "M12", "``stg_ffe``", "proved equivalent with the Yosys equivalence passes (LR and SR), for main cursors 0 to NT - 1"
   "M13", "``stg_ffe``", "proved equivalent with eqy"
   "M14", "``stg_ffe``", "killed by ``ffe_lr16_shapes``"
   "M15", "``stg_ffe``", "proved equivalent with eqy"
   "M16", "``stg_slicer``", "proved equivalent with eqy"
   "M17", "``stg_slicer``", "proved equivalent with the Yosys equivalence passes"
   "M18", "``stg_slicer``", "killed by ``cdr_sr32_acquire_0ppm``"
   "M19", "``stg_slicer``", "killed by ``cdr_sr32_acquire_0ppm``"
   "M20", "``stg_cdr``", "killed by ``cdr_sr32_acquire_0ppm``"
   "M21", "``stg_cdr``", "killed by ``cdr_sr32_slip``"
   "M22", "``stg_cdr``", "killed by ``cdr_sr32_acquire_0ppm``"
   "M23", "``stg_cdr``", "killed by ``cdr_sr32_acquire_0ppm``"
   "M24", "``stg_decode``", "proved equivalent with the Yosys equivalence passes (LR and SR)"
   "M25", "``stg_decode``", "killed by ``sr32_sr_prbs31``"
   "M26", "``stg_decode``", "killed by ``sr32_latency_sr``"
   "M27", "``stg_mlse``", "waived"
   "M28", "``stg_mlse``", "killed by ``mlse16_random``"
   "M30", "``stg_mlse``", "killed by ``mlse16_random``"
   "M31", "``stg_adapt``", "killed by ``adapt_lr32_random``"
   "M32", "``stg_adapt``", "killed by ``adapt_lr32_random``"
   "M33", "``stg_adapt``", "killed by ``adapt_lr32_random``"
   "M34", "``stg_adapt``", "killed by ``adapt_lr32_random``"
   "M35", "``stg_monitor``", "killed by ``mon32_hist_back_to_back``"
   "M36", "``stg_monitor``", "killed by ``mon32_hist_back_to_back``"
   "M37", "``stg_monitor``", "killed by ``mon32_prbs7``"
   "M38", "``stg_monitor``", "killed by ``mon32_hist_back_to_back``"
   "M39", "``stg_seq``", "killed by ``sr32_seq_los_sr``"
   "M40", "``stg_seq``", "killed by ``sr32_seq_los_sr``"
   "M41", "``stg_seq``", "killed by ``sr32_seq_los_sr``"
   "M42", "``stg_seq``", "killed by ``sr32_seq_los_sr``"
   "M43", "``stg_cdr``", "killed by ``cdr_sr32_service_train``"

M06 and M29 left the table with the lines they changed. M27 is waived: the reset value of
``previous_valid_1`` meets only ``valid[1]``, which is also reset, so the window valid is 0
on the first cycle after reset either way. Its equivalence run on the 16-lane MLSE stopped
on the memory cells of the forward units, so it is not proved. M38 adds histogram RAM reads
whose data is never taken, and ``a_ram_read_taken`` of the histogram checker kills it.

Gaps
----

These cases of the plan have no test, or no test that hits their cover point.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - state
   * - a software commit cancelled by an APB reset while the synchronized APB flag is high
       (``c_commit_cancel_apb_reset``)
     - unreachable at the specified clocks, listed in ``dv/coverage_gaps.list``
   * - loss of signal during an escape ramp (design review DR-16)
     - no test
   * - the MLSE latency on noisy blocks
     - simulation only (``a_decision_latency``), because the blocks of ``mlse_data`` are
       noiseless
   * - sinusoidal jitter above 1.06 MHz, and the good-window limits of lock under jitter
     - no test (design review TG-2 and TG-4)
