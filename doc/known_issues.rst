Landshut-BF known issues
========================

This list holds every target not yet met or measured, every failing test
kept in the suite, every check not yet run, and every weakness of the design
or its verification that is known. A release has no entry of the first two
kinds and no known data corruption or hang. Every feature of the first
release is built and runs at the top level.

Failing tests kept in the suite
-------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What fails
   * - ``adapt_phase`` (top level)
     - The derotated beam output steps by 3.9e-3 turns (1.4 degrees) across
       an adaptive swap and by 1.7e-3 turns across a fallback swap, against
       the 3e-3 turns that the test allows. The generated banks meet the
       generator's own rotation rule to 1.6e-7 turns. The step comes from
       ``phi_meas`` and ``arg(w^H h)`` being measured on the training
       sequence at an integer lag while the mast arrives between lags, so
       they weight the channel by the training spectrum and not the data's.
       No end-to-end bound is specified yet.
   * - ``trk_pass_10ms`` with 0.3 m navigation bias (tracker testbench)
     - 112 Hz rms over the testbench's 1.2 s window against the 50 Hz
       target (``make units``). The loop's analysis in the interface
       specification (Doppler tracker, Limits) accounts for it. With 10 ms
       frames the loop's phase error near the mast would reach 24 turns per
       metre of position error, so beyond about 2 cm it slips cycles and
       leaves the whole prediction error, 1,816 Hz per metre at closest
       approach and about 410 Hz rms per metre over 1.2 s (120 Hz for
       0.3 m). The target over that window needs 0.12 m (0.1 m gave 30 Hz
       rms), and at closest approach 2 cm. At 1 ms frames the same bias
       gives 1.6 Hz rms. The loop as specified cannot meet the target with
       this bias and frame length, so the case stays a known failure.
   * - ``low_load`` at ``N_ELEM`` 32 (solver testbench)
     - At ``LOAD`` of 2^-12 with three 31 dB interferers the weight error
       reaches 2^-9.7 against the 2^-10 bound. The specification states
       the bound for ``LOAD`` of 2^-8 and up.

Targets with little margin
--------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Detail
   * - Weights ready within 12,800 cycles at ``N_ELEM`` 32
     - Measured 12,107 cycles (``adapt_train`` with ``N_ELEM=32``), 693
       cycles of margin. The solver alone takes 10,379 of its 10,500-cycle
       share at N=32.
   * - Residual frequency error
     - The default build (``nav_mast_pass_long``, outside CI, frames of
       1 ms, 5 ms window centred on the closest approach) measures 3.90 Hz
       rms over 905 points, and the checker's recomputation from the
       ``NCO_PHASE`` reads gives 3.85 Hz. The reduced build in CI
       (``nav_mast_pass``) measures 3.24 Hz rms over 37 points (3.20 Hz
       recomputed). Both use an exact mast table, so neither includes a
       navigation position error.

Checks not run yet
------------------

Formal proofs in CI, place and route (``make pnr``), equivalence of the
routed netlist and the gate-level test from unknown state are not run yet.
The bounded proof of the sequencer, time base and beam state rules (``make
formal``, depth 20, about 15 minutes) is outside CI. The 200 SINR scenarios
run outside CI (``make sinr-full``, about one minute on eight idle cores); CI
runs the first 24.

Line and branch coverage is measured outside CI with ``make vl-all``, which
merges the passed Verilator runs and prints the figures of the files under
``rtl/``. Two kinds of points are left out, each for a reason. The testbench,
the checkers and the macro models are switched off in ``dv/vl/coverage.vlt``,
because no design test is meant to close them. Functions that are called only
in parameter declarations or from other such functions run while the design
is elaborated and never in a test, so the coverage script finds them in the
source and names them in its output (16 functions in six files).

.. list-table::
   :header-rows: 1

   * - Count
     - Lines
     - Branches
   * - Each point once in the source
     - 98.3% (1,176 of 1,196)
     - 97.1% (1,409 of 1,451)
   * - Each point in each instance and parameter set
     - 82.7% (6,894 of 8,340)
     - 72.2% (7,654 of 10,599)

