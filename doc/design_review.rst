Design review
=============

Before any design work the plan was reviewed by reviewers who had no part in it and got only
the requirements and the plan, and each later revision of the specification was reviewed the
same way before its RTL. Each table lists the faults a review could show, with the failing
case, its severity, the fix or the reason for none, and the test, proof or cover point that
covers it. Tests are those of ``dv/tests.list`` and proofs the tasks of ``make formal``. A
revision that a review sent back is not built.

First review
------------

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "DR-1", "high", "A CDR proportional term rounded to whole codes leaves a dead band of about
   ±16 codes, in which the frequency path alone drives a limit cycle of 0.1 to 0.2 UI.", "``p``
   keeps its fraction and is added into the fraction bits of ``theta``, clamped to ``±pmax`` (at
   most one code in the tracking gear).", "``*160_cdr_*_p200ppm``, ``*160_cdr_*_m200ppm``,
   ``ser_lr_p200_sj``, ``ser_lr_m200_sj``"
   "DR-2", "high", "The Mueller-Muller detector and the LMS of the first precursor tap null the
   same sample, so phase and tap random-walk together until the tap reaches its bound.", "The
   first precursor tap is held by default, like the main tap.", "``*_adapt_preset_*``,
   ``*_adapt_cursor_*``, ``*160_adapt_loop_*`` (no rise after convergence), ``ser_lr_adapt_*``"
   "DR-3", "high", "A window offset of NT - 1 - M without a stated buffer order is 5 symbols off
   for SR at M = 1, and at 16 lanes a 24-tap FFE needs two blocks on each side.", "The buffer is
   stored oldest first, and the window starts at offset M and spans ceil((NT - 1) / LANES)
   blocks on each side.", "``ffe_*_shapes``, ``lr16_latency_lr``, ``lr16_lr_prbs31_slicer``,
   formal ``ffe_*``"
   "DR-4", "medium", "With precoding one wrong MLSE level corrupts two decoded symbols, but only
   the first carries the reliability flag.", "The output flag is the symbol's own flag OR the
   previous symbol's, carried across blocks.", "``*_mlse_precode_noise_lr``,
   ``lr32_valid_drop_lr_mlse_precode``, formal ``decode_lr``"
   "DR-5", "medium", "A sign-sum offset tracker finds the median, which does not move while a
   small slice offset stays inside the inner eye.", "Offsets track the mean of each slice's
   corrected samples.", "``sr160_offset_sr``, ``lr160_offset_lr``"
   "DR-6", "high", "With toggle handshakes a reset of one domain alone leaves a phantom commit
   or makes the next COMMIT fail.", "Four-phase level handshakes, held low in reset and while
   the other side's in-reset flag is seen, with receivers armed after seeing the line
   low.", "``ctl_*_dsp_reset_*``, ``ctl_*_apb_reset_*``, ``*32_reset_*``, ``c_reset_*``"
   "DR-7", "high", "A software commit accepted during bring-up takes the only free set, so the
   sequencer's commits cannot start and bring-up times out with the banks locked.", "Grant
   before copy, never a software and a sequencer commit outstanding together, and a waiting
   software commit is aborted when the sequencer changes state.", "``*_inservice_order_*``,
   ``stg_seq_chk``, ``c_commit_waits_in_*``, ``c_commit_seq_and_sw_same_cycle``"
   "DR-8", "high", "Switching the CDR from manual code 40 to loop mode with ``theta`` at 0 steps
   the code by 40 and can relock one UI away.", "In manual mode ``theta`` follows the manual
   code at one code per cycle and ``f`` holds.", "``*32_commits_*``, every ``*_cdr_*``
   acquisition, ``a_manual_step``, ``c_commit_loop_in_idle``, ``c_commit_manual_in_idle``"
   "DR-9", "medium", "Two loss-of-lock events toggle an event line back to its old level while
   ``pclk`` is stopped, so no interrupt is raised.", "Events are sticky in the DSP domain, cross
   as levels and are cleared by a handshake.", "``ctl_*_pclk_stop_events``, ``*32_mon_irq_*``,
   ``c_irq_<source>_set``"
   "DR-10", "high", "``adc_valid`` low for one block lets invalid samples into the FFE edges of
   the blocks on both sides, while those blocks stay valid and feed the loops.", "A block is
   valid only if every block it drew on was valid, and the loops and monitors take only valid
   blocks.", "``*_valid_drop_*``"
   "DR-11", "high", "Linear pull-in from 300 ppm takes about 21,500 cycles, far beyond the
   acquisition timer.", "A frequency aid in the acquisition gear steps ``f`` on classified
   slips, with an acquisition timer of 8,192 cycles.", "``*160_cdr_*_p100ppm`` to
   ``*160_cdr_*_m300ppm``, ``cdr_*160_acquire_*_sj``, ``*_seq_bringup_*``"
   "DR-12", "medium", "At 16 lanes the LR FFE and the MLSE each exceed the 40,000 cells that the
   layout flow takes in one run.", "Layout unit by unit: the FFE as window and lane slices, the
   MLSE as a chunk's branch metrics, half a chunk's product tree and a sub-block's metric line,
   forward, backward and decision units.", "``make timing`` (every unit alone), ``make pnr``
   (not every unit laid out yet)"

Second review
-------------

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "SR-1", "high", "A DSP reset that the configuration side never samples (``pclk`` stopped, or
   a one-cycle reset) leaves a COMMIT request waiting for an acknowledge that never
   comes.", "Each in-reset flag is sticky until the other domain acknowledges it, and requests
   stay blocked until then.", "``ctl_*_dsp_reset_inflight``"
   "SR-2", "high", "After an APB reset the acknowledge of an old commit completes a new commit
   that was never copied.", "The DSP side cancels every software commit that has not flipped
   when it sees the APB in-reset flag, lets a flipped one drain without an acknowledge, and only
   then acknowledges the flag.", "``ctl_*_apb_reset_far_epoch``, ``c_commit_drain_apb_reset``,
   ``c_commit_cancel_apb_reset`` (unreachable, known issue)"
   "SR-3", "high", "While the loop slips cycles the mean detector output is near zero and the
   frequency drifts slowly, so lock is reported on garbage data.", "Slips are detected in both
   gears, lock needs windows free of slips, and a window with ``lol_slips`` slips or more is
   bad.", "``sr160_cdr_sr_step``, ``ref_selftest``"
   "SR-4", "high", "Disabled FFE taps wind up to their bounds and break the link when a SHAPE
   commit enables them.", "Taps at or above the tap count are written as zero at every
   visit.", "``*32_adapt_shape_*``, ``c_adapt_zero_tap``"
   "SR-5", "high", "A software commit written while the sequencer is in fail is neither granted
   nor aborted, so the correction can never be applied.", "Software commits are granted in fail
   as in idle, and one still waiting is aborted when a start leaves
   fail.", "``*160_seq_fail_*``, ``*32_seq_abort_start_*``, ``c_commit_abort_leaving_fail``,
   ``c_commit_<kind>_in_fail``"
   "SR-6", "medium", "On metric ties the per-symbol argmin of the MLSE mixes two tied paths into
   a sequence that is not a survivor.", "The first core decision is the argmin, and each later
   one the least branch plus backward metric from the decision before it.", "``mlse*_ties``,
   ``mlse*_tie_pairs``"

