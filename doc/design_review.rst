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
       output; the clock recovery runs in manual mode there, so the joint random walk of
       phase and tap is not exercised yet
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
     - the decode checker recomputes the OR rule on every cycle of the LR top-level runs (``make test``: ``lr32_valid_drop_lr_mlse_precode``); a precoded run with forced error events is not written yet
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
     - partly: the sequencer grants only in idle, tracking and fail, never with its own
       request raised, and aborts on leaving those states, checked by the assertions of
       ``stg_seq_chk``; no test drives a bring-up with a software commit yet
   * - DR-8
     - high
     - Switching the CDR from manual code 40 to loop mode with ``theta`` at 0 steps the code
       by 40 and can relock one UI away.
     - In manual mode ``theta`` follows the manual code at one code per cycle and ``f``
       holds.
     - ``make test``: ``sr32_commits_sr``, ``lr32_commits_lr`` (manual to loop and back, manual code changes);
       every ``*_cdr_*`` acquisition walks to its start code in manual mode and enters loop
       mode there, with the step bound checked on every cycle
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
       is not yet covered
   * - DR-12
     - medium
     - At LANES = 16 the LR FFE and the MLSE each exceed the 40,000 cells that the layout
       flow takes in one run.
     - Layout runs unit by unit: the FFE as window and lane slices, the MLSE as a chunk's
       branch metrics, half a chunk's product tree, and a sub-block's forward, backward and
       decision units.
     - ``make timing`` synthesizes and times the lane slice and every MLSE unit alone (each
       MLSE unit at most 37,206 cells); ``make pnr`` is not built yet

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
     - partly: the grant in fail and the abort on a start from fail are built and checked by
       the assertions of ``stg_seq_chk``; no test drives it yet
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
     - partly: built and checked by the assertions of ``stg_seq_chk``; no top-level test
       of loss of lock with a software commit waiting yet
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
       the right direction and ends lock; they wait for the reference model, see the known
       failures. ``cdr_*32_slip`` and ``cdr_*160_slip`` in the clock-recovery unit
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
     - partly: the sequencer's path through WAIT_SIGNAL and AGC with ``cdr_hold`` is built
       and checked by assertions, but no test drives it yet. ``sr160_agc_sr``,
       ``lr160_agc_lr`` and ``sr160_sigdet_sr``, ``lr160_sigdet_lr`` cover the AGC and
       signal detect alone
   * - DR-17
     - low
     - An escape kick that runs across a gear flip adds up to one code per cycle to a
       proportional step of one code, a step of two beyond the frequency path.
     - The ramp is added inside the ``pmax`` clamp, and a flip or manual mode ends it.
     - the testbench checks the step bound on every cycle of every closed-loop run,
       ramps and the gear shifts of ``*_cdr_*_wrap`` included; ``cdr_sr32_gear_ramp`` and
       ``cdr_lr32_gear_ramp`` force a gear shift onto a ramp in the unit testbench, with the
       step bound asserted on every cycle
