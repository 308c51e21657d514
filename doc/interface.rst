Staghorn-PAM4RX interface specification
========================================

Staghorn-PAM4RX is the receive DSP of one 106.25 Gb/s PAM4 lane (53.125 GBd). Every DSP
cycle it takes one block of ``LANES`` ADC samples, trims them, equalizes them with a
feed-forward equalizer, detects symbols with a speculative 1-tap DFE (SR) or a 4-state
sliding-block MLSE (LR), recovers the clock from the decisions and delivers Gray-decoded
bits. ``LANES`` is 160 in the product, must be a multiple of 16, and is 16 or 32 in most
simulations and in the layout runs. The DSP clock is 332.03 MHz, the recovered clock. The
configuration port is APB4 on its own 200 MHz clock.

Two variants are built from one source tree:

* LR: 24-tap FFE (``NT`` = 24), MLSE on a 1 + alpha D target, per-symbol reliability flag.
* SR: 8-tap FFE (``NT`` = 8), 1-tap DFE, no MLSE and no reliability port.

This document is the reference for the RTL, the transaction-level reference model and the
tests. Where they disagree, this document decides which is fixed. Widths and constants
named here are defined once in ``rtl/pkg/stg_pkg.sv``.

Conventions
-----------

* Signed values are two's complement.
* ``x >>> n`` is an arithmetic shift right, which rounds towards minus infinity.
* ``satN(x)`` clamps ``x`` to the N-bit signed range, ``[-2^(N-1), 2^(N-1)-1]``.
* Level index ``d`` is 0, 1, 2, 3 for the levels -3, -1, +1, +3. ``a(d)`` is the nominal
  symbol value -3, -1, +1, +3.
* A block is the set of ``LANES`` symbols of one DSP cycle. Lane 0 is the earliest symbol.
* "Set" means one of the two DSP-side configuration sets, S0 and S1, described in
  `Commits`_.

Ports
-----

Both tops have the same ports except ``rx_reliability``, which only the LR top has.

.. list-table:: Ports of ``stg_pam4rx_lr`` and ``stg_pam4rx_sr``
   :header-rows: 1

   * - port
     - dir
     - width
     - domain
     - reset value and meaning
   * - ``clk_dsp``
     - in
     - 1
     - 
     - DSP clock, 332.03 MHz
   * - ``rst_dsp_n``
     - in
     - 1
     - clk_dsp
     - synchronous reset, active low
   * - ``pclk``
     - in
     - 1
     - 
     - configuration clock, 200 MHz, may stop
   * - ``presetn``
     - in
     - 1
     - pclk
     - synchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - pclk
     - byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - pclk
     - APB4
   * - ``pwdata``
     - in
     - 32
     - pclk
     - 
   * - ``pstrb``
     - in
     - 4
     - pclk
     - byte strobes of a write
   * - ``pprot``
     - in
     - 3
     - pclk
     - accepted and ignored
   * - ``prdata``
     - out
     - 32
     - pclk
     - read data in the access phase of a read, 0 otherwise
   * - ``pready``
     - out
     - 1
     - pclk
     - always 1, no wait states
   * - ``pslverr``
     - out
     - 1
     - pclk
     - valid in the access phase, 0 otherwise
   * - ``irq``
     - out
     - 1
     - pclk
     - 0; level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
   * - ``adc_data``
     - in
     - 7 x LANES
     - clk_dsp
     - lane i at bits ``[7i+6:7i]``
   * - ``adc_slice``
     - in
     - 5
     - clk_dsp
     - ADC slice of lane 0; lane i came from slice ``(adc_slice + i) mod 32``
   * - ``adc_valid``
     - in
     - 1
     - clk_dsp
     - the block is valid
   * - ``pi_code``
     - out
     - 7
     - clk_dsp
     - 0; phase interpolator code, 128 steps per UI, a larger code samples later
   * - ``vga_code``
     - out
     - 6
     - clk_dsp
     - 32; VGA gain code, a larger code is more gain. The front end must apply a new code
       to the block captured on the edge after the change at the latest (see `AGC`_)
   * - ``ctle_code``
     - out
     - 4
     - clk_dsp
     - 8; the ``ctle_code`` field of the working set, registered, so it changes on the
       edge after a flip
   * - ``rx_data``
     - out
     - 2 x LANES
     - clk_dsp
     - 0; symbol of output lane j at bits ``[2j+1:2j]``, 0 when ``rx_valid`` is low
   * - ``rx_valid``
     - out
     - 1
     - clk_dsp
     - 0
   * - ``rx_reliability``
     - out
     - LANES
     - clk_dsp
     - 0; LR only, bit j = 1 marks output lane j unreliable, 0 when ``rx_valid`` is low

The tops take the parameter ``LANES`` (default 160). The core ``stg_pam4rx_core`` takes
``LANES`` and ``VARIANT``.

Clocks and resets
-----------------

There are two clock domains, DSP (``clk_dsp``, ``rst_dsp_n``) and configuration
(``pclk``, ``presetn``). Both resets are synchronous and may be asserted alone, at any
time and for any length, including one cycle. ``pclk`` may stop at any time while
``clk_dsp`` runs. Only the synchronizer cells sample signals of the other domain, through
two flip-flops (``SYNC_STAGES`` = 2). Multi-bit data crosses only while a handshake holds
it stable.

``pclk`` may run at any frequency up to that of ``clk_dsp`` (Tp at least Td), and it may
stop. The product runs 200 MHz against 332.03 MHz. The upper end is set by the
synchronizers. Their two stages, and the proof model of a first stage that resolves at most
one edge late, are taken for the period of ``clk_dsp``, and a faster ``pclk`` would give
the configuration side's synchronizers less time to resolve. The crossing paths, which the
timing constraints bound to one DSP period, would allow up to twice the frequency of
``clk_dsp``. The control tests run at both ends of the range, with ``pclk`` at the
frequency of ``clk_dsp`` and at one sixteenth of it.

A reset of the DSP domain alone:

* returns the datapath, the loops, the sequencer, both DSP-side sets (to the defaults of
  the register map) and the working tag (0) to their reset state;
* holds ``rx_valid`` low and ignores ADC blocks while ``rst_dsp_n`` is low;
* holds ``pi_code`` at 0, ``vga_code`` at 32 and ``ctle_code`` at the default 8;
* lowers ``dsp_ready`` and, after the reset, runs the DSP in-reset flag handshake
  (below). The configuration side marks no bank active and answers COMMIT, CMD and
  HIST_ADDR writes with PSLVERR until it is ready again. A request already raised stays
  raised, and the DSP side answers it as not served (a commit ends ABORTED) once it is
  ready again. The banks and the control shadow keep their contents, so software
  recommits a bank after the reset.

A reset of the configuration domain alone:

* returns the banks, the control shadow, IRQ_STATUS, IRQ_ENABLE, the snapshot registers
  and the commit status to their defaults;
* lowers every request and, after the reset, runs the APB in-reset flag handshake. The
  DSP side cancels every software commit that has not flipped, finishes the drain of one
  that has flipped without acknowledging it, and only then acknowledges the flag. Traffic
  continues on the working set.

In-reset flag handshakes
~~~~~~~~~~~~~~~~~~~~~~~~

Each domain tells the other of its resets with an in-reset flag, and every request that
crosses from the configuration side is a four-phase level handshake whose outcome the DSP
side decides. Together they end every request exactly once, served with its own
acknowledge or answered as not served, for any number and timing of resets of either side.

The flip-flops of both domains reset synchronously. A reset that its synchronizer asserts
asynchronously therefore takes effect on the next edge of the domain's own clock, and while
``pclk`` is stopped the configuration side is frozen, which the handshakes treat as a slow
clock.

.. list-table:: Flag signals
   :header-rows: 1

   * - signal
     - register of
     - reset
     - rule
   * - ``dsp_rst_flag``
     - DSP side
     - 0
     - flag bit of the DSP flag state (below)
   * - ``dsp_ready``
     - DSP side
     - 0
     - ready bit of the DSP flag state
   * - ``dsp_rst_seen``
     - configuration side
     - 0
     - follows the synchronized ``dsp_rst_flag``
   * - ``apb_rst_flag``
     - configuration side
     - 0
     - flag bit of the APB flag state
   * - ``apb_rst_seen``
     - DSP side
     - 0
     - set when the synchronized ``apb_rst_flag`` is 1, no software commit is in progress
       and every request receiver has its acknowledge low and sees its request low;
       cleared when the synchronized flag is 0

Each side runs the same flag state for its own reset and raises its flag twice. The first
raise (FLUSH) absorbs a seen that the other side raised for a flag of an earlier reset, and
only the second (RAISED) can end the handshake. The state is three flip-flops whose bits
are the flag, the round and the ready bit, so both crossing levels are flip-flop outputs.
The other three codes never occur.

.. list-table:: Flag states of the side that was reset
   :header-rows: 1

   * - state
     - flag, round, ready
     - next state
   * - WAIT
     - 0, 0, 0
     - FLUSH when the synchronized seen is 0
   * - FLUSH
     - 1, 0, 0
     - REWAIT when the synchronized seen is 1
   * - REWAIT
     - 0, 1, 0
     - RAISED when the synchronized seen is 0
   * - RAISED
     - 1, 1, 0
     - DONE when the synchronized seen is 1
   * - DONE
     - 0, 1, 1
     - WAIT on the next reset
   * - any
     - 0, 0, 0
     - WAIT while the side is in reset

The synchronizer that brings the other side's seen into the flag state resets to 1, so
that it shows 0 only once it holds a real sample taken after the reset. The synchronizers
of the two flags and of ``dsp_ready`` reset to 0.

A seen is fresh when it was raised on a sample of the flag taken after the last reset of
the flag's side. RAISED ends only on a fresh seen, which may be the one raised for the
FLUSH flag. The number of raises follows from the synchronizers. Samples taken before a
reset can set at most three levels of the seen after it (two synchronizer stages and the
seen register, with a first stage that resolves at most one edge late), and the flag state
needs four levels to reach DONE, so the last of them is fresh. This holds for
``SYNC_STAGES`` = 2 only. stg_apb_regs and stg_commit_ctrl stop the elaboration for any
other value.

When DONE is reached on the seen of the FLUSH flag, samples of the REWAIT and RAISED flags
are still crossing, and the seen falls, rises and falls once more. How many such samples
cross depends on the clock ratio. COMMIT_STATUS.ready can therefore fall once after its
first rise before it stays high, after a reset of either side. Software must retry a
COMMIT, CMD or HIST_ADDR write refused with PSLVERR once it has read COMMIT_STATUS.ready as
1 again. The DSP side's ready after an APB reset is high between the two raises, falls with
each of them, and can fall once more after DONE. It serves nothing between the raises,
because no request can be raised before the APB flag state is DONE.

The configuration side learns of a DSP reset first from ``dsp_ready``, which falls on the
reset edge, and then from the flag, which the DSP side raises however short the reset was
and whether or not ``pclk`` runs. ``active_valid`` is cleared on every ``pclk`` edge at
which the synchronized ``dsp_ready`` is 0, also when a commit answer is taken on that
edge. A DONE commit answer can only be taken after ``dsp_ready`` has been sampled high,
because the acknowledge rises later than it, so the clear never hides a commit of the new
DSP state. The DSP side learns of an APB reset first from the fall of the requests, which
cancels every software commit that has not flipped (see `Commits`_), and then from the
flag.

The configuration side is ready when its flag state is DONE, the synchronized
``dsp_ready`` is 1, and the synchronized ``dsp_rst_flag``, ``dsp_rst_seen`` and the
synchronized ``apb_rst_seen`` are all 0. COMMIT_STATUS.ready shows this. Ready gates only
the start of a request (commit, command, histogram read, event clear). The DSP side is
ready when its flag state is DONE, the synchronized ``apb_rst_flag`` is 0 and
``apb_rst_seen`` is 0. Its receivers serve requests only while it is ready, and decide on
the first edge at which its flag state is DONE, whatever the APB flag. Because the
configuration side waits for ``dsp_ready``, the DSP flag state always reaches DONE first.
For up to ``SYNC_STAGES`` + 1 ``pclk`` edges after a DSP reset the configuration side
cannot know of it and may still start a request. Such a request is answered as not
served.

No port accepts a transfer while the logic behind it is in reset: while ``rst_dsp_n`` is
low no ADC block is taken in, and while ``presetn`` is low the APB slave ignores accesses
(``pready`` stays 1, ``prdata`` and ``pslverr`` are 0, no register changes). An APB access
in the first ``pclk`` cycle after ``presetn`` rises is served normally, except that COMMIT,
CMD and HIST_ADDR writes return PSLVERR until the configuration side is ready (see
`Latency bounds`_).

Request handshake
~~~~~~~~~~~~~~~~~

Request, acknowledge and the data they carry cross as levels. Data sent with a request is
stable from the rise of the request until the sender has taken the answer. Every value
returned with an acknowledge (served bit, commit result, snapshot, histogram count)
changes only on the edge that raises an acknowledge and is kept through ``rst_dsp_n``.
These registers hold no control state and are not reset, so a sample taken while a DSP
reset lowers the acknowledge is never torn. The sender takes the answer when the
synchronized acknowledge has been high on two edges and reads the result on the second.

.. list-table:: Request sender (configuration side)
   :header-rows: 1

   * - state
     - request
     - event
     - next state
   * - IDLE
     - 0
     - a write starts the request while ready and with the synchronized acknowledge 0;
       otherwise the write returns PSLVERR
     - REQUEST
   * - REQUEST
     - 1
     - acknowledge high on two edges: the answer and its result are taken
     - RELEASE
   * - RELEASE
     - 0
     - synchronized acknowledge 0
     - IDLE
   * - any
     - 0
     - ``presetn`` low: the request and its answer are forgotten
     - IDLE

The sender never lowers a raised request before its answer except by its own reset. In
particular neither a DSP reset nor a drop of ready withdraws it. The request is busy in
REQUEST and RELEASE, and in IDLE while the synchronized acknowledge is high, as it is for a
few ``pclk`` edges after ``presetn`` low forgot a request whose answer is still crossing
(see `Commits`_). An event clear has no write of its own to refuse, so it waits in its
pending bit until the sender can start.