Review of the clock recovery revision
-------------------------------------

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "DR-13", "high", "The commit rules granted software commits in idle and tracking, the
   sequencer text in fail as well. A COEF commit written in fail then waits forever with its
   bank locked, and one granted in tracking can flip in the middle of re-acquisition.", "Grant
   in idle, tracking and fail, and abort every software commit that has not flipped when the
   sequencer leaves one of these states, a start from fail included.", "``*_inservice_abort_*``,
   ``*32_seq_abort_start_*``, ``stg_seq_chk``, ``c_commit_abort_leaving_track``. The hold of
   adapted taps in REACQUIRE is not observed"
   "DR-14", "medium", "Counting passages per open run misses a single slip while locked, because
   the run before it began at acquisition and the run after it never ends, so lock stays while
   the output has moved by one symbol.", "Closed runs are classified: a slip when the open run
   before left on one side and the one after entered on the other, an excursion otherwise. The
   same count drives the aid and loss of lock.", "``*160_cdr_*_slip``, ``cdr_*32_slip``,
   ``cdr_*160_slip``"
   "DR-15", "high", "A fixed half-UI kick out of a false lock lands on the second false zero
   when the zeros sit symmetrically about the eye, and a kick across the eye counts as a passage
   that blocks both lock and escape.", "A ramp moves ``theta`` while the eye stays closed and
   stops at the first open block it can have caused. Slips are masked during the ramp and for
   one loop delay after.", "``cdr_*32_escape``, ``*160_cdr_*_0ppm``, ``c_cdr_gear_shift_ramp``"
   "DR-16", "medium", "Loss of signal goes straight back to acquisition with frozen levels and
   no AGC, so a partner that returns 2 dB weaker leaves the eye closed and re-acquisition
   fails.", "Loss of signal returns to waiting for the signal, then the AGC, then acquisition
   with the frozen taps. Timers, ``f`` and a ramp hold while the signal is
   away.", "``*_seq_los_*``, ``cdr_*_hold``, ``c_seq_*_to_wait_signal``,
   ``c_seq_agc_to_reacquire``. No test drops the signal during a ramp"
   "DR-17", "low", "An escape kick that runs across a gear flip adds up to one code per cycle to
   a proportional step of one code, two beyond the frequency path.", "The ramp is added inside
   the ``pmax`` clamp, and a flip or manual mode ends it.", "``cdr_*32_gear_ramp``,
   ``*160_cdr_*_wrap``, ``a_step_bound``, ``c_cdr_gear_shift_wrap_up``"

Review of the slip rule at the operating noise
----------------------------------------------

The eight-block eye was reviewed as a draft that summed the eight blocks behind the
classified block and took the exit side from the two blocks before the last seven of the
open run.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "CR-1", "high", "Fast passes at 160 lanes (±300 ppm, 6.1 codes per cycle) were never
   classified. An open run shorter than nine blocks took its exit side from its entry blocks,
   and a sum behind the block opened the eye only past its centre, so the frequency aid never
   acted.", "The classifier works on ``pd_in`` four blocks late, so the sum is centred on the
   classified block, and the exit side is a snapshot of the last two blocks up to the last block
   with the sum below ``eye_open``.", "``cdr_*160_acquire_p300ppm``,
   ``cdr_*160_acquire_m300ppm``"
   "CR-2", "medium", "The binding case for false slips is ±200 ppm with 0.1 UI of jitter, which
   the draft did not measure, and the SR margin is thin.", "Measured under jitter, the SR mean
   closed count stays below the level at which ``eye_closed`` would have to rise, so it stays
   48.", "``cdr_*32_noise_hold_*``. The tail under jitter is heavier than binomial (known
   issue)"
   "CR-3", "medium", "LR ``eye_open`` 40 lay 3 sigma below the sum at the LR false zeros, so
   dips opened runs there, half of them judged as slips, which blocked the escape ramp and
   kicked ``f``.", "LR ``eye_open`` is 32.", "``cdr_lr32_escape``, ``cdr_lr160_escape``,
   ``cdr_lr32_acquire_0ppm``"
   "CR-4", "low", "Blocks before reset counted as open, so the first sum read open at any phase
   and faked an open run.", "The eye state holds until eight blocks have been taken in since the
   DSP reset.", "the fill-hold assertion of ``stg_cdr_chk``, ``cdr_*_acquire_m300ppm``"
   "CR-5", "low", "A burst of fully closed blocks at the eye (four or more in LR, three or more
   in SR) closes the sum and ends lock half the time.", "None. The burst tolerance is stated in
   the specification.", "none"
   "CR-6", "low", "With a fixed exit lag, slow early LR slips read their exit on the wrong side,
   where the closed count rises gradually.", "The exit snapshot of CR-1.", "``cdr_lr32_slip``,
   ``cdr_*32_slip_noise``"

Review of the level adaptation step
-----------------------------------

