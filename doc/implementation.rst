Implementation notes
====================

The design is synthesized and laid out with the OpenROAD flow on ASAP7. ``FLOW_HOME``
must point to the flow. None of these runs is part of CI.

Synthesis and timing
--------------------

``make timing`` synthesizes single units and times them at the slow (SS) and fast (FF)
corners. ``make synth`` synthesizes a whole variant (``SYNTH_LANES``, 160 by default,
``VARIANTS="lr sr"``) with every repeated unit mapped once as a module, and times the
linked netlist at both corners with ``clk_dsp`` at 332.03 MHz. ``pclk`` is timed at the
same period, the fastest that the specification supports, although the product runs it at
200 MHz.
Both use ideal clocks and no wires, so their slack is not a layout result.

* LR timing at 160 lanes needs about 13.4 GB. ``make synth`` runs each step under a 16 GB
  address space limit, and ``SYNTH_STEPS=sta`` repeats the timing alone on the last
  netlist. On this tree LR took 37 minutes of synthesis and 13.3 GB for timing, and SR 21
  minutes and 4.1 GB, beside layouts and a CI run.
* The FFE window select, the trim's zeroing valid and the decode's output valid, order
  fields and (LR) source and precoding enables have one register copy per 16 lanes, and the
  FFE taps one per 8 lanes,
  kept through synthesis like the slicer's set-derived registers. Without them every FFE
  coefficient bit drove all 160 lanes, far beyond the slew and load limits.
* Every lane group also has its own copy of the last step of the FFE window select, driven
  by its own select copy, and registers its part of the window, so every window sample bit
  is a DFFHQx4 flop that drives at most 16 lanes. The mapper does not see the lane loads
  behind the kept lane module, so a gate at that place is mapped far too weak. The window
  register takes the place of the lanes' product registers, and each lane multiplies in its
  first compress stage, so the FFE latency is unchanged. The taps are read once, on the
  specified edge, into one register and copied to the tap copies on the next edge.
* In SR the multiplies of the first compress stage load a tap bit about 6.2 fF per lane, so
  a copy serves 8 lanes. Bit 1 of the first tap then drives 36 to 49 fF at FF, against the
  92.16 fF limit of a DFFHQx4.
* The MLSE's branch references have one register copy per four chunks, kept apart like the
  slicer's copies. With a single copy, Yosys merged it with the slicer's equal reference
  register, which then drove 102.31 against its FF capacitance limit of 92.16.
* ``make synth`` counts the slew and capacitance violations at each corner and fails on
  any. The histogram macro's write mask is buffered in groups of four pins in
  ``syn/stg_ram_1r1w.sv``.
* In SR the precoding enable is still read combinationally from the set of the slicer's
  output tag, and the 160-lane input register zeroes the block with ``adc_valid`` straight
  from its port.
* The ``make timing`` figures were measured with 10 percent of the DSP period on the unit
  ports, before the SDC gave each side of a unit port half the period, and were not rerun.

.. csv-table:: Cells and area per unit at 160 lanes (``make synth``, instances times cells, area of one instance in µm²)
   :header: "unit", "SR", "LR"

   "top level (units not kept as modules)", "261,041, 34,461.1", "369,596, 67,341.6"
   "trim lane group", "10 x 16,247, 1,822.9", "10 x 16,297, 1,831.1"
   "FFE lane", "160 x 4,841, 557.2", "160 x 13,762, 1,600.4"
   "slicer lane", "160 x 1,526, 167.2", "160 x 1,549, 169.3"
   "slicer prefix", "28,184, 2,660.6", "28,184, 2,660.6"
   "loop filter", "2,842, 335.4", "2,751, 322.8"
   "eye state, slip classifier, slip train and escape ramp", "1,876, 243.6", "1,876, 243.6"
   "PRBS checker", "4,656, 706.8", "4,656, 706.8"
   "histogram", "957, 398.2", "1,001, 400.8"
   "MLSE branch metrics", "", "12 x 28,084, 3,423.8"
   "MLSE product trees (two halves)", "", "12 x 35,198, 4,135.3 and 12 x 34,523, 4,047.5"
   "MLSE forward and backward", "", "10 x 31,294, 4,049.1 and 10 x 29,671, 4,002.3"
   "MLSE decision", "", "10 x 8,206, 966.6"
   "total", "1,480,746, 172,937.9", "4,886,164, 602,599.6"