.. list-table:: Request receiver (DSP side)
   :header-rows: 1

   * - state
     - acknowledge
     - event
     - next state
   * - WAIT
     - 0
     - first edge at which the DSP flag state is DONE: request high
     - REFUSE
   * - WAIT
     - 0
     - first edge at which the DSP flag state is DONE: request low
     - IDLE
   * - IDLE
     - 0
     - request high on two edges while ready
     - PENDING
   * - PENDING
     - 0
     - the logic behind the port serves the request while ready
     - ANSWER
   * - PENDING
     - 0
     - request low (its sender was reset)
     - IDLE
   * - ANSWER
     - 1, served
     - request low
     - IDLE
   * - REFUSE
     - 1, not served
     - request low
     - IDLE
   * - any
     - 0
     - ``rst_dsp_n`` low
     - WAIT

A request that is high when the DSP flag state first reaches DONE after a DSP reset may have
been raised before that reset, so it is refused whatever its age. The configuration side
changes a request only on an answer or on its own reset. By the edge at which it answers
the second raise of the DSP flag it has sampled ``dsp_ready`` low and every acknowledge of
the old DSP state low, so it changes no request after that until the new DSP state
answers. A receiver that decides when the DSP flag state first reaches DONE therefore
decides on the request that the configuration side holds. A receiver in PENDING that stops
being ready serves nothing and waits for the request to fall. A command is served in its
PENDING cycle, so a command whose request falls in that cycle (its sender was reset) is
served without an answer. The commit receiver refuses with result ABORTED. The event clear
receivers return no served bit, because a refused clear follows a DSP reset that has
already cleared the sticky event. A request still in a synchronizer from before an APB
reset is also refused there, and every stage of its synchronizer and its acknowledge are
low before ``apb_rst_seen`` rises on a fresh sample of the APB flag.

A command answered as not served sets its bit in CMD_STATUS[20:16], and a histogram read
answered as not served sets HIST_DATA[30]. A not-served answer ends the request (busy
falls, HIST_DATA[31] is set with [30]) and leaves the snapshot registers, CMD_STATUS[8]
and HIST_DATA[15:0] unchanged. A request that is refused at its write (busy or not ready)
returns PSLVERR.