The proposal scaled the level correlation by 4 for faster level convergence.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AR-1", "medium", "``adapt_conv_lr32_preset`` sets ``mu_level`` 6 and exceeds its 10 percent
   limit on the preset's error power with five of six seeds, and more with the shift.", "None.
   The shift was dropped and the limit stands.", "``adapt_conv_lr32_preset`` (known failure)"
   "AR-2", "medium", "A fixed shift changes every explicit ``mu_level`` and lets ``mu_level`` 0
   step a level by up to 64 LSB, so that level 2 can meet level 3.", "The shift was dropped, and
   the ``mu_level`` reset value is 6.", "``*160_adapt_loop_*``, ``adapt_*_rails``"
   "AR-3", "medium", "The 160-lane LR convergence at +200 ppm predicted from 32 lanes lies
   anywhere from 12,910 to 16,172 cycles against 16,384.", "Measured at 160 lanes at the new
   reset value.", "``lr160_adapt_loop_lr_*``"
   "AR-4", "medium", "With ``adapt_freeze`` cleared, a loss of signal longer than ``t_sigdet``
   ends in FAIL, where adaptation on a dead line drives the inner levels to ``level_min`` and a
   later START acquires with wrong levels.", "``adapt_run`` is 0 in FAIL, whatever
   ``adapt_freeze``.", "``*_seq_dead_line_*``, ``a_no_adaptation_in_fail``"
   "AR-5", "low", """A level moves at most about as fast as a tap"" is not a bound.", "Gone with
   the shift.", "none"

Review of the in-reset handshake revision
-----------------------------------------

HS-1 to HS-8 were found while the revision was designed, and HS-9 to HS-16 by its review,
which worked the cases by hand and on a cycle model with free clock phases and metastable
samples. The RTL implements the revision with these fixes.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "HS-1", "high", "After a second DSP reset the DSP side samples a ``dsp_rst_seen`` that still
   answers the first reset and turns ready before the configuration side has seen the
   reset.", "The flag is 0 during the reset and rises only once the seen has been sampled low
   after it. The seen synchronizer resets to 1.", "``regs_cdc_safety``,
   ``ctl_*_dsp_reset_twice_*``, ``c_refuse``"
   "HS-2", "high", "The sender withdraws a raised request when ready drops while the receiver
   serves it from its synchronizer, and the acknowledge then completes the next request.", "A
   request falls only on its answer or its own reset. The receiver decides every request and
   refuses one that is high when it first becomes ready after a DSP reset. Commands and the
   histogram read return a served bit.", "``ctl_*_dsp_reset_twice_start``, ``regs_cdc_safety``,
   ``c_apb_ready_first``. ``regs_cdc_answers`` is undecided"
   "HS-3", "high", "A receiver that armed on any low after its reset and refused a high request
   at once could answer a new request with the refusal meant for an old one, after a DSP reset
   dropped an acknowledge just taken.", "The receiver decides only when the DSP side is first
   ready, after the configuration side has answered a flag raised after the
   reset.", "``ctl_*_dsp_reset_twice_*``, ``c_refuse``. ``regs_cdc_answers`` is undecided"
   "HS-4", "medium", "A flag kept at 1 during the reset fell early after a long reset, so the
   configuration side turned ready before the DSP side and the first request after the reset was
   refused.", "The flag is low during the reset, and the configuration side waits for the
   synchronized ``dsp_ready``.", "``ctl_*_dsp_reset_mid``, ``ctl_*_dsp_reset_inflight``,
   ``c_refuse``"
   "HS-5", "medium", "``apb_rst_seen`` falls on the DSP reset edge while the DSP flag is still
   crossing, which opens a one-cycle ready window.", "None, because two-flop synchronizers
   cannot close it. A request raised in it is kept and
   refused.", "``ctl_*_apb_reset_dsp_handshake``, ``c_apb_ready_first``"
   "HS-6", "medium", "After an APB reset a command held on two DSP edges before its request
   falls is served with no answer, to a configuration side that has forgotten it.", "None. The
   specification states the outcome and its bound.", "``regs_cdc_safety``"
   "HS-7", "low", "CMD_STATUS and HIST_DATA cannot report a request that was accepted but not
   served.", "CMD_STATUS[20:16] and HIST_DATA[30].", "``regs_header``, every ``ctl_*`` test"
   "HS-8", "low", "``a_done_served`` was checked by BMC to depth 60 only, and no progress was
   stated.", "The specification lists the properties to be proved by PDR and the cover points
   that keep them from holding vacuously.", "the ``regs_cdc_*`` tasks"
   "HS-9", "high", "A DSP reset on the ``pclk`` edge that takes the second sample of a raised
   acknowledge lets the answer be taken as served with a torn mix of old and reset
   data.", "Every value returned with an acknowledge is kept through ``rst_dsp_n`` and changes
   only on the edge that raises an acknowledge.", "``a_result_kept``, ``a_hist_data_kept``,
   ``a_snapshot_kept``, ``a_cmd_served_kept``. ``regs_cdc_answers`` is undecided"
   "HS-10", "medium", "``regs_cdc`` used a synchronizer that always takes two edges, so no
   sample is ever torn and the cases of HS-9 and HS-11 are out of the proof's reach.", "In the
   proof the first synchronizer stage may keep its old value for one more edge, bit by
   bit.", "``dv/formal/stg_sync_2ff_fv.sv`` in every ``regs_cdc`` task, ``c_torn``"
   "HS-11", "low", "After an APB reset a command whose falling request resolves late takes
   effect on the fourth DSP edge, one more than the stated bound.", "The bound is the edge on
   which the effect is registered, ``SYNC_STAGES`` + 2 DSP edges after the reset. ``COPY_WAIT``
   = 4 still covers it.", "``regs_cdc_safety``"
   "HS-12", "low", "With three DSP resets close together a late seen can come from a state that
   reached DONE, which the stated reason excluded. The outcome is correct.", "The reason was
   dropped, and a cover point keeps the case reachable in the proof.", "``c_done_twice``"
   "HS-13", "low", "Two proof obligations failed as written: ``active bank`` read on the first
   synchronizer stage, and an observer that counted an aborted commit as served.", "``active
   bank`` is stated on the synchronized ``dsp_ready``, and the observer marks a commit served at
   its flip.", "``a_dsp_reset_inactive``. ``regs_cdc_answers`` is undecided"
   "HS-14", "low", "The effect of a not-served answer on the returned values was unstated, so a
   refused SNAPSHOT or histogram read would load its registers.", "A not-served answer ends the
   request and leaves the snapshot registers, CMD_STATUS[8] and HIST_DATA[15:0]
   unchanged.", "``a_refused_snapshot``, ``a_refused_hist``, ``ctl_*_snapshot_dsp_reset``,
   ``ctl_*_hist_dsp_reset``"
   "HS-15", "low", "The cost of 15 more flip-flops counted 14 synchronizer flip-flops among the
   others.", "The cost table counts synchronizer flip-flops apart.", "``make regs-cdc-cost``"
   "HS-16", "low", "With two APB resets during the DSP flag handshake and a DSP clock slower
   than ``pclk``, the configuration side turned ready first and a START written then was
   refused.", "The receivers decide on the first edge at which the DSP flag state is DONE,
   whatever the APB flag.", "``ctl_*_apb_reset_dsp_handshake``, ``c_apb_ready_first``"

Findings of the ``regs_cdc`` proofs
-----------------------------------

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "HS-17", "high", "After APB resets close together a flag state can take a seen raised for the
   flag of an earlier state, and the refusal or service of a request that the last APB reset
   forgot then answers the next request of its port.", "Each side raises its flag twice after a
   reset and ends only on a fresh seen (revision below).", "``ctl_*_apb_reset_twice_start``
   (the counterexample replayed, failed on the single raise), ``regs_cdc_stale_*`` (no stale
   acknowledge, proved), ``regs_cdc_fresh`` (proved), ``regs_cdc_answers_bmc`` (bounded, depth
   40). The served answer of ``regs_cdc_answers`` is undecided (known failure)"

Review of the acquisition revision
----------------------------------

The proposal moved ``eye_thr``, ``eye_open`` and ``eye_closed`` into each gear preset, with
14, 44 and 52 in the LR acquisition gear. It was sent back with a request for an AGC measure
taken at the eye.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AQ-1", "high", "The acquisition values put the nominal LR channel's false zeros inside the
   eye hysteresis, the case that CR-3 removed, so slips are counted there, kick ``f`` and
   replace the escape ramp.", "sent back, not built", "``cdr_lr32_escape`` with the acquisition
   values"
   "AQ-2", "high", "The values do not cover the AGC gain error they were chosen for. On the 24
   dB channel lock failed at -200 ppm 0.5 dB above the TRACK gain, and at both signs 1 dB above
   it.", "sent back, not built", "``cdr_lr160`` acquisitions from -1 to +1 dB of each channel's
   TRACK gain, ``*160_seq_channel_*`` at ±300 ppm"
   "AQ-3", "high", "The cause is the AGC measure, which depends on the phase while it drifts,
   and no fixed offset of the AGC target serves every channel.", "sent back, not built", "the
   two failing ``lr160_seq_channel_lr_24db_*`` runs"
   "AQ-4", "high", "The acquisition gear misjudges a single slip, so the guarantee of DR-14 is
   lost for the 16,384 cycles of FFE.", "sent back, not built", "``cdr_lr32_slip``,
   ``cdr_lr160_slip`` with the push in the acquisition gear"
   "AQ-5", "medium", "``lock_eye_thr`` stays shared while ``eye_thr`` changes with the gear,
   which cuts the margin at the LR false zeros from 25 to 30 sixteenths to 6 to 10.", "sent
   back, not built", "``make sweep`` at the acquisition ``eye_thr``"
   "AQ-6", "medium", "The register change moves software-visible fields, and the GEAR commits of
   the benches would commit eye fields of 0 and end lock.", "sent back, not
   built", "``regs_header``, the in-service GEAR commit tests"
   "AQ-7", "medium", "Several figures of the revision came from another aid step or from runs
   that failed their other checks.", "sent back, not built", "``cdr_lr32_acquire_*``,
   ``*160_seq_channel_*``, ``*160_seq_bringup_*``"
   "AQ-8", "low", "After a loss of signal in TRACK the AGC state runs with the tracking gear's
   fields, so the acquisition fields do not act before the AGC settles.", "sent back, not
   built", "``lr160_seq_los_lr`` on the 24 dB channel with an offset step"
   "AQ-9", "low", "A gear shift changes the eye fields on the flip block, so the sum mixes two
   thresholds at every TRACK and REACQUIRE commit.", "sent back, not
   built", "``cdr_lr160_track_gear`` with fields of its own in each gear"

Review of the AGC measure revision
----------------------------------

The proposal added a block's magnitude to a gated AGC window only when the block before it
read an open eye. It was sent back, because AG-1 to AG-4 change its window, gate, encoding
and idle rule.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AG-1", "high", "In TRACK the gated window of 256 samples is four times as noisy as the
   present one and steps the VGA every 460 to 1,800 cycles in steady state.", "sent back, not
   built", "a unit test of the TRACK step rate on every channel, ``*160_inservice_commits_*``,
   ``make ser-channels``"
   "AG-2", "high", "In LR a block of zero samples reads an open eye, so after a loss of signal
   the gated window steps the gain up every 16 cycles.", "sent back, not
   built", "``lr160_seq_los_lr``, ``cdr_*_sigdet`` with ``agc_en`` 1"
   "AG-3", "high", "The field's reset value does not reach drivers that write CTRL word 9 whole,
   so the bring-up tests would run the present AGC.", "sent back, not built", "``regs_header``,
   the 24 dB bring-ups with the field written over APB"
   "AG-4", "high", "The idle fallback counts windows since the last step and discards gated
   blocks, so at the drift of 160 lanes and +0.5 dB few gated windows complete.", "sent back,
   not built", "a drift test at ±1,500 ppm from +0.5 and +1.0 dB"
   "AG-5", "medium", "The gated path reads its fields from the set of a block 8 blocks later,
   and commits of ``agc_gate`` or ``agc_window`` leave partial sums or let the count
   wrap.", "sent back, not built", "a unit test with flips mid-window, trim checker assertions"
   "AG-6", "medium", "2 to 5 percent of the blocks pass the gate at the LR false zeros, with a
   measure about 0.9 dB low.", "sent back, not built", "the gate sweep at every false zero"
   "AG-7", "medium", "No test fails with the gate off, and the checker and the reference model
   state the present rule.", "sent back, not built", "``*160_seq_channel_*`` with the model
   agreeing, a test that fails with the gate off"
   "AG-8", "medium", "A gated step reaches the gated measure 11 blocks late, so a mean just
   outside the band takes two steps.", "sent back, not built", "a TRACK unit test with a gain
   step of 1.5 dB"
   "AG-9", "low", "A partial gated window that spans a loss of signal is completed by the new
   signal.", "sent back, not built", "the loss-of-signal tests of AG-2"
   "AG-10", "low", "The latency text is wrong and several measured figures are off by up to 0.24
   dB.", "sent back, not built", "the gate sweep on every channel, in the tree"

Review of the flag handshake revision for HS-17
-----------------------------------------------

The revision raises each in-reset flag twice after a reset, so that only a seen raised for a
flag sampled after the reset ends the handshake. HS-18 to HS-21 were found while it was
designed and HR-1 to HR-5 by its review, which ran the proofs on a scratch copy with the
revision built in. The review let it go to RTL with these fixes, and the RTL implements
it with them.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "HS-18", "high", "A seen that echoes a parity bit of the flag cannot tell the flags of two
   resets apart, because the bit starts at the same value after every reset.", "Raise the flag
   twice. Samples taken before a reset can set at most three levels of the seen after it, and
   DONE needs four.", "``regs_cdc_fresh``, ``ctl_*_apb_reset_twice_start``"
   "HS-19", "high", "The DSP flag state takes stale seens as well, so a fix of the APB flag
   alone leaves the case of HS-3 open.", "Both flag states raise their flag twice.", "``regs_cdc_fresh`` (``a_dsp_own_flag``), ``stg_ctl_fresh_chk``"
   "HS-20", "medium", "The second raise lengthens every recovery bound by 8 Td + 8 Tp, and the
   cover points need 40 steps.", "Restate the bounds, ``READY_BOUND`` and the cover
   depth.", "``ctl_*`` ready bound of 24 edges, ``regs_cdc_cover``, ``regs_cdc_cover_long``"
   "HS-21", "low", "Between the two raises of the APB flag the DSP side is ready again.", "None,
   because no request can be raised before the APB flag state is DONE.", "``regs_cdc_safety``"
   "HR-1", "medium", "The seen that ends RAISED need not answer the second raise, so after DONE
   the ready bit can read 1, 0 and 1 again, and a write made after a read of 1 can return
   PSLVERR.", "State the rule as a fresh seen, and let software retry a write refused with
   PSLVERR once ready reads 1 again.", "``ctl_*_apb_reset_twice_commit``, ``ctl_lr_apb_reset_twice_commit_pclk_equal``"
   "HR-2", "medium", "The answer properties stay unproved, and no depth is argued for the
   bounded runs.", "Keep both answer tasks as known failures until ``regs_cdc_answers`` is
   proved, and give PDR the steps of the argument as safety properties.", "``regs_cdc_fresh``, ``regs_cdc_stale_*``; ``regs_cdc_answers`` undecided (known failure)"
   "HR-3", "medium", "The proof plan leaves out the flag copy of the ``cdc`` task,
   ``regs_cdc_cover_long`` and the changed progress and cover bounds.", "Give the ``cdc`` copy
   the round bit, set ``READY_BOUND`` to (48 + 19) x R and rerun both cover tasks.", "``cdc``, ``regs_cdc_cover``, ``regs_cdc_cover_long``; ``regs_cdc_progress`` undecided (known failure)"
   "HR-4", "low", "Two raises are enough only for ``SYNC_STAGES`` = 2, and nothing checks
   it.", "Check ``SYNC_STAGES`` at elaboration, or derive the number of raises from it.", "elaboration of both variants, which stops on ``$fatal`` for any other value"
   "HR-5", "low", "The flag state becomes five states in three flip-flops, and the present
   checks would pass a state that skipped one.", "Named state codes, with assertions on the
   legal codes and their order.", "``a_flag_code``, ``a_flag_order``, ``a_flag_bits`` of the register file and commit controller checkers"

Review of the tracking gear revision
------------------------------------

The revision made the tracking preset ``kp`` 12, ``ki`` 21, ``pmax`` 16 and ``faid_en`` 0.
It went to RTL with these fixes.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "TG-1", "high", "The second gear of the gear-shift tests, derived as ``kp`` - 1 and ``ki`` -
   1, is unstable at 160 lanes and triples the symbol errors.", "The second gear is ``kp`` 13,
   ``ki`` 23, ``pmax`` 12, and ``track_gear`` bounds its phase error by twice the
   preset's.", "``*160_inservice_commits_*``, ``cdr_*160_track_gear``,
   ``c_cdr_gear_shift_locked``"
   "TG-2", "high", "At 160 lanes ``kp`` 12 leaves a gain margin below 2, and the loop amplifies
   jitter above about 1 MHz.", "None. The margin for the longest interpolator latency is not
   shown (known issue).", "none"
   "TG-3", "medium", "The noise of the hold tests was set for the earlier preset, so their error
   rates fell below their operating points.", "The noise was raised until the rates are about
   1e-3 and 3e-3 again.", "``cdr_*32_noise_hold_*``, ``*_cdr_noise_track_*``"
   "TG-4", "medium", "With ``ki`` 21 the window drift of ``f`` under jitter comes close to
   ``lock_f_thr``, and at 2.13 MHz no window is good.", "None. ``track_jitter`` does not check
   the good-window limits (known issue).", "none"
   "TG-5", "medium", "The revision put the failed learning curves and error ratios down to the
   gear without a top-level run on the new preset.", "The channel bring-ups, the in-service
   commits and ``make ser-channels`` were run on the new reset value, the last with the noise
   moved to where the model gives about 1e-4.", "``*160_seq_channel_*``,
   ``*160_inservice_commits_*``, ``make ser-channels``"
   "TG-6", "low", "Two statements on the tracking gear were wrong.", "Reworded in the
   specification (Clock recovery, Tracking gear).", "none"

Review of the second AGC measure revision
-----------------------------------------

The second revision gated the AGC window on the closed count of an earlier block, with short
windows in the AGC state and a wider band in TRACK. Its review sent it back, and the
designer fixed the findings below before the RTL was written. The rule is in the
specification (Input trim).

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AGR-1", "high", "A -2 dB step in TRACK under noise closed the eye against the preset levels,
   a few blocks still entered each window, so the idle count never saturated, the first step
   came about 2,440 cycles late and lock fell.", "The idle count counts cycle windows in which
   no gated window ended, and the idle step judges the cycle window's mean against the target
   and dead band in both directions.", "``cdr_lr32_agc_level_down``,
   ``cdr_lr32_agc_level_up``, ``*160_agc_step_down`` (the last fail, known issue)"
   "AGR-2", "high", "An AGC state whose last step came late carried ``converging`` into TRACK,
   and the first TRACK window judged the locked eye against the narrow band and
   stepped.", "``converging`` is cleared on the first cycle of ``agc_track`` unless that cycle
   steps.", "trim checker ``a_converging`` in ``trim16_random`` and the clock-recovery runs"
   "AGR-3", "high", "With no signal in IDLE or FAIL the decisive up step wound ``vga_code`` to
   63, from which the AGC state could not converge within ``t_agc``.", "A cycle window whose
   mean is below ``sd_deassert`` never steps.", "the model comparison in ``trim16_random``; no
   top-level dead-line run"
   "AGR-4", "high", "On the 9 dB SR channel at -200 ppm from code 64, starting 5 steps high, the
   blocks that pass the gate are those that fit the preset levels, so the gain reads in band
   about 1 dB high and the loop does not lock.", "None found in the time (known
   issue).", "``cdr_sr160_agc_bringup_9db_m200`` (known failure)"
   "AGR-5", "medium", "IDLE and FAIL used the short windows and the narrow band, which stepped
   112 to 439 times in 200,000 cycles.", "The short windows follow ``agc_fast``, which the
   sequencer drives in the AGC state only.", "sequencer checker ``a_agc_track``,
   ``trim16_random``"
   "AGR-6", "medium", "The revision's figures came from a prototype whose skip, band, signal test
   and field sets differed from its text.", "The rule was built as written and the bring-up
   matrix repeated on it.", "``cdr_*160_agc_bringup_*``; trim checker ``a_gate_tag``,
   ``a_gate_enter``, ``a_skip_no_entry``"
   "AGR-7", "medium", "The skip assumed that the block captured on the edge after a step carries
   the new gain.", "The ``vga_code`` port row requires it of the front end, and the skip has
   one cycle of margin. No field was added.", "none, no VGA model with delay"
   "AGR-8", "low", "A commit of ``agc_ungated`` left open which path steps when a gated window of
   the old set and a cycle window of the new set end on one cycle.", "At most one window is
   judged on a cycle, the gated one if it ends.", "trim checker ``a_vga_step``,
   ``trim16_random`` with random ``agc_ungated`` commits"

Review of the AGC follow revision
---------------------------------

The revision let a gain move that starts in TRACK run on to the band centre instead of
stopping at the edge of the dead band. The reviewer worked the cases below by hand, and the rule
was changed as shown before it was made final. The rule is in the specification
(Input trim).

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AGF-1", "high", "A -2 dB step from a level near the top of the TRACK band (LR 24.6, SR
   28.3) stays inside the band, so a follow starts only on a noise window, and a slow drift
   is held until it leaves the band.", "None. The TRACK band stays on ``agc_target`` so
   that a steady channel takes no step, and a level change inside it is held by
   rule.", "none, the level step tests start near the target"
   "AGF-2", "high", "The follow ends near the target, not at the level the lane held, so a
   lane held high in the band loses 2 to 3 steps after a step and its errors rise 2.5 to 3.9
   times. A single noise window beyond the TRACK band (about 8e-7 a window) starts the same
   move on a steady channel.", "The end point was raised to the first gain that reads above
   the target (AGF-3), which closes part of the gap. An end point at the level held on
   TRACK entry was not taken, because the gain is to settle near the target.", "``*160_agc_step_*``"
   "AGF-3", "high", "A move up stopped one step below the centre about one time in four, which
   costs 1.44 to 1.58 times the errors (LR -2 dB with seed 1 ended at
   1.632).", "A follow steps up while ``mean_g <= agc_target``, so it ends half a code or
   more above the centre.", "``*160_agc_step_*``; the trim checker in ``trim16_random``,
   which closes the gain loop and requires follow steps"
   "AGF-4", "high", "LR -2 dB still moves the output delay by one symbol. The slip comes
   while the gate is starved and the idle steps climb, before the follow
   acts.", "None in the AGC. The timing of the idle steps went to the clock-recovery
   trace.", "``lr160_agc_step_down`` (known failure)"
   "AGF-5", "medium", "A gated window that ended on the first TRACK cycle, with
   ``converging`` still 1, was judged by the follow rule, and a steady channel could be
   moved up to 2.3 codes.", "The AGC follows only with ``agc_track`` at 1 on the cycle
   before as well, so the first TRACK cycle judges with the narrow band.", "none. The trim
   checker states the rule, but ``trim16_random`` does not reach a gated window judged on
   the first TRACK cycle, and a planted copy of the old condition passed it"
   "AGF-6", "medium", "A follow cut by a loss of lock is dropped, because the first TRACK
   cycle clears ``converging``, and the gain holds wherever the cut left it inside the
   band.", "None. TRACK entry keeps the rule of AGR-2, so that it never starts with a move.
   A level outside the band is followed again.", "none"
   "AGF-7", "low", "A decision at code 63 or 0 set ``converging`` and ``rising`` and
   restarted the gated window, so a follow at the end of the range never ended.", "A
   decision at the end of the range is not a step.", "trim checker ``a_gate_enter`` in
   ``trim16_random``"
   "AGF-8", "low", "With ``agc_deadband`` 0 a move up turns down on the next window and the
   follow need not end.", "A move up turns down only beyond the TRACK band, and the
   specification requires ``agc_deadband`` of at least 1 in TRACK.", "none"
   "AGF-9", "low", "A commit of ``agc_en`` at 0 freezes ``converging`` and ``rising``, and a
   target lowered during a move up stops it early.", "None. Every window uses the fields of
   its own set, and a window with ``agc_en`` at 0 neither steps nor ends a follow, which the
   specification now states.", "trim checker in ``trim16_random``, whose tag flips switch between two random sets"

Review of the fraction restart revision
---------------------------------------

The revision restarts every accumulator fraction of the adaptation engine at half an LSB
after the DSP reset and at every flip, where it was cleared before. A cleared fraction
lowered each accumulator by its fraction, so after the MLSE and TRACK commits that end the
LR FFE phase about half the coefficients stepped down one LSB together and the learning
curve rose by 0.2 to 0.4 for about 2,000 cycles. The review did not send the revision back.
It went to RTL with FR-1, FR-2, FR-4 and FR-5 worked into the specification, and FR-3 was
not taken.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "FR-1", "medium", "The write takes the floor, so from half an LSB a tap at ``mu_ffe`` 2
   rises after one step and falls after two, and the restart is not unbiased as
   stated.", "The specification gives the bias, half the smallest step (2^-8 LSB for taps at
   the default ``mu_ffe``) against half an LSB down before.", "``adapt_*32_flips`` (exact
   updates from the restart)"
   "FR-2", "low", "A coefficient at its upper bound restarts half an LSB above it, so a
   downward write of less than half an LSB is clamped back, and one at its lower bound rises
   after half an LSB.", "Stated in the specification. It holds only until the next clamped
   write.", "``adapt_*32_rails``"
   "FR-3", "low", "Keeping the fractions on flips without COEF, which are all the sequencer's
   commits, is exact, and the reason given against it did not hold.", "None. It needs the
   commit mask at the flip from the commit controller, which this revision does not
   change.", "none"
   "FR-4", "low", "The specification text, a comment and a checker message still stated the
   cleared fraction, and the new paragraph described the old rule.", "Reworded, and the old
   rule left out of the specification.", "checker ``stg_adapt_chk`` flip assertion"
   "FR-5", "low", "The step shifts were said to give 16 LSB per unit of ``g`` at 0, where
   they give 1.", "Corrected in the specification (Adaptation, Accumulator and
   update).", "none"

Review of the entry dead band revision
--------------------------------------

The proposal gave both run sides a dead band of 14 per detector term (2,226 at 160 lanes), so
that the closing of a level step at the eye centre stops counting as a slip. After the review
the dead band was built on the entry side only. The runs then showed ED-7 and ED-8, so the
revision was withdrawn and the tree keeps the sign rule. The fixes below are those of the
withdrawn revision. The LR walk of the -2 dB step that the trace showed is not prevented by
any of them.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "ED-1", "high", "After a -2 dB LR step the detector bias walks the phase one UI inside the
   closed run, the exit side comes from blocks at the eye centre and the entry side is
   decisive. The sign rule counts such a walk when the exit happens to read the other way, and
   a dead band on the exit as well would count none (0 of 6 data slips of the unit-bench level
   study, against 3 of 6).", "The dead band applies to the entry side only. The walk is
   counted as often as before (3 of 6), and the walk itself stays a known issue.",
   "``cdr_lr160_level_step``, ``lr160_agc_step_down`` (both known failures)"
   "ED-2", "medium", "The detector's signal scales with the lanes and its noise with their
   square root, so at 32 and 16 lanes ``T`` is close to the noise at the centre (about 1.1 and
   0.7 deviations by the review's estimate) and filters less.", "None. The product runs 160
   lanes, and at 32 lanes the dead band still filters more than the sign rule. Scaling ``R``
   with the lanes was not tried.", "``cdr_*32_slip``, ``cdr_*32_slip_noise``,
   ``cdr_*32_noise_hold_*``, ``cdr_*32_escape``"
   "ED-3", "medium", "SR had no figures behind ``T``.", "Measured at 160 lanes: the centre
   sum is 0 ± 987 rms at 2.6e-3 and lies beyond ``T`` on 0.65 percent of blocks each way; real
   slips enter with at least 5,289 (+300 ppm) and 6,175 (-200 ppm with jitter). The 5 false
   slips of the SR level study are excursions under the rule.", "``cdr_sr160_level_step``,
   ``sr160_agc_step_up``, ``cdr_sr160_acquire_*``"
   "ED-4", "medium", "The exit of a level step is clean only if ``c`` rises fast; a slower
   rise puts biased blocks in the exit, and the pull-back entry then reads the other way.",
   "The exit keeps its sign, so the rule no longer relies on a clean exit. Such a case needs
   a pull-back entry beyond ``T``, and the largest measured was 1,974.",
   "``cdr_*160_level_step`` (2 dB steps only; no run with a slow level ramp)"
   "ED-5", "medium", "The margins hold only where they were measured, and no acquisition time
   with ``T`` was given. Under 0.1 UI of jitter at 4.25 MHz far more centre sums lie beyond
   ``T``.", "With the dead band on the entry alone the weakest real slip measured is 3,051
   (1.37 ``T``), the tracking push. At 160 lanes the worst acquisition stays at 5,103 cycles
   (±300 ppm, 22 to 29 slips a run) and is 4,113 and 5,137 at ±200 ppm with jitter. The
   4.25 MHz case was not measured, and no test applies such jitter.", "``cdr_*_acquire_*``,
   ``cdr_*160_acquire_*_sj``, ``*160_seq_channel_*``"
   "ED-6", "low", "The proposed text dropped the only false-slip rate and gave none in its
   place.", "The specification gives the share of closings at the centre judged as slips,
   about 0.2 percent in LR and 0.6 percent in SR.", "figures of the unit-bench study, no
   test"
   "ED-7", "high", "On the 24 dB LR channel at -200 ppm from code 0 (AGC bring-up) real slips
   enter the eye where the detector is weak. A replay of the classifier on that run counts 11
   slips with the entry dead band and 90 with the sign rule, and with the dead band the loop
   did not lock within 8,192 cycles.", "Revision
   withdrawn. A dead band limited to the tracking gear was not tried.",
   "``cdr_lr160_agc_bringup_24db_m200``"
   "ED-8", "high", "At 32 lanes in SR the late push of one UI in the tracking gear entered with
   429 against ``T`` = 434, so the real slip was missed and lock held.", "Revision
   withdrawn.", "``cdr_sr32_slip``"

Review of the scale-normalised detector
---------------------------------------

The revision adds to the detector a second sum, weighted by the feedback tap, so that a
signal whose scale differs from the references (a line level step before the AGC has
followed) no longer moves the detector's zero. Without it a -2 dB step biases the LR
detector by about -1,960 a block at 160 lanes and the loop walks a UI. One reviewer who had
no part in the revision worked the cases below with a model of the slicer and a sinc pulse,
and the revision went to RTL with these fixes.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "SN-1", "high", "At +2 dB the outer LR reference of 108 becomes 136 and the FFE output clips
   at 127, so the error is no longer a scale of the reference. The normalised sum then carries
   -1.5 a lane against +12.3 before, and in SR with a feedback tap of 16 and 32 it carries
   -2.8 and -6.8 against +2.0 and +1.0, worse than before.", "The slicer flags a sample at
   -128 or 127, and both terms of a lane whose sample or previous sample is flagged are left
   out. In the reviewer's model the residue falls to -0.03 (LR) and -0.12 and -0.01 (SR)
   a lane.", "``ref_selftest`` (``pd_hand``), ``*160_agc_step_up``, ``cdr_*160_level_step``"
   "SN-2", "medium", "The added sum is not zero away from the eye (-5.0 against -2.9 a lane at
   -0.3 UI in the sinc model), so the zeros of the S-curve move, and the LR false zeros, where
   ``|pd_sum|`` stays below 45, may move or vanish. The escape tests start on those zeros.",
   "``make sweep`` was run again and the table of zeros and the start codes follow it.",
   "``make sweep``, ``cdr_*_escape``"
   "SN-3", "low", "The first sum started at lane 1, where the second has no term without the
   previous block's last decision, so lane 1 kept its full scale bias (-12.3 at -2 dB).",
   "Both sums start at lane 2.", "``ref_selftest`` (``pd_hand``, exact scale with a random
   carry)"
   "SN-4", "low", "The tap read from the set at the detector input can differ from the one the
   slicer used, because adaptation updates the set in place in between (up to three visits,
   48 LSB at ``mu_fb`` 0).", "The slicer passes the tap it used on with the block.",
   "top-level model comparison on every cycle"
   "SN-5", "low", "In LR the slope of the detector at the eye rises by about 14 percent, so
   the loop gains are not unchanged as the revision stated.", "The amended form has a
   rise of its own (SN-10).", "``*160_cdr_noise_track_*``,
   ``cdr_*160_track_jitter_*``"
   "SN-6", "low", "The revision gave +15.2 a lane at +2 dB. The formula gives +15.5, and with the
   clip the bias before the revision is about +12.3.", "The specification gives the -2 dB
   figure only.", "none"
   "SN-7", "medium", "Wrong decisions at -2 dB in LR (3.2 and 4.7 percent of the slicer's at 2
   and 3 codes rms) leave a residue of +1.6 to +2.1 a lane, about a fifth of the bias before
   and of the other sign, and levels away from linear leave +2.4 to +2.9.", "None in the
   detector. The level step tests measure what it leaves.", "``*160_agc_step_*``,
   ``*16_agc_step_*``"

   "SN-8", "high", "A study of the first form at 160 lanes held the output delay in every
   level-step run but slowed two LR channel bring-ups past 16,384 cycles (18,176 and 18,688)
   and left ``cdr_lr160_agc_bringup_24db_m200`` unlocked, because its zero ``H_1 - H_{-1} =
   (h / 128) * (H_0 - H_2)`` moves with the second postcursor while the FFE holds its preset
   taps.", "The second sum keeps only the main-cursor error, ``g_k = e_{k-1} * a(d_{k-1})``,
   subtracted. The zero is then ``H_1 - H_{-1} = (h / 128) * H_0``, which is today's zero
   whenever the levels match the main cursor. The scale part no longer cancels on every lane
   but has zero mean (173 a block rms at -2 dB in LR).", "``*160_seq_channel_*``,
   ``cdr_lr160_agc_bringup_*``, ``ref_selftest`` (``pd_hand``)"
   "SN-9", "medium", "In LR the second sum is not zero away from the eye, where the main
   cursor is small: in the reviewer's model of the preset taps the false zeros at 2.9 and 5.2
   merge into one stable zero at 10.1 (mean ``c`` 7.3), and new zeros appear at 96.9 and 104.0.
   The escape tests start on the old false zeros.", "``make sweep`` was run again and the
   table of zeros and the escape start codes follow it. Lock stays safe, because every new
   zero reads more closed lanes than ``lock_eye_thr``.", "``make sweep``, ``cdr_*_escape``"
   "SN-10", "low", "The slope at the eye rises by about 11 percent in LR (43.6 against 39.3 per
   code in the model), not the 14 percent of the first form.", "Stated in the
   specification.", "``*160_cdr_noise_track_*``, ``cdr_*160_track_jitter_*``"
   "SN-11", "low", "At +2 dB the rail mask leaves the scale part a mean of +0.44 a lane in LR
   (about 0.3 code of phase) and -0.15 to -0.46 in SR.", "None needed.",
   "``*160_agc_step_up``"

SN-8 to SN-11 come from a second review of the amended form. The first full test run of the
amended form then failed ``sr160_adapt_loop_sr_p200ppm``: from a cursor-only FFE the SR
feedback tap rose to 80, the second sum moved the zero with it, and the learning curve rose
again. The DFE tap of the SR presets (10 to 12) leaves a bias of only about 3 a lane at -2 dB,
so SR has no second sum, and the test passes. ``make sweep`` on the built form gives the LR
zeros 10.0 and 104.6 (stable) and 22.3, 96.5 and 125.3 (unstable), as SN-9 predicted, and SR
zeros as before. The reviewers recomputed and
found to hold: the bias of ``5 * (g - 1) * lambda * h / 128`` a lane (-12.3 at -2 dB, -1,962
at 160 lanes), the zero of each form, that sign-sign adaptation drives the levels to the
main cursor and ``h`` to ``H_1 / H_0``, so both forms and the first sum alone lock at
``H_{-1} = 0`` in steady state, the residue of wrong decisions at -2 dB in LR (+1.5 to +1.9
a lane against -8 to -9 for the first sum alone), a detector noise 1.125 times in variance
in LR, and the range of ``pd_sum`` (at most 182,016 at 160 lanes, within 20 bits).

Review of the eye hold during an AGC follow
-------------------------------------------

With the detector unbiased, a level step in TRACK still closes the eye by the closed count
alone (the outer levels lie 15 to 25 codes off their references at ±2 dB), and the closed
run is then judged on two sides that are the signs of noise, so about half the steps count
a slip and lock falls. The proposal cleared the run classifier's exit side and masked the
closed count into the lock window while the AGC follows in TRACK. One reviewer who had no
part in it worked the cases below, and the proposal was not built.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AF-1", "high", "A follow starts on any step in TRACK, and the idle step needs only the
   cycle mean below ``agc_target - agc_deadband``. The mean over the UI lies 0.3 to 0.9 dB
   below the eye, and a closed eye starves the gate (16 of 214 closed blocks had ``c`` below
   4 in the unit-bench trace), so a loop slipping or parked on a false zero for four cycle
   windows starts a follow by itself. Slips are then forgotten and the closed count masked
   for about 1,300 blocks, and lock is held on a closed eye, which DR-14 forbids.", "Not
   built. A phase odometer over the follow and a bound on the masked blocks were proposed
   and not designed.", "none"
   "AF-2", "high", "A CTRL commit of ``agc_en`` 0, or ``agc_ungated`` 1, during a follow keeps
   ``converging`` set for the rest of TRACK, so the hold never ends.", "Not built.", "none"
   "AF-3", "low", "The registered follow state is still 1 on the first cycle after TRACK.",
   "Not built.", "none"
   "AF-4", "medium", "With 128-block lock windows the windows that end before the first
   follow step still read the eye closed (13 to 47 percent of window phases at +2 dB, and
   both windows before the idle step at -2 dB).", "Not built.", "none"

Review of the level-step revision
---------------------------------

A line level step in TRACK slipped the output with lock high in SR (the first detector
sum's bias through an adapted DFE tap), in LR soon after a re-entry into TRACK (a false slip
stepping the frequency aid before TRACK's GEAR commit flipped), and at 16 lanes left the
link in FAIL (the gain frozen in REACQUIRE, an escape ramp on the level-closed eye). Three
revisions were reviewed by engineers who had no part in them before the RTL was written.
The first gated the aid and the escape on an AGC settling flag, and the second on the
sequencer's trained state. The third, which was built, is in the specification (AGC; Clock
recovery, Detector, Eye runs and cycle slips, False-lock escape; Bring-up sequencer).

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "LS-1", "high", "A hold that starts at the AGC's first step comes too late. After -2 dB the
   first idle step comes 193 to 319 cycles after the step at the reset ``agc_window``, and a
   128-block REACQUIRE window can be judged closed before it and start a ramp.", "The level
   hold also loads on the fall of lock, and a window judged with lock at 1 starts no
   ramp.", "``lr16_agc_steps_*``"
   "LS-2", "high", "The AGC running in REACQUIRE can step the gain on the mean over the UI
   while the loop is parked on a false zero (up to about 1.5 dB in SR), and the level hold
   then delays the escape until it stops, so the ramp meets the eye at the wrong
   gain.", "None. The ramp still finds the eye up to a ratio of about 1.5 dB, and the case
   needs a real slip in TRACK that parks on a false zero (known issue).", "none"
   "LS-3", "high", "The false slip of the LR case is judged before any AGC step, so a hold
   taken from the AGC misses it.", "No slip steps ``f`` while ``cdr_service`` is 1 (TRACK and
   a REACQUIRE entered from it), whatever the gear.", "``lr160_agc_steps_*``"
   "LS-4", "medium", "A settling flag counted in cycle windows leaves gaps inside a gated
   follow and scales with ``agc_window`` up to the whole of ``t_acq``.", "The hold is a count
   of 16 cycle windows from the last gain change or fall of lock, and the specification
   limits ``agc_window`` to 8 and ``agc_deadband`` to 3 in service.", "``lr16_agc_steps_*``"
   "LS-5", "high", "The second sum is blind to the scale only while the feedback tap keeps its
   value. Re-adapted while the gain is off, the tap leaves up to ``5 * g * (1 - g) * H_1`` a
   lane, -9.4 a lane at +2 dB in SR and -19.6 in LR, more than the bias that slipped the SR
   case.", "Adaptation holds while the level hold count is above 0 in service.", "``sr160_agc_steps_*_fb23*``"
   "LS-6", "high", "Blocking the aid in every trained state stops a REACQUIRE after a loss of
   signal from following a line that returns at another frequency.", "The aid is blocked only
   in TRACK and in a REACQUIRE entered from TRACK (``cdr_service``). The SR second sum uses
   ``cdr_scale``, which is 1 in every trained state.", "none (no test returns the line at
   another frequency)"
   "LS-7", "medium", "With the aid blocked in a REACQUIRE entered from TRACK, a change of the
   line's frequency without a loss of signal is not followed.", "Superseded by the slip-train
   rule (AS-1 below).", "``*_freq_step_*``"
   "LS-8", "medium", "The SR second sum in every state makes a cursor-only FFE trained in loop
   mode slip: the DFE tap rises to 80, the levels drift and the zero moves with them.", "SR
   uses the second sum only while ``cdr_scale`` is 1, so training keeps the first sum.",
   "``sr160_adapt_loop_sr_p200ppm``"
   "LS-9", "low", "The load of the hold count was not stated to the cycle.", "It loads on the
   edge after a change of ``vga_code`` or a fall of lock.", "clock-recovery checker"

Review of a detector over the first quarter of the block
--------------------------------------------------------

At ±200 ppm the sampling phase moves 0.032 UI across a 160-lane block. The loop locks the
mean phase of the lanes it sums, the middle of the block, while the adaptation, the AGC
magnitude, the closed count and the learning-curve measure use lanes 0 to 15, which then
sit 0.0145 UI off the lock point and follow the loop's residual jitter. On a scratch copy
the standard deviation of the window mean ``|e|`` of lanes 0 to 15 was 0.32 at -200 ppm on
the 9 dB SR channel against 0.07 for lanes 72 to 87. The proposal summed only the pairs 2
to 41 at 160 lanes and scaled the sum by 4, which brought all 12 channel learning curves
within 2,560 to 12,032 cycles. Its review sent it back, and it was not built.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "QS-1", "high", "The requirements state a detector summed over the block, and the proposal
   ignores lanes 42 to 159.", "Not built. Moving the 16 observation lanes to the middle of
   the block keeps the whole-block sum and removes the offset.", "none"
   "QS-2", "medium", "The detector noise of a block doubles in amplitude, which adds about
   0.0036 UI rms of self-made phase jitter (reviewer's loop model) and slowed LR loop-mode
   adaptation from a cursor-only FFE at 0 ppm from 10,799 to 13,103 cycles.", "Not
   built.", "none"
   "QS-3", "medium", "The LR error-rate comparison cannot see a change of the sampling phase,
   because the floating-point model reads the same samples.", "None (the proposal was not
   built).", "none"

Review of the frequency aid in service
--------------------------------------

A change of the line's frequency in TRACK ended lock, and the REACQUIRE that followed never
locked, because no slip stepped ``f`` in service. Four forms of the aid gate were reviewed in
turn by engineers who had no part in them, each form taking the fixes of the review before
it. The first gated the aid with lock and the level hold, the second with a same-side train
of two slips, the third and fourth added the third-slip rule, the aided flag and its clears.
The fourth is built (specification, Eye runs and cycle slips, False-lock escape).

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "AS-1", "high", "With the aid blocked while the level hold runs, the hold (up to 4,096
   cycles at ``agc_window`` 8) runs in series with the pull-in, and REACQUIRE overruns
   ``t_acq``.", "The aid in service acts on slip trains, not on the hold, so the pull-in starts
   as soon as the acquisition gear has flipped.", "``cdr_*160_service_freq_step``,
   ``*_freq_step_*``"
   "AS-2", "high", "Between the end of the hold and the return of lock, a level step's isolated
   false slip steps ``f`` (the LS-3 case again).", "A slip in service steps ``f`` only with lock
   0 and from the third slip of a same-side train, or on a train that has already stepped
   ``f``.", "``cdr_*32_service_train``, ``*_agc_steps_*``"
   "AS-3", "high", "False slips of one level event need not be single or of random side, and
   two same-side false slips within 1,024 cycles would step ``f``.", "The third-slip rule, and
   a change of ``vga_code`` clears a train that has not stepped ``f``.", "``cdr_*32_service_train``"
   "AS-4", "high", "Clearing every train on a gain change or a ramp start stalls a real pull-in,
   because the AGC steps and ramps start during it, and an overshoot then costs two unaided
   slips.", "A train that has stepped ``f`` (A = 1) continues on either side and survives
   ramp starts, and a gain change clears only its flag.", "``cdr_*160_service_freq_step``"
   "AS-5", "medium", "An aided train can outlive the rise of lock and carry A = 1 into a later
   level event, and aided false slips can chain.", "A is cleared on the rise of lock and on a
   change of ``vga_code``.", "``cdr_*32_service_train``"
   "AS-6", "medium", "Escape ramps that start during an aided tail at ``lock_window`` 7 mask the
   slips they cause, so the train dies.", "In service no ramp starts while a live train has A =
   1 or K = 2.", "clock-recovery checker, ``cdr_*32_service_train``"
   "AS-7", "medium", "A false slip within 1,024 cycles of the last slip of an aided pull-in gets
   one aid step, and recovery then costs about 2,900 cycles.", "None (known issue).", "none"
   "AS-8", "medium", "The AGC in REACQUIRE can step the gain on the mean over the UI while the
   phase rotates, 1.1 to 1.7 dB by reasoning, and a gain step clears an unaided train and delays
   the first aid.", "None. The frequency-step tests pass with the AGC on (known issue).", "``*_freq_step_*``"
   "AS-9", "medium", "A change of 500 ppm (+200 to -300 ppm) crosses the eye in under two
   blocks, and the classifier was argued only to 300 ppm.", "None, not tested (known
   issue).", "none"
   "AS-10", "low", "The rule was not stated to the cycle (age limit, the state a comparison
   reads, which lock, a clear and a slip on one edge).", "Stated in the specification: the
   slips may be at most 1,023 cycles apart, comparisons read the state before the slip's update,
   lock is the register, and an updating slip wins over a clear.", "clock-recovery checker"

Review of the observation lanes
-------------------------------

At ±200 ppm the lanes at the edges of a 160-lane block sample up to about 0.0144 UI off the
loop's lock point in the middle of the block. The revision moved the AGC measure, the closed
count, the adaptation and the SNR meter to 16 lanes in the middle of the block. One reviewer
worked it, and the full form was built and measured. Moving the AGC measure and the closed
count changed the gain the AGC state reaches, and ``cdr_lr160_agc_bringup_24db_m200``, which
passes on the earlier tree, no longer locked with two of five seeds. Only the adaptation's
correlation was therefore moved (specification, Block stream, Observation lanes).

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "OL-1", "high", "The learning curves that missed failed on the measure. Lanes 0 to 15 swing
   with the jitter (window standard deviation 0.32 against 0.07 for lanes 72 to 87 on the SR
   9 dB channel at -200 ppm), and moving the curve's own lanes to the middle would pass them
   whether or not the engine improved.", "The curve is judged over every lane of the block, which
   no lane choice of the engine favours. Lanes 0 to 15 and the observation lanes are still
   printed.", "``*160_seq_channel_*``, ``*160_adapt_loop_*``"
   "OL-2", "medium", "The block edges still sample off the lock point, and the monitors and the
   engine would describe different phases.", "Stated in the specification. The AGC measure,
   the closed count, the SNR meter and the histogram keep lanes at the start of the block.", "none"
   "OL-3", "medium", "Checkers, the reference model and the unit benches read lanes 0 to 15,
   and the offset cannot be a plain package constant.", "A package function of ``LANES``, which
   the reference model computes for itself, and benches of the adaptation at 16 and 160
   lanes.", "``adapt_*160*``, ``adapt_lr16*``"
   "OL-4", "low", "The adaptation window's size assumed a regressor from lane 0.", "The window
   is sized from the first observation lane.", "``adapt_*``"
   "OL-5", "low", "At 32 and 160 lanes the observation lanes always come from the same 16
   slices, so they sit at the lock point only without slice timing skew.", "Stated in the
   specification.", "none"

Review of the level catch-up
----------------------------

In LR at 160 lanes, repeated steps of +2, -2, +2 and -2 dB 3,000 cycles apart slipped the
output after the second +2 dB step in 3 of 32 runs. The traces showed the cause: the follow of
the step before ends with the signal about 0.5 dB off the levels, which the level hold keeps
from adapting, so the +2 dB step puts the signal at 1.33 times the references. The +3 to +1
transition then lands on the outer threshold, 7.7 percent of the decisions are wrong, and the
second detector sum, which cancels the scale only for right decisions, is biased by about
-1,750 a block with no zero from 0.3 to 0.7 UI. Masking the clipped ADC lanes removed about 40
percent of the bias and no zero returned. A coast of the loop while the eye is closed passed
the 32 runs but lost lock in ``lr160_agc_step_up`` under 0.1 UI of jitter. The levels now
catch up inside the hold (specification, False-lock escape). One reviewer worked it.

.. csv-table::
   :header: "id", "severity", "failing case", "fix", "covered by"
   :widths: 7 8 35 30 20

   "LC-1", "high", "The catch-up runs only from the end of the follow until the hold ends, at
   most about 950 cycles. A follow that ends 400 cycles or less before a +2 dB step leaves the
   step at a scale of 1.31 or more by the reviewer's model, beyond the detector's range.", "None
   (known issue). A catch-up count of its own from the end of the follow was proposed and not
   built.", "``lr160_agc_steps_*``"
   "LC-2", "medium", "A follow that ends in REACQUIRE, where ``adapt_run`` is 0, gets no
   catch-up, and lock fell in about 40 percent of the steps of the 3,000-cycle runs.", "None
   (known issue).", "none"
   "LC-3", "medium", "Starting from matched levels, the -2 dB steps of the repeated-step runs
   have more blocks above 20 wrong symbols. On the built tree the 32 LR 160-lane runs give
   3,407 against 355 (worst 98 against 29), 2,616 of them in the two runs of seed 9, where the
   last step comes 68 cycles after a return to TRACK and lock is down for 2,048 and 3,072
   cycles.", "None (known issue). No check that passes is broken, and the single -2 dB step is
   a listed failure.", "``lr160_agc_steps_*`` (reported)"
   "LC-4", "low", "With the step cut to ``mu_level - 2`` floored at 0, a ``mu_level`` of 2
   adapts at the largest step.", "The catch-up step is never larger than ``mu_level`` 2 allows
   (``mu_level`` 3 gives 2, below 3 it is unchanged).", "reference model"
   "LC-5", "low", "With ``agc_ungated`` set, or ``agc_en`` cleared during a follow,
   ``converging`` stays 1 and the catch-up never acts.", "None (the earlier behaviour).", "none"
   "LC-6", "medium", "The reference model was changed with the RTL, and nothing showed a
   catch-up write.", "A cover point of a level write inside the catch-up, and a checker
   assertion that no tap or feedback tap is written in it.", "``c_adapt_level_catchup``"