The MLSE product trees take about 4,900
cells per product. Their first stage holds two min-plus levels and the second the octet
level and the edge minimum, so there is no register between single levels left to remove.
Of the 10,464 cells of the metric line, 3,072 are buffers on its output ports.

Layout
------

``make pnr`` lays out the units of ``syn/pnr_units.txt`` at 16 lanes, from
``syn/config.mk`` and ``syn/constraint.sdc``, through detailed routing, fill and the final
report of the flow. ``syn/pnr_table.sh`` tabulates the routed results and fails while any
unit is missing or misses a limit. The flow gets ``PNR_THREADS`` threads (three by default),
and ``PNR_JOBS`` units (the cores divided by the threads) run at once. The list gives the
peak memory of each unit, and a unit starts only while the sum over the running units stays
within ``PNR_MEM_GB`` (nine tenths of the machine). Two runs with disjoint ``UNITS``
patterns can share the build folder, because every unit has its own folders.

* Each unit is elaborated flat by ``syn/synth_elab.tcl``, the script of ``make synth``. A
  unit with interface ports is laid out through its flat-port view in ``syn/units`` or
  ``dv/formal``. ``make lint`` fails if a view leaves a port of its unit unconnected.
* The units are the modules that ``make synth`` keeps and the parts of its top level. The
  trim is split into one lane group (``stg_trim_lanes``) and its tables, statistics,
  tracking and AGC (``stg_trim_track``). The input register, the CTLE code and the status
  and event logic are ``stg_core_glue``. The FFE's valid and tag pipeline is part of its
  window (``stg_ffe_window_layout``).
  The MLSE's block control, reference products and sample registers are in
  ``stg_mlse_front``.
* The core is filled to 40 percent unless the port bits need more perimeter. The die is
  then square with 0.12 µm of edge per port bit. Most units take both configuration sets as
  ports (959 bits each), so their dies are set by the pins.
* A unit port can meet logic of the neighbouring unit on both sides, so the SDC gives each
  side half the DSP period. The variant tops and the APB ports keep 10 percent. A port whose
  far end is a register can take an uneven split from the SDC's port budget table, keyed by
  design and port, whose two ends add up to one period. The table holds ``sw_abort``, the
  register file's ``rst_dsp_n``, its set and status ports with the core glue, the ports
  between the trim lane group and the trim tracking, and the ports between the MLSE metric
  chunk, trees, delay line and recursions, each with its reason.
* The port delays of a unit are taken from the clock at one of its own flops
  (``-reference_pin``), because once the trees are balanced at the top the neighbour's
  flops see the clock after the same latency. Measured on the loop filter, that latency is
  49 ps at BC and up to 119 ps at WC. The variant tops keep the ideal edge.
* Slack is that of the routed design with extracted parasitics and propagated clocks at WC
  (SS libraries) and BC (FF libraries). DRC is the detailed router's final violation count,
  and a net with two or more pins but no wire counts as unrouted. The report lists the worst
  path from an input port to each output port (``through`` lines of ``pnr_report.log``).

The layout table of the README holds the units routed on this tree or on earlier trees with
the same RTL and constraints of those units. The register file needs 34 hold buffers after
clock tree synthesis under the clock-referenced delays, and it routes with ``pclk`` at the
DSP period. The MLSE delay line and the LR FFE window have dies set by their pins, at 18 and
17 percent cells, so their clock trees span the die, and routing moved the hold of their
input registers by up to 7 ps past the repair of clock tree synthesis. Their hold repair
works to a 20 ps margin (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), which leaves them
at +9.9 ps and +14.9 ps of WC hold. The SR register file was not laid out on this tree.