Counted once in the source, the lowest files are ``lsbf_ho_decide.v`` (78%
of lines), ``lsbf_coef_gen_scale.v`` (84%), ``lsbf_tracker.v`` (90% of lines,
72% of branches), ``lsbf_geo_beam.v`` (93%) and ``lsbf_coef_gen_txg.v``
(93%). Counted in each instance, they are ``lsbf_beam_bits.vh`` (42%),
``lsbf_solver_beam_seq.v`` (48%), ``lsbf_geo_round.v`` (61%),
``lsbf_regs_adapt.v`` (66%) and ``lsbf_tracker.v`` (70%).

The whole run takes about 6,500 s of CPU time for 14 of the 15 builds (the
largest one more), 2,300 s for the tests, and so about three CPU hours in
all. On four cores of a shared machine whose load stayed between 15 and 100
it did not finish in two hours. On eight idle cores it would need an estimated 25 minutes, which leaves no room next to the simulator tests in the CI budget
of half an hour, so it stays outside CI. The default build alone (550 s of
CPU time to build, about 1,700 s for its 69 tests) would take about five
minutes on eight cores.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Status timing left open
     - The reference model checks every ``INT_STAT`` bit it predicts, ``irq``
       and the status registers (``SEQ_STATUS``, ``LATE_TS``, ``LATE_CMD``,
       ``LAST_INS_NOW``, ``LAST_INS_T``, ``CANCEL_CNT``,
       ``NAV_STATUS.REJECT_CNT``, ``STALE`` and ``ALARM``) in the exact
       cycle that the interface specification gives. Three cases stay open.
       A receive saturation of a sample that a receive reset meets in
       flight, or whose static settings change in flight, may or may not
       set ``RX_SAT``. ``FRAME_NEXT`` has no specified cycle, so it is
       accepted in the cycle after a boundary or the one after that. The
       bits of the adaptive loop (``TRAIN_SKIP``, ``SLOT_CONFLICT``,
       ``WEAK_TRAIN``, ``FALLBACK`` and ``WEIGHTS_READY``, once a training
       window or re-steer has been requested) and of the handover scheduler
       in automatic mode are not predicted.
   * - Counters near resets and setting changes
     - Counter reads whose value depends on where in the pipeline a sample
       is counted, near a receive reset or a counter clear, are not checked.
   * - Zeroing inside the skew line is not observable
     - Removing it changes no port, because the ingest output register masks
       invalid samples too.
   * - Register write throughput
     - The AXI4-Lite slave takes one write every four to five cycles, because
       AW and W readiness returns only after the B handshake.
   * - ``NCO_FREQ`` with a nonzero rate
     - It shows the upper 32 bits of the current extended frequency, which
       moves with the rate.
   * - Timestamp range
     - Timestamps are compared as unsigned numbers, so a command within
       ``D_MIN`` of 2^64 would sort wrongly. ``TS_LOAD`` must stay below
       2^63.
   * - SFDR bins near the carrier
     - At 400 MHz, 200 kHz lies within two bins of DC in the 4,096-point
       measurement, so spurs inside the window's main lobe are not measured.
   * - Static settings in flight
     - ``DC``, ``GAIN``, ``SKEW``, ``ELEM_EN``, ``TX_CAL`` and ``TX_CONJ``
       are checked only when they are changed while their path is idle.
   * - Automatic mode at the top level
     - The model takes the scheduler's decisions as given. Whether a
       window, a swap, a handover or a deferral is due, and when, is checked
       by the navigation tests on their own. The model checks each command's
       form and timestamp and predicts every sample and register it changes.
       The tracker and generator checks are fed with the predictions, the
       correlator's measurements, the solver's weights and the direction
       taken from the tracker's and generator's inputs, whose own float64
       checks run in the unit testbenches only. The mast in ``m_beam_tid``
       is taken from ``beam_mast``. The interrupt bits of the scheduler and
       the adaptive loop stay open from ``INIT`` on. A control-plane reset in
       automatic mode and a generator run stopped by software are not
       followed by the bank check. Every training result of the navigation
       tests, ``nav_mast_pass_long`` included, is a fallback, so the banks
       checked in automatic mode hold steering weights and their re-steers,
       and no adaptive weights.
   * - Long logs
     - A log longer than one window (262,144 cycles) is checked window by
       window, which runs no ``MEASURE`` line other than ``RESID_FREQ``.
       ``nav_mast_pass_long`` has no modem traffic, so its check covers
       ``s_tx_tready`` but no ``m_elem`` sample.
   * - Geometry outputs
     - Angle, range, Doppler and rate are checked against float64 in the
       geometry testbench only. No port shows them, so the top level checks
       them through the tracker's result.
   * - Mast index and table
     - The mast index only steps forward, so the table must be sorted by
       position and the train must run forward. The table has no reset, so
       every entry a beam or the index can name must be written first. The
       same holds for training slots.
   * - Generator run stopped by a control-plane reset
     - Software can no longer stop a run, because ``SHADOW_CTRL.READY`` does
       not apply to a shadow that a run holds. A control-plane reset still
       stops a run and leaves part of its coefficients in the free shadow,
       so software must write the whole shadow before marking it ready.
   * - Solver inputs
     - A ``res_valid`` for a beam still being solved is ignored, and only a
       checker reports it. Unknown inputs (for example an unwritten training
       slot) pass through the solver as unknown weights.
   * - Snapshot RAM port
     - A lane writing a snapshot row in the cycle the solver reads that beam
       would give the solver wrong data. The solver only reads a beam after
       its result is complete, and an assertion guards the case.
   * - Area
     - The spreader (about 766,000 cells) and the four correlator lanes
       (about 800,000 cells, mostly 192 element multipliers per lane) are
       each larger than the whole receive path, so layout will go unit by
       unit.
   * - RAM-sized array in registers
     - The solves keep their vector store ``vec_reg`` (8,448 bits in the
       default build) in registers, outside the RAM wrappers, although it
       exceeds the 4,096 bits above which arrays map to macros. In one cycle
       it takes up to ``2 + 2 LANES`` element reads and ``2 + LANES`` writes
       from the lane and scale pipelines of different beams, and the report
       of a beam reads all ``N_ELEM`` elements at once, so no 1R1W port fits
       it as it stands. Behind wrappers it would need one bank per lane, a
       copy of every bank for the scalar and numerator reads, the lane
       update's read moved to the operand stage with forwarding between
       updates of one element, and the report copying the weights over
       ``N_ELEM`` cycles. The snapshot rows of the QR unit sit in one 1R1W
       bank per engine, each 1,536 bits or fewer.
   * - Arrays of 68 entries
     - The solver's 1R1W banks of 68 and 136 entries are flip-flops indexed
       by a 7-bit address. The structural check warns that a read beyond the
       last entry gives an unknown value in simulation and any value in the
       netlist. The solver never reads there, which only the RAM checker
       guards.
   * - Deliberate faults waived
     - ``m23`` (a padded operand of the adder tree that no legal build
       has) and ``m36`` (a zero-extension width in the solver's
       triangular solves) are waived. The extra zeros of ``m36`` are cut
       back to the 64-bit argument of the leading-one search, so the fault
       cannot change a value, but a complete equivalence proof of the whole
       solve module did not finish.
   * - Transmit bank-select checks
     - ``tx_random`` and ``tx_timed`` swap every beam on one sample, so no
       check of theirs can tell a beam's transmit coefficient or gain
       select from beam 0's, and no checker assertion covers them.
       ``tx_beam_selects`` swaps only some beams, each on its own sample,
       and is the catching test of the two deliberate faults that take
       every beam's select from beam 0.
   * - Verilator
     - ``make vl-all`` builds one Verilator bench per parameter set of the
       test lists (15 benches, each holding the tests of every area), runs
       every list entry on them with assertions on and merges the coverage of
       the passed tests (``make vl-coverage``). Of the 103 list entries, 99 pass,
       ``ctl_tsload`` fails for the second fault below, and the three
       entries of the largest build (``N_ELEM=32``, ``N_BEAM=4``,
       ``N_TAP=5``) were not run because its bench was still compiling at
       the end of the run. Verilator draws other random values than the simulator for the same seed, so its runs
       are further scenarios and not repeats (``adapt_phase``, a known failure
       in the simulator, passes there).

       Two faults of Verilator 5.052 are known, each with a reduced case.
       The first reads a signal declared inside a generate block from the
       first block in every block wherever its past value is sampled:
       ``$past``, ``$rose``, ``$fell``, ``$stable``, ``$changed`` and the
       antecedent of ``|=>`` (``make vl-past-repro``). The checkers therefore
       keep every per-beam signal that such an operator reads in a
       module-level vector, and a new checker must do the same. The second
       loses a nonblocking assignment that a process makes after it was
       resumed, when an earlier one of the same process to the same variable
       is pending in that time step (``make vl-nba-repro``). The AXI4-Lite
       master of the testbench clears and sets its ready that way between
       back-to-back transfers, so each register access takes a cycle more
       (bring-up ends at cycle 2,493 instead of 2,095), and ``ctl_tsload``
       misses the window of its second load by one cycle.

       The benches are compiled without optimization and run at about 480
       cycles per second of CPU time. ``rx_counter_saturation`` (69,091
       cycles, 144 s of CPU time) ends within the runner's 900 s limit only
       while it gets more than a sixth of a core, which is why it timed out
       on a loaded machine before.
   * - CI time
     - The test command runs lint, the model's own tests, every unit
       testbench case, 24 SINR scenarios, every top-level test, the
       structural checks and the recheck of every caught deliberate fault on
       one set of eight job slots, longest case first. It needs about 89 CPU
       minutes, so eight idle cores need at least 11 minutes against the
       ten aimed at. It has not been timed on an idle machine. In a clean
       clone, with other work on the same eight cores, it took 685 s, and
       the Verilator lint of the largest build ended last. The
       top-level tests take about half of the work and the fault recheck
       about a third.
   * - Synthesis timing
     - The full default build was synthesized once, before the timing
       fixes (``make synth``): 2.9 million cells, the layout estimate met
       by 25 ps, and the netlist timed with ideal clocks and no buffering
       missed by 425.6 ps in the correlator. Synthesis builds every path
       just fast enough for its own layout estimate and trades the rest for
       area, so products and wide sums came out as ripple chains. The
       synthesis constraints now carry a 300 ps setup margin, and the
       second attempt synthesized each top-level unit on its own at the
       default parameters after the fixes (``make synth-unit``, every data
       port at 250 ps). The ideal-clock slack is against 2,500 ps, and the
       layout estimate includes the margin. Three units still miss with
       ideal clocks, by 37.0 ps at worst, and four miss the layout estimate
       within the margin, so each would still meet 2,500 ps by it. The
       full design was not synthesized again, because the run after the
       coefficient copies ran out of memory at 11 GB, so the paths between
       units are timed only at the unit ports. Hold is not timed, and place
       and route has not been run.

       .. list-table::
          :header-rows: 1

          * - Unit
            - Cells
            - Ideal-clock slack (ps)
            - Layout estimate with margin (ps)
            - Worst path
          * - correlator
            - 850,814
            - -33.2
            - -184
            - element sample line into the element products of all four lanes
          * - solver
            - 428,260
            - -37.0
            - -116
            - replayed CORDIC step of a Givens rotation, whose direction bit drives both rotations' adders
          * - spreader
            - 801,102
            - -29.6
            - +6
            - element coefficient register into two products' recoders
          * - combiner
            - 501,410
            - +38.6
            - -11
            - four-term sum of the complex multiplier
          * - generator
            - 61,111
            - +219.3
            - -14
            - Lagrange tap product
          * - ingest
            - 66,779
            - +81.1
            - +11
            - gain copy into its product
          * - rotator
            - 13,332
            - +151.9
            - +8
            - operand copy into its product
          * - geometry
            - 68,978
            - +194.8
            - +3
            - range CORDIC step
          * - tracker
            - 12,843
            - +236.2
            - +23
            - automatic mode into the loop times
          * - time base
            - 2,335
            - +234.6
            - +2
            - frame length into the next boundary
          * - sequencer
            - 27,822
            - +252.1
            - +10
            - now into the insertion compare
          * - handover
            - 6,079
            - +159.5
            - +8
            - direction into the re-steer step
          * - coefficient banks
            - 86,130
            - +1,000.6
            - +848
            - bank write decode
          * - registers, windows, slave, beam state and output, manual timer
            - 26,976
            - +269.7
            - +30
            - manual timer start tag
