Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and who
worked concrete cases through it. A second review of the plan followed later. Every case
that held is listed below with the fix taken and the test or run that covers it. Tests are
named as ``<make target>: <test>``; the test list is ``dv/tests.list``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-1
     - high
     - A CDR proportional term rounded to whole codes leaves a dead band of about ±16
       codes, inside which the frequency path alone drives a limit cycle of 0.1 to 0.2 UI.
     - ``p`` keeps its fraction and is added into the fraction bits of ``theta``, clamped
       to ``±pmax`` with ``pmax`` at most one code in the tracking gear.
     - ``make test``: ``sr160_cdr_sr_p200ppm``, ``sr160_cdr_sr_m200ppm`` and the same LR
       tests (phase wander against the channel drift in the tracking gear, at most 8
       codes); ``ser_lr_p200_sj``, ``ser_lr_m200_sj`` (ratios 1.177 and 1.229)
   * - DR-2
     - high
     - The Mueller-Muller detector and the LMS of the first precursor tap null the same
       sample, so phase and tap random-walk together until the tap reaches its bound.
     - The first precursor tap is held by default, like the main tap.
     - ``make test``: ``*_adapt_preset_*`` and ``*_adapt_cursor_*`` at 32 and 160 lanes
       hold the main and first precursor taps and match the reference model on every
       output, with the clock recovery in manual mode. ``*160_adapt_loop_*`` lock at the
       eye centre and adapt with the loop running at 0 and ±200 ppm, from the preset taps
       in the acquisition gear and then from a cursor-only FFE in the tracking gear, and
       match the model on every output. Both variants converge within 47 cycles from the
       preset taps, and within 816 to 14,895 cycles (SR) and 7,984 to 15,916 cycles (LR)
       from a cursor-only FFE, and run PRBS31 error-free at one delay after each. From a
       cursor-only FFE lock falls and does not return in the tracking gear. At +200 ppm
       that start ends worse than it began in LR (mean ``|e|`` 4.22 in the first window,
       about 5 after it), and in SR the mean ``|e|`` falls to 3.4 by cycle 4,144 and then
       climbs to 8.0 by cycle 22,576, which looks like the joint walk of phase and taps.
       The learning-curve check passed both, because it compares each window with the
       level the run settles at. The loop-mode tests now also fail a curve that rises
       again after convergence (interface specification, Adaptation, Convergence).
       ``ser_lr_adapt_p200_sj`` and ``ser_lr_adapt_m200_sj`` adapt with the loop running,
       0.1 UI jitter and noise, and keep the LR error rate at 1.294 and 1.141 times the
       floating-point model's with its MMSE taps (limit 1.5, no sink slip in 2,000,000
       symbols)
   * - DR-3
     - high
     - A window offset of NT - 1 - M without a stated buffer order is 5 symbols off for SR
       at M = 1, and at LANES = 16 a 24-tap FFE needs two blocks on each side.
     - The buffer is stored oldest first, the window starts at offset M, and the buffer
       spans ceil((NT - 1) / LANES) blocks on each side.
     - ``make test``: ``ffe_*_shapes`` (every M and N at 16 and 32 lanes), ``lr16_latency_lr``, ``lr16_lr_prbs31_slicer``
   * - DR-4
     - medium
     - With precoding, one wrong MLSE level corrupts two decoded symbols but only the first
       carries the reliability flag.
     - The output flag is the symbol's own flag OR the previous symbol's, carried across
       blocks.
     - ``make test``: ``lr32_mlse_precode_noise_lr``, ``lr160_mlse_precode_noise_lr``
       (precoding and the MLSE on, noise of 3.25 codes rms, 320,000 symbols). At 32 lanes
       444 symbols are wrong and 437 of them carry the flag, 201 only through the previous
       symbol's flag (6 of these across a block boundary). At 160 lanes 424 are wrong, 417
       flagged and 185 flagged through the previous symbol (1 across a boundary). The wrong
       symbols without a flag (7 and 7) all follow MLSE decisions that were not flagged
       themselves, which the threshold rule allows at the LR reset value of ``mlse_rel_thr``
       (20).
       ``rx_reliability`` follows the OR rule on every symbol and equals the reference
       model on every cycle. The decode checker also recomputes the rule on every cycle of
       the LR top-level runs (``lr32_valid_drop_lr_mlse_precode``).
   * - DR-5
     - medium
     - A sign-sum offset tracker finds the median, which does not move while a small slice
       offset stays inside the inner eye.
     - Offsets track the mean of each slice's corrected samples.
     - ``make test``: ``sr160_offset_sr``, ``lr160_offset_lr``
   * - DR-6
     - high
     - With toggle handshakes, a reset of one domain alone leaves a phantom commit or makes
       the next COMMIT fail.
     - Four-phase level handshakes, lines held low in reset and while the other side's
       in-reset flag is seen, receivers armed after seeing the line low.
     - ``make test``: ``ctl_*_dsp_reset_done``, ``ctl_*_dsp_reset_mid``, ``ctl_*_apb_reset_done``, ``ctl_*_apb_reset_mid``, ``sr32_reset_apb_sr``, ``sr32_reset_dsp_sr``, ``lr32_reset_apb_lr``, ``lr32_reset_dsp_lr``
   * - DR-7
     - high
     - A software commit accepted during bring-up takes the only free set, so the
       sequencer's own commits cannot start and bring-up times out with the banks locked.
     - Grant before copy, never a software and a sequencer commit outstanding together,
       and a waiting software commit is aborted when the sequencer changes state.
     - ``make test``: ``sr160_inservice_order_sr``, ``lr160_inservice_order_lr`` (a GEAR
       commit raised during re-acquisition, once while REACQUIRE's commit is pending and
       once in its drain, flips one epoch after TRACK's commit and stays in force), also
       ``sr32_inservice_order_sr``; the assertions of ``stg_seq_chk`` in every top-level
       test
   * - DR-8
     - high
     - Switching the CDR from manual code 40 to loop mode with ``theta`` at 0 steps the code
       by 40 and can relock one UI away.
     - In manual mode ``theta`` follows the manual code at one code per cycle and ``f``
       holds.
     - ``make test``: ``sr32_commits_sr``, ``lr32_commits_lr`` (manual to loop and back, manual code changes);
       every ``*_cdr_*`` acquisition walks to its start code in manual mode, within half the
       codes plus the pipeline's cycles, and enters loop mode there, with the step bound
       checked on every cycle
   * - DR-9
     - medium
     - Two loss-of-lock events toggle an event line back to its old level while ``pclk`` is
       stopped, so no interrupt is raised.
     - Events are sticky in the DSP domain, cross as levels and are cleared by a handshake.
     - ``make test``: ``ctl_lr_pclk_stop_events``, ``ctl_sr_pclk_stop_events``
   * - DR-10
     - high
     - ``adc_valid`` low for one block lets invalid samples into the FFE edges of the blocks
       on both sides while those blocks stay valid and feed the loops.
     - A block is valid only if every block it drew on was valid, and the loops and monitors
       take only valid blocks.
     - ``make test``: ``sr32_valid_drop_sr``, ``sr32_valid_drop_sr_precode``, ``lr32_valid_drop_lr``, ``lr32_valid_drop_lr_mlse_precode``
   * - DR-11
     - high
     - Linear pull-in from 300 ppm takes about 21,500 cycles, far beyond the acquisition
       timer.
     - A frequency aid in the acquisition gear steps ``f`` on detected cycle slips, with an
       acquisition timer of 8,192 cycles.
     - ``make test``: ``*160_cdr_*_p100ppm`` to ``*160_cdr_*_m300ppm`` (lock from codes 0
       and 64 within 8,192 cycles, worst 7,220 in both variants, measured before the
       acquisition gain change and waiting for the reference model now); with 0.1 UI
       jitter at ±200 ppm the 160-lane clock-recovery unit testbench locks within 5,137
       cycles (``make test-cdr``: ``cdr_*160_acquire_*_sj``); bring-up within 2^15 cycles
       by ``*160_seq_bringup_*`` at 0 and ±200 ppm with 0.1 UI jitter and by
       ``*32_seq_bringup_*`` (``make test``, worst 21,856 cycles in LR at 160 lanes)
   * - DR-12
     - medium
     - At LANES = 16 the LR FFE and the MLSE each exceed the 40,000 cells that the layout
       flow takes in one run.
     - Layout runs unit by unit: the FFE as window and lane slices, the MLSE as a chunk's
       branch metrics, half a chunk's product tree, and a sub-block's metric line, forward,
       backward and decision units.
     - ``make timing`` synthesizes and times the lane slice and every MLSE unit alone (each
       MLSE unit at most 36,230 cells); ``make pnr`` lays out the units one at a time
       (README, Layout), and the larger units are not laid out yet

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - SR-1
     - high
     - A DSP reset that the configuration side never samples (``pclk`` stopped, or a
       one-cycle reset) leaves a COMMIT request waiting for an acknowledge that never comes.
     - Each in-reset flag is sticky until the other domain acknowledges it, and requests
       stay blocked until then.
     - ``make test``: ``ctl_lr_dsp_reset_inflight``, ``ctl_sr_dsp_reset_inflight``
   * - SR-2
     - high
     - After an APB reset, the acknowledge of an old commit completes a new commit that was
       never copied.
     - The DSP side cancels every software commit that has not flipped when it sees the APB
       in-reset flag, finishes a flipped one without acknowledging, and only then
       acknowledges the flag.
     - ``make test``: ``ctl_lr_apb_reset_far_epoch``, ``ctl_sr_apb_reset_far_epoch``
   * - SR-3
     - high
     - While the loop slips cycles, the mean of the detector output is near zero and the
       frequency drifts slowly, so lock is reported on garbage data.
     - Slips are detected in both gears, lock needs windows free of slips and a window with
       ``lol_slips`` slips or more is bad.
     - ``make test``: ``sr160_cdr_sr_step`` (no judged window with a slip has lock high);
       ``ref_selftest``
   * - SR-4
     - high
     - Disabled FFE taps wind up to their bounds and break the link when a SHAPE commit
       enables them.
     - Taps at or above the tap count are written as zero at every visit, so a tap enabled
       later starts from zero.
     - ``make test``: ``sr32_adapt_shape_sr``, ``lr32_adapt_shape_lr`` (tap count lowered
       and raised after convergence; the re-enabled taps start from zero and the errors of
       the next 1,000 cycles stay within twice the steady state)
   * - SR-5
     - high
     - A software commit written while the sequencer is in fail is neither granted nor
       aborted, so the correction can never be applied.
     - Software commits are granted in fail as in idle, and one still waiting is aborted
       when a start command leaves fail.
     - ``make test``: ``sr160_seq_fail_sr``, ``lr160_seq_fail_lr`` (a CTRL commit in
       fail is granted and done, and the next start uses its longer ``t_sigdet``);
       ``sr32_seq_abort_start_sr`` and ``lr32_seq_abort_start_lr`` (a COEF commit granted
       and waiting for its flip ends as aborted, without a flip, when a start leaves idle
       and when it leaves fail)
   * - SR-6
     - medium
     - On metric ties the per-symbol argmin of the MLSE mixes two tied paths into a sequence
       that is not a survivor.
     - The first core decision is the argmin, each later one the least branch plus backward
       metric from the decision before it.
     - ``make test``: ``mlse16_ties``, ``mlse16_tie_pairs``, ``mlse32_ties``, ``mlse32_tie_pairs``

Review of the clock recovery revision
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-13
     - high
     - The commit rules granted software commits in idle and tracking, the sequencer text
       in fail as well. A COEF commit written in fail then waits forever with its bank
       locked, and a commit granted in tracking can flip in the middle of re-acquisition.
     - Grant in idle, tracking and fail, and abort every software commit that has not
       flipped when the sequencer leaves one of these states, including a start from fail.
     - ``make test``: ``sr160_inservice_abort_sr``, ``lr160_inservice_abort_lr``,
       ``sr32_inservice_abort_sr`` (a COEF commit granted in TRACK under a 2,048-cycle
       epoch ends as aborted when a forced slip ends lock before its flip; re-acquisition
       flips only the two gear commits, and the error rate after it shows the old taps);
       ``sr32_seq_abort_start_sr`` and ``lr32_seq_abort_start_lr`` (a start from idle and
       from fail); the assertions of ``stg_seq_chk``. The adaptation engine is frozen in
       these tests, so the hold of adapted taps in REACQUIRE is not observed
   * - DR-14
     - medium
     - Counting passages per open run misses a single slip while locked, because the run
       before it began at acquisition and the run after it never ends. Lock stays while the
       output has moved by one symbol.
     - Closed runs are classified: a slip when the open run before left on one side and
       the one after entered on the other, an excursion otherwise. The same count drives
       the frequency aid and loss of lock.
     - ``make test``: ``sr160_cdr_sr_slip``, ``lr160_cdr_lr_slip`` (the channel phase
       moves by one UI in each direction in the tracking gear). Each move gives one slip of
       the right direction and ends lock, and the reference model agrees on every cycle.
       ``cdr_*32_slip`` and ``cdr_*160_slip`` in the clock-recovery unit
       testbench also require lock again in the tracking gear within four windows
   * - DR-15
     - high
     - A fixed half-UI kick out of a false lock lands on the second false zero when the
       zeros sit symmetrically about the eye, so acquisition times out. A kick across the
       eye also counts as a passage and blocks both lock and escape.
     - A ramp moves ``theta`` while the eye stays closed and stops at the first open block
       it can have caused. Slips are masked during the ramp and for one loop delay after.
     - ``make test``: ``cdr_sr32_escape``, ``cdr_lr32_escape`` (escape from each stable false
       zero of the phase sweep), ``sr160_cdr_sr_0ppm``, ``lr160_cdr_lr_0ppm`` (lock from
       eight start codes, worst 4,184 cycles)
   * - DR-16
     - medium
     - Loss of signal goes straight back to acquisition with frozen levels and no AGC. A
       partner that returns 2 dB weaker leaves the eye closed and re-acquisition fails.
     - Loss of signal returns to waiting for the signal, then the AGC, then acquisition
       with the frozen taps; timers, ``f`` and a ramp hold while the signal is away.
     - ``make test``: ``sr160_seq_los_sr``, ``lr160_seq_los_lr`` (signal lost halfway
       through FFE and again in TRACK, returning 2 dB weaker each time). Snapshots show
       WAIT_SIGNAL and then AGC, the taps and levels are unchanged until the loop locks again,
       the gain rises and the link is back in TRACK with error-free PRBS31, 20,576 (SR) and
       19,680 (LR) cycles from signal detect after the loss in FFE and 2,464 after the loss in
       TRACK, with the reference model agreeing on every cycle. ``f`` holding without the
       signal is checked by ``cdr_*_hold`` in the clock-recovery unit testbench; no test drops
       the signal during an escape ramp. ``sr32_seq_los_sr`` passes and agrees with the model on every cycle.
       ``lr32_seq_los_lr`` agreed with the model but ended in FAIL after the loss in FFE under
       the per-block eye rule, and passes with the eight-block eye sum (seeds 1 to 3)
   * - DR-17
     - low
     - An escape kick that runs across a gear flip adds up to one code per cycle to a
       proportional step of one code, a step of two beyond the frequency path.
     - The ramp is added inside the ``pmax`` clamp, and a flip or manual mode ends it.
     - the testbench checks the step bound on every cycle of every closed-loop run,
       ramps and the gear shifts of ``*_cdr_*_wrap`` included; ``cdr_sr32_gear_ramp`` and
       ``cdr_lr32_gear_ramp`` force a gear shift onto a ramp in the unit testbench, with the
       step bound asserted on every cycle

Review of the slip rule at the operating noise
----------------------------------------------

At a slicer symbol error rate near 1e-3 noise closed single blocks, and the run classifier
judged each such closed run by the signs of two-block detector sums, which are noise at the
eye centre. The eye state is now judged on an eight-block sum of the closed count, centred
on the classified block, with per-variant reset values. A reviewer who had no part in the
revision replayed its first draft (an eight-block sum behind the classified block and the
exit side from the two blocks before the last seven of the open run) on synthetic detector
and closed-count profiles pinned to the measured S-curve.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - CR-1
     - high
     - Fast passes at 160 lanes (±300 ppm acquisition, 6.1 codes per cycle) were never
       classified. An open run shorter than nine blocks took its exit side from its entry
       blocks, so every closed run between passes in one direction was an excursion (683
       of 690 closed runs in replay), and a sum behind the block opened the eye only past
       its centre. The frequency aid then never acted.
     - The classifier works on ``pd_in`` four blocks late, so the sum is centred on the
       classified block, and the exit side is a snapshot of the last two blocks up to the
       last block with the sum below ``eye_open``. Slips come out four blocks later.
     - ``make test``: ``cdr_lr160_acquire_p300ppm``, ``cdr_lr160_acquire_m300ppm``,
       ``cdr_sr160_acquire_p300ppm``, ``cdr_sr160_acquire_m300ppm`` (lock from 8 codes
       within 5,103 cycles, 22 to 29 slips, none in the wrong direction)
   * - CR-2
     - medium
     - The binding case for false slips is ±200 ppm with 0.1 UI of sinusoidal jitter,
       which the draft did not measure. The SR margin is thin: P(W > 48) is 2e-13 per
       block at a mean closed count of 2.02 and 2e-7 at 3.0.
     - Measured under jitter: SR mean closed count 2.11 at 3.1e-3, under the 2.8 at which
       ``eye_closed`` would have to rise, so it stays 48.
     - ``make test``: ``cdr_*32_noise_hold_{0ppm,p200,m200}_ser{1e3,3e3}`` (200,000 cycles,
       no slip, lock held); largest sum 42 against 48 in SR at 3.1e-3 (known issue)
   * - CR-3
     - medium
     - LR ``eye_open`` 40 sat 3 sigma below the sum at the LR false zeros (mean 57 to 60).
       Dips opened noise runs there, half of them judged as slips, which blocked the
       escape ramp and kicked ``f``.
     - LR ``eye_open`` 32 (P(W < 32) = 2e-6 per block at a false zero).
     - ``make test``: ``cdr_lr32_escape``, ``cdr_lr160_escape``, ``cdr_lr32_acquire_0ppm``
   * - CR-4
     - low
     - Blocks before reset counted as open, so the sum of the first block read open at any
       phase and faked a first open run, whose closing was judged.
     - The eye state holds until eight blocks have been taken in since the DSP reset.
     - Assertion of the fill hold in ``stg_cdr_chk``; ``cdr_*_acquire_m300ppm`` (first
       slip direction)
   * - CR-5
     - low
     - A burst of fully closed blocks at the eye closes the sum (LR on every burst of four
       or more, SR three or more) and ends lock half the time.
     - Stated in the specification as the burst tolerance (two blocks in LR, one in SR).
       No minimum closed-run length was added.
     - None (tolerance stated, no burst test)
   * - CR-6
     - low
     - With a fixed exit lag, slow early LR slips (0.25 to 2 codes per cycle) read their
       exit on the wrong side where the closed count rises gradually.
     - The exit snapshot of CR-1.
     - ``make test``: ``cdr_lr32_slip``, ``cdr_lr32_slip_noise``, ``cdr_sr32_slip_noise``

Checked and found to hold: a closed run of one block cannot occur with the reset values, the
gear flip leaves the eye fields alone (they are in CTRL), a CTRL commit that mixes two
``eye_thr`` values in the sum gives about 6e-5 false slips per commit, invalid blocks in the
sum only move the exit earlier, and ``cdr_hold`` freezes the sum with the run state.

Review of the level adaptation step
-----------------------------------

The first proposal for faster level convergence scaled the level correlation by 4. A
reviewer who had no part in it measured the proposal as today's rule at ``mu_level`` minus 2,
which is bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - AR-1
     - medium
     - ``adapt_conv_lr32_preset`` sets ``mu_level`` 6 and gives 10.1, 12.9, 13.4, 13.6, 10.0
       and 13.7 percent over the preset's error power with seeds 1 to 6, and more with the
       shift.
     - No shift. The limit of 10 percent stands and the test stays a known failure.
     - ``make test``: ``adapt_conv_lr32_preset`` (known failure)
   * - AR-2
     - medium
     - A fixed shift changes every explicit ``mu_level`` and lets ``mu_level`` 0 step a
       level by up to 64 LSB, so that level 2 can meet level 3 (levels -55 -18 19 55 and
       nine of sixteen lanes at level 2 give L2 = 55 = L3).
     - The shift was dropped. The ``mu_level`` reset value is 6 instead of 8.
     - ``make test``: ``*160_adapt_loop_*``, ``adapt_*_rails`` (random ``mu_level``)
   * - AR-3
     - medium
     - The 160-lane LR convergence at +200 ppm predicted from 32 lanes lies anywhere from
       12,910 to 16,172 cycles against 16,384.
     - Measured at 160 lanes at the new reset value: 12,332 cycles.
     - ``make test``: ``lr160_adapt_loop_lr_p200ppm``, ``lr160_adapt_loop_lr_0ppm``
       (12,847), ``lr160_adapt_loop_lr_m200ppm`` (8,492)
   * - AR-4
     - medium
     - With ``adapt_freeze`` cleared, a loss of signal longer than ``t_sigdet`` ends in
       FAIL, where the adaptation still ran on a dead line and drove the inner levels to
       ``level_min``, so a later START acquired with wrong levels.
     - ``adapt_run`` is 0 in FAIL, whatever ``adapt_freeze`` (sequencer states table of
       the specification).
     - ``make test``: ``*_seq_dead_line_*`` (taps and levels unchanged through 20,000
       cycles of FAIL on a dead line, then START to TRACK); assertion
       ``a_no_adaptation_in_fail`` of ``stg_seq_chk``
   * - AR-5
     - low
     - "A level moves at most about as fast as a tap" is not a bound.
     - Gone with the shift.
     - None

Checked and found to hold: widths and accumulator ranges at 16, 32 and 160 lanes, leakage
against the step, level dither of about 0.45 LSB rms after convergence, and tagged updates
across a commit.

Revision of the in-reset handshakes (draft)
-------------------------------------------

The revision of the in-reset flag and request handshakes in the specification (Clocks and
resets) was designed against the ``regs_cdc`` counterexample and the cases worked by hand
there. The findings below were hit while it was designed and have not been reviewed yet.
No RTL has changed, so nothing below is covered by a test or a proof.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - HS-1
     - high
     - After the second DSP reset of the counterexample the DSP side samples a
       ``dsp_rst_seen`` that still answers the first reset (step 34) and clears its flag on
       it at step 44, so it turns ready before the configuration side has seen the reset.
     - The flag is 0 during the reset and is raised only once the seen has been sampled low
       after it. The seen synchronizer resets to 1 so that its reset value is never taken
       for a low.
     - ``regs_cdc_safety`` (PDR): ``a_dsp_reset_seen``, ``a_apb_reset_seen``;
       ``ctl_*_dsp_reset_twice_*``
   * - HS-2
     - high
     - The sender withdraws a raised request when ready drops, and the receiver serves it
       from its synchronizer. The acknowledge then completes the next request (steps 48 to
       66).
     - The sender lowers a request only on its answer or its own reset. The receiver
       decides every request, and refuses one that is high when it first becomes ready
       after a DSP reset. Commands and the histogram readout return a served bit.
     - ``ctl_*_dsp_reset_twice_start``; ``regs_cdc_safety`` (no duplicate taken, no
       loss); ``regs_cdc_answers`` (no stale acknowledge) is undecided
   * - HS-3
     - high
     - A first draft let the receiver arm on any low after its reset and refuse a high
       request at once. A DSP reset that drops an acknowledge the configuration side has
       just taken lets it raise the next request in the gap. The refusal meant for the old
       request can then answer the new one while the receiver, having seen the low, serves
       it.
     - The receiver decides only when the DSP side is first ready, which comes after the
       configuration side has answered a flag raised after the reset. By then it has
       sampled ``dsp_ready`` low and every old acknowledge low and changes no request.
     - ``ctl_*_dsp_reset_twice_start``, ``ctl_*_dsp_reset_twice_commit``;
       ``regs_cdc_answers`` (not-served answer) is undecided
   * - HS-4
     - medium
     - A second draft kept the flag at 1 during the reset and lowered it again when the
       seen was already high. After every reset longer than the crossing the other side
       has answered, so the flag fell early and the configuration side turned ready while
       the DSP side was not. The first request software made after a long DSP reset was
       then refused.
     - The flag is low during the reset (HS-1), and the configuration side waits for the
       synchronized ``dsp_ready``, so the DSP side is always ready first.
     - ``ctl_*_dsp_reset_mid``, ``ctl_*_dsp_reset_inflight`` (a commit in flight is
       refused after the reset and the next one is served); ``c_refuse`` of
       ``regs_cdc_cover``
   * - HS-5
     - medium
     - The ``apb_rst_seen`` variant opens a one-cycle ready window, because
       ``apb_rst_seen`` falls on the DSP reset edge while the DSP flag is still crossing.
       Worked by hand, the current design serves the withdrawn request only if a stale
       ``dsp_rst_seen`` also makes the DSP side ready early, as in HS-1.
     - The window cannot be closed with 2-flop synchronizers. A request raised in it is
       kept and refused.
     - ``ctl_*_apb_reset_dsp_handshake``
   * - HS-6
     - medium
     - A command is served in its PENDING cycle. After an APB reset a command held on two
       DSP edges before the fall of its request is served with no answer, and the
       configuration side has forgotten it.
     - None. The specification states the outcome and bounds it to ``SYNC_STAGES`` + 1
       DSP edges after the reset.
     - ``regs_cdc_safety`` (PDR), with the bound of HS-11
   * - HS-7
     - low
     - CMD_STATUS and HIST_DATA have no way to report a request that was accepted but not
       served.
     - CMD_STATUS[20:16] and HIST_DATA[30].
     - ``regs_header``; the control-bench model checks both fields in every ``ctl_*``
       test
   * - HS-8
     - low
     - ``a_done_served`` is checked by BMC to depth 60 only, and the proof states no
       progress.
     - The specification lists the properties that ``regs_cdc`` must state, to be proved
       by PDR, and the cover points that keep them from holding vacuously.
     - ``regs_cdc_safety``, ``regs_cdc_answers``, ``regs_cdc_progress``,
       ``regs_cdc_cover`` (see the Formal proofs section of the README)

Open points:

* A commit answered DONE just before a DSP reset stays DONE in COMMIT_STATUS while
  ``active_valid`` is 0. Software must read both.
* A request raised after a DSP reset but before the configuration side knows of it is
  refused, although the DSP side could serve it. Serving it needs an arming rule whose
  decision point is harder to argue.
* The bounds are in edges of both clocks. The progress property needs a fairness
  assumption on the free clocks of the proof, which the proof must add for that property
  only.
* The tables assume a fixed ratio of 5 to 3 and one edge of metastable delay where it is
  named. Other ratios were not worked.

Review of the in-reset handshake revision
-----------------------------------------

We reviewed the revision of the in-reset flag and request handshakes in the specification
(Clocks and resets) before its RTL is written. The cases below were worked by hand on edges
of both clocks, at 200 MHz and 332.03 MHz unless a case names other clocks, with each
synchronizer taking two or three edges of its destination clock. The rules as written were
also run in a scratch cycle model kept outside the repository. It has free clock phases and
ratios, stops of ``pclk``, random resets of both sides, and a first synchronizer stage that
takes the old or the new value, bit by bit, of a level that changed just before its edge.
It has one command port with a served bit and eight bits of returned data. It checks that
every answer was raised for the request held, that a served answer was served and carries
its own data, that a not-served answer was not served since the last DSP reset, that no
request is served twice, and that both sides recover within the bounds of the
specification. It models neither the commit sequence nor the event clears nor several
receivers sharing ``apb_rst_seen``. Nothing here has been simulated on RTL or proved, and
the ids continue those of the draft findings above.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - HS-9
     - high
     - A DSP reset falls on the ``pclk`` edge that takes the second sample of a raised
       acknowledge (first table below). The reset lowers the acknowledge, the served bit,
       the commit result and the returned data on one edge. The acknowledge sample
       resolves to 1 and each data bit resolves to its old or its reset value, so the
       answer is taken as served with a mix of both. A SNAPSHOT then loads a torn status
       and sets CMD_STATUS[8]. The rule that the result is held while the acknowledge is
       high does not help, because the sender reads the acknowledge after it has fallen.
       The model hits this case at 200 MHz and 332.03 MHz.
     - The DSP side keeps every value returned with an acknowledge (commit result, served
       bit, snapshot, histogram count) through ``rst_dsp_n`` and changes it only on the
       edge that raises an acknowledge. These registers hold no control state and are
       read only behind an acknowledge, so they need no reset. With this change the model
       found no failure.
     - ``a_result_kept``, ``a_hist_data_kept``, ``a_snapshot_kept`` and
       ``a_cmd_served_kept`` of ``stg_commit_ctrl_chk`` in every test that binds it;
       ``regs_cdc_answers`` (answer data, on the model of HS-10) is undecided
   * - HS-10
     - medium
     - The proof obligations do not ask for a synchronizer delay of three edges.
       ``regs_cdc`` uses ``stg_sync_2ff`` as it is, so every crossing takes exactly two
       edges and no sample is ever torn. HS-9 and HS-11 need a metastable sample, and the
       cases of the revision that name one edge of metastable delay cannot be reached by
       the proof.
     - In the proof only, the first stage of every synchronizer may keep its old value
       for one more edge, bit by bit, on an edge at which its input has changed. The
       properties are stated on that model, and a cover point reaches a torn sample of a
       multi-bit crossing.
     - ``dv/formal/stg_sync_2ff_fv.sv``, the synchronizer model of every ``regs_cdc``
       task; ``c_torn`` of ``regs_cdc_cover``
   * - HS-11
     - low
     - After an APB reset a command can still be served from the synchronizer, which the
       revision bounds to ``SYNC_STAGES`` + 1 DSP edges. When the first DSP edge after the
       reset samples the falling request as 1, the receiver is pending after the third
       edge and the command takes effect on the fourth (second table below). The model
       gives the same largest count.
     - State the bound as the edge on which the effect is registered, ``SYNC_STAGES`` + 2
       DSP edges after the reset, in the outcome table and in the ``none served in
       reset`` property. ``COPY_WAIT`` = 4 still covers a commit copied on the last of
       these edges, because its receiver reads the request low on that edge and the
       commit is cancelled on the next.
     - ``regs_cdc_safety`` (PDR), on the model of HS-10
   * - HS-12
     - low
     - The revision argues that a late seen rise comes from an earlier state that never
       reached DONE. With three DSP resets close together it can come from one that did
       (third table below). The second state of the revision's own case of two DSP resets
       reaches DONE at d11, and its flag pulse raises the seen again at p8. A third reset
       at d12 takes that rise as its answer and reaches DONE at d16. The outcome is
       correct, because the configuration side is not ready on any edge from p2 to p12,
       and the model found no failure in bursts of DSP resets a few cycles apart.
     - Drop the reason from the specification. We have no short argument that replaces
       it, so the proof must reach the case: a cover point for DONE on a seen raised by
       the flag of a state that reached DONE, with the safety properties proved while it
       is reachable.
     - ``c_done_twice`` of ``regs_cdc_cover``, which asks only for DONE after a DSP reset
       that followed an earlier DONE
   * - HS-13
     - low
     - Two proof obligations fail on the revision as written. In ``active bank``, "sampled
       ``dsp_ready`` low" read as the first synchronizer stage fails on the revision's
       own case of a DSP reset at d9: R is sampled 0 at p6, and ``active_valid`` still
       rises at p7 on the DONE raised before the reset. In ``not-served answer``, a commit
       that the sequencer aborts (``sw_abort``) is answered ABORTED through ANSWER, which
       an observer that marks every ANSWER as served counts as a served id.
     - ``active bank`` is stated on the synchronized ``dsp_ready``. The observer marks a
       commit served when it flips, and a command or histogram read when the receiver
       serves it.
     - ``a_dsp_reset_inactive`` of ``stg_apb_regs_chk``; the observer of ``regs_cdc``
       marks a commit served at its flip. ``regs_cdc_answers`` (active bank) is undecided
   * - HS-14
     - low
     - The revision does not say what a not-served answer does to the returned values.
       On the present done path a refused SNAPSHOT would load the snapshot registers and
       set CMD_STATUS[8], and a refused histogram read would load HIST_DATA[15:0].
     - A not-served answer ends the request (busy falls, HIST_DATA[31] is set with [30])
       and leaves the snapshot registers, CMD_STATUS[8] and HIST_DATA[15:0] unchanged.
     - ``a_refused_snapshot``, ``a_refused_hist`` of ``stg_apb_regs_chk``;
       ``ctl_*_snapshot_dsp_reset``, ``ctl_*_hist_dsp_reset`` (``make test-ctl``). These
       found the returned snapshot and histogram count loaded on a DSP reset edge that fell
       on the serving edge (``a_snapshot_kept``, ``a_hist_data_kept``), because the
       synchronous reset left the receiver's decisions live on that edge. The receiver now
       masks them with the reset, and all four tests pass.
   * - HS-15
     - low
     - The cost of +15 flip-flops adds up, but 14 of them are synchronizer flip-flops. The
       revision adds seven synchronizers (``dsp_ready`` and six served bits) and removes
       none. A mark set by the sender when the synchronized ``dsp_ready`` is 0 while its
       request is raised cannot replace the served bits as the revision stands, because
       HS-16 refuses a request that no such edge covers.
     - The cost table counts the synchronizers apart from the other flip-flops. With the
       rule of HS-16 the model found no wrong mark, so the mark could save 18 flip-flops
       and six synchronizers once it has been argued.
     - The cost table of the specification (Cost) gives the synchronizer flip-flops
       apart, measured by ``make regs-cdc-cost``: 213 flip-flops per lane, 86 of them in
       synchronizers, 15 more than before and 14 of those in synchronizers. The mark was
       not tried
   * - HS-16
     - low
     - The revision states that the DSP side is always ready first, so that after a DSP
       reset only a request started before the configuration side knew of it is refused.
       This does not hold when two APB resets come during the DSP flag handshake and
       the DSP clock is slower than ``pclk`` (fourth table below, 500 MHz and 83.3 MHz,
       found by the model). A late ``apb_rst_seen`` ends the second APB handshake, and the
       configuration side turns ready between two seen pulses while the DSP side still
       holds the second flag. Its receivers, still in WAIT since the DSP reset, then
       refuse a START written with COMMIT_STATUS.ready at 1. The outcome meets the
       requirements (answered as not served), and we did not find the gap at 200 MHz and
       332.03 MHz.
     - The receivers decide on the first edge at which the DSP flag state is DONE, whatever
       the APB flag. A request still in a synchronizer from before an APB reset is then
       refused and its acknowledge falls before ``apb_rst_seen`` rises, and a request
       raised in the gap waits and is served. The ``none served in reset`` property then
       allows a refusal in DONE while the side is not ready, and the statement on which
       side is ready first is corrected. The model found no failure with this rule.
     - ``ctl_*_apb_reset_dsp_handshake``; ``c_apb_ready_first`` of ``regs_cdc_cover``

**HS-9, a DSP reset on the second acknowledge sample.** A SNAPSHOT is written at p2 and
both sides are ready. The grid is that of the revision, with ``pclk`` edges every 5 ns and
DSP edges every 3 ns, and d10 and p6 fall together at 30 ns.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - ns
     - edge
     - configuration side
     - DSP side
   * - 10
     - p2
     - request raised
     - 
   * - 21
     - d7
     - 
     - request read high on two edges (d4, d5): PENDING
   * - 24
     - d8
     - 
     - snapshot register loaded, acknowledge and served bit raised
   * - 25
     - p5
     - acknowledge sampled 1
     - 
   * - 30
     - d10, p6
     - acknowledge, served bit and snapshot sampled while they change. The acknowledge
       resolves to 1, each snapshot bit to its old or its reset value
     - DSP reset: acknowledge, served bit and snapshot register 0, WAIT
   * - 39
     - d13
     - 
     - S sampled 0 at d11: RAISED
   * - 40
     - p8
     - acknowledge read high on two edges (p5, p6): answer taken as served, snapshot
       registers loaded with the torn sample of p6, CMD_STATUS[8] set, request falls
     - 
   * - 57
     - d19
     - 
     - S sampled 1 at d17: DONE
   * - 60
     - d20
     - 
     - request read low: IDLE

With the fix of HS-9 the p6 sample holds the snapshot of d8 whatever the acknowledge
resolves to, so the answer is either taken with that snapshot or refused after the reset.

**HS-11, a command served four DSP edges after an APB reset.** START is written at p2. The
DSP edges lie 0.1 ns after the grid, so d5 (15.1 ns) samples the request just after
``presetn`` lowers it at p3.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - ns
     - edge
     - configuration side
     - DSP side
   * - 10
     - p2
     - request raised
     - 
   * - 12.1
     - d4
     - 
     - request sampled 1
   * - 15
     - p3
     - APB reset: request low and forgotten
     - 
   * - 15.1
     - d5
     - 
     - first edge after the reset. The falling request resolves to 1
   * - 18.1
     - d6
     - 
     - request sampled 0
   * - 21.1
     - d7
     - 
     - samples of d4 and d5 read high: PENDING, command pulse asserted
   * - 24.1
     - d8
     - 
     - the sequencer takes START, which is the fourth DSP edge after the reset. The sample
       of d6 is read low: IDLE, no acknowledge

Without the metastable sample at d5 this request is sampled high on d4 only and is never
served, and a request sampled high on two edges before the reset takes effect by the third
edge.

**HS-12, three DSP resets close together.** The first two resets are those of the
revision's case (d1 and d6), and a third follows at d12, one edge after the second state
reached DONE. A request raised before d1 is still high.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - ns
     - edge
     - configuration side
     - DSP side
   * - 3
     - d1
     - 
     - first reset: WAIT, F = 0, R = 0
   * - 12
     - d4
     - 
     - S sampled 0 at d2: RAISED, F = 1
   * - 18
     - d6
     - 
     - second reset: WAIT, F = 0
   * - 25
     - p5
     - S rises (F sampled 1 at p3)
     - 
   * - 27
     - d9
     - 
     - S sampled 0 at d7: RAISED, F = 1
   * - 33
     - d11
     - 
     - S sampled 1 at d9: DONE, F falls, R = 1
   * - 36
     - d12
     - 
     - third reset: WAIT, F = 0, R = 0. No receiver has decided yet
   * - 40
     - p8
     - S rises again (the F pulse of 27 to 33 ns sampled at p6)
     - 
   * - 45
     - d15, p9
     - S falls
     - S sampled 0 at d13 (39 ns): RAISED, F = 1
   * - 48
     - d16
     - 
     - S sampled 1 at d14 (42 ns): DONE on the rise of p8, F falls, R = 1
   * - 51
     - d17
     - 
     - the receivers find the request high: REFUSE
   * - 65
     - p13
     - ready. From p2 to p12 R was read as 0, or S or the synchronized F was 1, on every
       edge
     - 

**HS-16, two APB resets during the DSP flag handshake.** ``pclk`` runs at 500 MHz and
``clk_dsp`` at 83.3 MHz. Times count from the release of a DSP reset, and no request is
raised before it.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - ns
     - edge
     - configuration side
     - DSP side
   * - 24
     - DSP
     - 
     - S sampled 0: RAISED, F = 1
   * - 29
     - pclk
     - S rises
     - 
   * - 33
     - pclk
     - first APB reset: WAIT, S = 0
     - 
   * - 41
     - pclk
     - SD read 0: RAISED, FA = 1, and S rises again
     - 
   * - 48
     - DSP
     - 
     - FA sampled 1
   * - 57
     - pclk
     - second APB reset, two edges long: WAIT, FA = 0
     - 
   * - 60
     - DSP
     - 
     - FA sampled 0
   * - 65
     - pclk
     - SD read 0: RAISED, FA = 1
     - 
   * - 72
     - DSP
     - 
     - S read 1 (sampled at 48): DONE, F falls, R = 1. SD set on the FA sample of 48, a
       late answer to the first flag. FA sampled 1
   * - 77
     - pclk
     - SD read 1: DONE, FA falls
     - 
   * - 84
     - DSP
     - 
     - SD cleared on the FA sample of 60
   * - 89
     - pclk
     - SD read 0 and R read 1: ready
     - 
   * - 91
     - pclk
     - START written, request raised
     - 
   * - 96
     - DSP
     - 
     - SD set again on the FA sample of 72. The side is not ready, so the receivers are
       still in WAIT
   * - 99
     - pclk
     - SD read 1: not ready, START busy
     - 
   * - 108
     - DSP
     - 
     - SD cleared on the FA sample of 84: ready
   * - 120
     - DSP
     - 
     - the START receiver finds the request high: REFUSE, not served

Outcome of each case asked for by the review, under the revision as written:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - case
     - outcome
     - meets the requirements
   * - DSP reset while a request is raised or crossing
     - refused once the DSP side is ready again (commit ABORTED)
     - yes
   * - DSP reset while the acknowledge is high
     - served if the sender took it before it fell, otherwise refused. The data of a
       served answer can be torn
     - no (HS-9)
   * - DSP reset while the acknowledge crosses back
     - served. A request started before ``dsp_ready`` is read low is refused
     - yes
   * - APB reset in any phase
     - forgotten. A command is served at most once from the synchronizer, a commit that
       has not flipped is cancelled, one that has flipped drains, and no acknowledge
       outlives the flag handshake
     - yes, with the bound of HS-11
   * - two DSP resets within a synchronizer delay
     - answered as one or as two. With a third, see HS-12
     - yes
   * - two APB resets within a synchronizer delay
     - a late seen keeps the second WAIT (the revision's case), and the requests are low
       throughout. With a slower DSP clock a late seen can end the second handshake
       early (HS-16)
     - yes
   * - resets of both sides overlapping
     - both handshakes run at once and nothing is served
     - yes
   * - a request raised on the first edge allowed after a reset
     - after an APB reset the DSP side turns ready on the edge that clears
       ``apb_rst_seen``, before the configuration side can read it low. After a DSP reset
       the receivers decide on the edge after DONE from a request sample taken before
       DONE, and the request can rise only after the configuration side has read
       ``dsp_ready`` high. Served with its own acknowledge
     - yes
   * - START and a commit in flight together
     - possible, because a CMD write is refused only by a busy command. A DSP reset
       refuses both, in either order. After an APB reset START can still be served from
       its synchronizer and takes the sequencer out of idle, the commit is cancelled
       before its flip or drains, ``apb_rst_seen`` waits for the drain, and the
       sequencer's own commit waits until the software commit has drained. Without a
       reset a served START aborts a commit still waiting for its flip, with its own
       acknowledge
     - yes (HS-13 for the observer)
   * - a reset released while the other side's flag or seen is in its synchronizer
     - the seen synchronizer resets to 1, so a stale low is never read. A stale high
       holds WAIT until a real low, and a stale rise after that low is taken as the
       answer (HS-12)
     - yes
   * - ``pclk`` stopped during the DSP flag handshake
     - the DSP side stays in RAISED and handles no request until ``pclk`` returns, while
       the sequencer's own commits go on
     - yes

Checked and found to hold: no deadlock, because WAIT holds the flag low so that the other
side's seen falls, and no seen depends on the flag state of the side that sets it. The
settle counters can go, because a receiver decides at least ``SYNC_STAGES`` + 1 edges
after its reset. The one-cycle window of HS-5 exists, and the request raised in it is
refused. The flip-flop count of the cost table adds up. The command latency and the
recovery bounds of the table held on every run of the model without a stop of ``pclk``,
with wide margins on the recovery. The bound of a flipped commit draining across an APB
reset (40 Td + 11 Tp) was checked by hand only.

The revision can go to RTL with fixes. HS-9, HS-10 and HS-16 change the specification and
the proof plan and must be settled before the RTL is written. HS-11 to HS-15 are changes of
wording.

The RTL now implements the revision with these fixes. HS-9, HS-10 and HS-16 were settled in
the specification first (Clocks and resets, Request handshake, Proof obligations), and the
wording of HS-11 to HS-14 was taken in. The cost table of HS-15 was measured again after
the RTL was written and now counts the synchronizers apart. The column
"covered by" of both tables gives the tests and proofs of the RTL.

Findings of the ``regs_cdc`` proofs
-----------------------------------

The ``regs_cdc_answers`` properties were checked by hand with ``abc bmc3`` and with ``abc
pdr`` on the cone of single properties, on the model of ``regs_cdc_answers`` and so on the
synchronizer model of HS-10. Two of them fail on the RTL. BMC of all properties to step 40
found no failure of the others.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - HS-17
     - high
     - A stale acknowledge completes the next request after APB resets close together
       (table below). A flag state may take as its answer a seen raised on the flag of an
       earlier state (HS-12). For the APB flag such a seen is set when the receivers look
       quiet, but they may not yet have seen the fall of a request that the later APB
       reset forgot. The receiver then refuses or serves that request, and when the
       first sample of its acknowledge resolves one edge late, the acknowledge reaches the
       sender only after it has turned ready and raised its next request. That START is
       answered as not served although the DSP side never saw it (no stale acknowledge, on
       every port at step 36). A trace that fails at step 48 goes on to answer a START as
       served that was never served, because the DSP side served the forgotten one (served
       answer). With the plain two-flop synchronizer PDR on the cone proves both properties
       for START.
     - Not fixed, because the fault lies in the flag protocol and not in one module. The
       APB flag state must accept only a seen raised for its own flag, for example with a
       seen that echoes a parity bit of the flag. This changes the specification
       (In-reset flag handshakes) and must be reviewed first.
     - ``regs_cdc_answers_bmc`` fails on it, ``regs_cdc_answers`` is undecided (both in
       ``dv/known_failures.list``)

**HS-17, a refused START answers the next START.** The steps are those of the
``regs_cdc_answers_bmc`` counterexample (``make formal``,
``build/formal/regs_cdc_answers_bmc/engine_0/trace.vcd``). ``dv/formal/vcd_table.py`` prints
two rows for each step, so step n is its row 2n. An edge samples the other side as it was at
the step before. FA, SD, F, S and R are ``apb_rst_flag``, ``apb_rst_seen``,
``dsp_rst_flag``, ``dsp_rst_seen`` and ``dsp_ready``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - step
     - edge
     - configuration side
     - DSP side
   * - 7, 9
     - pclk
     - FA = 1, then an APB reset
     - 
   * - 12
     - DSP
     - 
     - SD set on the FA of step 7
   * - 14
     - DSP
     - 
     - DSP reset, R = 0
   * - 16, 18
     - pclk
     - FA = 1, and DONE at 18 on the SD of step 12. Ready at 18, because R is still read
       as 1
     - 
   * - 20
     - pclk
     - START written, request raised
     - 
   * - 22
     - pclk, DSP
     - APB reset: the request falls and is forgotten
     - F = 1. The FA of steps 16 to 17 is now synchronized
   * - 25
     - DSP
     - 
     - SD set on that FA. The receivers look quiet, because the START request is still in
       the first synchronizer stage. DONE on a seen of an earlier flag
   * - 27
     - DSP
     - 
     - first DONE edge: the START receiver finds the request high and refuses it. The
       acknowledge is high from step 27 to step 29
   * - 28
     - pclk
     - FA = 1. The first stage of the acknowledge synchronizer keeps 0
     - 
   * - 30
     - pclk
     - DONE on the SD of step 25: ready, with the synchronized acknowledge still 0
     - DSP reset, acknowledge low
   * - 32
     - pclk
     - START written again, request raised. The synchronized acknowledge rises
     - 
   * - 36
     - pclk
     - answer taken as not served on the refusal of step 27
     - 

Expected: the second START is answered by an acknowledge raised for it. Seen: it is answered
by the refusal of the START that the APB reset of step 22 forgot, and the DSP side never sees
it.

Review of the acquisition revision
----------------------------------

We reviewed a proposal for the interface specification (Clock recovery, a section
"Acquisition from the preset" that the verdict below kept out of the specification) to move ``eye_thr``, ``eye_open`` and ``eye_closed`` into each gear preset, with
14, 44 and 52 in the LR acquisition gear, before its RTL is written. We assumed the tracking
gear's ``kp`` 12 and ``ki`` 21 of the parallel revision. The RTL has one set of eye fields
in CTRL, so every run below applies the values it names to both gears, as the revision's own
runs did. Runs are study runs of the clock-recovery unit testbench (``cdr_lr32`` and
``cdr_lr160`` built by ``make``, seed 1, no noise), with the plusargs of the revision. No
top-level run, no SR run and no run with noise was made.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - finding
     - fix asked for
     - test or run that must cover it
   * - AQ-1
     - high
     - The acquisition values put the nominal channel's false zeros inside the eye
       hysteresis, which is the case that CR-3 removed. At eye_thr 14 the false zeros read
       about 6 closed lanes a block, so ``W`` sits near 49, between 44 and 52. With the aid
       and the ramp off, the windows at the false zero 55 codes from the eye read ``closed``
       94 to 98 with 11 to 21 slips each (0 slips and 116 to 118 with the tracking values).
       An open run of 37 blocks formed there, with ``W`` down to 33 (worked case below).
       With the aid on, these slips kick ``f`` by a quarter code per cycle either way, and
       the kicks replace the escape ramp. ``escape`` locked from codes 3 and 5 with 12 and 9
       slips at 32 lanes and 2 and 3 at 160 lanes, and no ramp ran, so the check that a ramp
       ran fails at both lane counts.
     - Choose acquisition fields, if any are kept, under the rule of CR-3, so that ``W``
       at every LR false zero falls below ``eye_open`` with a probability of about 2e-6
       a block. ``escape`` must pass unchanged.
     - ``make test``: ``cdr_lr32_escape``, and ``escape`` of ``cdr_lr160`` (not in the
       list), run with the acquisition values; ``+faid_step=0 +esc_step=0 +trace`` at the
       false zeros for the window counts
   * - AQ-2
     - high
     - The values do not cover the gain error they were chosen for. In the unit testbench on
       the 24 dB channel (table below) the acquisition values lock within ``t_acq`` from
       -1.5 to +0.25 dB of bench gain. At +0.5 dB, the ``vga_code`` 34 that the AGC left in
       the traced top-level run, lock came after 9,233 and 11,281 cycles at +200 ppm and
       not at -200 ppm. At +1.0 dB there was no lock at either sign, and at -200 ppm ``f``
       ran to -6.10 codes per cycle, the wrong rail. The top-level runs pass only because
       the frequency is pulled in during the AGC state. That depends on ``t_agc``, the
       start code and the offset, and at ±300 ppm the aid needs about 25 slips, more than
       the AGC state gave (11 and 12).
     - Remove the cause instead (AQ-3). If the per-gear fields stay, cover the AGC
       error of the drifting measure with margin at ±300 ppm.
     - top level: ``seq_channel`` on the 24 dB channel at ±300 ppm, and at ±200 ppm with
       ``t_agc`` 1,024, from codes 0 and 64; ``acquire_p200_sj`` and ``acquire_m200_sj``
       of ``cdr_lr160`` on each LR channel from -1 to +1 dB of its TRACK gain
   * - AQ-3
     - high
     - The cause can be removed without changing the acquisition rule. At each channel's
       TRACK gain (24 dB at -0.5 dB of bench gain, 32 dB at +1.25 dB) the tracking values
       in both gears locked at ±200 ppm from codes 0 and 64 within 4,113 cycles at +200
       ppm and 5,137 at -200 ppm, on all three LR channels. A fixed offset of the AGC
       target does not serve, because the same values failed 0.5 dB above the TRACK gain
       on the 24 dB channel and 0.75 dB below it on the 32 dB channel. The AGC measure
       must therefore be taken at the eye. The mean ``|x_t|`` over the UI is 0.54, 0.80 and 0.46 dB below its
       largest value on the 28, 24 and 32 dB channels, and at the nominal channel's false
       zeros (codes 3 to 5) it is 0.9 to 1.1 dB below, so an AGC state spent at a false
       zero ends about 4 VGA steps high as well.
     - Send the revision back for an AGC measure that does not depend on the phase, for
       example by adding ``m`` to the window only for blocks whose closed count is small,
       with ``m`` delayed to the detector stage, and by counting the added blocks so that
       the mean stays a shift. Windows with no such block need a defined fallback, and
       signal detect stays on the ungated measure. The cost is a delay of ``m`` by the
       trim-to-detector latency, a comparator, a block counter and one CTRL field, and the
       AGC slews slower while the phase drifts. An AGC step after lock alone does not
       help, because ACQUIRE must lock at the drifting gain first.
     - ``+TEST=magnitude_sweep`` of ``cdr_lr32`` on each channel, extended to the gated
       measure; the two failing ``lr160_seq_channel_lr_24db_*`` runs and the rest of
       ``*160_seq_channel_*`` with the eye fields unchanged; ``cdr_*_agc_up``,
       ``cdr_*_agc_down`` and ``cdr_*_sigdet``
   * - AQ-4
     - high
     - The acquisition gear misjudges a single slip. FFE and MLSE run in this gear, so
       the guarantee of DR-14 is lost for the 16,384 cycles of FFE. ``slip`` of
       ``cdr_lr32`` with the acquisition values counted no slip and kept lock for a push
       of one UI later, although the output slipped one symbol, and counted a late and an
       early slip for one UI earlier. The revision reports the same result, and the per-gear
       split avoids it in TRACK only.
     - Acquisition fields must count exactly one slip of the right direction for each
       push, as the tracking values do, or the sequencer must shift to the tracking eye
       fields at lock.
     - ``make test``: ``cdr_lr32_slip``, ``cdr_lr160_slip``, ``cdr_lr32_slip_noise``, with
       the push made in the acquisition gear
   * - AQ-5
     - medium
     - ``lock_eye_thr`` stays shared while ``eye_thr`` changes with the gear, so the lock
       and escape condition changes its meaning at every gear shift. At eye_thr 14 the LR
       false zeros read 94 to 98 against 88, a margin of 6 to 10 sixteenths against 25 to
       30 at 12. The sweep (T12 and T16 columns, interpolated) puts them at 91 to 98 at
       -1 dB and 97 to 111 at +1 dB. With the AQ-1 slips as the only other guard, a
       channel whose false zeros read slightly lower would lock on a false zero.
     - If ``eye_thr`` becomes per gear, ``lock_eye_thr`` must be per gear too, with its
       margin measured at every false zero of the LR channels, and the reasons given for
       88 in Measured eye and detector under noise must be restated for 14.
     - ``make sweep`` with a column at the acquisition ``eye_thr``; ``escape`` with
       ``+faid_step=0 +esc_step=0 +trace``
   * - AQ-6
     - medium
     - The register change moves software-visible fields and puts new ones into bits that
       software could write as 0. ``eye_thr``, ``eye_open`` and ``eye_closed`` leave CTRL
       word 14, so an old driver's writes there are silently ignored, and the header's
       ``STG_CTRL_EYE_*`` macros and the word name go stale. Bank word 30 and CTRL words
       19 and 21 were reserved above bit 7. The benches' ``write_gear``
       (``dv/top/stg_top_env.svh``) writes word 30 as the aid step alone, and the in-service
       GEAR commits of ``stg_top_tests_inservice.svh``, ``stg_top_tests.svh`` and
       ``stg_top_tests_seq_exits.svh`` would then commit eye fields of 0. Nearly every lane
       then reads closed, ``E`` can never open, the window's ``closed`` is near 256 and lock
       falls after the commit, which is no longer hitless.
     - Update the commit group table (GEAR contents), the sequencer commit text, the C
       header and ``stg_regs_header_tb``, and ``write_gear``, and state that a write of
       word 30 carries the eye fields. Software notes must say that the fields moved.
     - ``make test``: ``regs_header``; the in-service GEAR commit tests and the error rate
       across a GEAR commit, with the eye fields of both gears programmed
   * - AQ-7
     - medium
     - Several figures of the revision are not those of the preset or of a passing test.
       The 32-lane acquisitions and the 32 dB top-level run used ``+faid_step=128``, while
       the preset is 255. The lock times at +0.25 dB come from ``acquire_*_sj`` runs that
       failed their other checks (7 codes from the eye centre 51, 22 and 23 symbol errors),
       and the tracking values fail there the same way. With 255 we measured the 32-lane
       ±300 ppm acquisitions with the acquisition values passing, worst 7,116 cycles
       (+300 ppm, code 96, 13 late and 10 early slips), against a worst of 4,079 and no
       slip of the wrong side with the tracking values.
     - Give each figure with the preset values, name the check that passed or failed, and
       run the SR channels, the 32 dB channel at -200 ppm and the nominal channel at the
       top level, which the revision left out.
     - ``make test``: ``cdr_lr32_acquire_*``, ``*160_seq_channel_*``, ``*160_seq_bringup_*``
   * - AQ-8
     - low
     - After a loss of signal in TRACK the AGC state runs with the tracking gear in the
       working set, so the acquisition eye fields do not act before the AGC settles. If the
       partner comes back at another frequency, the AGC measures with the phase drifting
       and REACQUIRE starts from the gain error of AQ-2.
     - Covered by the fix of AQ-3. With per-gear fields, test this path.
     - ``lr160_seq_los_lr`` on the 24 dB channel with a step of the offset while the
       signal is away
   * - AQ-9
     - low
     - A gear shift now changes the eye fields on the flip block, and the note of the
       slip-rule review that the gear flip leaves them alone no longer holds. For seven
       blocks ``W`` mixes closed counts at eye_thr 12 and 14. The cases are in the table
       below and hold, but the CR figure of about 6e-5 false slips for a commit that mixes
       two thresholds now applies to every TRACK and REACQUIRE commit. The unit testbench
       cannot give the two gears different eye fields, because ``tracking_set`` takes them
       from the same plusargs.
     - State the mixed sum in the specification and let the testbench give each gear its
       own eye fields.
     - ``cdr_lr160_track_gear`` and ``cdr_lr32_noise_hold_*_ser3e3`` with a TRACK commit
       and a REACQUIRE commit under noise, per-gear fields in the testbench

Worked case for AQ-1. Blocks are counted from the start of the loop at code 3 (55 codes from
the eye), with the aid and the ramp off. ``c`` is at eye_thr 14, and ``pd_d`` is the ``pd_in``
of the block four earlier.

.. list-table:: Block trace at a false zero of the nominal LR channel, 32 lanes, values 14, 44, 52
   :header-rows: 1

   * - block
     - ``c``
     - ``W``
     - ``E`` after
     - ``pd_d``
     - classifier
   * - 325
     - 5
     - 42
     - 1
     - -97
     - new open run
   * - 350
     - 6
     - 40
     - 1
     - 94
     - ``W`` below 44, snapshot taken
   * - 351
     - 5
     - 43
     - 1
     - 175
     - last block below 44, snapshot early (sum +269)
   * - 362
     - 8
     - 53
     - 0
     - -259
     - run ended, stored exit side early
   * - 389 to 393
     - 5 to 7
     - 45 to 47
     - 0
     - 
     - closed run, ``E`` holds
   * - 394
     - 3
     - 42
     - 1
     - -202
     - new open run, pending
   * - 395
     - 5
     - 42
     - 1
     - 35
     - entry sum -167, late, so an early slip is judged

The phase never left the false zero, and this was one of 11 to 21 such slips per window.
With the tracking values ``W`` stays near 58 there and no run opens.

.. list-table:: The eye state on the first block of a gear shift, acquisition 14, 44, 52 and tracking 12, 32, 56
   :header-rows: 1

   * - shift
     - state before
     - after, with the fields of the new set
   * - ACQUIRE or REACQUIRE to TRACK
     - ``E`` = 1 with ``W`` up to 52, or ``E`` = 0 with ``W`` from 44
     - both hold, because 32 <= ``W`` <= 56
   * - TRACK to REACQUIRE
     - ``E`` = 1 with ``W`` from 53 to 56
     - ``E`` = 0, the open run ends on the flip block and a pending judgement uses its
       entry sum so far
   * - TRACK to REACQUIRE
     - ``E`` = 0 with ``W`` from 32 to 43
     - ``E`` = 1, a run opens on the flip block and is judged two blocks later

At the eye under noise ``W`` stays at 33 or less at 3.2e-3, so neither band is reached at a
TRACK commit. A REACQUIRE commit follows a loss of lock, and there an edge of the eye comes a
few blocks earlier or later, with its side taken from the same detector sums.

.. list-table:: Lock at 160 lanes with 0.1 UI of jitter, codes 0 and 64, cycles at +200 / -200 ppm
   :header-rows: 1

   * - channel, bench gain
     - tracking values 12, 32, 56
     - acquisition values 14, 44, 52
   * - 24 dB, -2.0 dB
     - 5,137 and 7,185 / 15,377 and none
     - not run
   * - 24 dB, -1.5 dB
     - 4,113 / 5,137
     - 5,137 and 4,113 / 5,137
   * - 24 dB, -0.5 dB (TRACK gain)
     - 4,113 / 5,137
     - not run
   * - 24 dB, 0.0 dB
     - 5,137 and 6,161 / 8,209
     - 4,113 / 5,137
   * - 24 dB, +0.25 dB
     - 23,569 and 21,521 / not run
     - 4,113 / 5,137
   * - 24 dB, +0.5 dB
     - not run
     - 9,233 and 11,281 / none
   * - 24 dB, +1.0 dB
     - not run
     - none / none (``f`` at -6.10 at -200 ppm)
   * - 28 dB, 0.0 dB (TRACK gain)
     - 4,113 / 5,137
     - not run
   * - 28 dB, -1.0 dB
     - 4,113 / 5,137
     - 4,113 / 5,137 and 4,113
   * - 28 dB, +1.0 dB
     - 4,113 / 5,137
     - 4,113 / 5,137
   * - 32 dB, +0.5 dB
     - 8,209 and 7,185 / none
     - 5,137 / 7,185 and 6,161
   * - 32 dB, +1.25 dB (TRACK gain)
     - 4,113 / 5,137
     - not run
   * - 32 dB, +1.5 and +2.0 dB
     - not run
     - 4,113 / 4,113 to 5,137

The runs are ``acquire_p200_sj`` and ``acquire_m200_sj`` of ``cdr_lr160`` with ``+pulse``,
``+channel_gain_db`` and ``+eye_centre`` (51 at 24 dB, 55 at 32 dB). "None" means no lock
within 24,576 cycles. Away from the nominal channel at its own gain the preset taps leave
the lock point up to 11 codes from the eye with symbol errors, for both sets of values, so
most of these runs fail the testbench's later checks. The entries give lock only.

Checked and found to hold:

* The revision's figures that we repeated agree with it. The magnitude sweep gave 0.80,
  0.54 and 0.46 dB on the 24, 28 and 32 dB channels. The 24 dB runs at +0.25 and +0.5 dB
  locked after the same cycle counts, and the tracking values at +0.25 dB locked after
  21,521 and 23,569 cycles. ``slip`` and ``escape`` with the values in both gears failed
  as it says.
* The nominal channel with the acquisition values and the preset aid step locks at
  ±300 ppm at 160 lanes, from 5,036 to 6,127 cycles, with 0 to 3 slips of the wrong side.
* The new fields fit. Bank word 30 had bits 31 to 8 free, the widths are those of the CTRL
  fields, ``lock_eye_thr`` keeps CTRL 14 [31:24], and the bank word 31 stays reserved. The
  cost is about 170 flip-flops a lane (24 in each bank, 24 net in the shadow and 48 net in
  each DSP set, which also holds the presets).
* The gear-shift cases of the table above cannot create a slip at the eye.
* SR keeps 16, 32 and 48 in both gears, so its acquisition is unchanged. It gains nothing
  from the new fields and pays their cost.
* The bring-up bound of 27,200 cycles does not change.

The revision goes back to the designer. We ask for an AGC measure taken at the eye
(AQ-3) with the eye fields left in CTRL at the tracking values, and for the channel runs of
AQ-2 and AQ-7 on that design.

Revision of the AGC measure (draft)
-----------------------------------

We propose to take the AGC measure at the eye, as AQ-3 asks. The AGC adds a block's
magnitude to a gated window only when the block before it read an open eye at the
detector, and it steps on the ungated mean of today only when that mean alone is decisive
or when the gate has let too little through. Signal detect keeps the ungated measure, the
eye fields stay in CTRL at the tracking values, and no software-visible field moves. This
section is a draft for review. The interface specification and the RTL are unchanged, and
every figure below comes from a prototype of the rule on a copy of the RTL that is not part
of this tree.

Proposed rule
~~~~~~~~~~~~~

The text would go into the interface specification (Input trim), after the paragraph on the
window mean:

   The AGC measures at the eye. Block n enters the gated window when it is valid at the
   trim output and block n - 1 is valid at the first register of the detector with a
   closed count ``c`` below ``agc_gate`` (``c`` as in Eye runs and cycle slips, at the
   ``eye_thr`` of the set of block n - 1). To meet that count, ``m`` is delayed by L - 8
   cycles, where L is the loop latency (8 cycles in LR at 32 and 160 lanes, 9 at 16 lanes,
   7 in SR). A gated window ends with its ``2^G``-th block, ``G = max(agc_window - 2, 0)``,
   and its mean is ``min(255, Mg >> (G + 4))``, where ``Mg`` is the sum of ``m`` over its
   blocks. On that cycle ``vga_code`` steps on the gated mean by the dead-band rule above.

   The window of ``2^agc_window`` cycles runs as before and sets signal detect from its
   ungated mean. It steps ``vga_code`` on that mean, and restarts the gated window, only on
   a cycle that does not end a gated window and when one of these holds:

   * ``agc_gate`` is 0;
   * the mean is above ``agc_target + agc_deadband``;
   * ``mean + (mean >> 3) + agc_deadband < agc_target``;
   * it is the fourth window to end since the last step of either kind.

   ``agc_gate`` and the other AGC fields are read from the set of the block at the trim
   output on each cycle, as ``agc_window`` is today, and a step needs ``agc_en`` and
   ``agc_run`` as before. The gated sum, its count and the count of windows since the
   last step reset to 0.

``agc_gate`` takes CTRL word 9 [15:12], which is reserved today, with a reset value of 4 in
both variants. With 0 the AGC is exactly that of today, so a driver that writes the word
with the reserved bits at 0 keeps today's AGC rather than a broken one.

We gate on the block before because a block's own count depends on its own symbols. At the
eye, a block with more outer symbols reads more lanes beyond ``eye_thr`` and has a larger
``m``, so gating a block on its own count biased the mean low (table below). The block
before was sampled one cycle earlier, at most 6 codes of phase away at ±300 ppm and 160
lanes, and its symbols are not those of the block.

The threshold 4 is a compromise. At ``c < 2`` only 0.6 % of the UI passed on the 24 dB
channel at +0.5 dB, and ``c < 6`` or ``c < 8`` take in the edges of the eye, which cost
0.1 to 0.3 dB more on the 24 dB channel.

The gated window is a quarter of the cycle window because at 160 lanes and ±200 ppm the
phase crosses the UI in about 31 cycles and 6 % to 26 % of the blocks pass on the 24 dB
channel, so a gated window of 64 blocks would take 250 to 1,050 cycles. With 16 blocks
(256 samples) a gated step comes every 60 to 270 cycles while the phase drifts, against
every 64 cycles today.

The fallback conditions have these reasons:

* A high ungated mean is decisive, because on every channel we measured the mean over the
  UI lies below the eye's.
* A low ungated mean is decisive once it is more than 1/8 (1.02 dB) below the band, which
  covers the bias of the LR channels (up to 0.62 dB against the eye) and of the nominal LR
  false zeros (0.9 to 1.1 dB against the peak).
* The fourth idle window keeps the AGC converging when no block passes, for example when
  the preset's levels do not fit the gain, at a quarter of today's slew near the target.

Cases
~~~~~

* AGC state with the phase drifting at ±200 and ±300 ppm: the gated blocks come from the
  passes of the eye and the ungated windows mostly do not step. The gated runs below took
  16 to 107 gated steps and 1 to 6 fallback steps in the 2,048 cycles.
* AGC state at a false zero: no block passes, so the AGC steps only on the fallback. With
  the escape ramp and the aid off (``+esc_step=0 +faid_step=0``) at code 5 of the nominal
  LR channel the AGC went from 32 to 33 with 8 fallback steps, against 34 with the ungated
  measure. At code 3 the gated run left the false zero during the AGC state, ended at 32
  and locked after 1,042 cycles, while the ungated run stayed there at 35. With the
  preset's ramp and aid the loop left both false zeros during the AGC state, and the AGC
  ended at 34 ungated and 32 gated. The gate slows the error of a false zero but does not
  remove it.
* TRACK: at the eye nearly every block passes (94 % to 100 % at each channel's TRACK
  gain), so the gated mean is the eye's own mean and the AGC steps every 16 cycles instead
  of every 64.
* After a loss of signal: a block of zero samples reads every lane beyond ``eye_thr``
  (the inner levels are 24 in LR and 32 in SR), so no block passes while the signal is
  away. A gated window left partly full at the loss would be finished with the first
  blocks of the new signal. We suggest restarting the gated sum at the loss-of-signal event. This was not
  prototyped or run.

Worked case
~~~~~~~~~~~

The 24 dB LR channel at 32 lanes and +1,000 ppm, which is the drift per cycle of +200 ppm
at 160 lanes (4.1 codes a cycle), ``vga_code`` 31, cycles counted from the start of the AGC
state. ``c`` is that of the block before, and ``m / 16`` is the block's mean magnitude.

.. list-table:: Gated window of the AGC with a drifting phase
   :header-rows: 1

   * - cycle
     - ``c`` of the block before
     - ``m / 16``
     - gated blocks after
     - event
   * - 1,000 to 1,005
     - 0 to 3
     - 12.5 to 32.1
     - 7 to 12
     - a pass of the eye
   * - 1,006 to 1,009
     - 4 to 6
     - 26.3 to 30.4
     - 12
     - the edge of the eye, not taken
   * - 1,010
     - 2
     - 32.6
     - 13
     - one block taken at the edge
   * - 1,011 to 1,048
     - 4 to 12
     - 14.0 to 30.3
     - 13
     - the rest of the UI, not taken
   * - 1,049 to 1,051
     - 3
     - 20.4 to 27.1
     - 16
     - the next pass, the gated window ends on 1,051 and steps nothing (mean in the band)
   * - 1,054
     - 4
     - 22.9
     - 1
     - the cycle window ends, no fallback (a gated step came 3 cycles before)
   * - 1,055 to 1,063
     - 0 to 3
     - 18.0 to 30.9
     - 2 to 10
     - the next pass fills the new gated window

Measurements
~~~~~~~~~~~~

The prototype builds ``cdr_lr32`` and ``cdr_sr32`` of ``make`` with the rule above, reads
``agc_gate`` from a plusarg in place of the CTRL field and leaves out the trim checker,
whose AGC assertions state today's rule. Its clock-recovery testbench has two study tests
that this tree does not have: ``magnitude_gate_sweep``, the magnitude sweep with the mean of
the gated blocks, and ``agc_drift``, which runs 2,048 cycles of AGC with the loop running
in the acquisition gear from a start code (the AGC state), then looks for lock within
24,576 cycles with the gain held (ACQUIRE), then runs the AGC for 4,096 cycles at lock. The
bench compares the tag of the delayed magnitude with the tag of the detector's first
register on every block. No run had a mismatch, but the tags differ only around the one
flip of each run, so this checks the delay on a few blocks only. The commands were:

.. code-block:: text

   Vstg_cdr_tb +TEST=magnitude_gate_sweep +pulse=dv/tests/cases/pulse_lr_24db.txt +channel_gain_db=-0.5 +eye_centre=51
   Vstg_cdr_tb +TEST=agc_drift +pulse=dv/tests/cases/pulse_lr_24db.txt +eye_centre=51 +agc_target=22 +ppm=200 +start_code=0 +agc_gate=4

.. list-table:: Mean over the UI against the eye centre, dB, 32 lanes, eye_thr 12 (LR) and 16 (SR), gate ``c < 4``
   :header-rows: 1

   * - channel, bench gain
     - ungated
     - gate on the block's own count
     - gate on the block before
     - share of the UI gated, at the eye
   * - LR 24 dB, -0.5 dB (TRACK gain)
     - -0.62
     - -0.41
     - -0.24
     - 0.26, 0.96
   * - LR 24 dB, +0.5 dB
     - -0.62
     - -0.83
     - -0.25
     - 0.06, 0.15
   * - LR nominal, 0.0 dB
     - -0.35
     - -0.10
     - -0.02
     - 0.34, 1.00
   * - LR 32 dB, +1.25 dB
     - -0.33
     - -0.34
     - -0.12
     - 0.21, 0.94
   * - SR nominal, 0.0 dB
     - -1.12
     - -0.44
     - -0.42
     - 0.42, 1.00

The same sweeps put the mean over the UI 0.84, 0.59 and 0.42 dB below its largest value on
the 24 dB, nominal and 32 dB channels, which agrees with the 0.80, 0.54 and 0.46 dB of the
review. The eye centre lies 0.22, 0.24 and 0.09 dB below the largest value, so the error
that matters, against the eye, is 0.62, 0.35 and 0.33 dB. The gate leaves 0.24 dB of it on
the 24 dB channel, because blocks near the edge of the eye still pass.

The closed-loop runs used 0.1 UI of sinusoidal jitter, an AGC target of 22 (LR) and 25
(SR), the eye-centre mean of each nominal channel at ``vga_code`` 32, and start codes 0 and
64 at ±200 ppm, 0 at ±300 ppm. The rows at ±1,000 and ±1,500 ppm give the drift per cycle of
±200 and ±300 ppm at 160 lanes (0 and 64 at +1,000 and -1,000 ppm, 0 at ±1,500 ppm), which
the frequency integrator still spans at 32 lanes. The ungated rows are the same prototype
with ``agc_gate`` 0, which is today's AGC.

.. list-table:: ``vga_code`` after the AGC state, lock in ACQUIRE, and ``vga_code`` after 4,096 cycles at lock, 32 lanes
   :header-rows: 1

   * - channel, offsets
     - ungated: AGC state, locked, worst lock, at lock
     - gated: AGC state, locked, worst lock, at lock
   * - LR 24 dB, ±200 and ±300 ppm
     - 31 to 32, 6 of 6, 5,138, 30 to 31
     - 29 to 31, 6 of 6, 3,090, 28 to 29
   * - LR 24 dB, ±1,000 and ±1,500 ppm
     - 32 to 33, 2 of 6, 7,186, 30 to 31
     - 30 to 32, 6 of 6, 4,114, 29 to 30
   * - LR nominal, ±200 and ±300 ppm
     - 33 to 34, 6 of 6, 2,066, 33 to 34
     - 31 to 32, 6 of 6, 2,066, 32 to 33
   * - LR nominal, ±1,000 and ±1,500 ppm
     - 33, 6 of 6, 3,090, 33
     - 32 to 33, 6 of 6, 3,090, 32 to 33
   * - LR 32 dB, ±200 and ±300 ppm
     - 36 to 38, 6 of 6, 3,090, 36 to 38
     - 36 to 38, 6 of 6, 4,114, 37 to 39
   * - LR 32 dB, ±1,000 and ±1,500 ppm
     - 36 to 38, 6 of 6, 4,114, 36 to 38
     - 36 to 38, 6 of 6, 4,114, 37 to 38
   * - SR nominal, ±200 and ±300 ppm
     - 35 to 36, 6 of 6, 2,065, 34 to 35
     - 33 to 34, 6 of 6, 2,065, 33 to 34
   * - SR 9 dB, ±200 and ±300 ppm
     - 29 to 33, 6 of 6, 9,233, 29 to 30
     - 27 to 30, 6 of 6, 3,089, 28 to 30
   * - SR 15 dB, ±200 and ±300 ppm
     - 39 to 40, 6 of 6, 2,065, 39 to 40
     - 38 to 40, 6 of 6, 2,065, 38 to 39
   * - SR, each channel at +1,000 ppm (code 0) and -1,000 ppm (code 64)
     - 5 of 6 within 3,089, SR 9 dB at +1,000 ppm after 13,329
     - 6 of 6 within 3,089

On the LR channels the gated AGC state ends at most one code above the code that the
ungated AGC holds at lock, and up to two codes below the ungated AGC state on the 24 dB and
nominal channels. On the SR channels it ends up to two codes lower than the ungated AGC
state, and one run on the 9 dB channel at -1,000 ppm ended at 32 in both. On the 24 dB LR
channel at the drift of 160 lanes the ungated AGC state lost 4 of 6 acquisitions (no lock
within 24,576 cycles) and the gated one none. The 32 dB channel gains nothing, because its
eye lies close to the largest mean. The codes at lock show that the dead band of 2 around
a target of 22 spans about 8 VGA steps (2 dB), so the code at lock keeps the side from which
the AGC came.

The AGC unit tests of the prototype, gate 4, 32 lanes (``cdr_lr32`` and ``cdr_sr32``):

.. list-table::
   :header-rows: 1

   * - test
     - ungated
     - gated
   * - ``agc_up``, expected codes 47 to 51 (LR) and 46 to 50 (SR)
     - 50 (LR), 49 (SR), pass
     - 49 (LR), 49 (SR), pass
   * - ``agc_down``, expected codes 12 to 24 (LR) and 12 to 23 (SR)
     - 22 (LR), 21 (SR), pass
     - 22 (LR), 21 (SR), pass
   * - ``sigdet``
     - pass
     - pass

Without the decisive ungated steps (the fourth idle window alone) ``agc_up`` reached only
47 in LR and SR, at the edge of its range, because the preset's levels do not fit a target
of 36 and no block passes. That is why the rule keeps them.

Cost
~~~~

.. list-table:: Flip-flops per lane, LR at 32 and 160 lanes
   :header-rows: 1

   * - part
     - flip-flops
   * - delay of ``m`` (12 bits) and its valid, 8 stages
     - 104
   * - gated sum (25 bits, up to 2^13 blocks of 12 bits) and count (14 bits)
     - 39
   * - windows since the last step
     - 2
   * - ``agc_gate`` in the APB shadow, the two-flop synchronizer and the two DSP sets
     - 20
   * - total
     - about 165

The logic adds a 5-bit compare, an 8-bit compare pair on the gated mean, a 10-bit adder and
compare for the low decisive step, and a 25-bit adder. SR needs one stage less (about 152).
No divide is needed because the gated window has a power-of-two length in blocks. We did
not synthesize it.

Top level at 160 lanes
~~~~~~~~~~~~~~~~~~~~~~

We built ``top_lr160`` from the prototype twice and ran the LR channel runs of
``make test`` (``lr160_seq_channel_lr_24db_*`` and ``lr160_seq_channel_lr_32db_*``, seed 1,
no noise) with ``+agc_gate=4`` added. The first build had the fourth idle window as its
only fallback, and the second the full rule above. The second build also prints
``vga_code`` when ``agc_run`` falls, which gives the code at the end of the AGC state.

.. list-table:: Top-level bring-up with the gated AGC, ``top_lr160``, ``+TEST=seq_channel``
   :header-rows: 1

   * - run
     - idle window only: ``SNAP_BRINGUP``, ``vga_code`` in TRACK
     - full rule: ``vga_code`` after the AGC state, ``SNAP_BRINGUP``, ``vga_code`` in TRACK
   * - 24 dB, +200 ppm, code 64
     - 21,856, 30
     - 31, 23,904, 30
   * - 24 dB, -200 ppm, code 0
     - 21,856, 29
     - 31, 22,880, 28
   * - 24 dB, 0 ppm, code 0
     - 19,040, 28
     - 28, 19,040, 28
   * - 32 dB, 0 ppm, code 64
     - 19,040, 38
     - 37, 19,040, 38
   * - 32 dB, +200 ppm, code 0
     - 21,856, 38
     - 38, 20,832, 39
   * - 32 dB, -200 ppm, code 64
     - 21,856, 39
     - 38, 20,832, 38

In the second build the AGC state started from ``vga_code`` 37 in every run, which the AGC
reached in IDLE with no signal. Every run reached TRACK within the bound of 27,200 cycles, including both
24 dB runs at ±200 ppm, which end in FAIL after ``t_acq`` today, and PRBS31 in TRACK was
error-free (160,000 symbols a run). The learning curve fails in every run, as it does
today in the runs of these channels that reach TRACK, which are listed as known failures
for it. Every run also fails the comparison with the reference model from the first step
that differs (cycle 1,200 to 3,273), because the model keeps today's AGC, and most fail
the snapshot check that follows from it. The first build with ``+agc_gate=0`` ran
``lr160_seq_channel_lr_24db_p200_c64`` as today: the model agreed on all 11,823 cycles and
ACQUIRE ended in FAIL.

Not run
~~~~~~~

* The SR top level, the nominal LR channel at the top level, ``cdr_lr160`` and
  ``cdr_sr160``.
* Any run with noise, a loss of signal, a ``t_agc`` of 1,024 or another seed.
* The trim checker and the reference model were not changed, and no formal check or
  synthesis was made.

Open points for the reviewer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* In TRACK the AGC steps four times as often as today. We expect no harm from it, because
  each step still needs the mean outside the dead band, but the error rate across AGC steps
  in TRACK was not measured.
* The gate threshold is in closed lanes at ``eye_thr``, so it depends on the preset levels
  fitting the gain. On the 32 dB channel at the reset gain few blocks pass, and the AGC
  gets there through the fallback.
* The low decisive step uses 1/8 of the mean, which is below the 1.12 dB bias of the SR
  nominal channel. The SR runs passed with it, but a margin of 1/4 would be safer at the
  cost of slew near the target.
* A gated window that spans a loss of signal mixes old and new blocks. We suggest
  restarting it on the loss-of-signal event.
* The residual of 0.24 dB on the 24 dB channel is about one VGA step. The dead band, not
  the gate, now decides where the AGC ends, and it spans 2 dB at the present target.

Review of the AGC measure revision
----------------------------------

We reviewed the draft above against the interface specification (Input trim, Clock
recovery, Latency, Bring-up sequencer and the CTRL word 9 row of the register map) before
its RTL is written. The prototype is not in the tree, so its figures could not be repeated
with its own tests. We measured the cases below with study tests added to a local copy of
the clock-recovery unit testbench (``cdr_lr32`` and ``cdr_sr32`` of ``make``, seed 1, no
noise unless given), which are not in the tree. They record, per block, ``m`` at the trim
output and the closed count of lanes 0 to 15 and 16 to 31 at the slicer output, align the
two streams by the pipeline (8 blocks in LR, 7 in SR, checked on a step to zero signal), and
apply the gate in the testbench:

* ``gate_sweep``: the phase held at each of the 128 codes (400 blocks, 3,200 at the eye
  centre), the mean of ``m / 16`` over all blocks and over the blocks that pass a gate of
  ``c < 4`` on the block's own count, on the block before, on lanes 16 to 31 of the block
  before (the symbols just before the block, as at 16 lanes) and on the block two before;
* ``gate_drift``: the phase held in manual mode while the channel drifts, the fill time of
  back-to-back gated windows of 16 blocks and the windows lost to an idle restart;
* ``agc_steps``: today's RTL AGC at a fixed eye phase with ``agc_en`` 1, target 22 and
  ``agc_window`` 4 or 6, counting ``vga_code`` steps over 200,000 cycles. With ``agc_window``
  4 this is the gated window of the draft in TRACK, where 95 % to 100 % of the blocks pass.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - finding
     - fix asked for
     - test or run that must cover it
   * - AG-1
     - high
     - In TRACK the gated window holds 16 blocks of 16 lanes, 256 samples, so its mean
       is four times as noisy as today's. The data alone gives ``m / 16`` a spread of 3.7
       to 4.3 codes per block, and the 16-block mean has 0.93 to 1.08 codes rms against
       0.45 to 0.51 for 64 blocks, with a dead band of ±2. With ``agc_window`` 4 the RTL
       stepped ``vga_code`` 112, 214 and 439 times in 200,000 cycles on the 24 dB, nominal
       and 32 dB LR channels (123 with 2.85 codes rms of noise on 24 dB), over 4 or 5
       codes. With ``agc_window`` 6 it stepped 2, 1 and 4 times.
       A VGA step every 460 to 1,800 cycles in steady state puts one into most 1,000-cycle
       spans after a commit. The known issue on the SR 9 dB channel already ties a worse
       first TRACK window (2.22 against 1.27 to 1.38) to two AGC steps after the TRACK
       commit.
     - No window that can step the gain may hold fewer than ``2^(agc_window + 4)``
       samples. For example, the gated window can take ``2^agc_window`` blocks once
       bring-up has reached TRACK, or ``m`` of the gated path can be summed over more lanes.
       Show that the TRACK step rate is no higher than today's.
     - a unit test of the steps in TRACK on every LR and SR channel, with a limit on
       their number; ``*160_inservice_commits_*`` and ``make ser-channels`` with the gated AGC
   * - AG-2
     - high
     - In LR a block of zero samples reads an open eye. With the preset levels ±24 and ±72
       and ``feedback`` 64 the nearest reference to 0 is ±12, so every lane's error is
       exactly 12, which is not beyond ``eye_thr`` 12, and ``c`` is 0 (in SR it is 16).
       Every zero block then passes and adds ``m`` = 0 (worked case below). From the
       loss of signal a gated window ends every 16 cycles with mean 0 and steps
       ``vga_code`` up until signal detect falls at the end of the first or second
       64-cycle window. That is up to 8 steps in TRACK against at most 2 today, and in IDLE or
       FAIL with ``agc_en`` the code climbs four times as fast. The draft's loss-of-signal
       case assumes the opposite.
     - Gate on the block's signal as well. For example, a block enters only when its own
       ``m`` is at least ``16 * sd_deassert`` and the block before passes. Restart the
       gated window on the loss-of-signal event.
     - ``lr160_seq_los_lr`` and a TRACK loss of signal with ``vga_code`` checked on return;
       ``cdr_*_sigdet`` with ``agc_en`` 1 and the steps counted while the signal is away
   * - AG-3
     - high
     - The reset value of 4 does not reach the field. ``agc_en`` resets to 0, so every
       driver writes CTRL word 9 whole, and one that does not know the field writes
       ``agc_gate`` 0, which is today's AGC. The bring-up tests do exactly that
       (``agc_word`` in ``stg_top_tests_seq.svh`` and ``stg_top_tests_cdr.svh``), so
       with the field as drafted the two 24 dB runs would run today's AGC and fail as
       today. The draft's top-level runs set the gate by plusarg.
     - Encode the field so that 0 selects the gated measure (for example, a disable bit),
       or state in the software notes that the field must be written. Update the C
       header, ``stg_regs_header_tb``, ``agc_word`` and the register-word package.
     - ``regs_header``; the ``lr160_seq_channel_lr_24db_*`` runs with the field written
       over APB only
   * - AG-4
     - high
     - The idle fallback counts windows since the last step, not windows without gated
       data. The draft does not say whether it fires on the fourth window only or on every
       window after it, and it restarts the gated window even when it steps nothing. At
       the drift per cycle of 160 lanes and ±300 ppm (32 lanes, ±1,500 ppm, 24 dB
       channel, table below) 6.3 % of the blocks pass at +0.5 dB. Sixteen of them take a
       median of 230 cycles, and 18 to 23 of 64 windows take more than 256. A restart on
       every fourth idle window lost 54 to 62 gated windows and let 32 to 37 complete. A
       restart on every window after the fourth let at most one complete. At +1.0 dB, where
       AQ-2 found no lock, 1.0 % pass, a window takes 600 to 2,500 cycles and none
       completed either way. Just where the gate is needed it is then lost, and the AGC
       falls back to the ungated mean at a quarter of today's slew.
     - Count only windows in which no gated window ended, never discard gated blocks on
       an idle step, and state the rule exactly (count, wrap or saturation). Check the fill
       time against the idle limit at the lowest pass share the AGC state must handle.
     - ``agc_drift`` of the prototype in the tree, at ±1,500 ppm from +0.5 and +1.0 dB,
       that must end within one code of the gated code at lock and fails with gate 0
   * - AG-5
     - medium
     - The gated path reads its fields from the wrong set. The draft reads ``agc_gate``,
       ``agc_window``, the target and the dead band from the set of the block at the trim
       output, which is 8 blocks after the block whose ``m`` is added, while ``c`` uses
       the ``eye_thr`` of block n - 1. This breaks the rule of Block stream that a stage
       uses the set of the block it processes. A commit of ``agc_gate`` 4 to 0 leaves the
       partial gated sum in place, because no block can pass ``c < 0``. A later commit back
       to 4 completes that window with blocks from before the first commit. A commit that
       shortens ``agc_window`` below the gated count means that the window "ends with its
       2^G-th block" is never reached. The 14-bit count then wraps after 16,384 blocks
       and the 25-bit sum overflows.
     - Delay the tag with ``m`` and read the gated fields from its set, and state that
       ``c`` of the flip block's predecessor uses the old ``eye_thr``. End a gated window
       on "at least" as the cycle window does, with no step when its length changed. Hold
       the gated sum at 0 while ``agc_gate`` is 0.
     - unit test with flips mid-window (``agc_gate`` 4, 0, 4 and ``agc_window`` 8 to 4);
       trim checker assertions on the gated count, its bound and the delayed tag
   * - AG-6
     - medium
     - Blocks do pass at a false zero. At codes 0 to 8 of the nominal LR channel 2.2 % to
       4.6 % of the blocks pass ``c < 4`` on the block before (2.7 % to 3.9 % at codes 3
       to 5). Their ``m / 16`` is near 20 against 22.2 at the eye, about 0.9 dB low. A gated window there fills in about
       470 cycles and steps on the same biased measure as the fallback. The case "no block
       passes" in the draft does not hold.
     - Reduce the false-zero pass share, for example with ``c < agc_gate`` on both blocks
       n - 1 and n - 2, and give the pass share at every false zero of the LR and SR
       channels.
     - ``magnitude_gate_sweep`` at the false zeros; the AGC state at codes 3 and 5 with
       ``+esc_step=0 +faid_step=0``
   * - AG-7
     - medium
     - No test checks the gate. ``agc_up``, ``agc_down`` and ``sigdet`` hold the phase at
       the eye, where gated and ungated means are equal, and their ranges span the whole
       dead band, so they pass with the gate dead (the draft's idle-only build reached 47
       of 47 to 51). The trim checker and the reference model state today's rule, and every
       top-level run of the prototype failed the model comparison. The requirements ask
       for assertions on invariants.
     - Update the checker and the model with the rule, and add a test that fails with
       gate 0. Assert the gated count, the delay of ``m`` with its valid and tag, and that
       no step follows a window shorter than its length.
     - ``*160_seq_channel_*`` with the model agreeing on every cycle; the drift test of AG-4
   * - AG-8
     - medium
     - A gated step reaches the gated measure late. With ``m`` delayed by 8 cycles the
       step takes effect 11 blocks after the block that ended the window, so 11 of the 16
       blocks of the next window in TRACK carry the old gain (worked case below). A mean
       just outside the band is then corrected by two steps where one sufficed. A real
       VGA settles later than the testbench's one cycle. The dead band spans 8 steps, so
       this does not oscillate at the reset values.
     - After a step, restart the gated window and skip the blocks already in the delay
       line. Give the VGA settling time that the rule assumes.
     - unit test in TRACK with a gain step of 1.5 dB, the number of steps counted
   * - AG-9
     - low
     - A partial gated window that spans a loss of signal is completed by the first passing
       blocks of the new signal, unless a fallback step restarts it first. At most one
       step is decided on the old signal, but in LR it includes the zero blocks of AG-2.
     - Restart on the loss-of-signal event, as the draft suggests, and specify it.
     - the loss-of-signal tests of AG-2
   * - AG-10
     - low
     - The figures and text do not all hold. "L is the loop latency (8 cycles in LR ...)"
       gives ``L - 8``. L is 16, 17 and 15. Our sweeps agree with the draft in sign and
       order but differ by up to 0.24 dB: the mean over the UI against the eye is -0.51,
       -0.36, -0.26 and -0.88 dB ungated (24 dB, nominal, 32 dB LR, SR nominal) against the
       draft's -0.62, -0.35, -0.33 and -1.12, and -0.14, -0.05, -0.06 and -0.20 dB gated
       on the block before against -0.24, -0.02, -0.12 and -0.42.
     - Correct the text. Put ``magnitude_gate_sweep`` and ``agc_drift`` in the tree so that
       the figures can be repeated.
     - ``magnitude_gate_sweep`` on every channel

Worked case for AG-2. The nominal LR channel at 32 lanes has its phase at the eye, as in
TRACK, and the signal is switched to zero samples from block 54. ``c`` is that of the block
before, and the gated window started at block 44.

.. list-table:: Gated window at a loss of signal, LR
   :header-rows: 1

   * - block
     - ``m / 16``
     - ``c`` of the block before
     - gated blocks after
     - event
   * - 44 to 53
     - 17.5 to 29.6
     - 0
     - 10
     - signal, every block passes
   * - 54
     - 0
     - 0
     - 11
     - first zero block, taken because block 53 was open
   * - 55
     - 0
     - 8
     - 11
     - block 54 mixes both signals in the FFE, not taken
   * - 56 to 60
     - 0
     - 0
     - 16
     - zero blocks read open, the window ends with mean 13 and steps up
   * - 61 to 76
     - 0
     - 0
     - 16
     - mean 0, a step up every 16 cycles until signal detect falls

Worked case for AG-8. TRACK, every block passing, the gated window of blocks n - 15 to n
ending with a mean of 24.3 against an upper edge of 24, and one step 0.66 codes. Block n is
at the delayed ``m`` on the cycle ending with edge n + 11, ``vga_code`` changes on that edge,
and block n + 12 is the first with the new gain. The next window, blocks n + 1 to n + 16,
holds 11 blocks at 24.3 and 5 at 23.64, a mean of 24.09, and steps again. The window after it
holds 11 blocks at 23.64 and 5 at 22.98 and ends in the band, 0.66 codes lower than one step
would have left it.

.. list-table:: Gated windows of 16 blocks with the phase drifting, 24 dB LR, 32 lanes, ±1,500 ppm (the drift per cycle of 160 lanes at ±300 ppm), 16,384 cycles
   :header-rows: 1

   * - bench gain, ppm
     - share passed
     - gated mean (ungated)
     - fill cycles, median and max
     - 64-cycle windows with no gated block
     - completed and lost with a restart every fourth idle window
   * - -0.5 dB, +1,500
     - 0.261
     - 22.85 (21.67)
     - 61, 85
     - 0 of 256
     - 244, 59
   * - -0.5 dB, -1,500
     - 0.262
     - 22.27 (21.69)
     - 62, 84
     - 0 of 256
     - 244, 59
   * - +0.5 dB, +1,500
     - 0.063
     - 25.72 (24.31)
     - 233, 336
     - 3 of 256
     - 32, 62
   * - +0.5 dB, -1,500
     - 0.063
     - 24.84 (24.33)
     - 230, 420
     - 5 of 256
     - 37, 54
   * - +1.0 dB, +1,500
     - 0.010
     - 27.41 (25.75)
     - 1,502, 2,088
     - 134 of 256
     - 0, 60
   * - +1.0 dB, -1,500
     - 0.010
     - 26.25 (25.77)
     - 1,624, 2,471
     - 137 of 256
     - 0, 61

The eye-centre means at a fixed phase are 23.03, 25.84 and 27.37 at the three gains.

Checked and found to hold:

* The delay. The trim output holds ``m`` of block n in the cycle after edge n + 2, and the
  detector's first register holds ``c`` of block n - 1 in the cycle after edge n + 10 in LR
  at 32 and 160 lanes. The delay L - 8 is therefore 8 cycles there, 9 in LR at 16 lanes
  (B = 2) and 7 in SR. In the testbench the closed count followed a step of the magnitude to zero by
  exactly 8 blocks in LR and 7 in SR.
* The block before rather than the block's own count. Gating on the own count biased the
  mean low, by -0.27 against -0.14 dB at the 24 dB TRACK gain, -0.70 against -0.14 dB at
  +0.5 dB, -0.37 against -0.13 dB with 2.85 codes rms of noise and -0.24 against -0.06 dB
  on the 32 dB channel. ``c`` of block n - 1 is independent of ``m`` of block n within the
  statistics. At the eye centre the gated mean differed from the ungated one by -0.015,
  +0.008 and -0.007 dB (24 dB, 24 dB with noise, 32 dB), and the block two before, a
  stand-in for 160 lanes, gave -0.007, -0.007 and +0.002 dB. The symbols just before the
  block (lanes 16 to 31 of the block before, as at 16 lanes) gave the same at the eye and
  at most 0.10 dB lower over the UI at +0.5 dB. At the drift of 160 lanes the gate region
  shifts by about 6 codes with the drift, so the gated mean depends on the sign of the
  offset by 0.2 to 0.3 dB (table above), about one VGA step and inside the dead band.
* The fallback against the gated step at the reset values. A decisive fallback step can
  oppose a gated step only when the gated mean G and the ungated mean U differ by more
  than 1.125 (T + D) / (T - D), where T is the target and D the dead band. That is 2.6 dB
  in LR (T 22, D 2) and 2.4 dB in SR (T 25). The measured G / U over the UI is 0.20 to
  0.37 dB in LR and 0.68 dB in SR (the draft's 0.70). The idle step alone can push G from the lower
  edge by at most that ratio, and it cannot oscillate against the gated step while G / U
  is below (T + D) / (T - D), 1.6 dB in LR and 1.4 dB in SR. The draft's open point
  compares the 1/8 margin with the SR bias against the eye (1.12 dB), but the quantity
  that matters is G / U, and it holds. The specification should state the condition,
  because ``agc_deadband`` 1 brings the LR limit of the idle step down to 0.79 dB.
* Signal detect stays on the ungated window, whose rule and timing do not change.
* No divide is needed, and all new control state resets. The delay covers ``m`` of lanes 0
  to 15 only, so its 104 flip-flops do not grow with the lane count, and about 165
  flip-flops a lane are negligible at 160 lanes. The ``agc_gate`` bits pass through the
  commit path's existing synchronizer of the control group.
* The bring-up bound of 27,200 cycles does not change, because ``t_agc`` and the commits
  do not change.

Not run: the prototype and its top-level runs, any 16- or 160-lane bench (the 16-lane case
was taken from lanes 16 to 31 at 32 lanes, and 160 lanes from the block two before and the
drift per cycle), the error rate across a VGA step, a closed-loop run of the rule, and any
run of SR other than the nominal sweep and the zero-signal count.

The revision goes back to the designer. AG-1 to AG-4 change the window length in TRACK, the
gate condition, the register encoding and the idle rule, so its closed-loop figures must be
measured again.

Revision of the flag handshake for HS-17 (draft)
------------------------------------------------

A revision of the in-reset flag handshakes of the specification (Clocks and resets) was
written against the two counterexamples of HS-17. Its text stays out of the specification
until its RTL is built, so the specification and the RTL of this tree keep the single
raise. After each of its resets a side raises its flag
twice, and only the seen that answers the second raise ends the handshake. The first raise
absorbs a seen raised for a flag of an earlier reset. The revision touches In-reset flag
handshakes, Request handshake, Outcome of a request under resets, Latency bounds, Cost,
Proof obligations and Reset cases worked by hand. The findings below were hit while it was
designed and have not been reviewed. No RTL of the repository has changed, so nothing below
is covered by a test or a proof of the repository.

The rule was tried on a scratch prototype outside the repository, which adds the round
bit to the flag states of stg_apb_regs and stg_commit_ctrl and changes nothing else. Its
``regs_cdc`` runs, against the same tasks on this tree:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run
     - single raise (this tree)
     - two raises (prototype)
   * - ``regs_cdc_answers_bmc``, every answer property, depth 40
     - FAIL, no stale acknowledge at step 36
     - PASS
   * - the served answer alone, ``abc bmc3``, depth 52
     - FAIL at step 48
     - not run alone, covered by the next row
   * - every answer property, ``abc bmc3``, depth 56
     - not run (fails at step 36)
     - PASS
   * - ``regs_cdc_safety`` (PDR)
     - PASS
     - PASS
   * - ``regs_cdc_answers`` (PDR, 180 s)
     - TIMEOUT
     - TIMEOUT
   * - ``regs_cdc_cover``, depth 30
     - PASS
     - FAIL, the refusal and the service after a DSP reset are unreached
   * - ``regs_cdc_cover``, depth 44
     - not run
     - PASS, the last point reached at step 40
   * - ``regs_cdc_cover_long``, ``regs_cdc_progress``
     - as in the README
     - not run

The first and second tables of Reset cases worked by hand replay the inputs of the two
counterexamples on the prototype in a scratch simulation. The other tables were simulated
the same way on the 5 ns and 3 ns grid.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - HS-18
     - high
     - The fix suggested with HS-17, a seen that echoes a parity bit of the flag, cannot
       tell the flags of two resets apart. The flag state is reset with its side, so the
       bit starts at the same value after every reset, and a seen raised for the flag of
       the previous reset echoes the same bit.
     - Raise the flag twice. Samples taken before a reset can set at most three levels of
       the seen after it, and the flag state needs four to reach DONE.
     - the answer runs of the prototype above; own flag answered is stated but not written
   * - HS-19
     - high
     - The DSP flag state takes stale seens as well. In the 49-step trace it reaches DONE at
       steps 12 and 25 on an S raised for the flag of the previous DSP reset, which makes
       the DSP side ready in time to refuse the forgotten START. A fix of the APB flag
       alone leaves the DSP side open to the HS-3 case, in which a refusal meant for an old
       request answers a new one.
     - Both flag states raise their flag twice.
     - the second table of Reset cases worked by hand
   * - HS-20
     - medium
     - The second raise lengthens every recovery. The rows of Latency bounds grow by
       8 Td + 8 Tp, the bound of a flipped commit draining across an APB reset from 175 ns
       to 240 ns, and the cover points of a refusal and of a service after a DSP reset need
       40 steps in place of 30.
     - The bounds are given again. The progress task must take them (``READY_BOUND`` of
       (48 + 19) R steps) and the cover task a depth above 40.
     - not run; the recovery bounds were worked by hand only
   * - HS-21
     - low
     - Between the two raises of the APB flag the DSP side is ready again, because its
       ready rule sees the synchronized flag low and its seen low.
     - None. No request can be raised before the APB flag state is DONE, and the
       receivers found every request low before the seen that ended FLUSH rose.
     - the APB reset tables of Reset cases worked by hand show the ready bit rise and fall

Open points:

* The argument for own flag answered counts samples of the other side's synchronizer and
  seen register. It holds for the two-flop synchronizer with a first stage that resolves at
  most one edge late. A synchronizer of n stages leaves up to n + 1 levels set before the
  reset, so it needs floor((n + 1) / 2) + 1 raises, two for ``SYNC_STAGES`` = 2 and three
  for 3 or 4. A metastable delay longer than one edge is outside the proof model and not
  covered.
* The observer of own flag answered carries a fresh bit through both synchronizers of a
  flag, so it must follow the late first stage of the proof's synchronizer model. It has
  not been written, and PDR may need it as a lemma before ``regs_cdc_answers`` decides.
* A third raise would not be needed by the argument, but no proof shows that two are
  enough. Only the bounded runs of the prototype and the hand argument support it.
* The step table of HS-17 above comes from an earlier run. The run of
  ``make build/formal/regs_cdc_answers_bmc.status`` on this tree fails at the same step 36
  along a different sequence (no APB reset at step 9), and the revised case uses that trace.
* The phase table gives the recovery of the APB rows other than the first only by
  reference, and the case of a DSP reset during the APB flag handshake with a late
  ``dsp_ready`` (HS-5) was not worked again. The window of HS-5 still exists, and a request
  raised in it is refused.
* Cost: two flip-flops per lane and no synchronizer, counted by hand. The
  ``make regs-cdc-cost`` figures do not change, because the flag states are not among the
  modules it counts.

Review of the flag handshake revision for HS-17
-----------------------------------------------

We reviewed the revision of the in-reset flag handshakes (Clocks and resets, and the draft
section above) before its RTL is written. The RTL of the repository is unchanged. To get
numbers we built the revision into a scratch copy of the repository kept outside it. The
copy gives the flag states of stg_apb_regs and stg_commit_ctrl the round bit of the flag
state table. FLUSH and RAISED end when the synchronized seen is 1, the round bit is set
there, and the ready bit takes the old round bit. The ``regs_cdc`` harness of the copy also
carries the observer of fresh samples that Proof obligations asks for, own flag answered
for both flags, and the cover points named below. Clocks and resets are free, and every
synchronizer is the proof model whose first stage may resolve one edge late. Nothing of the
copy is committed, so no run below is a result of the repository.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - run on the scratch copy
     - engine
     - result
   * - own flag answered, both flags, single raise (the RTL of this tree)
     - ``abc pdr``
     - FAIL at step 13, the DSP flag state enters DONE on a seen raised for the flag of
       its previous reset (HS-19)
   * - own flag answered, both flags, two raises
     - ``abc pdr``
     - PASS in 9 s
   * - cover points of the revision, depth 50
     - ``smtbmc yices``
     - all 12 reached by step 33 (below)
   * - ``regs_cdc_safety``
     - ``abc pdr``
     - PASS in 11 s
   * - ``regs_cdc_answers_bmc``, every answer property, depth 40
     - ``abc bmc3``
     - PASS in 19 s
   * - every answer property with own flag answered assumed on both sides
     - ``abc pdr``
     - undecided, stopped after 500 s at frame 35
   * - every answer property, depth 66
     - ``abc bmc3``
     - PASS in 593 s

The cover points of the revision were reached at these steps.

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - cover point
     - step
   * - FLUSH ended by a seen that is not fresh, on each side
     - 12
   * - RAISED entered on a low of ``apb_rst_seen`` set by a sample taken before the last
       APB reset
     - 15
   * - FLUSH ended by a fresh seen (APB flag)
     - 17
   * - DONE on each side, and DONE on a seen raised for the FLUSH flag on each side
     - 19
   * - the APB flag state in DONE with two DSP resets since the last APB reset, and the
       DSP flag state in DONE with two APB resets since the last DSP reset
     - 19
   * - ``apb_rst_seen`` rising again at the configuration side after it was ready, with no
       reset in between
     - 27
   * - ``dsp_rst_seen`` rising again after the configuration side was ready, with no reset
       in between
     - 33

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix asked for
     - test or proof that must cover it
   * - HR-1
     - medium
     - The seen that ends RAISED need not answer the second raise. When FLUSH ends on a
       stale seen, REWAIT can end on the low after it, and RAISED then ends on the seen
       raised for the FLUSH flag (first table below, on both sides in one trace). The
       samples of the REWAIT and RAISED flag are still crossing, so after DONE the seen
       falls, rises and falls once more. The configuration side is then ready for one
       ``pclk`` cycle, not ready, and ready again, with no reset in between. After a DSP
       reset ``dsp_rst_seen`` does the same. COMMIT_STATUS.ready can therefore read 1 and
       then 0, and a COMMIT, CMD or HIST_ADDR write made after a read of 1 can return
       PSLVERR. The control bench does exactly that, because ``wait_ready`` is followed by
       ``commit_start``, which fails on PSLVERR. The outcome is safe, because the seen that
       ends RAISED is fresh. The sentences that tie the end of the handshake to the seen
       that answers the second raise (In-reset flag handshakes, Request handshake, Outcome
       of a request under resets) are wrong as written.
     - State the rule as a fresh seen. RAISED ends on a seen raised on a sample of a flag
       taken after the last reset, which may be the FLUSH flag. State that the ready bit of
       either side can fall once more after DONE before it stays high, that software
       retries a write refused with PSLVERR once it has read ready again, and that the
       rows of Latency bounds count to the last rise. The control bench follows the same
       rule. We found no cheap change of the protocol that closes the gap, because the
       number of flag samples still crossing at DONE depends on the clock ratio.
     - cover points of the seen rising again after ready on both sides in
       ``regs_cdc_cover``; a ``ctl_*`` test with two APB resets one synchronizer delay
       apart followed by a commit; ``a_ready_progress`` read as ready from its bound on
   * - HR-2
     - medium
     - The answer properties stay unproved, and no depth is argued for the bounded runs.
       With own flag answered assumed on both sides PDR is still undecided after 500 s.
       The two failures of the single raise are 37 and 49 steps long, and each needs a
       flag state to take a seen raised for an earlier flag. Replayed on the revision they
       need at least one more fall and rise of a flag on each side, eight more edges of
       each clock. An edge takes two steps of the harness (the clock low, then high), so
       the served-answer sequence becomes at least 49 + 16 = 65 steps long, beyond the runs
       to depth 40 and 56. Our run to depth 66 passes, which covers that replay and nothing
       longer. Resets of both sides can repeat, so no depth covers every sequence without
       an argument.
     - Keep ``regs_cdc_answers`` and ``regs_cdc_answers_bmc`` in the known failures until
       ``regs_cdc_answers`` is proved, and do not describe HS-17 as fixed before that.
       Give PDR the steps of the argument as properties of ``regs_cdc_safety``: own flag
       answered, and for the APB flag that every request stage and every acknowledge is low
       when ``apb_rst_seen`` rises on a fresh sample while no request has been raised since
       the last APB reset. If PDR still does not decide, the README states the depth run and
       that the properties are not proved.
     - ``regs_cdc_answers`` PASS, or a bounded run whose depth the README argues from the
       longest sequence
   * - HR-3
     - medium
     - The revision's proof plan leaves out three tasks. The ``cdc`` task proves a copy of
       the flag logic (``dv/formal/cdc_fv.sv``, states WAIT, RAISED and DONE), so after the
       RTL change it would still pass on the single raise. ``regs_cdc_cover_long`` was not
       run. Its points were reached by step 46 with both clocks toggling on every step. The
       not-served cover of each port needs a refusal after a DSP reset, which the second
       raise delays by eight edges of each clock, that is 16 steps, so such a point can
       move beyond the depth of 60.
       The README figures of ``regs_cdc_progress`` (153 steps, (40 + 11) x 3) and of
       ``regs_cdc_cover`` (depth 30, all reached by step 29) change as well.
     - Give the flag copy of ``cdc_fv.sv`` the round bit, or take the flag logic of the
       RTL. Set ``READY_BOUND`` to (48 + 19) x R, run both cover tasks at depths that the
       added round needs and give the steps reached in the README.
     - ``cdc``, ``regs_cdc_cover``, ``regs_cdc_cover_long``; ``regs_cdc_progress`` stays a
       known failure until it decides
   * - HR-4
     - low
     - Two raises are enough only for ``SYNC_STAGES`` = 2 with a first stage at most one
       edge late, and the margin is nil. RAISED can be entered on a low set by a sample
       taken before the last reset (cover point at step 15, with an APB reset two edges long
       whose middle sample is the third old level), so every old level can be used up and
       only the fourth is fresh. ``SYNC_STAGES`` is a package parameter that stg_sync_2ff
       follows, and nothing in the flag states depends on it, so a build with three stages
       would lose the guarantee without a warning.
     - Check at elaboration in stg_apb_regs and stg_commit_ctrl that ``SYNC_STAGES`` is 2,
       or derive the number of raises from it as the open point above gives. The
       specification states the dependence once, in In-reset flag handshakes.
     - lint and elaboration of both variants; own flag answered in ``regs_cdc_safety``
   * - HR-5
     - low
     - The flag state becomes five states in three flip-flops, with three unused codes. The
       RTL names its states only in comments, and ``a_flag_raise`` and ``a_flag_clear`` of
       stg_apb_regs_chk and the flag checks of stg_commit_ctrl_chk would pass on a state
       that skipped REWAIT or left DONE without a reset.
     - Declare the flag state with named codes whose bits are the flag, the round and the
       ready bit, so the crossing levels stay flip-flop outputs. Assert on both sides that
       only the five codes occur and that the state moves only from WAIT to FLUSH, REWAIT,
       RAISED and DONE in that order, and to WAIT on a reset.
     - a new assertion in stg_apb_regs_chk and stg_commit_ctrl_chk, in every test that
       binds them

**HR-1, DONE on the seen of the first raise.** The steps are those of the cover trace of
the seen rising again after ready. ``pclk`` rises on the odd steps and ``clk_dsp`` on the
even ones from step 6. The configuration side is reset at steps 1 and 9 and the DSP side at
step 3. A synchronizer output on a step is the sample its first stage took two edges
earlier, and FA, SD, F and S are ``apb_rst_flag``, ``apb_rst_seen``, ``dsp_rst_flag`` and
``dsp_rst_seen``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - step
     - edge
     - configuration side
     - DSP side
   * - 7
     - pclk
     - FLUSH of the first APB reset, FA = 1
     - 
   * - 8
     - DSP
     - 
     - FA sampled 1 in the first stage
   * - 9
     - pclk
     - second APB reset: WAIT, FA = 0, the SD synchronizer set to 1
     - 
   * - 10
     - DSP
     - 
     - the FA of step 7 in the second stage. The DSP flag state in FLUSH, F = 1
   * - 12
     - DSP
     - 
     - SD rises on the FA of step 7, which is not fresh. The DSP FLUSH ends on an S
       raised for the flag of the state before its reset: REWAIT
   * - 14
     - DSP
     - 
     - SD falls on the FA sampled 0 at step 10. RAISED, F = 1
   * - 15
     - pclk
     - SD read 0: FLUSH, FA = 1
     - 
   * - 17
     - pclk
     - the stale SD of step 12 read 1: REWAIT, FA = 0
     - 
   * - 19
     - pclk
     - SD read 0: RAISED, FA = 1
     - 
   * - 20
     - DSP
     - 
     - SD rises on the FA of step 15, a FLUSH sample taken after the reset. DONE on the S
       raised for the DSP FLUSH flag, R = 1, not ready while SD or the synchronized FA is 1
   * - 22
     - DSP
     - 
     - SD falls on the FA of step 17 (REWAIT)
   * - 24
     - DSP
     - 
     - SD rises on the FA of step 19 (RAISED)
   * - 25
     - pclk
     - SD of step 20 read 1: DONE, FA = 0. SD of step 22 is now the output: ready, and
       COMMIT_STATUS.ready reads 1
     - 
   * - 27
     - pclk
     - SD of step 24 read 1: not ready, with no reset since step 9
     - 

**HS-5 and HS-16 on the revision.** We worked the case of a DSP reset that lands while the
APB flag state has just reached DONE on the 5 ns and 3 ns grid of Reset cases worked by
hand. Both sides were ready before p1 and the configuration side is reset on p1.

.. list-table::
   :header-rows: 1
   :widths: 8 10 41 41

   * - ns
     - edge
     - configuration side
     - DSP side
   * - 5
     - p1
     - APB reset: WAIT, FA = 0
     - 
   * - 20
     - p4
     - SD sampled 0 at p2: FLUSH, FA = 1
     - 
   * - 27
     - d9
     - 
     - FA sampled 1 at d7: SD rises
   * - 40
     - p8
     - SD sampled 1 at p6: REWAIT, FA = 0
     - 
   * - 48
     - d16
     - 
     - FA sampled 0 at d14: SD falls
   * - 60
     - p12
     - SD sampled 0 at p10: RAISED, FA = 1
     - 
   * - 69
     - d23
     - 
     - FA sampled 1 at d21: SD rises
   * - 80
     - p16
     - SD sampled 1 at p14: DONE, FA falls
     - 
   * - 81
     - d27
     - 
     - DSP reset for one edge, before the fall of FA is seen: SD = 0, F = 0, R = 0, WAIT
   * - 90
     - d30, p18
     - SD and R sampled 0 at p17, so the side stays not ready. With one edge of
       metastable delay on R, R is still read as 1 and the side is ready for one cycle
     - S sampled 0 at d28: FLUSH, F = 1
   * - 95
     - p19
     - a START write in that cycle raises the request, which stays high. R read as 0 from
       here
     - 
   * - 100
     - p20
     - S rises (F sampled 1 at p18)
     - 
   * - 108
     - d36
     - 
     - S sampled 1 at d34: REWAIT, F = 0
   * - 120
     - p24
     - S falls (F sampled 0 at p22)
     - 
   * - 129
     - d43
     - 
     - S sampled 0 at d41: RAISED, F = 1
   * - 140
     - p28
     - S rises (F sampled 1 at p26)
     - 
   * - 147
     - d49
     - 
     - S sampled 1 at d47: DONE, F = 0, R = 1
   * - 150
     - d50
     - 
     - first DONE edge: the START receiver finds the request high, REFUSE, not served
   * - 165
     - p33
     - acknowledge sampled 1 at p30 and p31: answer taken as not served
     - 

The window of HS-5 is the same as with a single raise, and it opens only at the start of a
DSP flag handshake. No second window opens between the two raises of the DSP flag, because
the configuration side's ready needs the synchronized ``dsp_ready``, which is 0 in all four
states before DONE. The request raised in the window is refused on the first DONE edge, as
HS-16 asks. It is answered 84 ns after the DSP reset, where the case of a single raise took
45 ns.

Checked and found to hold:

* The level-counting argument, on the proof model. Own flag answered is proved by PDR for
  both flags with free clocks and free resets, so it holds for two or more resets of the
  other side during one handshake (reached at step 19 on each side), for a reset that
  lands while FLUSH is answered, for a seen lowered by a reset of the other side between
  its samples, and for a third or fourth reset within one synchronizer delay. A reset of
  the other side makes a new low but empties its synchronizer, so it cannot bring back an
  old high. The same property fails at step 13 on the single raise, so the observer is not
  vacuous.
* The APB step of the argument, worked by hand. A fresh sample of FA is taken after every
  request fell. The quiet test reads the request sample taken on the same DSP edge as that
  FA sample, so a first stage that kept the old high blocks the seen for one edge, and the
  model never keeps twice in a row. When the seen rises on a fresh sample, every stage of
  every request synchronizer is therefore low for the requests that the reset forgot.
* HS-21. A request forgotten by an APB reset exists only if the configuration side was
  ready before that reset. Then the FA synchronizer and ``apb_rst_seen`` hold only lows at
  the reset, the first raise is answered by a fresh seen, and the request has left the
  synchronizer before that seen rises. The DSP side, ready between the raises, finds no
  request.
* No deadlock. Each state waits for the level of the seen that the other side derives from
  the flag level the state drives, and ``apb_rst_seen`` also waits for quiet receivers and
  the end of a drain, which follow once the requests are low. No seen depends on the flag
  state of the side that sets it. Resets that keep arriving stop the handshake of their own
  side, as specified, and we found no dependence through which they stop the other side's.
  This was argued by hand only, because ``regs_cdc_progress`` does not decide.
* Latency bounds. One more fall and rise of a flag costs four edges of each clock per
  crossing, 8 Td + 8 Tp, and every row adds up at 200 MHz and 332.03 MHz. A drain delays
  only the first raise, because the commit that flipped before the APB reset has drained
  before ``apb_rst_seen`` first rises and no software commit can start before DONE. The
  sequencer's timers count DSP cycles inside its own states and none waits on a flag, and
  ``COPY_WAIT`` and the bound of ``none served in reset`` are unchanged (``regs_cdc_safety``
  passes on the scratch copy). The specification
  gives software no time-out for ready, and the control bench waits 5 us for ready and
  longer for commits, far above 240 ns. HR-1 changes the polling rule instead.
* The cost: 213 + 2 = 215 flip-flops per lane, 127 + 2 = 129 other than synchronizers, and
  17 added against the previous handshake.

The revision can go to RTL with fixes. HR-1 to HR-3 change the specification and the proof
plan and must be settled before the RTL is written, and HR-4 and HR-5 go in with the RTL.

Review of the tracking gear revision
------------------------------------

We reviewed the revision of the tracking preset in the specification (Clock recovery,
Tracking gear, and the register map row of CTRL words 20 and 21) before its RTL is written.
The preset becomes ``kp`` 12, ``ki`` 21, ``pmax`` 16 and ``faid_en`` 0, so the tracking gear
keeps the loop gains of the acquisition gear. The cases were worked with the loop equations
of the specification (Loop filter, Lock detector) and measured with short runs of the
clock-recovery unit testbench, LR at 32 and 160 lanes and SR at 32 lanes, with the study
options ``+kp_trk``, ``+ki_trk``, ``+pmax_trk``, ``+sj_per_symbol``, ``+sj_ui`` and
``+noise_rms``. The tests that do not read the study options (``slip``, ``hold``,
``gear_ramp`` and the 160-lane ``track_gear``, ``track_jitter_m200`` and
``acquire_p200_sj``) were run on a scratch build with the new reset value, kept outside the
repository. Every jitter run is 0.1 UI of sinusoidal jitter (9.05 codes rms) over 16 lock
windows, and the 160-lane runs are at +200 ppm unless a case says otherwise. No top-level
test, no 160-lane SR run and no run at ±300 ppm in the tracking gear was made.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - TG-1
     - high
     - The second tracking gear of the in-service gear shift and of ``cdr_*160_track_gear``
       is derived from the preset as ``kp`` - 1, ``ki`` - 1 and ``pmax`` 12, which is now
       ``kp`` 11, ``ki`` 20. At 160 lanes that loop is unstable and runs in a limit cycle
       held by the clamp. Without noise or jitter at ``pmax`` 16 the phase error is 10.2
       codes rms. With 3.0 codes rms of noise at ``pmax`` 12 it is 7.3 codes rms, ``p``
       saturates on 38 percent of the blocks and the phase crosses the eye centre every 40
       blocks or so. The slicer then makes 7,931 symbol errors in 16 windows against 2,608
       in the tracking gear, 3.0 times the steady state, so ``lr160_inservice_commits_lr``
       would fail the rule of Error rate across a commit on its gear shift.
       ``cdr_lr160_track_gear`` passes through the limit cycle, because it checks only
       lock and slips.
     - Take the second gear on the slow side of the preset (``kp`` 13 or more) or name it
       in the tests, and state in Loop filter the ``kp`` values for which the loop is
       stable at 160 lanes (the runs give 12 and above). ``cdr_*_track_gear`` must bound
       the phase error or the symbol error rate of the second gear against the first.
     - ``make test``: ``lr160_inservice_commits_lr``, ``sr160_inservice_commits_sr`` (second
       gear ``kp`` 13, ``ki`` 23, ``pmax`` 12), ``cdr_lr160_track_gear``,
       ``cdr_sr160_track_gear`` (the same gear, phase error at most twice that of the first)
   * - TG-2
     - high
     - At 160 lanes ``kp`` 12 leaves a gain margin below 2, since ``kp`` 11 oscillates.
       The loop delay of about 20 cycles is 3,200 symbols at 160 lanes against 640 at 32
       lanes, so the two lane counts follow jitter alike only up to about 1 MHz. Above it
       the loop amplifies jitter. Phase error rms against the 9.05 codes of the jitter
       (``kp`` 12, ``ki`` 21, no noise): 7.08 at 1.59 MHz, 11.13 at 2.13 MHz, 18.29 at
       3.19 MHz, 16.48 at 4.25 MHz, 11.48 at 6.38 MHz and 8.46 at 8.5 MHz. At 3.19 MHz the
       slicer made 67,591 symbol errors in 2.6 million symbols, and at 4.25 MHz 42,882,
       where ``kp`` 14, ``ki`` 25 gives 10.67 codes rms and 1 error and ``kp`` 13, ``ki``
       23 gives 12.97 and 601. At 32 lanes the largest ratio is 1.2 (8.5 MHz). The
       specification names no latency from ``pi_code`` to the sampling instant, and the
       testbench models 4 cycles, so a longer interpolator path in the product takes the
       rest of the margin.
     - State the loop delay that the preset assumes, the gain margin and the jitter
       peaking at 160 lanes in Tracking gear, and choose ``kp`` with a stated margin for the
       longest interpolator latency and the largest detector gain of the four channels.
       Keep ``kp`` 12 only if that margin is shown.
     - None. The margin is not shown and no test applies jitter above 1.06 MHz (README,
       known issues)
   * - TG-3
     - medium
     - The noise of the hold tests was set for the earlier preset. With the new one
       ``cdr_lr32_noise_hold_p200_ser1e3`` (2.7 codes rms) gives 2.75e-4 and fails its own
       check that the rate lies within a factor of two of 1e-3. The revision's 1.24e-3 for
       LR at 0 ppm and 3.05 codes rms fails the check of the 3e-3 run in the same way. SR
       at +200 ppm gives 2.07e-3 at the listed 3.9 codes rms and 3.30e-3 at 4.1. The
       top-level ``*_cdr_noise_track_*`` tests bound the rate from above only, so they
       would pass at a milder operating point without notice.
     - Raise ``+hold_noise`` in ``dv/tests.list`` and the noise of the
       ``*_cdr_noise_track_*`` tests until the rates are about 1e-3 and 3e-3 again, and
       measure the README rows afresh. The margin of CR-2 holds there (SR at 4.1 codes rms:
       mean ``c`` 2.21, largest ``W`` 38 against ``eye_closed`` 48).
     - ``make test``: ``cdr_*32_noise_hold_*`` (LR 3.0 and 3.3, SR 3.65 and 4.05 codes rms),
       ``*_cdr_noise_track_*`` (LR 3.0, SR 3.65 codes rms)
   * - TG-4
     - medium
     - With ``ki`` 21 the frequency path follows the jitter, so the window drift of ``f``
       rises from at most 650 to 2,800 to 3,170 at 160 lanes (170 kHz, 531 kHz and
       1.06 MHz, with and without 3.0 codes rms of noise) and up to 2,980 at 32 lanes,
       against ``lock_f_thr`` 4,096. The revision states that lock can return in the
       tracking gear from the window means alone. At 2.13 MHz the mean is 151 and the drift
       4,837, so no window is good there. The acquisition gear has the same gains, so
       REACQUIRE can be expected to end in FAIL under that jitter (not run, and not a
       specified frequency).
     - Give the drift and its margin beside the means in Tracking gear, and have
       ``track_jitter`` check the good-window limits (``lock_pd_thr``, ``lock_f_thr``) in
       the watched windows, since the specification now claims lock in that gear.
     - None. ``cdr_*_track_jitter*`` report the drift but check only the loss-of-lock limits
       (README, known issues)
   * - TG-5
     - medium
     - The revision explains the failed learning curves and the error ratios of
       ``make ser-channels`` by the tracking gear, but no top-level run has used the new
       preset. The TRACK state also turns ``agc_run`` on again after FFE and MLSE, and the
       error ratios were also counted while the LR taps were still settling, so the gear
       may not be the whole cause. A study run of ``*160_inservice_commits_*`` with
       ``+kp_trk`` brings the link up in the earlier preset (``inservice_bringup`` does
       not write the candidate), so it measures a shift from 14, 25 to 12, 21 and not the
       product's gear shift.
     - Run the ten ``*160_seq_channel_*`` tests and ``make ser-channels`` with ``+kp_trk=12
       +ki_trk=21`` before the reset value changes, and change what the README says of the
       learning curves and error ratios only from those runs. Write the candidate in
       ``inservice_bringup`` as well.
     - ``make test``: ``*160_seq_channel_*``, ``*160_inservice_commits_*``, run with the new
       reset value; ``make ser-channels``, with the noise moved to where the model gives
       about 1e-4 again
   * - TG-6
     - low
     - Two statements need a change of wording. "The loop followed the jitter about
       equally at 32 and 160 lanes" holds only up to 1.06 MHz (TG-2). The gear shift no
       longer changes the loop in lock, and the section does not say what it still does.
       With 3.0 codes rms of noise and 531 kHz jitter the largest ``|pd_in|`` over 16,384
       blocks at 160 lanes was 1,745, against the 4,096 at which ``p`` reaches ``pmax`` 16
       and the 16,384 of ``pmax`` 64, so both gears act alike. The shift still keeps the
       phase-code step bound in service where ``|pd_in|`` exceeds 4,096 (8 percent of the
       blocks under 4.25 MHz jitter), and it turns off the frequency aid and the escape
       ramp.
     - Say in Tracking gear that the TRACK commit changes only the clamp and the aid,
       and why both are still needed in service.
     - None (wording, interface specification, Tracking gear)

The following cases were checked and hold.

* The figures of the revision that we ran came out the same. LR at 32 lanes with ``kp``
  12, ``ki`` 21 gave 0.42, 1.53 and 3.92 codes rms at 170 kHz, 531 kHz and 1.06 MHz, mean
  ``|e|`` 0.915 and 1.052 and window means up to 93, and ``kp`` 14, ``ki`` 25 gave 2.33,
  6.62 and 8.61 codes rms with means up to 310. LR at 160 lanes gave
  0.69, 2.01 and 4.26 codes rms at +200 ppm and 0.69, 2.01 and 4.27 at -200 ppm, with
  means up to 96. With 3.0 codes rms of noise and no jitter at 160 lanes and +200 ppm the
  phase error was 0.36 codes rms with the earlier preset and 0.59 with the new one.
* The gear-shift flip. With ``kp`` equal in both gears, ``p`` is the same just before and
  just after the flip unless ``|pd_in|`` is at least 4,096, and in lock it stayed below
  1,745. A larger ``p`` under ``pmax`` 64 can only shrink at the flip, no commit writes
  ``theta`` or ``F``, and a wrap of the code at ±200 ppm does not matter because the clamp
  acts on ``p`` and the bound is taken against the frequency path's own step.
  ``cdr_*32_gear_ramp`` passes with the new reset value (3,049 steps checked in LR).
* The clamp at ``pmax`` 16 with ``kp`` 12. No block saturated ``p`` under noise and the
  specified jitter at 160 lanes, so the loop does not turn into a bang-bang loop there.
* ±300 ppm with the aid off, worked by hand. At +300 ppm and 160 lanes ``f`` must be
  402,653.2 LSB (6.144 codes per cycle) and ``FREQ_MAX`` is 402,653, so ``p`` carries
  0.2 LSB, a mean ``pd_in`` far below 1. With 531 kHz jitter the integrator takes about a
  fifth of the jitter's rate, so a clamped ``F`` adds well under one code of phase error.
* The steady state at the LR operating noise. At 160 lanes and 3.0 codes rms without
  jitter the slicer made 2,780 errors in 16 windows against 2,757 with the earlier preset.
  With 531 kHz jitter added it made 3,001 against 7,130, which confirms the reason for the
  revision.
* The lock detector at the three specified frequencies: the largest window means were 12,
  70 and 93 at 32 lanes and 87 to 98 at 160 lanes, with and without noise, below
  ``lock_pd_thr`` 128 and far below ``lol_pd_thr`` 768.
* Loss of lock and REACQUIRE. ``cdr_*32_slip``, ``cdr_*32_slip_noise``, ``cdr_*32_hold``,
  ``cdr_lr160_slip`` and ``cdr_lr160_acquire_p200_sj`` pass with the new reset value. Each
  slip was counted once in its direction, lock fell and came back in the tracking gear
  after 2,048 cycles, and lock held across the flip to the acquisition gear and back.
* The escape ramp runs only with ``faid_en`` 1, so it stays out of the tracking gear, and a
  closed eye in TRACK ends lock and reaches the ramp through REACQUIRE.

The revision can go to RTL with fixes. TG-1 and TG-3 change tests that would otherwise
fail or lose their operating point when the reset value changes, and TG-2 and TG-5 must be
settled by the runs they name before the preset is taken.

Mutant table
------------

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault that ``make mutants`` applies to
a copy of the tree. A row is killed when one of its unit's tests fails. It is proved when
an equivalence run shows that no input sequence after reset tells it from the design
(``dv/formal/equivalent_mutants.list``), and waived when neither holds and the reason is
given here. The table gives the outcome of each row in the clean-clone ``.ci/run`` of the
previous tree and the CPU seconds of its tests and of its bench build, which was then made
at ``-O0``, without coverage and without the compiler cache of the main build.

.. list-table::
   :header-rows: 1
   :widths: 6 14 60 10

   * - id
     - unit
     - outcome
     - CPU s
   * - M01
     - ``stg_apb_regs``
     - killed by ``ctl_lr_reg_access``
     - 56
   * - M02
     - ``stg_apb_regs``
     - killed by ``ctl_lr_reg_access``
     - 56
   * - M03
     - ``stg_apb_regs``
     - killed by ``ctl_lr_reg_access``
     - 56
   * - M04
     - ``stg_apb_regs``
     - killed by ``ctl_lr_pslverr``
     - 58
   * - M05
     - ``stg_commit_ctrl``
     - killed by ``ctl_lr_reg_access``
     - 58
   * - M07
     - ``stg_commit_ctrl``
     - killed by ``ctl_lr_pslverr``
     - 60
   * - M08
     - ``stg_commit_ctrl``
     - killed by ``ctl_lr_seq_commit``
     - 76
   * - M09
     - ``stg_trim``
     - killed by ``trim16_random``
     - 38
   * - M10
     - ``stg_trim``
     - killed by ``trim16_random``
     - 37
   * - M11
     - ``stg_trim``
     - killed by ``trim16_random``
     - 36
   * - M12
     - ``stg_ffe``
     - survived its tests, then proved equivalent with the Yosys equivalence passes (LR and SR), main cursor 0 to NT - 1
     - 97
   * - M13
     - ``stg_ffe``
     - proved equivalent with eqy
     - 
   * - M14
     - ``stg_ffe``
     - killed by ``ffe_lr16_shapes``
     - 48
   * - M15
     - ``stg_ffe``
     - proved equivalent with eqy
     - 
   * - M16
     - ``stg_slicer``
     - proved equivalent with eqy
     - 
   * - M17
     - ``stg_slicer``
     - proved equivalent with the Yosys equivalence passes
     - 
   * - M18
     - ``stg_slicer``
     - killed by ``cdr_sr32_acquire_0ppm``
     - 89
   * - M19
     - ``stg_slicer``
     - killed by ``cdr_sr32_acquire_0ppm``
     - 87
   * - M20
     - ``stg_cdr``
     - killed by ``cdr_sr32_acquire_0ppm``
     - 90
   * - M21
     - ``stg_cdr``
     - killed by ``cdr_sr32_slip``
     - 150
   * - M22
     - ``stg_cdr``
     - killed by ``cdr_sr32_acquire_0ppm``
     - 87
   * - M23
     - ``stg_cdr``
     - killed by ``cdr_sr32_acquire_0ppm``
     - 136
   * - M24
     - ``stg_decode``
     - proved equivalent with the Yosys equivalence passes (LR and SR)
     - 
   * - M25
     - ``stg_decode``
     - killed by ``sr32_sr_prbs31``
     - 160
   * - M26
     - ``stg_decode``
     - killed by ``sr32_latency_sr``
     - 171
   * - M27
     - ``stg_mlse``
     - survived its tests, not proved, waived (``dv/mutants/waived.list``)
     - 174
   * - M28
     - ``stg_mlse``
     - killed by ``mlse16_random``
     - 60
   * - M30
     - ``stg_mlse``
     - killed by ``mlse16_random``
     - 62
   * - M31
     - ``stg_adapt``
     - killed by ``adapt_lr32_random``
     - 34
   * - M32
     - ``stg_adapt``
     - killed by ``adapt_lr32_random``
     - 36
   * - M33
     - ``stg_adapt``
     - killed by ``adapt_lr32_random``
     - 36
   * - M34
     - ``stg_adapt``
     - killed by ``adapt_lr32_random``
     - 37
   * - M35
     - ``stg_monitor``
     - killed by ``mon32_hist_back_to_back``
     - 43
   * - M36
     - ``stg_monitor``
     - killed by ``mon32_hist_back_to_back``
     - 46
   * - M37
     - ``stg_monitor``
     - killed by ``mon32_prbs7``
     - 46
   * - M38
     - ``stg_monitor``
     - killed by ``mon32_hist_back_to_back``
     - 44
   * - M39
     - ``stg_seq``
     - killed by ``sr32_seq_los_sr``
     - 222
   * - M40
     - ``stg_seq``
     - killed by ``sr32_seq_los_sr``
     - 338
   * - M41
     - ``stg_seq``
     - killed by ``sr32_seq_los_sr``
     - 161
   * - M42
     - ``stg_seq``
     - killed by ``sr32_seq_los_sr``
     - 294

M29 left the table because its line went with the MLSE split, and M06 because the commit
result it mutated is no longer reset (HS-9). We waive one row
(``dv/mutants/waived.list``), which the runner reports without running it:

* M27: the reset value of ``previous_valid_1`` meets only ``valid[1]``, which is also
  reset, so the window valid is 0 on the first cycle after reset either way. The
  equivalence run on the 16-lane MLSE proved 187,410 of its 187,654 signals and then
  stopped on the memory cells of the forward units (without undefined values), and aborted
  with undefined values modelled. It is not proved.

M38 adds histogram RAM reads whose data is never taken. They change no count, but they
cost power, and data taken later than the cycle after its read would rely on the macro
holding its output while read enable is low. The histogram checker therefore asserts that
every RAM read is taken in the next cycle, by the readout or by an update that does not
forward (``a_ram_read_taken``), and that taken data always comes from a read of the right
bin in the cycle before (``a_ram_data_fresh``). The first of these kills M38 in
``mon32_hist_back_to_back``.