The sequencer's end of ``sw_abort`` was timed on its synthesized netlist only, at +203 ps
of slow-corner setup slack (OpenSTA with ``syn/sta.tcl``). Each trim part synthesizes to
under 40,000 cells at 16 lanes (16,141 for the lane group and 24,920 for the tables and
tracking).

Gate level
----------

``make gate`` synthesizes both variants at 16 lanes with the script of ``make synth`` and
keeps the core wires that the top-level testbench observes (``u_core.flip``,
``u_core.in_tag`` and ``u_core.cmd_pulse``, through ``SYN_OBSERVE``). The bench also names
the working set and the sequencer state, which the SR wrapper ties off because ``sr_prbs31``
reads neither. The histogram's RAM macro has a behavioural model in ``dv/gate``.

* Icarus runs the whole netlist of each variant with the platform's cell models, whose
  flops power up unknown, and checks the control outputs after reset. Both variants pass
  411 checks, LR in 1.8 minutes with its compile.
* Verilator has no UDPs, so for PRBS31 the cells are modelled from the functions of their
  Liberty views, and the SR top-level testbench runs ``sr_prbs31`` on the netlist with its
  reference model. The bench takes 4.1 minutes and 4.0 GB to Verilate. The test passes with
  20,373 cycles compared and no mismatch. The LR netlist runs the replay below instead.
* ``make gate-replay-lr`` replays an LR run on the netlist in Icarus. The RTL bench runs
  ``lr_prbs31_mlse`` with the reference model agreeing on every cycle and records its first
  1,400 cycles: every input change and, per cycle, the model's outputs. The MLSE is on from
  cycle 271, so the recording holds about 1,130 checked blocks with it on, and the replay
  requires at least 1,000. The replay drives the netlist with those inputs and compares
  every output bit on every cycle.

The replay does not use the platform's cell models. ``dv/gate/flatten.tcl`` reads the
synthesized netlist with every cell built from the function and flop groups of its Liberty
view, flattens the cells into the units that synthesis kept, merges the port wires and writes
the result back (``build/gate/stg_pam4rx_lr_flat.v``). Nothing else is optimized, and the
script fails if any cell is left unexpanded. The replay is then compiled with
``-gno-specify``.

We measured the alternatives on this netlist (2.37 million gates and flops once expanded):

* With the platform's cell models and their timing checks the replay runs at well under one
  cycle per second. Without the timing checks an FFE lane simulates as fast as the
  re-expressed one, but the compile of the whole bench passed 7.4 GB.
* A full flatten in Yosys passed 7.9 GB, and the kept units are therefore left as modules.
* Verilator took 3.3 minutes on the loaded machine to build one FFE lane (46,000 gates) on
  its own, into 14 MB of C++, so no Verilator replay was built.

``make gate-replay-lr`` passes with 1,401 cycles replayed, 1,399 checked against the
recorded model outputs, 1,326 valid blocks of which 1,130 with the MLSE on, and no mismatch.

.. csv-table:: LR replay steps
   :header: "step", "wall time", "peak memory"

   "synthesis at 16 lanes (``syn/synth.sh``, no timing step)", "12.8 min", "1.7 GB"
   "RTL bench ``top_lr16`` and the recorded run of ``lr_prbs31_mlse``, alongside the synthesis", "4 min", "not measured"
   "re-expression (``dv/gate/flatten.tcl``)", "1.5 min", "3.5 GB"
   "Icarus compile", "6.1 min", "5.7 GB"
   "replay of 1,400 cycles", "36.0 min", "2.0 GB"

To show that the comparison can fail, two scratch copies were replayed for 120 cycles. With
bit 0 of ``rx_data`` flipped in the recording at cycle 100, the replay reported exactly that mismatch. With one OA211 cell of the decode path
changed to an AO211 in the synthesized netlist, it reported 101 mismatches of ``rx_data``
from cycle 2.

