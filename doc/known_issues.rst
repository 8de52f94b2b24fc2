Landshut-BF known issues
========================

This list holds every feature not yet built, every target not yet met or
measured, every failing test kept in the suite, and every weakness of the
design or its verification that is known. A release has no entry of the
first three kinds.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - What you see now
   * - Transmit path (inverse beam map, pre-rotation, spreader, transmit
       gain, per-element calibration)
     - ``s_tx_tready`` and ``m_elem_tvalid`` stay low. ``TX_CAL_I``,
       ``TX_CAL_Q``, ``CTRL.TX_EN`` and ``BEAM_CFG.TX_CONJ`` are storage only,
       ``CAP1.L_TX`` reads 0 and ``TX_UNDERFLOW`` never sets.
   * - Training correlator, weight solver, coefficient generator and Doppler
       tracker
     - The training-slot, channel-vector, weight and snapshot windows and
       per-beam offsets 0x1C to 0x3F return ``SLVERR``. Coefficients come
       from software only. ``TRAIN_SKIP``, ``SLOT_CONFLICT``,
       ``WEAK_TRAIN``, ``FALLBACK`` and ``WEIGHTS_READY`` never set.
   * - Geometry predictor and handover scheduler
     - ``s_nav_tready`` stays low and the mast-table window returns
       ``SLVERR``. ``CTRL.AUTO`` and ``BEAM_CFG.AUTO`` have no effect. The
       navigation and handover interrupt bits never set, and the sequencer's
       handover and tracker request ports are tied off.
   * - RAM wrappers (single-port and 1R1W) with simulation models of the
       ASAP7 macros
     - Not needed by the built units, which keep their state in registers.

Design-review findings waiting for their units
-----------------------------------------------

Findings 5, 7, 9, 10, 11, 12, 14, 15, 17 and 18 of the design review, and the
parts of findings 3, 4, 6, 8 and 16 that concern retraining, the transmit
path, the geometry predictor and the scheduler's discard after a refused
swap, have their fix in the interface specification or the plan but no test
yet, because their units are not built. The planned tests are in the
verification plan.

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Reason
   * - All four beams' weights within 12,800 cycles of the last training
       sample
     - The solver and generator are not built.
   * - Output SINR within 0.5 dB of a float64 MVDR on 95% of 200 scenarios
     - The adaptive loop is not built.
   * - Residual frequency error of 50 Hz rms through zero Doppler at
       176 kHz/s and 0 dB element SNR
     - The correlator and tracker are not built.
   * - Transmit latency of 48 cycles or fewer
     - The transmit path is not built.

Checks not run yet
------------------

Line and branch coverage, formal proofs in CI, place and route
(``make pnr``), equivalence of the routed netlist and the gate-level test from
unknown state are not run yet. They join once every unit runs at the top
level. The 30 deliberate faults of the mutant table have been run once with
``make mutants``, and CI reruns every caught fault against its catching test.
The bounded proof of the sequencer, time base and beam state rules
(``make formal``, depth 20, about 15 minutes) is outside CI.

Verilator does not build the whole testbench yet. With the control tests
included, its C++ compile did not finish in 25 minutes, because every task
is inlined into one test process. The receive tests alone build and pass,
but under Verilator two bound assertions fail that the simulator passes on
the same runs (the combiner's tree-sum check with random coefficients and the
beam state's free-to-ready check in ``rx_interferer``). Both take
``$past`` of a signal declared inside a generate loop, the pattern that gave
false failures under Verilator in the receive back end's checker until it was
rewritten with explicit history registers. That cause is not confirmed for
these two, so they stand here as open, and coverage cannot be measured until
they are settled.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Status timing is checked within a window
     - The reference model accepts a status bit or hardware-set status
       register from one to two cycles after its event, as the interface
       specification allows, so ``irq`` edges inside that window are not
       checked exactly.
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
     - ``DC``, ``GAIN``, ``SKEW`` and ``ELEM_EN`` are checked only when they
       are changed while the receive path is idle.
   * - Synthesis timing before buffering
     - The netlist timed with ideal clocks and no buffering misses 400 MHz by
       204 ps (``make synth``) on high-fanout coefficient registers into the
       multipliers, while the layout estimate meets it by 64 ps. A second
       synthesis that copied the coefficient registers reached -198 ps. Only
       place and route will settle which figure holds.