Outcome of a request under resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phases of a request are: raised (the request is high and the DSP side has not seen it),
crossing (the request is in the DSP side's synchronizer or receiver, not yet served), served
(the acknowledge is high and the configuration side has not taken it) and acknowledge
crossing (the configuration side has taken the answer, and the request or the acknowledge
is still high).

.. list-table:: Outcome seen by software
   :header-rows: 1

   * - reset
     - phase
     - outcome
   * - DSP
     - raised or crossing
     - refused when the DSP side is ready again: not served (commit ABORTED)
   * - DSP
     - served
     - served if the configuration side took the acknowledge before it fell, otherwise
       refused after the reset. A served request whose DSP side was then reset has lost
       its effect with the rest of the DSP state (a DONE commit leaves ``active_valid``
       at 0)
   * - DSP
     - acknowledge crossing
     - served. A next request started before ``dsp_ready`` has been sampled low is
       refused
   * - APB
     - raised or crossing
     - forgotten by the configuration side. The DSP side serves it at most once, only while
       it is still in its synchronizer, with its effect registered at most ``SYNC_STAGES``
       + 2 DSP edges after the reset. A software commit that has not flipped is
       cancelled
   * - APB
     - served or acknowledge crossing
     - forgotten. The acknowledge falls when the DSP side sees the request low, before
       ``apb_rst_seen`` rises on a fresh sample, so no stale acknowledge reaches the next
       request
   * - both
     - any
     - as for an APB reset, and the DSP side serves nothing

Every answer taken by the configuration side was raised for the request it holds, and no
request is served twice. Two resets of one side that come close together are answered as
one when the second comes before the flag has been answered, and as two otherwise. Either
is harmless, because a flag state reaches DONE, and its receivers decide, only on a fresh
seen.

Latency bounds
~~~~~~~~~~~~~~

A level set on one side is answered by the other within four edges of the answering clock
(up to three to cross the synchronizer and one to register the answer). ``Tp`` and ``Td``
are the longest intervals between two edges of ``pclk`` and of ``clk_dsp``. The bounds
hold while no further reset arrives and count from the release of the reset to the last
rise of the ready bit. When the resets of both sides overlap, each bound counts from the
later release.

.. list-table::
   :header-rows: 1

   * - interval
     - bound
     - at 200 MHz and 332.03 MHz
   * - command written to its answer taken, no reset
     - 6 Td + 5 Tp
     - 43 ns
   * - command written to busy low, no reset
     - 10 Td + 8 Tp
     - 70 ns
   * - DSP reset released to DSP side ready
     - 15 Td + 12 Tp
     - 105 ns
   * - DSP reset released to DSP side ready, seen still high from an earlier reset
     - 16 Td + 16 Tp
     - 128 ns
   * - DSP reset released to configuration side ready, seen still high
     - 16 Td + 20 Tp
     - 148 ns
   * - DSP reset released to the answer of a request raised before it
     - 17 Td + 21 Tp
     - 156 ns
   * - APB reset released to both sides ready, a flipped commit draining
     - 48 Td + 19 Tp
     - 240 ns
   * - APB reset released to both sides ready, seen still high from an earlier reset
     - 20 Td + 20 Tp
     - 160 ns

A commit adds its own service time (grant, ``COPY_WAIT``, the epoch boundary and
``DRAIN_CYCLES``) to the first row. Resets that keep arriving delay every bound, and no
request then ends until they stop, but none is lost or answered twice.

Proof obligations
~~~~~~~~~~~~~~~~~

The ``regs_cdc`` proof states the following properties on two free clocks with free
resets. In the proof only, the first stage of every synchronizer may keep the old value of
a bit for one more edge on an edge at which its input has changed. An observer that only
the formal tool can build counts the rises of each request (its id), records on the DSP
side the id of every request served and of every acknowledge raised, and keeps a served
mark per id that no reset clears. It marks a commit served when it flips, and a command or
histogram read when its receiver serves it. A second observer marks each seen level as
fresh or not by carrying a bit with every flag sample through both synchronizers.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - no stale acknowledge
     - every answer the configuration side takes was raised by the receiver while the
       request with the same id was high
   * - served answer
     - an answer taken as served (commit DONE) has an id that the DSP side has served
   * - not-served answer
     - an answer taken as not served (commit ABORTED) has an id that the DSP side has not
       served since its last reset
   * - answer data
     - the data taken with a served answer is the data raised with that acknowledge
   * - no duplicate
     - the DSP side serves each id at most once, and the configuration side takes at most
       one answer for each id
   * - no loss
     - a request is answered, or its sender is reset, before the next request of the same
       port is raised
   * - none served in reset
     - the DSP side serves only while ``rst_dsp_n`` is high and it is ready, refuses only
       while its flag state is DONE, and registers the effect of a request whose sender
       was reset at most ``SYNC_STAGES`` + 2 DSP edges after that reset
   * - own flag answered
     - each flag state leaves RAISED for DONE only on a fresh seen
   * - quiet at the APB seen
     - when ``apb_rst_seen`` rises on a fresh sample and no request has been raised since
       the last APB reset, every stage of every request synchronizer and every
       acknowledge is low
   * - active bank
     - once the synchronized ``dsp_ready`` has been 0, ``active_valid`` rises only on a
       DONE answer raised after the DSP reset
   * - progress
     - with each clock rising at least once in every R global steps (an assumption of this
       property only) and no reset after a release, both sides are ready within
       (48 + 19) R steps, and every raised request is answered within the bounds above
       expressed in R-step intervals

The properties other than progress are safety properties and are proved by ``abc pdr``,
not bounded. Own flag answered and quiet at the APB seen are proved in a task of their own
(``regs_cdc_fresh``).

Cover statements must reach, on each side, WAIT with the seen still high, FLUSH ended by a
seen that is not fresh, DONE on the seen raised for the FLUSH flag, and the seen rising
again after the side was ready with no reset in between. They must also reach a refusal, a
request served after a DSP reset, a commit answer taken within ``SYNC_STAGES`` + 1
``pclk`` edges after a DSP reset, a torn sample of a multi-bit crossing, and the
configuration side ready while the DSP side is not.

Block stream
------------

The input register captures ``adc_data``, ``adc_slice`` and ``adc_valid`` on every
``clk_dsp`` edge. A block with ``adc_valid`` low has all its samples replaced by zero at
the input register. The input register also attaches the set tag: every block captured on
or after the edge of a flip carries the new working tag, every earlier block the old one.
The tag travels with the block to the output and never changes on the way. Every stage
reads its configuration from the set named by the tag of the block it is processing, so
each block is processed end to end with one set, and all stages switch on the same block.

The pipeline never stalls. A stage whose output block draws on neighbouring blocks marks
it valid only if every block it drew on was valid:

.. list-table:: Valid rule per stage (b is the block index)
   :header-rows: 1

   * - stage
     - output block b is valid when
   * - input register
     - ``adc_valid`` of block b
   * - trim
     - input block b is valid
   * - FFE
     - trimmed blocks b - B .. b + B are all valid, B = ceil((NT - 1) / LANES)
   * - slicer
     - FFE blocks b - 1 and b are valid
   * - MLSE
     - FFE blocks b - 1, b and b + 1 are valid
   * - decode
     - the selected source block b is valid and, with precoding on, the source that block
       b - 1 selected by its own set was valid for block b - 1

Carries that cross a block boundary restart as follows when the previous block is
invalid: the DFE decision carry restarts at level index 0, the precoding carry at level
index 0 and the reliability carry at 0. The clock recovery, the offset tracking, the AGC,
the adaptation engine and the monitors take in only valid blocks.

Observation lanes
~~~~~~~~~~~~~~~~~

The adaptation engine correlates over the 16 observation lanes of a block, lanes
``OBS_FIRST`` to ``OBS_FIRST + 15`` with ``OBS_FIRST = LANES / 2 - 8``. These are lanes 0
to 15 at 16 lanes, 8 to 23 at 32 lanes and 72 to 87 at 160 lanes. The detector is summed
over the whole block, and the loop therefore locks the phase of the middle of the block,
where the observation lanes lie. At ±200 ppm the 16 lanes at either edge of a 160-lane
block sample on average 0.0144 UI off that point. The AGC measure, the closed count, the
SNR meter and the histogram read lanes at the start of the block (lanes 0 to 15, and 0 and
1 for the histogram), where their thresholds were set. At 32 and 160 lanes every block
starts on the same slice, so the observation lanes always come from slices ``adc_slice +
8`` to ``adc_slice + 23``, and their mean phase is that of the loop only while the slices
have no timing skew.

Latency
-------

Latency is counted in register stages from the ``adc_data`` pins to the ``rx_data`` pins:
a block applied before edge n appears on ``rx_data`` after edge n + L - 1. It is fixed
and equal in every mode of a variant (every cursor position, tap count, precoding and
order option, and MLSE on or off in LR).

.. list-table:: Latency in DSP cycles
   :header-rows: 1

   * - stage
     - LR
     - SR
   * - input register
     - 1
     - 1
   * - trim
     - 2
     - 2
   * - FFE, B blocks of lookahead plus the pipeline
     - B + 4
     - B + 3
   * - slicer (the LR slicer runs in parallel with the MLSE)
     - \(3)
     - 3
   * - MLSE, including one block of lookahead
     - 12
     - 
   * - decode and output register
     - 2
     - 2
   * - data latency at LANES = 160 and 32 (B = 1)
     - 22
     - 12
   * - data latency at LANES = 16 (B = 2 for LR, 1 for SR)
     - 23
     - 12
   * - loop latency, ``adc_data`` to ``pi_code``, at LANES = 160 and 32
     - 16
     - 15
   * - loop latency at LANES = 16
     - 17
     - 15

The loop latency is input 1 + trim 2 + FFE + slicer 3 + detector 3 + loop filter 1 +
output register 1. The limits of the specification are 28 cycles (LR) and 14 cycles (SR)
for the data and 20 cycles for the loop.

Input trim
----------

Lane i of a block uses slice ``s = (adc_slice + i) mod 32`` and the slice's gain
``g[s]`` (``trim_gain``, 8 bits unsigned, 128 = 1.0) and applied offset ``o[s]``
(12 bits signed, 1/16 LSB):

.. code-block:: text

   d   = (x << 4) - o[s]                       13 bits signed
   c   = d * g[s]                              2^-11 LSB
   x_t = sat8((c + 2^10) >>> 11)               trimmed sample, 8 bits signed

Offset tracking keeps one accumulator ``acc[s]`` per slice (24 bits signed, 2^-16 LSB,
reset 0). ``o[s] = acc[s] >>> 12``. When the block is valid and ``ofs_track_en`` of its
set is 1, every slice that appears in the block moves by the sum of its own trimmed
samples:

.. code-block:: text

   sum[s] = sum of x_t over the lanes of slice s in the block
   acc[s] = sat24(acc[s] + (sum[s] << (16 - ofs_mu)))

The update from block b is used by block b + 3 and later. Tracking the mean rather than
the sign moves an offset that sits inside the inner eye.

The AGC and signal detect share one magnitude measure. Each cycle, ``m`` is the sum of
``|x_t|`` over lanes 0 to 15 of the trimmed block (0 for an invalid block,
``|-128|`` = 128). The cycle window is ``2^agc_window`` cycles long, counted by a window
counter that restarts at the end of each window. ``agc_window`` is read from the set of the
block at the end of the window. At the end of the window
``mean = min(255, M >> (agc_window + 4))``, where M is the sum of ``m`` over the window.
Signal detect is set if ``mean >= sd_assert`` and cleared if ``mean < sd_deassert``,
otherwise it holds, and when both conditions hold, set wins. It resets to 0. Its falling
edge is the loss-of-signal event.

The window counter advances once per cycle with the block at the trim output and starts
at 0 on the first cycle after the DSP reset. A window ends on the cycle the counter is at
least ``2^agc_window - 1``, which also covers a window length reduced by a commit. On the
cycle it holds a window's last block, ``M`` includes that block's ``m``, and
``vga_code`` and signal detect take their new values on the next edge. A block captured on
input edge n that ends a window therefore changes ``vga_code`` after edge n + 3.

AGC
~~~

The mean of ``|x_t|`` over the UI lies 0.3 to 0.9 dB below its value at the eye on the
channels of the specification, so a gain set while the phase drifts is too high once the
loop locks. The AGC therefore measures at the eye. It adds a block's ``m`` to a gated
window only when the block two before it read an open eye at the clock-recovery detector,
and it uses the cycle window's mean only where that mean decides by itself or the gate
lets nothing through.

``m`` is delayed with the block's valid and tag by ``D_g = L - 8`` cycles, where L is the
loop latency of `Latency`_ (8 in LR at 32 and 160 lanes, 9 in LR at 16 lanes, 7 in SR). The
delayed ``m`` of block n then meets the closed count ``c`` of block n - 2 at the detector's
stage-3 input, where the eye state and the slip classifier take it in (`Detector`_, at
the ``eye_thr`` of block n - 2's set). The closed count of block n - 1 reaches that input
one cycle later and that of block n two cycles later. The fields of the gated path (``agc_en``,
``agc_ungated``, ``agc_window``, ``agc_target``, ``agc_deadband`` and ``sd_deassert``) are
read from the set of the delayed tag. Block n enters the gated window on that cycle when
all of these hold:

* its delayed valid is 1 and block n - 2 is valid at the detector;
* ``c`` of block n - 2 is below ``AGC_GATE_CLOSED`` = 4;
* ``m > 16 * sd_deassert``, so that a block without signal never enters;
* ``agc_ungated`` is 0;
* the skip count is 0.

The gated window is ``2^G`` blocks long, with ``G = max(agc_window - 2, 0)`` while the
input ``agc_fast`` is 1 and ``G = agc_window`` otherwise. It ends on the cycle a block
enters with at least ``2^G - 1`` blocks already in it, and its mean is
``mean_g = min(255, Mg >> (G + 4))``, where ``Mg`` is the sum of ``m`` over its blocks
with the last one. A gated window that ends with more than ``2^G`` blocks, because a
commit or the rise of ``agc_fast`` shortened it, ends without a step. The gated sum and
count restart after a gated window ends, after every step other than an idle step, on the
loss-of-signal event, and on every cycle on which ``agc_ungated`` of the delayed tag's set
is 1. Gated windows keep filling while ``agc_run`` is 0.

The AGC holds two state bits, ``converging`` and ``rising``. ``converging`` resets to 1
and is set by every step. It is cleared by a gated window that ends with exactly ``2^G``
blocks, with ``agc_en`` and ``agc_run`` at 1, and does not step, and on the first cycle of
``agc_track`` at 1 unless that cycle steps. Like every clear it takes effect on the next
edge, so a window that ends on that first cycle is judged with the ``converging`` the AGC
state left, and TRACK has the wide band from its second cycle whatever the AGC state left. ``rising`` resets to 0, is set by every step up and is
cleared by every step down. The band is ``B = 2 * agc_deadband`` while ``agc_track`` is 1
and ``converging`` is 0, and ``B = agc_deadband`` otherwise, each with the
``agc_deadband`` of the window that is judged. The AGC follows while ``converging`` is 1
and ``agc_track`` is 1 on this cycle and the one before, that is, from a step in TRACK or
REACQUIRE until a gated window holds.

In TRACK the gain therefore holds until the level leaves ``agc_target ± 2 *
agc_deadband``. It then steps until it reaches the lowest gain whose gated mean reads above
the target: a move up ends on the first window that reads ``agc_target + 1`` or more, and
a move down ends with one step up after the first window that reads ``agc_target`` or
less. The gain then holds with the wide band again. Because the means are truncated, the
band of a mean is centred on ``agc_target + 1/2``, so the end lies half a code or more
above the centre. We end there because the noise enters after the VGA, where one step of
0.25 dB is worth about 1.5 times in symbol errors near 1e-3, and a window read one step
early would otherwise stop a move below the centre about one time in four. A window with
``agc_en`` at 0 neither steps nor ends a follow. In TRACK ``agc_deadband`` must be at
least 1, or a move up can turn down on the next window and the follow need not end.

A step is a decision to move ``vga_code`` by one, down or up, and it needs ``agc_run`` at
1 and ``agc_en`` at 1 in the set of the window that is judged. A decision down at code 0
or up at code 63 is not a step, so it neither restarts the gated window nor keeps
``converging`` set.
At most one window is judged on a cycle: the gated window if one ends, otherwise the
cycle window, whatever ``agc_ungated``. ``vga_code`` resets to 32.

* A gated window that ends with exactly ``2^G`` blocks while the AGC follows steps up if
  ``mean_g <= agc_target``. Otherwise it steps down if ``rising`` is 0 or
  ``mean_g > agc_target + 2 * agc_deadband``.
* Any other gated window that ends with exactly ``2^G`` blocks steps down if
  ``mean_g > agc_target + B`` and up if ``mean_g + B < agc_target``.
* A cycle window whose ``mean`` is below ``sd_deassert`` never steps, so a line without
  signal leaves the gain where it was.
* With ``agc_ungated`` at 1 the cycle window steps down if
  ``mean > agc_target + agc_deadband`` and up if ``mean + agc_deadband < agc_target``, and
  no gated window runs.
* Otherwise the cycle window steps down if ``mean > agc_target + B`` and up if
  ``mean + (mean >> 3) + B < agc_target``. These are decisive because the mean over the UI
  lies below the mean at the eye. Failing both, it steps down if
  ``mean > agc_target + agc_deadband`` and up if ``mean + agc_deadband < agc_target`` when
  it is at least the fourth cycle window in a row in which no gated window ended (an idle
  step). Once the loop is locked the cycle window's mean is the mean at the eye, so the idle
  step keeps the AGC following a level change that closes the eye against the levels and
  starves the gate.

After every step no block enters the gated window for ``D_g + 4`` cycles, because the
blocks at the gate in those cycles were captured before the new gain. This leaves one
cycle of margin if the block captured on the edge after the step carries the new gain,
which the ``vga_code`` port requires. The idle count is 2 bits and saturates at 3. It
counts cycle windows in which no gated window ended (a gated window that ends on a cycle
window's last cycle counts for that window) and clears at the end of a window in which one
did.

A gated step decided on the cycle that ends with edge k changes ``vga_code`` after edge k,
as a step of the cycle window does.

The sequencer drives ``agc_run``, ``agc_fast`` and ``agc_track`` (see `Bring-up
sequencer`_). Under its control the gain moves only in its AGC, TRACK and REACQUIRE states.
REACQUIRE runs the AGC as TRACK does, so a follow that started in TRACK goes on through
REACQUIRE and back into TRACK, and a level step that ended lock is followed there. The AGC
state uses short gated windows to follow the few blocks that pass while the phase drifts,
and every other state uses gated windows of ``2^agc_window`` blocks, as many samples as the
cycle window. Signal detect depends on none of these inputs. The default cycle window of
64 cycles lets the decisive steps close an error of 16 codes (4 dB) within 1,024 cycles,
inside ``t_agc``.

We chose the rule from bring-up runs of the clock-recovery unit testbench at 160 lanes
(``agc_bringup``, seed 1, 0.1 UI of sinusoidal jitter, no noise, the AGC state of
``t_agc`` = 2,048 cycles, ACQUIRE with the gain held, 2^15 cycles of TRACK), with the
channel 1.25 dB above or below the level that puts the nominal channel's eye at the target
at the reset code. At ±200 ppm from codes 0 and 64 on the six channels, 47 of 48 runs
locked within 7,085 cycles, and none of the 47 stepped the gain in TRACK, so the gain held
at the end of ACQUIRE was the gain held in TRACK. The eye mean at the held gain was 21.6
to 24.6 in LR (target 22) and 24.5 to 26.6 in SR (target 25). The run that did not lock is
the 9 dB SR channel at -200 ppm from code 64 and from above, where the gated mean reads
inside the band while the eye reads about 1 dB above it, because the blocks that pass at
that gain are those whose signal fits the preset levels. With the cycle window alone, as
before, 5 of the 8 runs from above on the 24 dB LR and 9 dB SR channels did not lock
within ``t_acq``, and 16 of 21 locked runs stepped in TRACK. Gated windows of
``2^agc_window`` blocks in the AGC state were too slow to settle within ``t_agc``, and
windows of 16 blocks in TRACK stepped 6 to 66 times in 2^15 cycles.

In TRACK the mean of a window of 1,024 samples has 0.45 to 0.51 codes rms. Because the
means are truncated, the TRACK band at target 22 steps on a window mean of 27 or more or
of 17 or less, which leaves at least 2.4 codes above and 3.5 below the eye means above.
A level step of ±2 dB moves a mean of 22 by +5.7 or -4.5 codes. One step moves a mean of
22 to 25 by 0.65 to 0.75 codes, about 1.4 times the window's noise. A level change that
keeps the window mean within the TRACK band is held, so a -2 dB step from a level near the
top of the band can stay there.
In the level step tests at 160 lanes (``*160_agc_step_*`` with seed 1, SR with seeds 2 and
3, and SR with 128-block lock windows) the AGC settled within 951 cycles of a ±2 dB step and
ended from 0.25 to 0.5 dB above the level held before it, also where a slip counted on the
closed eye ended lock during the follow, because REACQUIRE goes on with it.

FFE
---

For output lane k of block b, with trimmed samples indexed relative to lane 0 of block b:

.. code-block:: text

   acc_k = sum over j < N of c[j] * x_t[k + M - j]
   y_k   = sat8((acc_k + 32) >>> 6)

``c[j]`` is the 9-bit signed tap j (64 = 1.0), ``N = ntaps`` and ``M = main`` from the
SHAPE group of block b's set. Taps ``j >= N`` read as zero. ``j < M`` are the precursor
taps, which weigh later samples, and ``c[M-1]`` is the first precursor. ``N`` ranges over
1 to NT and ``M`` over 0 to NT - 1; values outside these ranges give unspecified data but
no other effect. Samples before and after block b come from the neighbouring blocks as
they are (zero for an invalid block).

The taps and SHAPE of block b's set are read once, on the edge at which block b + B - 1
is taken into the FFE, and travel with the block. This matters only while adaptation
writes the working set.

The hardware is a fixed NT-tap FIR over a window of LANES + NT - 1 samples selected from a
buffer of NT - 1 samples before the block, the block and NT - 1 samples after it, stored
oldest first. The window starts at offset M from the oldest sample. The FFE therefore
computes block b when block b + B arrives, and its latency does not depend on M or N.
Every group of 16 lanes has its own copy of M and of the last select step of its part of
the window, and registers its window samples, so no window sample drives more than 16 lanes.
Every 8 lanes have their own copy of the taps.

References, slicer and DFE
--------------------------

Levels ``L[0..3]`` (8 bits signed) and the feedback tap ``h`` (8 bits signed, 128 = 1.0;
the DFE tap in SR and alpha in LR) come from the COEF group of the block's set. The 16
branch references and the 12 speculative thresholds are:

.. code-block:: text

   r(s,t)  = L[t] + ((h * L[s] + 64) >>> 7)         10 bits signed, s previous, t current
   th(s,t) = (r(s,t) + r(s,t+1)) >>> 1              t = 0, 1, 2

The LR reset values (levels ±24 and ±72, alpha 64) put the outer references at ±108,
inside the 8-bit range of ``y``.

For lane k with previous decision ``s = d_{k-1}``, the decision is the number of
thresholds ``th(s,0..2)`` that ``y_k`` exceeds strictly, so a sample equal to a threshold
takes the lower level. The decision of lane 0 uses the last decision of the previous
block, or level index 0 when the previous FFE block was invalid. The unit also produces:

.. code-block:: text

   e_k    = sat8(y_k - r(d_{k-1}, d_k))
   flag_k = (min over t of |y_k - th(d_{k-1}, t)|) < slicer_margin
   rail_k = y_k is -128 or 127

The slicer reads COEF when the block enters it and passes the feedback tap it used on with
the block, which the LR detector reads; the clock recovery reads GEAR and CTRL at its third stage, with the detector sum. In SR the decisions are the data. In LR they feed the clock recovery, the adaptation
engine and the data path when the MLSE is off; ``flag_k`` is then the reliability flag.
The hardware composes per-lane maps from the previous decision to the current one with a
parallel prefix, so the only loop across cycles is one 4:1 select.

MLSE (LR)
---------

The state is the previous symbol's level index, so there are 4 states and 16 branches.
The branch metric of symbol n from state s to state t is:

.. code-block:: text

   bm_n(s,t) = min(63, |y_n - r(s,t)|)              6 bits unsigned

The block is cut into LANES / 16 sub-blocks. For the sub-block whose core is symbols
``c0 .. c0+15`` of block b, the window is ``w = c0 - 16`` to ``e = c0 + 31``; symbols
outside block b are taken from blocks b - 1 and b + 1, and every branch metric in the
window uses block b's references. With metrics that are exact integers (at most 3,024, 12
bits):

.. code-block:: text

   F_{w-1}(s) = 0;  F_n(t) = min over s of F_{n-1}(s) + bm_n(s,t)     n = w .. c0+15
   B_e(t)     = 0;  B_n(s) = min over t of bm_{n+1}(s,t) + B_{n+1}(t)  n = e-1 .. c0
   S_n(t)     = F_n(t) + B_n(t)

The decisions of the core follow one minimum-cost path through the window:

.. code-block:: text

   d_{c0} = argmin over t of S_{c0}(t)
   d_n    = argmin over t of bm_n(d_{n-1}, t) + B_n(t)                 n = c0+1 .. c0+15

An argmin takes the lowest level index among equal values. The decided sequence of a core
is therefore a minimum-cost path of its window even when metrics tie (sub-blocks decide
independently, so two tied paths can still mix across a core boundary), and a forward Viterbi
over the same window traced back from the best final state gives the same decisions except
where two minimum-cost paths exist. The reliability flag of core symbol n is set when the
second-smallest ``S_n(t)`` exceeds the smallest by less than ``mlse_rel_thr`` (equal
smallest values give a difference of 0).

The MLSE reads COEF of block b's set when block b enters it. The hardware uses
look-ahead min-plus products of consecutive branch-metric matrices and
prefix maps for the decisions; any association order gives the same integers. The MLSE
runs continuously in the LR build and waits one block for its lookahead. Its latency, FFE
output to decisions, is 12 cycles.

Reliability threshold
~~~~~~~~~~~~~~~~~~~~~

The LR reset value of ``mlse_rel_thr`` is 20. An FEC that decodes erasures wants nearly
every wrong symbol flagged and few right ones, so we took the smallest value that leaves at
most 5 percent of the wrong symbols without a flag at both noise levels of the table below.
At the noise of the LR symbol error rate tests it then flags 0.38 percent of the symbols
and 98.6 percent of the wrong ones. A wrong symbol is one that differs from the transmitted
symbol.

The counts come from the ``ser_lr`` test of the 160-lane LR top-level testbench at a fixed
phase, with the taps and levels of the LR test case, PRBS31 and no precoding, and with
``+rel_thr`` setting the threshold. Every run at one noise level used the same seed, so its
samples, decisions and wrong symbols are the same for every threshold and only the flags
differ. At 2.75 codes rms, 10,000,000 symbols gave 959 wrong (9.6e-5); at 3.25 codes rms,
4,000,000 symbols gave 4,166 wrong (1.04e-3).

.. list-table:: Flags against ``mlse_rel_thr``
   :header-rows: 1

   * - ``mlse_rel_thr``
     - flagged at 2.75 codes rms
     - wrong without a flag, of 959
     - flagged at 3.25 codes rms
     - wrong without a flag, of 4,166
   * - 8
     - 0.039 %
     - 169
     - 0.27 %
     - 1,261
   * - 12
     - 0.089 %
     - 69
     - 0.52 %
     - 633
   * - 16
     - 0.19 %
     - 25
     - 0.91 %
     - 293
   * - 20
     - 0.38 %
     - 13
     - 1.53 %
     - 123
   * - 24
     - 0.73 %
     - 7
     - 2.51 %
     - 59
   * - 28
     - 1.37 %
     - 2
     - 4.07 %
     - 31
   * - 32
     - 2.46 %
     - 2
     - 6.32 %
     - 12
   * - 40
     - 7.17 %
     - 0
     - 14.1 %
     - 6

Decode
------

Per block, the decode unit selects the source from the block's set: in LR the MLSE when
``mlse.enable`` is 1, otherwise the slicer (delayed to the same latency); in SR the
slicer. Then, per symbol, in lane order:

.. code-block:: text

   u_k = precode_en ? (p_k + p_{k-1}) mod 4 : p_k     p = selected level index
   bits_k = gray(u_k): 0 -> 00, 1 -> 01, 2 -> 11, 3 -> 10 (MSB first transmitted)
   rel_k  = precode_en ? (f_k | f_{k-1}) : f_k        f = selected source flag (LR)

``p_{-1}`` and ``f_{-1}`` are the last selected level index and flag of the previous block,
or 0 when the previous source block was invalid. With ``lane_rev`` the symbol of lane k is
placed on output lane LANES - 1 - k, and with ``bit_swap`` the two bits of every symbol
are swapped. ``rx_reliability`` follows the symbol. ``rx_data`` and ``rx_reliability``
are 0 on a cycle with ``rx_valid`` low.

Clock recovery
--------------

Detector
~~~~~~~~

For each slicer block, with decisions d, errors e and rail flags of the slicer:

.. code-block:: text

   v_k    = 0 if rail_k or rail_{k-1}, else 1
   pd_k   = v_k * (e_k * a(d_{k-1}) - e_{k-1} * a(d_k))        k = 2 .. LANES-1
   g_k    = v_k * e_{k-1} * a(d_{k-1})                         k = 2 .. LANES-1
   pd_sum = sum of pd_k - ((h * sum of g_k + 64) >>> 7)        20 bits signed
   c      = number of lanes k in 0 .. 15 with |e_k| > eye_thr      0 .. 16

Lanes 0 and 1 only start the sums, so the detector needs nothing from the previous block.
The rail flags act on the two sums alone, and the closed count, the adaptation and the
monitors take the errors of their lanes whatever the flags. ``h`` is alpha as the slicer used it for the block, which an
adaptation update may have changed in the set since. ``c`` is the closed count of the block
(``|-128|`` = 128). ``eye_thr`` and every other clock-recovery field come from the set
named by the block's tag.

The second sum makes the detector blind to the scale of the signal against the references.
With levels ``lambda * a(d)`` and the pulse samples ``H_j`` at the FFE output, the mean of
``pd_k`` is ``5 * (H_1 - H_{-1} - (h / 128) * lambda)`` a lane and that of ``g_k`` is ``5 *
(H_0 - lambda)``, so the zero of ``pd_sum`` is ``H_1 - H_{-1} = (h / 128) * H_0``. It is the
zero of the first sum alone when the levels match the main cursor, and it does not move when
the signal is ``g`` times the references. The first sum alone would carry ``5 * (g - 1) *
lambda * h / 128`` a lane, -12.3 at -2 dB with the LR reset values (about -1,960 at 160
lanes), and the loop would move its sampling point until the S-curve cancelled that. A
sample at the rail breaks the measure, so its terms are left out. Wrong decisions still
bias the detector (about +1.5 to +1.9 a lane at -2 dB in LR), and the scale error adds to
its noise a part whose mean is zero while no lane rails (+0.44 a lane at +2 dB in LR, where
the outer references rail). In LR the
slope of the detector at the eye is about 11 percent steeper than that of the first sum
alone.

LR uses the second sum in every state. SR uses it only for a block whose sum is formed while
the sequencer's ``cdr_scale`` is 1 (the cycle the block is at the loop filter input), and
``pd_sum`` is the first sum alone otherwise. The SR feedback tap is a DFE tap, which adapts
to 20 to 25 in TRACK, so the first sum alone would carry -4 to -6 a lane at -2 dB and walk
the loop a UI before the AGC has followed. While the FFE trains, the second sum must stay
off in SR: from a cursor-only FFE the DFE tap rises to 80 and the levels drift, the zero of
the corrected sum moves with them, and the loop slips (``sr160_adapt_loop_sr_p200ppm``
with the sequencer in IDLE), whereas the first sum and the DFE tap's own LMS together hold
``H_{-1}`` at 0. Once the sequencer is trained the taps have converged.

A block captured on input edge n is at the loop filter input on the cycle that ends with
edge n + L - 3, where L is the loop latency of `Latency`_. That is the cycle before its
``pd_in`` updates ``theta`` and ``F``. Every clock-recovery timing rule below that names
the loop filter input means this cycle.

The loop takes in a block when it is valid and the input ``cdr_hold`` is 0 on the cycle
the block is at the loop filter input. ``pd_in = pd_sum`` for a block taken in and 0
otherwise. While ``cdr_hold`` is 1, ``theta`` therefore keeps moving by ``f``, and ``f``,
the eye state, the run classifier, the lock window and an escape ramp all hold. The
sequencer drives ``cdr_hold`` and raises it only while it waits for a signal.

Loop filter
~~~~~~~~~~~

The loop keeps the phase ``theta`` (23 bits unsigned, 7 integer bits, wrapping modulo 128
codes) and the frequency integrator ``F`` (35 bits signed, codes per cycle with 31
fraction bits, limited to ``±(FREQ_MAX << 15)``). Both reset to 0. The frequency ``f``
(20 bits signed, codes per cycle with 16 fraction bits) is ``F`` rounded to the nearest
multiple of 2^-16, halves upwards, so it stays within ``±FREQ_MAX`` = ±402,653, which is
±6.144 codes per cycle or ±300 ppm. ``FREQ_ACC_FRAC`` = 15 is the number of integrator
bits below the LSB of ``f``. The gains come from the GEAR group of the set named by the
detector block's tag, ``sh(x, K) = floor(x * 2^(16 - K))`` for K = 0 to 31:

.. code-block:: text

   p     = clamp(sh(pd_in, kp) + r, -(pmax << 12), +(pmax << 12))
   i     = pd_in << (31 - ki)
   aid   = faid_en ? (late slip ? -(faid_step << 21) : early slip ? (faid_step << 21) : 0) : 0
   theta = (theta + f + p) mod 2^23
   F     = clamp(F + i + aid, -(FREQ_MAX << 15), +(FREQ_MAX << 15))
   f     = (F + 2^14) >>> 15
   pi_code = theta[22:16], registered once more

The integral step ``i`` is exact for every ``ki``, so small detector sums accumulate.

``r`` is the escape ramp (``esc_step << 12`` while a ramp applies to the block, else 0),
and the slips are those classified when the same block is taken in (see `Eye runs and
cycle slips`_).
For a block that the ramp applies to, the loop filter uses 0 in place of ``pd_in`` (so
``p = clamp(r)`` and ``i = 0``); the eye state, the run classifier and the lock window
still use ``pd_in``. Otherwise the detector at a false zero pulls against the ramp, and at
160 lanes ``p`` and ``i`` cancel it.
``theta`` uses the ``f`` of the old ``F``. The ``pd_in`` of a block captured on input edge
n updates ``theta`` and ``F`` on edge n + L - 2 and so reaches ``pi_code`` after edge
n + L - 1, where L is the loop latency. ``pmax`` is in 1/16 code, so ``pmax`` <= 16 keeps the code
step within one code of the frequency path's own step ``floor(theta + f) -
floor(theta)``; this is the phase-code step bound. Because the ramp is inside the clamp,
the bound holds during a ramp too. The tracking gear keeps ``pmax`` <= 16.

With ``cdr_manual`` = 1, ``F`` holds, ``p`` and the aid are not applied, and ``theta``
moves one code per cycle towards ``manual_code``: with ``dist`` the 7-bit signed value of
``manual_code - theta[22:16]``, ``theta`` gains 1.0 when ``dist > 0``, loses 1.0 when
``dist < 0`` and holds when it is 0 (fraction unchanged). Leaving manual mode continues
from the current ``theta`` and ``F``, so neither switch steps the code. No commit writes
``theta`` or ``F``.

Eye runs and cycle slips
~~~~~~~~~~~~~~~~~~~~~~~~

Away from the eye the detector's S-curve has stable false zeros and stays small over much
of the UI, so slips are found from the eye instead. The eye is judged on the closed counts
of ``CDR_EYE_BLOCKS`` = 8 blocks taken in, and the run classifier works on the block taken
in ``CDR_EYE_LAG`` = 4 blocks earlier, so that the eight blocks lie around the block it
classifies. Blocks are numbered in the order they are taken in, from 0 after the DSP
reset. When block n is taken in:

* ``W`` is the sum of ``c`` over blocks n - 7 to n, 8 bits unsigned (0 to 128);
* the classified block is n - 4, and ``pd_d`` is its ``pd_in``.

The eye state ``E`` (1 open, 0 closed, reset 0) is updated on blocks 7 and later only:

* ``E = 1`` if ``W < eye_open``;
* otherwise ``E = 0`` if ``W > eye_closed``;
* otherwise ``E`` holds.

On blocks 0 to 6 ``E`` holds, so a partly filled sum never opens the eye. Blocks that are
not taken in leave ``W``, ``E``, the fill count and the run state unchanged and do not
enter the sum or the delay. A single block of 16 lanes cannot tell a noisy eye from a
closed one, so the sum is taken over 128
lane decisions.

An open run is a sequence of classified blocks with ``E = 1`` after them, and a closed run
one with ``E = 0``. With ``R = 2`` (``CDR_SIDE_BLOCKS``), the side of a sum ``S`` of
``pd_d`` is late when ``S < 0``, early when ``S > 0`` and none when ``S = 0`` (the detector
is negative when sampling late). The entry side of an open run is the side of the sum over
its first R blocks, or over all its blocks if it is shorter. Its exit side is taken where
``W`` last rose past ``eye_open`` within the run: it is the side of the sum over the last
min(R, k) blocks of the run up to and including its last block with ``W < eye_open``, where
k is the number of blocks of the run up to that block. Every open run has such a block,
since it opens on one.

A closed run is judged once the open run after it has its entry side, that is on its
R-th block, or on its last block if it is shorter:

* late slip: the open run before the closed run left on the late side and the one after
  it entered on the early side. The sampling point drifts later, so ``f`` is too high.
* early slip: left on the early side and entered on the late side.
* excursion: anything else, including a first open run since reset. An excursion steps
  nothing.

Because a closed run is judged rather than an open one, a single slip out of lock is seen
even though the open run before it began at acquisition. With the default ``lol_slips`` of
1, one slip ends lock.

The state is the last seven closed counts and their sum, a fill count of the blocks taken
in (saturating at 7), the ``pd_in`` of the last ``CDR_EYE_LAG`` blocks, ``E``, a pending
flag, the exit side of the last open run (reset none), the entry sum and count of the
current open run, the ``pd_d`` of its last R blocks and the exit side noted in it (the
snapshot, reset none). All of it resets to 0. On a block taken in, with ``E`` before and
after the block:

.. list-table:: Run classifier per block taken in
   :header-rows: 1

   * - ``E`` before, after
     - action
   * - 0, 1
     - a new open run: entry sum = ``pd_d``, count = 1, pending = (stored exit side is
       not none); the last R blocks hold ``pd_d`` alone; snapshot = side of ``pd_d``
   * - 1, 1
     - if count < R: add ``pd_d`` to the entry sum and count it; if pending and the count
       reaches R, judge with the stored exit side and the entry side, and clear pending;
       shift ``pd_d`` into the last R blocks; if ``W < eye_open``, snapshot = side of the
       sum of the last R blocks (those of this run only)
   * - 1, 0
     - the open run ended with the previous classified block: if pending, judge with the
       entry sum so far and clear pending; stored exit side = snapshot
   * - 0, 0
     - nothing

The ``W`` and ``eye_open`` of the snapshot are those of block n. Every field is read from
the set of block n, so a commit, a gear shift or a flip into or out of manual mode changes
``eye_open`` and ``eye_closed`` from the first block with the new tag, and leaves ``W``,
``E`` and the run state as they are. A closed run that spans a flip is judged by the rule
above with the fields of the judging block. An escape ramp, manual mode and the aid's gear
do not change the classifier; they only decide whether a classified slip is masked or acts
(see below). While ``cdr_hold`` is 1 (the sequencer's wait for a signal after a loss of
signal included) no block is taken in, so the classifier holds, and it continues from the
same state with the first block taken in afterwards. Only the DSP reset clears it.

At the eye centre and symbol error rates up to 3e-3, a burst of fully closed blocks
(``c`` = 16) of up to 2 blocks in LR and 1 block in SR leaves ``E`` open. A longer burst
closes it, and the closed run is then judged like any other, which counts a slip about
half the time.

The acquisition preset's ``faid_step`` of 255 steps ``f`` by about a quarter code per
cycle per slip, so from 300 ppm at 160 lanes (6.144 codes per cycle) about 25 slips bring
``f`` into the loop's own pull-in range.

A slip is classified when block n is taken in, four blocks taken in after the block it
was found on. It is counted, drives the aid and appears on the ``slip_late`` or
``slip_early`` output one cycle after block n is at the loop filter input, unless it is
masked. A slip is masked when, on the cycle block n is at the loop filter input, a ramp is
on or ended fewer than ``CDR_ESCAPE_DELAY`` = 32 cycles before. A masked slip has no
effect. Slips are counted in both gears and in manual mode. The cycle of a slip is the
cycle block n is at the loop filter input, and every condition on the aid below is taken
on that cycle. The aid acts only when ``faid_en`` of block n's set is 1 (acquisition gear)
and the loop is not in manual mode, and in service only on a slip train.

A slip updates the slip train state below when it is unmasked and block n's set has
``cdr_manual`` 0, in every state, gear and lock and in and out of service. A masked slip and
a slip in manual mode leave the state as it is.

.. list-table:: Slip train state
   :header-rows: 1

   * - register
     - bits
     - reset
     - meaning
   * - ``K``
     - 2
     - 0
     - slips in the train: 0 (none), 1, or 2 for two or more
   * - ``A``
     - 1
     - 0
     - a slip of the train has stepped ``f``
   * - ``S``
     - 1
     - early
     - side of the last slip of the train
   * - ``G``
     - 11
     - 1,024
     - age of that slip in cycles

``G`` is 1 on the edge that ends the cycle of an updating slip. On every other edge it
counts up until it saturates at ``CDR_SLIP_TRAIN`` = 1,024, also on cycles without a block
taken in (``cdr_hold``, invalid blocks). The train is live when ``K`` > 0 and ``G`` < 1,024,
so two slips continue a train only when they are at most 1,023 cycles apart. Every test
below uses the state on the slip's cycle, before its own update.

An updating slip continues the train when the train is live and ``A`` = 1 or its side is
``S``. With ``cdr_service`` 0 it steps ``f`` as above. With ``cdr_service`` 1 it steps
``f`` only if the ``lock`` output is 0, it continues the train, and ``A`` = 1 or ``K`` = 2.
A slip on the judging cycle of a window that raises lock therefore sees lock 0, and one on
the judging cycle of a window that ends lock sees lock 1. A slip steps ``f`` when the aid
term is applied to the integrator, whether or not ``f`` then meets its clamp. On the edge
that ends its cycle the slip sets ``S`` to its side and ``G`` to 1. If it continues the
train, ``K`` becomes 2 and ``A`` is set when the slip steps ``f``. Otherwise ``K`` becomes
1 and ``A`` is 1 only when the slip steps ``f``.

Three events clear part of the state. Each is tested on the state before its edge, and an
updating slip on the same edge wins, so the clear is then dropped.

* On the edge after an edge at which ``vga_code`` changes (the edge the level hold loads
  on), ``K`` becomes 0 if ``A`` is 0, and otherwise ``A`` becomes 0.
* On the edge at which lock rises, ``A`` becomes 0.
* On the edge at which an escape ramp starts, ``K`` becomes 0 if ``A`` is 0.

In TRACK, and in a REACQUIRE entered from it, ``f`` has been trained on the line. A line
level step closes the eye on the level alone until the AGC has followed, and the closed run
is then judged on the signs of noise, which counts a slip about half the time. In service
an isolated false slip and a pair never step ``f``. Three on one side, each within 1,023
cycles of the one before, with lock 0 and no gain change between them, step ``f`` once.
Each gain change of the follow ends a train that has not stepped ``f``. A frequency error of
e codes per cycle slips one UI every 128 / e cycles, all on one side: every 1,028 cycles at
half an aid step (the residue the aid leaves to the loop) and every 21 cycles at 300 ppm and
160 lanes. Once a train has stepped ``f`` it is aided on either side, so an overshoot is
corrected from its first slip, and a gain change or the rise of lock takes it back to the
third-slip rule. A REACQUIRE entered from TRACK therefore follows a change of the line's
frequency of up to 300 ppm once its acquisition gear has flipped. A larger change within the
rated ±300 ppm (+200 to -300 ppm) was not tested. In the
clock-recovery testbench at 160 lanes with the reset lock settings, lock returns 4,096 to
5,120 cycles after its fall (``cdr_*160_service_freq_step``). The rule also covers TRACK
before its GEAR commit has flipped. A REACQUIRE entered from the AGC state has
``cdr_service`` 0 and aids every slip, because after a loss of signal the line can return
at any frequency.

Lock detector
~~~~~~~~~~~~~

A lock window is ``2^lock_window`` blocks taken in, counted by its own counter that
advances with each block taken in at the loop filter input and resets to 0. Over a window
the detector accumulates ``P`` = sum of ``pd_in`` and ``C`` = sum of ``c``, counts the
slips classified when its blocks are taken in (saturating at 255) and notes ``f`` at the
start. A slip found on one of the last four blocks of a window is therefore counted in the
next window. The window ends on the block at
which the count reaches at least ``2^lock_window - 1``, using that block's set, and is
judged on the next cycle with:

.. code-block:: text

   mean   = |P| >> lock_window
   closed = (16 * C) >> lock_window                   mean closed lanes, 1/16 lane
   drift  = |f - f_start|

* good: no slip, ``closed <= lock_eye_thr``, ``mean <= lock_pd_thr`` and ``drift <=
  lock_f_thr``;
* bad: ``slips >= lol_slips``, or ``closed > lock_eye_thr`` (the eye closed on average),
  or ``mean > lol_pd_thr``, or ``drift > lol_f_thr``.

Lock (reset 0) rises at the end of ``lock_good + 1`` consecutive good windows and falls at
the end of a bad window. A window that is both good and bad counts as bad, and a window
that is not good restarts the count of good windows. A block at the loop filter input
on cycle t is accumulated on the edge that ends cycle t + 1, the window is judged on
cycle t + 2 and lock changes on the edge that ends it. For a window whose last block was
captured on input edge n, these are edges n + L - 2 and n + L - 1. ``drift`` compares
``f`` on the judging cycle with ``f`` on the previous judging cycle (0 after reset). The
``f`` of the judging cycle is the one after edge n + L - 2, so it includes the window's
last update and no later one. The fall of lock is the loss-of-lock event. Requiring a
window free of slips and an open eye keeps lock from being declared, or held, while the
loop slips cycles or sits on a false zero.

With the acquisition defaults ``ki`` = 21 and ``lock_pd_thr`` = 128 the loop locks within
``t_acq`` at ±200 ppm with 0.1 UI of sinusoidal jitter at 531 kHz. After the last slip that
the aid acts on, the proportional path carries the remaining frequency error, so the window
mean of ``pd_in`` is about that error times 2^kp. The integral path removes the error with a
time constant of about 2^(ki - kp) cycles.

Tracking gear
~~~~~~~~~~~~~

The tracking preset is ``kp`` 12, ``ki`` 21, ``pmax`` 16 and ``faid_en`` 0. It keeps the
loop gains of the acquisition gear and differs from it in the clamp, which ``pmax`` <= 16
holds to the phase-code step bound, and in the frequency aid, which is off.

In lock the TRACK commit therefore does not change the loop's response. It sets the clamp
and turns off the frequency aid and with it the escape ramp, which runs only with
``faid_en`` 1. Both are still needed in service. Strong jitter can drive ``|pd_in|`` past
the 4,096 at which ``p`` reaches ``pmax`` 16 (8 percent of the blocks under 0.1 UI at
4.25 MHz and 160 lanes), and only the clamp then keeps the phase-code step within its
bound. With the aid off, a slip classified in service does not step ``f``, and a closed eye
ends lock and reaches the escape ramp only after REACQUIRE has committed the acquisition
gear.

At 160 lanes a tracking gear must keep ``kp`` at 12 or above, because ``kp`` 11 runs in a
limit cycle held by the clamp. The loop delay of about 20 cycles is 3,200 symbols at 160
lanes against 640 at 32 lanes, so the 160-lane loop follows sinusoidal jitter up to about
1 MHz and amplifies it above. Under the specified 0.1 UI at 531 kHz the largest window mean
of ``pd_in`` in the tracking gear stays below 100, under ``lock_pd_thr`` and far under
``lol_pd_thr`` (768), so lock that falls while tracking can return in that gear as well as
after REACQUIRE commits the acquisition gear.

False-lock escape
~~~~~~~~~~~~~~~~~

A window judged with ``faid_en`` = 1, ``cdr_manual`` = 0 and ``esc_step`` != 0 in the set
of its last block, no slip and ``closed > lock_eye_thr`` starts an escape ramp on the
edge that ends the judging cycle, unless one is on or a service hold below applies. The
ramp remembers that set's tag and counts its blocks. While it is on, for each block at the
loop filter input:

* a block whose tag differs from the ramp's (a flip, which includes a gear shift), or
  whose set has ``cdr_manual`` = 1 or ``faid_en`` = 0, ends the ramp and gets ``r = 0``;
* a block not taken in gets ``r = 0`` and the ramp holds;
* a block taken in with ``E = 1`` after it, once the ramp has applied to at least
  ``CDR_ESCAPE_DELAY`` blocks, ends the ramp and gets ``r = 0``;
* any other block gets ``r = esc_step << 12`` and is counted.

The ramp therefore moves ``theta`` later by ``esc_step`` sixteenths of a code per cycle
(within the clamp with ``p``) and stops at the first open block that it can have caused.
A ramp ends on the edge that ends the cycle of the block that ends it, and the 32-cycle
mask counts from that edge. A DSP reset ends a ramp. A ramp started by a window whose last
block was captured on input edge n starts on edge n + L - 1, and the first block it can
apply to was captured on edge n + 3.

The clock recovery also reads ``vga_code``. Its level hold count (20 bits, reset 0) loads
``CDR_LEVEL_HOLD`` = 16 cycle windows, ``2^(agc_window + 4)`` cycles with the
``agc_window`` of the set of the block at the loop filter input on that cycle (1,024 at the
reset value 6). It loads on the edge after every edge at which ``vga_code`` changes and on
the edge after the edge at which lock falls, and otherwise counts down to 0. While
``cdr_service`` is 1 on the judging cycle, a window judged with lock at 1 (so the window
that ends lock too), with the count above 0, or with a live slip train that has ``A`` = 1 or
``K`` = 2 (see `Eye runs and cycle slips`_) starts no ramp.

On every cycle on which ``cdr_service`` is 1 and the count is above 0 the adaptation engine
writes no FFE tap and no feedback tap. On such a cycle it writes a level only while the
AGC's ``converging`` is 0 (no follow runs) and the eye state ``E`` is 1, and then with the
catch-up step: ``mu_level - ADAPT_LEVEL_CATCHUP`` for ``mu_level`` of 4 or more, 2 for 3,
and ``mu_level`` itself below 3, with ``ADAPT_LEVEL_CATCHUP`` = 2. On every other such cycle
it holds as with ``adapt_run`` at 0. A tap with j >= N still writes 0.

A line level step closes the eye on the level alone. After -2 dB the AGC's first idle step
comes 3 to 9 cycle windows after the step (a gated window still filling at the step can
end on the few blocks that pass), so the first windows of a REACQUIRE entered on that
closed eye would otherwise start a ramp and move the output. The hold spans that time and
the gaps between the steps of a follow, which are at most 5 windows with ``agc_deadband``
up to 3. In service ``agc_deadband`` must therefore be at most 3, and ``agc_window`` at most
8, so that the hold and the follow fit in ``t_acq`` 8,192. With ``lock_window`` 0 the window
judged on the cycle after lock falls sees neither lock nor the count, so it can start a
ramp. Holding the taps keeps the
feedback tap, and with it the zero of the second sum, where it was while the gain is off.
The levels catch up because a follow can end with the signal 0.5 dB from the level the levels
were adapted at, and the level LMS alone moves an outer level about one code in 450 cycles. A +2 dB step that lands on levels 0.5 dB low puts the signal at 1.33 times the
references, where about 8 percent of the decisions are wrong and the detector has no zero
within 0.3 to 0.7 UI. The catch-up waits for the end of the follow, because levels that chase
a moving gain are left behind it when a loss of lock stops adaptation. Outside service the escape and adaptation are unchanged.

S-curve and eye of the nominal channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the preset taps of the nominal channels (12 dB in SR, 28 dB in LR, MLSE off) the mean
``pd_sum`` over a sweep of the phase code at 32 lanes, zero ppm and no noise has the zeros
below (``make sweep``). The clock-recovery unit testbench takes its eye centre (62 in SR, 56
in LR) and the start codes of its escape tests (9 and 104 in SR, 10 and 105 in LR) from this
table. With the main tap alone the eye does not open, so acquisition needs the preset taps.

.. list-table:: Zeros of the mean ``pd_sum``, mean ``c`` at ``eye_thr`` 12 in parentheses
   :header-rows: 1

   * - variant
     - stable zeros
     - unstable zeros
     - codes where no block has ``c`` > 0
   * - SR
     - 61.8 eye (0), 8.6 (10.0), 104.3 (9.8)
     - 19.0, 99.5, 120.4
     - 52 to 72
   * - LR
     - 56.2 eye (0), 10.0 (7.5), 104.6 (7.8)
     - 22.3, 96.5, 125.3
     - 47, 49 to 65

Over codes 0 to 10 the mean ``c`` is at least 7.1 in LR and 8.8 in SR.

Eye thresholds
~~~~~~~~~~~~~~

The reset values of ``eye_thr``, ``eye_open``, ``eye_closed`` and ``lock_eye_thr`` (12, 32,
56 and 88 in LR, 16, 32, 48 and 88 in SR) rest on the following, measured at 32 lanes at
the eye centre in the tracking gear with white noise at the ADC input, and at the false
zeros without noise.

* At the eye centre ``W`` follows the binomial law of 128 lane decisions. Its mean is about
  10 in LR at a slicer symbol error rate of 1e-3 and about 16 in SR at 2.6e-3. SR needs
  values of its own, because 20 to 25 percent of its lanes under noise lie beyond 12 codes.
* At the LR false zeros ``W`` has a mean of 60 to 62, almost twice ``eye_open`` 32, so dips
  there open no run that would be judged as a slip or end an escape ramp.
* ``eye_open`` is 32 in SR as well. At the edge of the SR eye ``c`` stays near 3 to 6 for
  several blocks, and a lower ``eye_open`` opens the eye only once the classified block has
  reached the centre, so an early slip is judged as an excursion.
* ``lock_eye_thr`` 88 (5.5 lanes on average) lies above the SR eye at 2.6e-3 (2.0 lanes at
  ``eye_thr`` 16) and below the LR false zeros (7.5 and 7.8 lanes) and the SR false zeros at
  ``eye_thr`` 16 (6.9 lanes).
* The classifier works four blocks behind the newest sum, because at 160 lanes and ±300 ppm
  the phase crosses the open eye in about 3 blocks and a sum of the eight newest blocks
  would open the eye only past its centre. The exit side is taken where ``W`` last rose
  past ``eye_open``, because ``W`` reaches ``eye_closed`` only several blocks later.
* By the binomial law noise alone closes the eye at the centre about once in 10^11 s in LR
  at 3.2e-3 and once in 4 hours in SR at 2.6e-3. Half of these closings are judged as
  slips.

Adaptation
----------

The adaptation engine adapts the FFE taps, the feedback tap and the four levels of the
working set by sign-sign LMS. It visits one coefficient per valid slicer block and
correlates over the `Observation lanes`_ of that block only, so one correlator serves every
coefficient at any ``LANES``.

Visiting order
~~~~~~~~~~~~~~

The ``NC = NT + 5`` coefficients are visited in a fixed round-robin order, each named by
its update select:

.. list-table:: Coefficients in visiting order
   :header-rows: 1

   * - position
     - coefficient
     - select
     - held by
     - bounds
   * - 0 .. NT - 1
     - FFE tap j = position
     - j
     - ``hold_tap[j]``
     - ``[-bound_tap, +bound_tap]``
   * - NT
     - feedback tap ``h``
     - 24
     - ``hold_fb``
     - ``[-bound_fb, +bound_fb]``
   * - NT + 1, NT + 2
     - levels ``L[0]``, ``L[1]``
     - 25, 26
     - ``hold_level``
     - ``[-level_max, -level_min]``
   * - NT + 3, NT + 4
     - levels ``L[2]``, ``L[3]``
     - 27, 28
     - ``hold_level``
     - ``[+level_min, +level_max]``

The visit pointer is 0 after the DSP reset and advances by one position, modulo NC, with
every valid slicer block, whatever the tag, ``adapt_run``, ``adapt_freeze`` and the holds.
A valid slicer block b visits the coefficient at the pointer. The visit writes an update
when all of the following hold, and is otherwise spent without a write:

* ``adapt_run`` is 1 in the cycle block b is at the slicer output;
* ``adapt_freeze`` of block b's set is 0;
* the coefficient is not held. A tap with ``j >= N`` is never held: its visit writes the
  value 0, whatever ``hold_tap[j]``.

``adapt_run`` is an input of the engine from the bring-up sequencer (see `Bring-up
sequencer`_). Every coefficient is therefore visited once every NC valid
blocks (29 in LR, 13 in SR), and a held coefficient keeps its slot.

Correlation
~~~~~~~~~~~

The update from block b uses the slicer decisions ``d_k`` and errors ``e_k`` of the
observation lanes ``k = OBS_FIRST .. OBS_FIRST + 15`` of block b, and ``M = main`` and
``N = ntaps`` of block b's set. ``d_{OBS_FIRST-1}`` is the decision the slicer used for the
first observation lane. It is lane ``OBS_FIRST - 1`` of block b at 32 and 160 lanes, and
the last decision of slicer block b - 1 at 16 lanes.
With ``sgn(v)`` = -1 for ``v < 0`` and +1 otherwise (so ``sgn(0)`` = +1), the correlation
``g`` of the visited coefficient is:

.. code-block:: text

   FFE tap j:   g = sum over k of sgn(e_k) * sgn(x_t[k + M - j])        -16 .. 16
   feedback:    g = sum over k of sgn(e_k) * a(d_{k-1})                 -48 .. 48
   level i:     g = sum over k with d_k = i of sgn(e_k)                 -16 .. 16

``x_t`` are the trimmed samples indexed relative to lane 0 of block b, as for the FFE, so
the tap regressor spans ``x_t[OBS_FIRST + M - NT + 1]`` to ``x_t[OBS_FIRST + 15 + M]``.
Every sample it reads belongs to a trimmed block that FFE block b drew on, so a valid
slicer block never correlates over an invalid sample. The feedback regressor is the nominal
symbol value of the previous decision, not its sign.

Accumulator and update
~~~~~~~~~~~~~~~~~~~~~~

Each coefficient has an accumulator ``A = c * 2^15 + f`` of ``ADAPT_ACC_W`` = 24 bits
signed with ``ADAPT_FRAC`` = 15 fraction bits below the coefficient's LSB. ``c`` is the
coefficient in the working set, which includes every earlier update and flip, and ``f``
(15 bits unsigned) is kept in the engine. Every ``f`` is ``2^14``, half an LSB, after the
DSP reset. A write computes, exactly and without overflow:

.. code-block:: text

   A     = c * 2^15 + f
   A_l   = leak == 0 ? A : A - (A >>> (16 - leak))
   A_s   = A_l - g * 2^(15 - mu_ffe)          FFE tap
           A_l + g * 2^(15 - mu_fb)           feedback
           A_l + g * 2^(15 - mu_level)        level
   A_c   = min(max(A_s, lo * 2^15), hi * 2^15)
   c'    = A_c >>> 15                          written to the working set
   f'    = A_c - c' * 2^15                     kept in the engine

``lo`` and ``hi`` are the bounds of the table above (when ``lo > hi`` the result is
``hi``). A tap with ``j >= N`` writes ``c'`` = 0 and ``f'`` = 0 instead. Leakage is
therefore applied once per write, before the step, and moves ``A`` towards zero by
``A >>> (16 - leak)``: ``leak`` = 1 is the weakest and 15 halves the accumulator.
The step shifts ``mu_ffe``, ``mu_fb`` and ``mu_level`` run from 0 (1 LSB per
unit of ``g``) to 15 (2^-15 LSB). ``mu_level`` resets to 6, two below ``mu_ffe`` and
``mu_fb``, because a level sums only the lanes decided at it (about 4 of the 16) and its
correlation is therefore about a quarter of a tap's. The FFE tap moves against the
correlation because the regressor enters the error with a positive sign; the levels and
the feedback tap move with it. Written feedback and level values lie in -127 .. 127, so the 8-bit saturation of
the commit controller never acts on them.

With ``M`` or ``N`` outside the ranges of `FFE`_ the written values are unspecified but
stay within their bounds and the holds are kept.

The hardware keeps only the sign bits of the trimmed samples. Once block b is complete at
the trim output, the 16 + NT - 1 signs from ``x_t[OBS_FIRST + M - NT + 1]`` to
``x_t[OBS_FIRST + 15 + M]`` are selected and delayed to the slicer output of block b. One
correlator and one accumulator datapath serve every coefficient, and the fractions sit in a
ring that rotates with every valid slicer block. A coefficient is read again only NC valid
blocks after its last visit, at least 13 cycles, so its previous update has always reached
the working set by then.

Timing, tags and flips
~~~~~~~~~~~~~~~~~~~~~~

The update from block b carries block b's tag. For a block captured on input edge n it is
on the update port in the cycle that ends with edge ``n + LAT_IN + LAT_TRIM + FFE latency
+ LAT_SLICER + LAT_ADAPT`` (``LAT_ADAPT`` = 2), which is edge n + 12 in SR and n + 13 in
LR (n + 14 in LR at 16 lanes). The commit controller writes it into the working set on
that edge when its tag equals the working tag and the cycle is not a flip cycle, and
drops it otherwise. The engine keeps ``f'`` exactly when the write is made.

At every flip each ``f`` is set to ``2^14``, so every accumulator restarts in the middle of
the interval of its coefficient in the new working set: a commit that loads COEF restarts
adaptation from the committed values, and a commit without COEF carries the adapted values
over and loses only fractions. Because a write takes the floor, the coefficient then
changes after a net move of at least half an LSB up or more than half an LSB down. The
restart is therefore biased up by half the smallest step, ``2^-mu_ffe`` LSB for taps,
``2^-mu_fb`` for the feedback tap and ``2^-(mu_level + 1)`` for levels. A coefficient at
its upper bound restarts half an LSB above it, so a downward write of less than half an
LSB is clamped back, and one at its lower bound rises after half an LSB. Both hold only
until its next clamped write. The blocks in the pipeline at the flip carry the old tag, so
their updates are dropped, and the first update written after a flip comes from the first
block with the new tag. The visit pointer runs on across the flip.

.. list-table:: An update that meets a flip (flip edge F, update on the port in the cycle
   ending with edge U)
   :header-rows: 1

   * - edge of the update
     - outcome
   * - U = F - 1 or earlier
     - written into the working set; at the flip it is carried into the new set if COEF
       is not in the commit mask, and replaced by the bank's value if it is
   * - U = F
     - dropped (the flip cycle), and ``f`` is set to ``2^14`` by the flip
   * - U > F with the old tag
     - dropped; the draining set never changes
   * - U > F with the new tag
     - written into the new working set, starting from ``f`` = ``2^14``

Error rate with adapted taps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LR symbol error rate with adapted taps is judged against a floating-point model of the
FFE and the MLSE that decides the same ADC samples. Its FFE taps are the MMSE taps of the
run as sampled: the least-squares solution of ``y_k = L[a_k] + (h / 128) * L[a_{k-1}]``
over the counted symbols, where ``a`` are the transmitted level indices and ``L`` and
``h`` are the levels and feedback tap of the test case, which the model holds. The
real-valued FFE has neither rounding nor saturation. A floating-point LMS on the same
samples converges to these taps in the mean, so the ratio of the two rates measures what
the sign-sign engine, its held taps and the fixed-point datapath cost. The RTL rate must
be at most 1.5 times the model's, at the noise where the model gives about 1e-4, on the
nominal LR channel.

After a bring-up the rate is counted from 4,096 cycles after BRINGUP_DONE. With the default
timers bring-up takes at most 27,200 cycles, so the count starts within 2^15 cycles of signal
detect. On the LR channels of other loss the ratio to the model is a measured figure, not a
bound.

Convergence
~~~~~~~~~~~

We judge convergence on the learning curve of the top-level tests, the mean ``|e_k|`` over
every lane of the valid slicer blocks in windows of 256 cycles. At ±200 ppm the 16 lanes at
either edge of a 160-lane block sample on average 0.0144 UI off the loop's lock point, in
opposite directions at the two edges, so a curve over one edge swings with the jitter, while
the whole block gives the error that the data carries. Cycles count from the flip of the
commit that starts adaptation, and the first window starts when that commit ends. The curve
holds 96 windows (24,576 cycles), and its steady level is the mean over the windows that
start 16,384 cycles or more after the first.

* The taps have converged at the first window from which every window is at most 1.1 times
  the steady level plus 0.25. This window must start within 16,384 cycles, the default
  ``t_ffe``.
* With the clock recovery in loop mode the curve must not rise again once converged. A level
  is the mean over four consecutive windows, and every window from the converged one on is
  at most 1.25 times the lowest level that ends before it plus 0.25. A curve that falls and
  then climbs back towards its start fails this rule, although its last windows set the
  steady level.

Commits
-------

The DSP side owns two sets, S0 and S1. One is the working set: new blocks are tagged with
it and adaptation writes into it. The other is draining (the old working set, frozen at
the flip and still read by old-tagged blocks) or free. The APB side owns two banks, each
holding the groups COEF, SHAPE, MLSE and GEAR, and one control shadow holding CTRL.

.. list-table:: Commit groups
   :header-rows: 1

   * - bit
     - group
     - contents
   * - 0
     - COEF
     - FFE taps, feedback tap (alpha or DFE tap), levels, MLSE reliability threshold,
       slicer margin
   * - 1
     - SHAPE
     - tap count, main-cursor position
   * - 2
     - MLSE
     - MLSE enable (LR; ignored in SR)
   * - 3
     - GEAR
     - loop gains kp, ki, pmax, frequency aid
   * - 4
     - CTRL
     - the control shadow

A software commit runs as follows.

1. Software writes the bank it will commit (not the active one) and/or the control shadow,
   then writes COMMIT with the group mask and the bank select. The write returns PSLVERR
   and does nothing if a commit is in flight, if the block is not ready (see the in-reset
   flag handshakes), if the mask is empty once the MLSE bit is dropped in SR, or if the
   mask holds a bank group and the selected bank is the active one.
2. Otherwise the configuration side locks the selected bank (when the mask holds a bank
   group) and the control shadow (when it holds CTRL), and raises the commit request with
   the mask, the bank and the shadow. Writes to a locked bank or shadow return PSLVERR. A
   commit is in flight from this point while the request or the synchronized acknowledge
   is high.
3. The DSP side arms, sees the request and asks the sequencer for a grant. The sequencer
   grants software commits in idle, tracking and fail, and never while one of its own
   commits is outstanding. A software commit that is still waiting for its flip when the
   sequencer leaves idle, tracking or fail ends as aborted; ``sw_abort`` aborts every
   software commit still waiting for its grant or its flip (see `Bring-up sequencer`_).
4. After the grant, the DSP side copies the masked groups into the free set in one cycle
   and waits ``COPY_WAIT`` = 4 cycles, longer than the request synchronizer. An APB
   reset that overlapped the copy lowers the request, which is seen within this wait and
   cancels the commit.
5. On the next epoch boundary the flip happens on one edge: the unmasked groups are copied
   from the working set into the new set, the new set becomes the working set, and the
   input tag flips. The epoch counter is a 16-bit counter that is 0 during the DSP reset and
   counts every edge after it; an epoch boundary is an edge at which its low ``E`` bits
   become zero, ``E =
   max(4, epoch_log2)`` of the working set (default 8, 256 cycles).
6. The DSP side then drains for ``DRAIN_CYCLES`` = 32 cycles, longer than the deepest
   pipeline, after which the old set is free. It raises the acknowledge with result DONE.
   The acknowledge rises on edge F + 32, where F is the flip edge. A sequencer commit is
   done on edge F + 33. When the configuration side sees the acknowledge, the committed
   bank becomes the active bank (if the mask held a bank group), the locks are released,
   the result is recorded, the COMMIT event is raised and the request falls.

A commit ends as ABORTED when the sequencer aborts it before the flip, or when the DSP
side is reset while the request is high. In the second case the request stays high and the
DSP side refuses it with result ABORTED once it is ready again. An APB reset cancels every
software commit that has not flipped and lets one that has flipped finish its drain;
neither is acknowledged. A commit whose copy an APB reset overlapped therefore never
flips.

The sequencer issues its own commits (GEAR with the acquisition or tracking preset of
CTRL, MLSE with enable 1) inside the DSP domain through the same copy, flip and drain, so
they need no configuration clock. A commit can complete while ``pclk`` is stopped; the
configuration side sees the acknowledge when its clock returns.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - APB write to a bank or the shadow during a commit's copy
     - the bank and shadow being copied are locked, so the write returns PSLVERR and the
       copy sees stable data; writes to the other bank proceed
   * - software commit and sequencer commit
     - never outstanding together: a software commit is granted only when no sequencer
       commit is outstanding, and the sequencer starts a commit only when no granted
       software commit is outstanding. When both ask on the same cycle, the software commit
       waits.
   * - adaptation update and flip
     - an update on the cycle before the flip is written and carried over for the unmasked
       groups; an update on the flip cycle is dropped; after the flip, updates with the old
       tag are dropped, so the draining set never changes, and the engine's accumulator
       fractions restart at half an LSB so that adaptation restarts from the new set's
       coefficients
   * - adaptation update and the copy of a commit
     - the copy writes the free set and updates write the working set; updates up to the
       cycle before the flip are carried into the new set for the unmasked groups
   * - two commits back to back
     - the second COMMIT returns PSLVERR until the first has ended
   * - snapshot and a counter increment
     - the snapshot captures every status field and counter on one DSP edge; an increment
       on that edge is in the snapshot if it is in the counter after the edge
   * - interrupt set and clear on one cycle
     - set wins on both sides: a W1C of a bit on the cycle its event is raised leaves the
       bit set, and a DSP event on the cycle its clear arrives leaves it sticky
   * - histogram update and readout of the same bin
     - the read returns the count before or after the update; the order is free and no
       update is lost

Error rate across a commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit made under traffic keeps the output at one constant delay to the transmitted
symbols, keeps every ``pi_code`` step within the phase-code step bound, and may at most
double the symbol error rate for the 1,000 cycles that follow it. We judge the last rule
with the following statistic.

* The line carries PRBS31 at zero ppm with white noise at the ADC input, 3.5 codes rms in
  SR and 3.0 in LR, which gives a symbol error rate of about 7e-4 in SR and 4e-4 in LR
  with the MLSE on (about 110 and 65 errors per 1,000 cycles at 160 lanes), so that every
  window holds enough errors to compare. The clock recovery runs with its reset values.
* The reference window is the 2,000 cycles of output that end when COMMIT is written, and
  it must hold at least 50 errors.
* The checked window is the 1,000 cycles of output that start with the first block of the
  new set, captured on the flip edge.
* The checked window may hold no more symbol errors than the reference window, which is
  twice the reference rate.
* A commit of the MLSE enable or of alpha changes the detector's steady state, so its
  reference is the larger of the window before the commit and the 2,000 cycles after the
  checked window.

Interrupts
~~~~~~~~~~

DSP events (LOS, LOL, bring-up done and fail, PRBS error, histogram full) are sticky in the
DSP domain and cross as levels. The configuration side sets the IRQ_STATUS bit when the
synchronized level is high and no clear of that bit is in progress. A W1C of a set bit
clears it and raises the clear request of that event on the write edge itself, so no
further ``pclk`` edge is needed. The DSP side clears its sticky bit on the edge where it
acknowledges the request. While both sides are ready this is the fifth ``clk_dsp`` edge
after the write edge, or the sixth when the first synchronizer stage misses the request.
An event raised before that edge is cleared with the one software has seen. An event raised
on that edge or later stays sticky and sets the bit again once the handshake has ended,
because the synchronized level is not looked at for that bit until then. Two events in a
row can therefore never cancel, whatever ``pclk`` does after the write. A W1C while the
block is not ready starts no handshake, so the bit is set again if the DSP side still holds
the event. The COMMIT event is raised on the configuration side when a commit ends, done or
aborted.

Commands and snapshot
~~~~~~~~~~~~~~~~~~~~~

Writing a 1 to a CMD bit starts a four-phase handshake for that command; the write returns
PSLVERR and starts nothing if any selected command is busy or the block is not ready. A
command acts on one DSP edge, free within the latency bound of its handshake. A command
that was in flight across a DSP reset is answered as not served and sets its bit in
CMD_STATUS[20:16].
SNAPSHOT captures the whole status of the DSP side on one edge and returns it with the
acknowledge; the configuration side copies it into the snapshot registers, which then
read the same values until the next snapshot.

Register map
------------

All registers are 32 bits at word-aligned byte addresses. Writes use ``pstrb``: a byte
whose strobe is 0 keeps its value (for COMMIT, CMD and IRQ_STATUS it counts as zero).
Reserved bits read 0 and ignore writes. PSLVERR is returned, with no effect, for an access
to an unmapped address, a write to a read-only register, and the cases given with each
register. Reads of the banks and the shadow never return PSLVERR. ``irq`` follows
``|(IRQ_STATUS & IRQ_ENABLE)`` one ``pclk`` cycle later.

.. list-table:: Registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x53544701
     - identification
   * - 0x004
     - CONFIG
     - RO
     - 
     - [15:0] LANES, [20:16] NT, [24] variant (0 LR, 1 SR)
   * - 0x008
     - COMMIT
     - WO, reads 0
     - 
     - [4:0] group mask (COEF, SHAPE, MLSE, GEAR, CTRL), [8] bank select
   * - 0x00C
     - COMMIT_STATUS
     - RO
     - 0x0
     - [0] busy, [2:1] result of the last commit (0 none, 1 done, 2 aborted),
       [3] active_valid, [4] active bank, [5] ready, [6] bank 0 locked,
       [7] bank 1 locked, [8] shadow locked, [13:9] mask of the last COMMIT accepted,
       recorded at its write (the MLSE bit reads 0 in SR)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0x0
     - [0] COMMIT, [1] LOS, [2] LOL, [3] BRINGUP_DONE, [4] BRINGUP_FAIL, [5] PRBS,
       [6] HIST_FULL
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x0
     - [6:0] enable per IRQ_STATUS bit
   * - 0x018
     - CMD
     - WO, reads 0
     - 
     - [0] START, [1] SNAPSHOT, [2] CLEAR, [3] HIST_RUN, [4] HIST_STOP
   * - 0x01C
     - CMD_STATUS
     - RO
     - 0x0
     - [4:0] busy per command, [8] a snapshot has completed (cleared when SNAPSHOT
       starts), [20:16] not served per command (set when the command is answered as not
       served, cleared when it starts again)
   * - 0x020
     - SNAP_CDR
     - RO
     - 0x0
     - [6:0] pi_code, [8] lock, [9] tracking gear (``faid_en`` = 0)
   * - 0x024
     - SNAP_FREQ
     - RO
     - 0x0
     - f, sign-extended
   * - 0x028
     - SNAP_AGC
     - RO
     - 0x0
     - [5:0] vga_code, [8] signal detect
   * - 0x02C
     - SNAP_SET
     - RO
     - 0x0
     - [15:0] flip count (wrapping), [16] working tag, [23:20] sequencer state,
       [24] PRBS checker in sync
   * - 0x030
     - SNAP_PRBS_ERR
     - RO
     - 0x0
     - ``prbs_errors``, bit errors of the checked blocks, saturating
   * - 0x034
     - SNAP_PRBS_BITS
     - RO
     - 0x0
     - ``prbs_bits_hi``, bits 47:16 of the saturating count of checked bits
   * - 0x038
     - SNAP_SNR_SIG
     - RO
     - 0x0
     - ``snr_signal``, sum of ``y_k^2`` of the last complete window, saturating
   * - 0x03C
     - SNAP_SNR_ERR
     - RO
     - 0x0
     - ``snr_error``, sum of ``e_k^2`` of the last complete window, saturating
   * - 0x040
     - HIST_ADDR
     - RW
     - 0x0
     - [8:0] bin (row x 32 + column); a write starts a read, PSLVERR when one is busy or
       the block is not ready
   * - 0x044
     - HIST_DATA
     - RO
     - 0x0
     - [15:0] count, [30] read not served, [31] read complete (both cleared by a
       HIST_ADDR write)
   * - 0x048
     - SNAP_BRINGUP
     - RO
     - 0x0
     - [19:0] cycles of the last bring-up, signal detect to TRACK
   * - 0x080 + 4s
     - SNAP_OFFSET[s]
     - RO
     - 0x0
     - [11:0] applied offset of slice s, 1/16 LSB, sign-extended
   * - 0x100 + 4w
     - BANK0 word w
     - RW
     - see below
     - bank 0; PSLVERR while bank 0 is active or locked
   * - 0x180 + 4w
     - BANK1 word w
     - RW
     - see below
     - bank 1; PSLVERR while bank 1 is active or locked
   * - 0x200 + 4w
     - CTRL word w
     - RW
     - see below
     - control shadow; PSLVERR while locked

.. list-table:: Bank words (both banks)
   :header-rows: 1

   * - word
     - group
     - fields
     - reset (LR / SR)
   * - 0 .. 23
     - COEF
     - [8:0] FFE tap w, signed, 64 = 1.0 (SR: words 8 to 23 are reserved)
     - 64 at the main cursor (3 / 1), else 0
   * - 24
     - COEF
     - [7:0] feedback tap, signed, 128 = 1.0 (alpha in LR, DFE tap in SR)
     - 64 / 0
   * - 25
     - COEF
     - [7:0] L0, [15:8] L1, [23:16] L2, [31:24] L3, signed
     - -72, -24, 24, 72 / -96, -32, 32, 96
   * - 26
     - COEF
     - [7:0] mlse_rel_thr, [15:8] slicer_margin
     - 20, 8 / 8, 8
   * - 27
     - SHAPE
     - [4:0] ntaps, [12:8] main
     - 24, 3 / 8, 1
   * - 28
     - MLSE
     - [0] enable
     - 0
   * - 29
     - GEAR
     - [4:0] kp, [12:8] ki, [23:16] pmax, [24] faid_en
     - the acquisition preset
   * - 30
     - GEAR
     - [7:0] faid_step
     - the acquisition preset
   * - 31
     - 
     - reserved
     - 0

.. list-table:: Control shadow words (group CTRL)
   :header-rows: 1

   * - word
     - fields
     - reset
   * - 0 .. 7
     - trim gain of slices 4w .. 4w+3, one byte each, 128 = 1.0
     - 128
   * - 8
     - [0] ofs_track_en, [11:8] ofs_mu
     - 0, 10
   * - 9
     - [0] agc_en, [1] agc_ungated, [11:8] agc_window, [23:16] agc_target,
       [31:24] agc_deadband
     - 0, 0, 6, 24, 2
   * - 10
     - [7:0] sd_assert, [15:8] sd_deassert
     - 8, 4
   * - 11
     - [0] precode_en, [1] lane_rev, [2] bit_swap
     - 0
   * - 12
     - [3:0] epoch_log2
     - 8
   * - 13
     - [0] cdr_manual, [14:8] manual_code, [19:16] ctle_code
     - 0, 0, 8
   * - 14
     - [7:0] eye_thr, [15:8] eye_open, [23:16] eye_closed, [31:24] lock_eye_thr
     - 12, 32, 56, 88 / 16, 32, 48, 88
   * - 15
     - [3:0] lock_window, [5:4] lock_good, [15:8] lol_slips, [31:16] lock_pd_thr
     - 10, 1, 1, 128
   * - 16
     - [15:0] lol_pd_thr, [31:16] lock_f_thr
     - 768, 4096
   * - 17
     - [15:0] lol_f_thr, [23:16] esc_step
     - 16384, 4
   * - 18, 19
     - acquisition gear preset, laid out as bank words 29 and 30
     - kp 12, ki 21, pmax 64, faid_en 1, faid_step 255
   * - 20, 21
     - tracking gear preset, laid out as bank words 29 and 30
     - kp 12, ki 21, pmax 16, faid_en 0, faid_step 0
   * - 22
     - [0] adapt_freeze, [11:8] mu_ffe, [15:12] mu_level, [19:16] mu_fb, [27:24] leak
     - 1, 8, 6, 8, 0
   * - 23
     - [23:0] hold_tap, [24] hold_fb, [25] hold_level. In SR, hold_tap[23:8] are stored
       and read back and have no effect.
     - main and first precursor taps held
   * - 24
     - [7:0] bound_tap, [14:8] bound_fb, [22:16] level_min, [30:24] level_max
     - 255, 127, 8, 120
   * - 25
     - [1:0] prbs_poly (0 PRBS7, 1 PRBS15, 2 and 3 PRBS31), [2] prbs_en, [3] hist_mode
       (0 previous symbol, 1 slice pair), [11:8] snr_window (window of 2^snr_window
       valid blocks)
     - 2, 0, 0, 10
   * - 26
     - [15:0] t_sigdet, [31:16] t_agc
     - 1024, 2048
   * - 27
     - [15:0] t_acq, [31:16] t_ffe
     - 8192, 16384
   * - 28
     - [15:0] t_track
     - 1024

Both DSP-side sets reset to the defaults of the bank and shadow words above.

Monitors
--------

Three monitors watch the data path: an SNR meter on the slicer, a two-dimensional
histogram on the FFE output and a PRBS checker on the decoded bits. Each takes in only
valid blocks and reads its fields from the set named by the tag of the block it takes in.
In the timing rules below a block is named by the input edge ``n`` that captured it, and
two latencies are used:

* ``Lf = 3 + B + P``, where ``B + P`` is the FFE latency of the table in `Latency`_
  (FFE block after edge ``n + Lf - 1``), and ``Ls = Lf + 3`` (slicer block after edge
  ``n + Ls - 1``). ``Ls`` is 11 for LR at 32 and 160 lanes, 12 for LR at 16 lanes and
  10 for SR.
* ``Ld``, the data latency (decoded block in the decode's first register after edge
  ``n + Ld - 2``).

SNR meter
~~~~~~~~~

For every valid slicer block the meter forms, over lanes 0 to 15:

.. code-block:: text

   s = sum of y_k^2        y from the FFE block that the slicer block decided
   q = sum of e_k^2        e from the slicer (errors of the slicer decisions, also in LR)

A window is ``2^snr_window`` valid slicer blocks long, counted by a window counter that
advances on every valid slicer block, resets to 0 and restarts after each window. A
block ends a window when the counter is at least ``2^snr_window - 1``, with
``snr_window`` from that block's set. The sums ``S`` and ``Q`` of the window are 32 bits
unsigned and saturate at ``2^32 - 1``. When a block ends a window, ``snr_signal`` and
``snr_error`` take the window's sums including that block, and both sums restart from 0
with the next valid block. Invalid blocks change nothing. A block that ends a window
changes ``snr_signal`` and ``snr_error`` on edge ``n + Ls + 2``. Both read 0 until the
first window ends.

Histogram
~~~~~~~~~

The histogram holds 512 bins of 16-bit counters in one 1R1W RAM. Bin ``row x 32 +
column`` is addressed by HIST_ADDR. Every valid FFE block gives one sample from lanes 0
and 1 (and from the block's ADC slice in mode 1):

.. list-table::
   :header-rows: 1

   * - ``hist_mode``
     - column (0 to 31)
     - row (0 to 15)
   * - 0
     - ``(y_1 + 128) >> 3``
     - ``(y_0 + 128) >> 4``, the previous symbol
   * - 1
     - ``(y_1 + 128) >> 3``
     - ``((adc_slice + 1) mod 32) >> 1``, the slice pair of lane 1

The histogram is idle after reset and counts nothing. The RAM is not reset. A bin reads an
undefined value until a HIST_RUN has cleared it, and a DSP reset leaves its contents.

* HIST_RUN clears every bin, one per cycle for 512 cycles, and then counts. A HIST_RUN
  that acts on edge R clears bin k on edge R + 1 + k and counts the FFE blocks from the
  cycle that ends with edge R + 513. A HIST_RUN during a clear restarts the clear from
  bin 0. No sample is taken while a clear is in progress.
* HIST_STOP ends counting. During a clear it lets the clear finish, and counting does not
  start. Samples already taken are still added. When both commands arrive on one cycle,
  HIST_RUN wins.
* While counting, every valid FFE block adds 1 to its bin, saturating at 65,535. The
  count of a block is in the RAM after edge ``n + Lf + 2`` unless it was deferred (below).

Updates are read-modify-write through the RAM's one read port, with the new count of an
update forwarded to the next one, so back-to-back samples of one bin all count. A
HIST_ADDR read shares the read port with the updates:

* It is served at once when the cycle's sample needs no RAM read (no sample, or a sample
  of the bin being updated in the cycle before) or reads the same bin.
* Otherwise, when no hit is deferred, the cycle's sample is deferred: it is held with a
  count of 1 and the read is served at once. The deferred hit is written as one update on
  the next cycle without a sample or with a sample of its bin, which then adds to it.
* Otherwise the read waits for a cycle of the first kind. With every block valid and
  every sample in a bin other than the deferred one this can last while counting runs,
  so software stops the histogram when it needs a bounded read time.

A read returns the count of the bin in the RAM at that moment, so an update of the same
bin that is in flight or deferred may or may not be in it; no update is ever lost, and
after HIST_STOP and 4 cycles every read returns the final count. A read during a clear
returns the old count or 0.

Every update whose new count is 65,535 raises the HIST_FULL event, including updates of a
counter that was already saturated.

PRBS checker
~~~~~~~~~~~~

The checker takes the ``N = 2 x LANES`` decoded bits of every block in transmit order,
before the lane and bit order options: lane 0 first, and within a symbol the MSB of
``gray(u_k)`` first. It checks one of three sequences, chosen by ``prbs_poly``:

.. list-table::
   :header-rows: 1

   * - ``prbs_poly``
     - sequence
     - recurrence on the bit stream
   * - 0
     - PRBS7, ``x^7 + x^6 + 1``
     - ``b[i] = b[i-7] ^ b[i-6]``
   * - 1
     - PRBS15, ``x^15 + x^14 + 1``
     - ``b[i] = b[i-15] ^ b[i-14]``
   * - 2 and 3
     - PRBS31, ``x^31 + x^28 + 1``
     - ``b[i] = b[i-31] ^ b[i-28]``

The sequences are not inverted. The checker keeps a sync flag (reset 0), a generator
state ``G`` and the last 31 received bits of the previous block with that block's valid
bit. For every decoded block ``j``, valid or not, with ``en`` and ``poly`` from its set:

.. code-block:: text

   R         = sync ? G : last bits of block j-1
   E         = the N bits that continue R under the recurrence
   err       = number of bits where block j differs from E
   checked   = en & valid(j) & sync
   acquire   = en & valid(j) & !sync & valid(j-1) & (err == 0)
   loss      = checked & (err >= 32)
   G         = last bits of E                       after every block
   sync      = !en ? 0 : loss(j-2) ? 0 : acquire ? 1 : sync

Out of sync the previous block seeds the generator, and the first block that continues
it without error brings the checker into sync, so the block after it is the first one
checked. A block with 32 or more errors drops sync two blocks later, so the two blocks
that follow it are still checked and counted. The generator runs free in sync, over
invalid blocks as well, because the line does not stop while a block is invalid. At
LANES = 16 a block has 32 bits, so only a block with every bit wrong drops sync.

Counts and events:

* Only checked blocks count: the error counter (32 bits) adds ``err`` and the bit counter
  (48 bits) adds ``N``. Both saturate. ``prbs_errors`` is the error counter and
  ``prbs_bits_hi`` is bits 47:16 of the bit counter. Out of sync nothing is counted.
* A checked block is in the counters after edge ``n + Ld + 1``. ``prbs_sync`` rises on
  edge ``n + Ld - 1`` of the block that acquires. It falls on edge ``n + Ld + 1`` when
  block ``n`` lost sync, and on edge ``n + Ld - 1`` when block ``n`` has ``en`` = 0.
* Every checked block with at least one error raises the PRBS event.
* CLEAR zeroes both counters; counts of a block added on the same edge are dropped. It
  leaves the sync flag and the generator alone.
* ``prbs_en`` = 0 holds the counters, raises no event and clears the sync flag, so the
  checker acquires again when it is enabled.

Loss of signal and loss of lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LOS event is the fall of signal detect and the LOL event the fall of lock.

Bring-up sequencer
------------------

The sequencer brings the link from signal detect to tracking and owns every in-service
change of the loops. It runs in the DSP domain, reads its timers and presets from the
working set's CTRL group, and issues its own commits (GEAR and MLSE) through the commit
path. It never writes a set directly.

.. list-table:: Sequencer states
   :header-rows: 1

   * - state
     - code
     - ``agc_run``
     - ``adapt_run``
     - ``cdr_hold``
     - software grant
     - leaves for
   * - IDLE
     - 0
     - 1
     - 1
     - 0
     - yes
     - WAIT_SIGNAL on START
   * - WAIT_SIGNAL
     - 1
     - 0
     - 0
     - 1
     - no
     - AGC on signal detect, FAIL after ``t_sigdet`` cycles
   * - AGC
     - 2
     - 1
     - 0
     - 0
     - no
     - after ``t_agc`` cycles: ACQUIRE, or REACQUIRE once trained
   * - ACQUIRE
     - 3
     - 0
     - 0
     - 0
     - no
     - FFE on lock, FAIL after ``t_acq`` cycles
   * - FFE
     - 4
     - 0
     - 1
     - 0
     - no
     - after ``t_ffe`` cycles: MLSE (LR) or TRACK (SR)
   * - MLSE
     - 5
     - 0
     - 1
     - 0
     - no
     - TRACK on the edge after its commit is done, FAIL after ``t_track`` cycles
   * - TRACK
     - 6
     - 1
     - 1
     - 0
     - once its commit is done
     - REACQUIRE on loss of lock
   * - REACQUIRE
     - 7
     - 1
     - 0
     - 0
     - no
     - TRACK on lock, FAIL after ``t_acq`` cycles
   * - FAIL
     - 8
     - 1
     - 0
     - 0
     - yes
     - WAIT_SIGNAL on START

When exits meet on one edge, loss of signal wins, then loss of lock, then lock or a commit
done, then the timer, in every state including TRACK. A START on the edge that enters FAIL
is ignored. BRINGUP_DONE is raised whenever TRACK's commit is done, also when the state is
left on that edge. ACQUIRE, REACQUIRE and MLSE act on their commit done from the next edge,
so on the edge at which it is done their timer can still leave to FAIL.

IDLE leaves the loops to software: the AGC runs when ``agc_en`` is 1 and the adaptation
engine when ``adapt_freeze`` is 0. FAIL leaves the AGC to software in the same way but
stops adaptation whatever ``adapt_freeze``. FAIL is also reached on a dead line (no signal
for ``t_sigdet`` cycles in WAIT_SIGNAL), and there the updates on zero input would drive
the inner levels to ``level_min`` and the taps away from their values, which the next
START would then acquire with. In the other states ``agc_run`` and ``adapt_run`` gate
those bits, so software clears ``adapt_freeze`` (a CTRL commit) before START when bring-up
is to train the FFE. A START in any other state is ignored.

The sequencer also drives ``agc_fast``, 1 in the AGC state only, which gives the AGC its
short gated windows, and ``agc_track``, 1 in TRACK and REACQUIRE, which gives it the wide
band (see `AGC`_), so that the gain set in the AGC state holds through TRACK unless the
level moves. Two outputs tell the clock recovery that the link is in service (see `Clock
recovery`_). ``cdr_scale``, 1 in TRACK and REACQUIRE and in every state once the sequencer
is trained, turns on the SR detector's second sum. ``cdr_service``, 1 in TRACK and in a
REACQUIRE entered from TRACK by a loss of lock, lets a slip step the frequency only within
a slip train out of lock, from its third slip or once the train has stepped it, and holds
the escape on lock, the level hold and such a train. It is 0 in a REACQUIRE entered from
the AGC state.

Each state counts its cycles from the edge it is entered on with a 16-bit timer. A timer
``t`` expires on the cycle the count reaches ``t`` (a value of 0 expires on the first
cycle). Every state other than IDLE, TRACK and FAIL therefore ends within its timer, which
is the sequencer's progress property.

Sequencer commits
~~~~~~~~~~~~~~~~~

Four states commit, each with at most one request on the sequencer port:

* ACQUIRE and REACQUIRE: GEAR with ``gear_acq`` of CTRL;
* MLSE: MLSE with enable 1;
* TRACK: GEAR with ``gear_trk`` of CTRL.

The request rises on the edge that ends the state's first cycle, or behind an earlier
request on the second edge after that request falls, unless the state is left on that
edge. A state left before its request rises (a timer of 0, or a loss of signal or of lock
on its first cycle) makes no commit.

ACQUIRE and REACQUIRE look for lock only after their commit is done, and their timer
includes the commit. MLSE, like them, moves on from the edge after the one at which its
commit is done. TRACK is reached, and bring-up complete, when its commit is done;
until then the TRACK row's grant does not apply and the commit wait is bounded by
``t_track``, expiring to FAIL. A request is held until ``seq_done`` and is low for at
least one cycle before the next. A request raised before a loss of signal or of lock is
never withdrawn, because the commit controller may have started it: it runs to its end,
and the new state raises its own request after it. The commit controller starts a
sequencer request on its first idle cycle, so a request waits only behind a software
commit's drain, and it never runs a sequencer commit and a software commit together.

Software commits
~~~~~~~~~~~~~~~~

``sw_grant`` is 1 in IDLE, FAIL and in TRACK once its commit is done, while no sequencer
request is raised. When the sequencer leaves one of those states for any other state (a
START leaving FAIL and TRACK falling to FAIL included), it raises ``sw_abort`` for the
first cycle in the new state, so a software commit that waits for its grant or its flip
ends as aborted. A software commit that arrives during bring-up waits, ungranted,
until TRACK. Re-acquisition therefore never meets a software flip.

Loss of lock and loss of signal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer samples ``lock`` and ``signal_detect`` of the clock recovery and the AGC.

* Loss of signal (signal detect 0) in AGC, ACQUIRE, FFE, MLSE, TRACK or REACQUIRE
  returns to WAIT_SIGNAL. Adaptation stops, and ``cdr_hold`` keeps ``f`` and any escape
  ramp while the signal is absent. The AGC state then runs before re-acquisition because
  the signal may come back at another amplitude.
* Loss of lock (lock falling) in TRACK goes to REACQUIRE with the adapted taps frozen.
  In FFE or MLSE it goes back to ACQUIRE, whose timer restarts.
* The sequencer is trained from the edge at which TRACK's commit is first done after a
  START, also when that edge leaves TRACK. A trained sequencer re-acquires through
  REACQUIRE and returns to TRACK without a new FFE phase. START and the DSP reset clear
  it.

Events and status
~~~~~~~~~~~~~~~~~

BRINGUP_DONE is raised when TRACK's commit is done, after a bring-up or a
re-acquisition, and BRINGUP_FAIL on every entry into FAIL. ``SNAP_SET[23:20]`` holds the
state code. ``SNAP_BRINGUP`` holds the length of the last bring-up that started in
WAIT_SIGNAL, the number of edges after the one that leaves WAIT_SIGNAL on signal detect, up
to and including the one at which TRACK's commit is done. It saturates at 2^20 - 1 and
reads 0 until the first bring-up. A bring-up from WAIT_SIGNAL is counted whichever
acquisition state follows it. A re-acquisition after a loss of lock in TRACK, which does
not pass WAIT_SIGNAL, leaves it unchanged.

With the defaults, bring-up from signal detect to TRACK takes at most ``t_agc`` +
``t_acq`` + ``t_ffe`` + two commits of one epoch plus the drain each, that is
2,048 + 8,192 + 16,384 + 2 x 288 = 27,200 cycles, within the specification's 2^15.

Observation points for testbenches
----------------------------------

The core names three signals for testbenches:

* ``in_tag``, the tag of the block in the input register.
* ``flip``, high in the one cycle that ends with the edge at which the tag flips. The block
  captured on that edge is the first with the new tag.
* ``cmd_pulse[CMD_START]``, high in the one cycle that ends with the edge at which the
  sequencer takes a START command.

The reference model takes the flip edge from ``flip`` and the START edge from
``cmd_pulse[CMD_START]``, and checks everything else. A command reaches the DSP side through
a synchronizer, so the edge at which the sequencer takes START depends on the phase of the
two clocks.
