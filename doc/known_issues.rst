Landshut-BF known issues
========================

This list holds every target not yet met or measured, every failing test
kept in the suite, every check not yet run, and every weakness of the design
or its verification that is known. A release has every feature built and no
known data corruption or hang, and this list names every miss it still
carries. Every feature of release 1.0 is built and runs at the top level.
One entry below is a data corruption in a corner of the configuration (see
Weaknesses, Training result busy mark), and no entry is a hang.

Failing tests kept in the suite
-------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What fails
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

Features not built yet
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Training without self-cancellation
     - Partly built. Timed commands are kept out of the measurement: an
       immediate swap gets the first tag after its beam's measurement
       interval, the tracker times its loads outside it, and a swap or load
       with a timestamp inside it applies on time and discards the window
       (design review case 29). The SINR reference is independent of the
       design's subtraction (case 28). The lane itself is not rebuilt yet.
       It still takes the channel vector and the snapshots from the
       frame's first sequence at the tracked integer lag, with the mast's
       own sequence in the snapshots, so the adaptive weights partly cancel
       the mast (see Targets not met, Output SINR, and Weaknesses,
       White-noise gain of the adaptive beams). Cases 25 to 27 give the
       fixes: measure on the first sequence and capture on the second at
       the corrected fraction, a fractional-delay interpolator and a
       derotation of the reference in each lane, the known sequence
       subtracted from the rows that the solver reads, and the stride rule
       of the capture. The residual-frequency run of the default build on
       three seeds is not made yet.
   * - Dual-polarized 32-port arrays
     - Not built. ``N_POL`` is not a parameter yet.

Targets not met
---------------

The dual-polarized default build does not exist yet (see Features not built
yet), so none of its targets is measured. One target of the default build
is missed.

.. list-table::
   :header-rows: 1

   * - Target
     - Detail
   * - Output SINR within 0.5 dB of a float64 MVDR on 95% of 200 scenarios
     - 8 of 200 scenarios are within 0.5 dB (``make sinr-full``) against the
       reference that forms the signal-free rows from the raw rows read
       back, the true arrival delay and the true carrier phase, each SINR
       on the true covariance. The design's weights lose 10.9 dB against
       the clairvoyant optimum on the mean and 30.1 dB at worst, the
       reference 0.87 dB and 7.4 dB. No kind of scenario meets the target.
       The lane still puts the mast's own sequence into the snapshots (see
       Features not built yet), and the design's weights agree with a
       float64 solve of the same rows to 4.6e-4 in the CI subset, so the
       loss comes from the lane and not from the solver's arithmetic. The
       192 scenarios that miss are listed in ``dv/sinr/known.txt``, each
       printed as a known failure, and ``make sinr`` in CI runs 24 of
       them (3 within 0.5 dB).

Targets with little margin
--------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Detail
   * - Weights ready within 12,800 cycles at ``N_ELEM`` 32
     - Measured 11,589 cycles (``adapt_train`` with ``N_ELEM=32``), 1,211
       cycles of margin, and 8,949 at the default build.
       The solver alone takes 10,379 of its 10,500-cycle share at N=32.
   * - Residual frequency error
     - The default build (``nav_mast_pass_long``, outside CI, frames of
       1 ms, 5 ms window centred on the closest approach, seed 351)
       measures 11.46 Hz rms over 905 points against the 50 Hz target, a
       single seed. Before the measurement-interval rule it measured
       39.86 Hz, and the release before the unit boundary rework 575.23 Hz,
       and the cause of that first change was not looked for. Runs on
       three seeds are not made yet. The adaptive beams still partly cancel the mast (see
       White-noise gain of the adaptive beams), which widens the scatter
       of the measured phases. The reduced build in
       CI (``nav_mast_pass``, four elements, frames of 80,000 samples) now
       receives the mast's sequences at 0 dB element SNR and, with 24
       frames before the window, measures 14.68 Hz rms over 73 points
       (14.67 Hz recomputed, seed 312), and 17.67 Hz before the
       measurement-interval rule. Over seeds 312 to 317 it measured 12.9 Hz
       to 26.8 Hz before that rule, where twelve frames gave 13.7 Hz to
       61.1 Hz over seeds 312 to 318, two of them above the target. Both use an exact
       mast table, so neither includes a navigation position error. The same
       short pass at the default build, with a measurement every
       80,000 samples, gave 101.9 Hz rms before the measurement-interval
       rule (a single run outside the lists, not repeated since): there the
       weights of each training landed about 8,100 samples after the
       window, inside the second sequence at the reset ``TRAIN_SPACING``, and
       the two-sequence residuals scattered by about 340 Hz rms against about
       125 Hz expected from the noise alone.

Checks not run yet
------------------

No deliberate faults were drawn in the reset buffer wrapper or in the top
level's new reset connections. The wrapper holds one cell and no logic, and
each connection is a port of the top level, so a fault there would be a
changed wire that no row of the fault table covers yet.

Layout (``make pnr``) takes each top-level unit and the beam NCO on its own,
never the whole top level, and lays out the eight largest units only at the
smallest build of the sweep. The top level's 21 reset buffers and its
selections between units are in no layout. They, the paths between units and
the default sizes of the eight largest units are timed only in synthesis, for
setup alone. Hold between units is not timed. Each unit holds its outputs
50 ps past the edge at its clock pin and accepts input changes from the edge
on, so hold is met while the clock pins of two units that share a net differ
by 50 ps or less. Each layout is timed with ``rst_n`` at its port 900 ps after
the edge, and in the stitched timing the reset leaves the units' buffer cells
852 ps and 878 ps after the edge in the two paths read (handover and adaptive
registers),
with ideal clocks and estimated wires. A layout of the whole top level must
keep both the skew and the arrival. Equivalence is proved for each routed
layout at its size. No DRC beyond the router's own check and no LVS were run.
The gate-level run (``make gates``) takes one listed test and the reset from
unknown state, both at the smallest build, and the bound monitors of the
sequencer, generator and beam state find no module to bind to in the flat
netlist, so they do not run there. The 200 SINR scenarios
run outside CI (``make sinr-full``, about one minute on eight idle cores); CI
runs the first 24.

Line and branch coverage is measured in CI with ``make coverage``, on
Verilator benches of the default build and of the scheduler, tracker and
solver testbenches, and counted once per source point over those builds
(see the verification plan, Coverage). Two kinds of points are left out, each for a
reason. The testbench, the checkers and the macro models are switched off in
``dv/vl/coverage.vlt``, because no design test is meant to close them.
Functions that are called only in parameter declarations or from other such
functions run while the design is elaborated and never in a test, so the
coverage script finds them in the source and names them in its output
(16 functions in seven files).

.. list-table::
   :header-rows: 1

   * - Count
     - Lines
     - Branches
   * - Each point once in the source, over every build of the run (the
       target's figure, 90% each)
     - 98.8% (1,361 of 1,377)
     - 97.9% (1,663 of 1,699)
   * - Each point in each instance of the default build
     - 95.6% (1,592 of 1,665)
     - 94.8% (1,816 of 1,915)

These figures come from ``make coverage`` in the test command on a clean
clone, over every entry of ``dv/vl/coverage.list``: 83 passed top-level tests
of the default build, the 24 scheduler and tracker testbench cases and the
solver testbench's ``fallback`` case at ``N_ELEM`` 4.
Counted once in the source, the lowest files are ``lsbf_ho_decide.v`` (78%
of lines: the clamps of the speed to plus or minus 2,048 m/s are never
reached),
``lsbf_geo_extrap.v`` (90%), ``lsbf_geo_beam.v`` (93%),
``lsbf_coef_gen_txg.v`` (93%) and ``lsbf_regs_adapt.v`` (94%).
``lsbf_tracker.v`` reaches 98% of lines and 87% of branches with its
testbench, against 73% of branches at the top level alone. Counted in each
instance of the default build, the lowest are ``lsbf_beam_bits.vh`` (58%),
``lsbf_geo_round.v`` (62%), ``lsbf_ho_decide.v`` (78%), ``lsbf_delay.v``
(81%) and ``lsbf_coef_gen_scale.v`` (84%). The solver's beam sequencer
(97% of lines) and the adaptive register windows (96%) are no longer among
them. The generator's testbench, now in ``make coverage``, reaches every line
and branch of ``lsbf_coef_gen_req.v`` and 15 of the 19 lines of
``lsbf_coef_gen_scale.v`` on its own. These figures were not measured again
with it. Every line and branch point of its bench is also a point of the
default build, so its cases can only raise the figures counted once in the
source. The points that the table below names stay unreached, each for the
reason given, and no test was added for them.

.. list-table::
   :header-rows: 1

   * - File
     - Points not reached
     - Reason
   * - ``lsbf_beam_bits.vh``
     - The functions that the including module never calls, in each
       instance of that module
     - The file is included whole into four modules, and each module calls
       only some of its three functions. The scheduler's top level calls
       no ``one_hot``, its role table neither ``pick`` nor ``beam_first``,
       and the tracker only ``pick``. The uncalled bodies still count in
       each instance.
   * - ``lsbf_geo_round.v``
     - The unsigned arm in the signed instances (five in the beam
       unit, one in the extrapolator), the signed arms in the two
       unsigned instances of the range unit, and the saturation arms that
       no valid result reaches
     - ``UNSIGNED`` is a parameter, so each instance takes one arm only.
       Each saturation arm was worked out against the field ranges of the
       records and the mast table. The geometry testbench's
       ``geo_limits`` reaches those of the speed, the range, the delay,
       the Doppler (with ``FS_REF`` of 229 x 2^-24 or less), the curvature term and
       both signs of the rate, and checks each saturated output. No valid
       result reaches the negative arms of the range and the delay (their
       products stay below the sign bit), either arm of the direction
       cosines (they stay within 1 + 2^-20), or the negative arm of the
       curvature term, which is a product of non-negative factors. The
       rounders register their input in every cycle, also when a shared
       multiplier carries another step's product, so some of these arms
       still count in coverage from such cycles.
   * - ``lsbf_delay.v``
     - The clearing loop in the instances without reset, and the shift
       loop's body in the one-stage instances
     - ``RESET`` and ``DEPTH`` are parameters, so these statements are dead
       in those instances.
   * - ``lsbf_ho_decide.v``
     - The clamps of the speed to plus or minus 2,048 m/s
     - The interface specification gives the clamp, but no test drives a
       speed beyond 2,048 m/s. A negative speed also raises ``VEL_ALARM``,
       which stops the decisions. The scheduler's testbench could reach the
       upper clamp by driving ``geo_vel`` past 2^27, but its checks follow
       the train's motion and do not model a clamped advance.
   * - ``lsbf_coef_gen_scale.v``
     - The left shift of a beam whose largest product is small, and the
       saturation of a positive coefficient
     - The left shift needs every product of weight and Lagrange tap of a
       beam below 2^17, far below the weights of any test. The positive
       saturation needs a positive product whose 18 bits below its leading
       one are all set, which random weights hit about once in 2^17 draws.

Every one of the 26 cover points is hit, ``E = 0`` and ``W_EXP`` out of
range by the solver testbench's ``fallback`` case and the zero diagonal
without loading by ``cov_fallback_unloaded``.

``lsbf_spreader.v`` holds only structure, and ``lsbf_ram_sp.v`` keeps its
statements in the branch of a generate that uses registers instead of a
macro, which the default build does not take, so neither shows a point.

The generator's testbench runs in ``make coverage`` with its 11 cases of the
default build. Its earlier failures under Verilator came from a fault of
Verilator in printing the log, not from the design (see Weaknesses,
Verilator). The solver's testbench runs there with its ``fallback`` case
alone, built at ``N_ELEM`` 4 without the other case bodies, to keep the build
short. ``make vl-units`` builds both testbenches at every size of their lists,
the solver's with every case body, and runs every case of both lists. The
other parameter sets of the test lists and these unit cases run only in
``make vl-all``, outside CI.

In the test command on eight cores shared with the rest of CI, ``make
coverage`` took 1,693 s, most of it the builds and within them the
single-threaded Verilator step of the default bench. It ended last. That
run had no generator bench. Its benches were built again one at a time on
the shared machine (load average near 40 on eight cores), with the output
settings below. The default bench took 1,377 s, the generator's 110 s, the
scheduler's 188 s, the solver's 138 s and the tracker's 53 s. CI builds two
at a time, so the generator's bench is built beside the default bench, and
its 11 cases take a few seconds each. The whole of ``make coverage`` was not
timed again.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Unit boundaries left with logic on a port
     - A few signals between units still leave through a gate or meet more
       than a small decode. The AXI slave raises ``BVALID`` and ``RVALID``
       and drives ``BRESP``, ``RRESP`` and ``RDATA`` through a gate or a
       multiplexer on registers of the register block. The correlator's
       ``treq_ready`` is ``!ctl_rst``, and the solver's ``ev_weak`` and
       ``ev_fallback`` are ANDs of registers. The generator's shadow hold is the OR of
       its busy mark and a claim decided in the same cycle, and
       ``SHADOW_CTRL`` and shift writes are still judged on it in the cycle
       they reach the beam state and the banks (software coefficient words
       now reach the banks a cycle after their judgement). The beam-state
       ``SHADOW_CTRL`` error returns to the register block without a
       register. The combiner's shift stage takes the bank's shift select
       straight into its barrel shifter. The top level still selects the
       steering source and the training request on ``CTRL.AUTO`` and forms
       the scheduler's status word between units. The control-plane reset
       is registered again in the sequencer and tracker only, not in the
       correlator, solver or geometry predictor.
   * - Stale commands at the ports
     - ``bnd_push_stale`` puts software pushes of each kind across forward
       and backward timestamp loads, with the load cycle at every offset up
       to the judgement, and ``bnd_push_after`` places it in the two cycles
       after the judgement. A push can wait across a load at the ports only
       while a control-plane reset holds it, so that is how the tests make
       stale pushes. The scheduler and the tracker post nothing while a load
       is pending, and only the control-plane reset could hold a tracker
       load, which also clears the tracker, so no test has a stale command
       of theirs. Their rule is checked by assertions on the epoch stamps,
       by the scheduler's bench, by the reference model's own tests and by
       the sequencer's proof.
   * - Apply checker
     - ``a_leaving_applied`` checks that every entry that is due applies,
       and ``a_applied_live_only`` that nothing else does: an entry cancelled
       by a load or a control-plane reset never applies afterwards, and an
       entry not yet due stays out. The second tells entries apart by value
       only, so an identical command accepted again while a cancelled copy
       is wrongly still queued would hide that copy. It has no twin in the
       proofs. The other concurrent checkers that call functions reading
       their ports directly were not surveyed for the simulator's reading of
       post-edge values there (see Verilator).
   * - Register write responses
     - Writes to the block's own registers, window accesses and
       coefficient reads answer one cycle later than in the first release,
       because the register block now sends every signal from a register.
       The interface specification fixes when a write takes effect and
       which cycle a read returns, not the response latency. The mast pass
       test's frames moved by 1,288 cycles with it, which changed its
       residual frequency from 21.2 to 54.1 Hz rms on seed 312 (see Targets
       with little margin).
   * - Counter clears
     - ``CMD.CNT_CLR`` now clears the element and output saturation
       counters one cycle after the write, and ``REJECT_CNT`` in the cycle of
       the write. The interface specification gives no cycle for the clear.
   * - Solver results without loading
     - With ``LOAD`` at 0 the interface specification gives no accuracy
       bound and no measure of an ill-conditioned covariance. The reference
       model therefore accepts a fallback with ``WEAK`` at 0 for every such
       result that is not weak, and requires one only where the covariance
       is singular in float64. Weights reported without loading are still
       held to the 2^-10 bound, and ``WEAK`` to the border of 2^-9, which the
       specification does not promise there. Only ``cov_fallback_unloaded``
       trains without loading at the top level, and its covariance is
       singular.
   * - Control-plane reset late in a solve at four elements
     - The reset times of ``adapt_rst_solve_0`` to ``_2`` at ``N_ELEM`` 4
       miss the cycles in which a reciprocal of the solve is in flight, so
       at that size only the solver testbench's ``soft_reset_sweep`` checks
       that the reset clears the solver's pipelines.
   * - Solver accuracy for a strong, clean mast
     - The interface specification bounds the weight error of a strong,
       clean mast by 2^-5, from runs of the solver testbench at 4, 16, 23
       and 32 elements that are not in its list. No listed test trains such
       a mast, and the reference model and the solver testbench hold every
       result to the 2^-10 bound of a mast at 20 dB element SNR or less, so
       a result between the two bounds would fail them.
   * - Channel vector off the correlation peak
     - When the mast arrives between two lags, ``h`` and ``phi_meas1`` are
       taken on the slope of the training sequence's correlation. The
       Lagrange taps delay the highest frequencies of a full-band training
       sequence by less than each element's ``d_e``, and the slope turns
       that shortfall into an error of ``|h_e|`` that grows with ``d_e``. The
       phase bound of the interface specification does not cover this bias.
       In ``adapt_phase`` the mast arrives 0.3 samples after the lag and
       ``|d_e|`` reaches 0.016 samples. There the bias adds to the thermal
       error of ``h``, and the MVDR weights, whose white-noise gain
       ``|w^H a| / (|w| |a|)`` is 0.046 to 0.065, pass both into the phase
       step. The largest step of the five seeds is 77 % of its bound in the
       simulator (``make test``) and 94 % in Verilator, where the same seeds
       draw other scenarios. Taking ``h`` and ``phi_meas1`` at the fractional
       peak would remove the bias, and is not built.
   * - Status timing left open
     - The reference model checks every ``INT_STAT`` bit it predicts, ``irq``
       and the status registers (``SEQ_STATUS``, ``LATE_TS``, ``LATE_CMD``,
       ``LAST_INS_NOW``, ``LAST_INS_T``, ``CANCEL_CNT``,
       ``NAV_STATUS.REJECT_CNT``, ``STALE`` and ``ALARM``) in the exact
       cycle that the interface specification gives. Three cases stay open.
       A receive saturation of a sample that a receive reset meets in
       flight, or whose static settings change in flight, may or may not
       set ``RX_SAT``. ``FRAME_NEXT`` is accepted in the cycle after a
       boundary or the one after that, which is looser than the cycle that
       the interface specification gives. The
       bits of the adaptive loop (``TRAIN_SKIP``, ``SLOT_CONFLICT``,
       ``WEAK_TRAIN``, ``FALLBACK`` and ``WEIGHTS_READY``, once a training
       window or re-steer has been requested) are not predicted in manual
       mode. In automatic mode every bit of the scheduler and the adaptive
       loop is placed from the logs at its cycle: the solver results, ready
       marks and handover maps, and a monitor of the scheduler's
       predictions, event outputs and window requests. Each logged event is
       judged first against the rule of the interface specification, and an
       event that a rule makes certain must be there. Only ``HO_DEFER`` and
       ``VEL_ALARM`` are confirmed to the cycle by a test (moved by one
       cycle in a copy of the model, ``nav_defer`` and ``nav_vel_alarm``
       fail). ``DEFER_ALARM`` and the scheduler's ``TRAIN_SKIP`` and
       ``SLOT_CONFLICT`` are confirmed present but not at cycle precision,
       because no test reads them alone in the cycle they rise. Their event
       cycle is taken as the cycle before the scheduler's pulse, as it is
       shown for ``VEL_ALARM`` and the correlator's events. A few events are
       judged loosely and still placed at their logged cycle: ``VEL_ALARM``
       at the ``geo_valid`` of ``INIT`` itself, ``DEFER_ALARM`` when
       ``DEFER_CNT`` reaches the limit again while the alarm is set, a
       correlator skip after a timestamp load moved an armed window past
       its tags, ``HO_DEFER`` where the first swap after a new mast may go
       uncounted, and ``WEAK_TRAIN`` where the bounds of ``q`` from the
       logged energies do not decide it (none of the 47 results of
       ``nav_auto_interferer``, 8 of 47 in ``nav_auto_pass``). Whether the
       scheduler requests a window for every due beam and commits every due
       handover is not checked by the model.
   * - Counters near resets and setting changes
     - Counter reads whose value depends on where in the pipeline a sample
       is counted, near a receive reset or a counter clear, are not checked.
   * - Zeroing inside the skew line is not observable
     - Removing it changes no port, because the ingest output register masks
       invalid samples too.
   * - Register write throughput
     - The AXI4-Lite slave takes one write every four to five cycles, because
       AW and W readiness returns only after the B handshake.
   * - Timestamp range
     - Timestamps are compared as unsigned numbers, so a command within
       ``D_MIN`` of 2^64 would sort wrongly. ``TS_LOAD`` must stay below
       2^63.
   * - SFDR bins near the carrier
     - At 400 MHz, 200 kHz lies within two bins of DC in the 4,096-point
       measurement, so spurs inside the window's main lobe are not measured.
   * - Static settings in flight
     - Samples in flight at a change of ``DC``, ``GAIN``, ``SKEW``,
       ``ELEM_EN``, ``MAST_IDX``, ``TX_CONJ`` or ``TX_CAL`` are checked
       against the old or the new value of each setting and element (of each
       beam for ``TX_CONJ`` and ``MAST_IDX``), and from the ``BVALID`` cycle
       on against the new one (``rx_static_live``, ``tx_static_live``).
       ``MAST_IDX`` is not a static setting, and the interface specification
       gives its value exactly (the one in ``BEAM_CFG`` in the cycle the
       sample leaves), so for it this check is looser than the rule. The
       ingest counters and ``RX_SAT`` of those samples are checked against
       bounds only. A log longer than one check window leaves them
       unchecked, and a tag with more than 2^16 combinations is counted as
       unchecked. When ``SKEW`` changes, one element sample can enter two
       tags, and the model does not require both to use the same value.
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
       the adaptive loop are placed from the logs (see Status timing left
       open). A control-plane reset in
       automatic mode and a generator run stopped by software are not
       followed by the bank check. The banks of ``nav_handover_swap``,
       ``nav_auto_pass``, ``nav_auto_interferer`` and the mast passes hold
       adaptive weights and their re-steers, judged against the weights
       captured from the solver. The captured weights themselves are not
       compared with a float64 MVDR in automatic mode, because the window's
       start and taps are not seen at the ports. An offline recomputation
       of the two ``nav_auto`` runs from the logged element samples found
       every window whose channel vector it could reproduce (31 of 47 and
       31 of 47, the AHEAD beam's taps not found) within 2^-10 of the float64
       MVDR, the largest error 4.4e-4.
   * - White-noise gain of the adaptive beams
     - With one mast at 0 dB element SNR, 16 elements, no interferer and
       ``LOAD`` at its reset value, the adaptive weights of the AHEAD beam
       keep only 15% to 45% of the matched response (``|w^H h|^2`` against
       ``|w|^2 |h|^2``, 3.5 to 8.4 dB below it) in ``nav_auto_pass`` and in a
       default-build run of ``nav_mast_pass``. The 64 snapshots hold the
       mast's own sequence, so the solve partly cancels the mast, as the
       interface specification warns (Coefficient generator, Phase continuity
       across a swap). The beam's measured phases are then noisier than the
       element noise alone would make them, which widens the phase step of
       each swap and the two-sequence residual that the tracker uses. A
       float64 solve of the same ``nav_auto_pass`` snapshots (every served
       mast sending) keeps 2 to 12 dB below the matched response at the
       reset ``LOAD`` of 2^-8 and 0.3 to 3.9 dB below it at ``LOAD`` 1.0.
       No top-level run with a larger ``LOAD`` has been made.
   * - Training result busy mark
     - ``TRAIN_STAT.BUSY`` clears at the first swap of the beam after the
       window's ``res_valid``, also when that swap carries other weights (a
       software or re-steer shadow, or a swap that the interval rule moved
       to just after the window). The solver may then still be reading the
       window's snapshots, and a next window of the beam can be taken and
       overwrite them under the solve, which mixes two windows' rows in one
       solution. A next window comes that soon only when frames are
       shorter than a solve (about 7,400 cycles at 16 elements).
       ``adapt_cmd_inside`` found it (the checkers of the snapshot port and
       of the solver fired) and now waits out the solve. The fix, clearing
       ``BUSY`` only once the solver has finished with the window, is not
       made.
   * - Measurement intervals
     - A discarded window still runs to its end, so its result registers,
       snapshot rows and tracked lag change, although no ``res_valid`` is
       reported. A window open across a timestamp load loses its interval,
       so later commands are neither moved nor discard it. A command judged
       or applied before a window's interval is known (six cycles after the
       window is taken) is not seen, which only a manual ``TRAIN_OFFSET``
       below ``28 + N_BEAM`` allows. A tracker load planned before the
       window is known can land inside and discard it, which at the reset
       ``LOAD_OFFSET`` of 4,096 needs ``T0 - B`` of 4,163 or more to avoid.
   * - SINR bench
     - One run of ``make sinr-full`` (scenario 56, 32 elements) gave a
       weight error of 1.07e-3 against float64 on the same rows, above the
       solver's bound of 2^-10, which the bench prints and does not fail.
       In one run made while the RTL was being changed, three runs of four
       beams at 32 elements stalled with their swap queued and no solver
       result in 60,000 cycles. They passed in 13 later runs, and the cause
       was not found. The bench checks the raw rows and ``h`` bit for bit,
       but not the phases and ``RESID_FREQ`` that it reads.
   * - Long logs
     - A log longer than one window (262,144 cycles) is checked window by
       window, which runs no ``MEASURE`` line other than ``RESID_FREQ``.
       ``nav_mast_pass_long`` has no modem traffic, so its check covers
       ``s_tx_tready`` but no ``m_elem`` sample. Its last run on the current
       RTL took 48 minutes of wall time on a machine loaded about four times
       over (32 minutes of simulation for 4,401,989 cycles and 16 of
       checking). On a lighter load the simulation took 13 minutes at
       3 GB at most and the check 4.3 minutes at 2 GB. 22,013,011 checks
       passed and ``RESID_FREQ`` passed. The simulation needs more than the
       runner's default limit of 900 s, so run it with ``make test-long``
       or ``--wall-limit``.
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
   * - Read-back of a rewritten generated bank
     - Once the generator has written a bank, the reference model learns
       that bank's coefficients and shifts from read-back for the rest of the
       epoch, also after software has rewritten it as a shadow. Such reads
       are then taken as given instead of checked against the writes, and
       only the ``m_beam`` and ``m_elem`` samples after a swap check them.
   * - Solver inputs
     - A ``res_valid`` for a beam still being solved is ignored, and only a
       checker reports it. Unknown inputs (for example an unwritten training
       slot) pass through the solver as unknown weights.
   * - Snapshot RAM port
     - A lane writing a snapshot row in the cycle the solver reads that beam
       would give the solver wrong data. The solver only reads a beam after
       its result is complete, and an assertion guards the case.
   * - Area
     - The spreader (about 1,000,000 cells), the correlator (880,000,
       mostly 192 element multipliers per lane) and the combiner (690,000)
       are each larger than the whole receive path, so layout goes unit by
       unit, and these three only at the smallest build.
       Recoding the coefficients into registered Booth digits grew
       the spreader from 801,102 to 998,597 cells and the combiner from
       501,410 to 690,767 (``make synth-unit``). The digit registers are
       kept per product. They hold only the digit bits that vary, and the
       two constant bits of each product are restored as wires.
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
     - Two rows of the fault table are waived. ``m116`` (the latency that
       the solver's beam sequencer waits before it reads the triangle)
       shortens a beam's solve by 4 cycles, and the 27 cases of the solver
       testbench pass on the faulty copy. The interface specification gives
       the solver's time as a bound, not as an exact cycle count, so no
       check from it can catch the fault, and the copies differ in timing,
       so no proof exists. ``m134`` (a sign extension in the handover
       decision) gives a replication count of -32, which the simulator and
       Verilator refuse at elaboration, so no test can run the copy. Yosys
       reads the count as zero and drops the sign extension of a negative
       advance, so the copies are not equivalent either.
   * - Deliberate faults that survive
     - Two rows have neither a catching test nor a proof. ``m130`` (the
       rounding constant of the generator's gain inverse) moves the point
       at which the receive shift steps by a relative 2^-15.3, and only in
       runs on the solver's weights, well inside the relative 2^-8 that the
       specification allows the receive gain. ``m132`` (the geometry's rate
       normalization for a zero divisor) changes the reciprocal only while
       ``SAMPLE_RATE`` is 0, for which the specification leaves the
       predictions undefined. The 27 generator and 12 geometry testbench
       cases pass on the faulty copies. The recheck prints both rows and
       passes them only because this entry names them. Four more rows of
       the same draw (``m112``, ``m120``, ``m124`` and ``m129``) are proved
       equivalent by pairing registers. ``m112`` is proved at 16 masts,
       ``m124`` at one beam and ``m129`` at four elements, and the other
       sizes rest on the fault's form (a widened zero padding or a
       comparison that the constant's square root never meets with
       equality).
   * - ``NCO_PHASE`` reads
     - The interface specification samples the phase at the read without
       naming the cycle, so the reference model leaves ``NCO_PHASE`` reads
       unchecked. ``rx_nco_continuity`` checks that two reads 200 cycles
       apart differ by the loaded frequency times their distance, within
       four cycles.
   * - Steering source in automatic mode
     - The model judges every generated bank with the direction that the
       generator was given, so a wrong choice between the geometry and the
       ``DIR`` register reaches no port check. The bound checker
       ``a_steer_from_geometry`` holds the rule of the interface
       specification (a beam with ``AUTO`` set, and in automatic mode every
       beam assigned to a mast, follows the geometry predictor) in every
       simulation, and the geometry's own accuracy is checked only in the
       geometry testbench.
   * - Formal proofs at small sizes
     - The proofs of ``make formal`` hold at the sizes that the verification
       plan gives for each job (a queue of 4 entries and a 16-bit time base
       kept clear of its wrap, 2 beams and 4 CORDIC iterations for the
       generator). At the built sizes the same rules run only as concurrent
       assertions in simulation.
   * - Rules without a proof
     - The RAM ports that wait for other users have no progress proof: the
       correlator's training-slot port, which waits while a lane reads the
       slot, and its snapshot read port. The solver's arbiters are proved
       at four beams only, because at three beams the proof tool reports
       multiple drivers of the argument of the arbiter's rotation function
       and stops. The combiner's valid path across swaps is checked in
       simulation only.
   * - Transmit bank-select checks
     - ``tx_random`` and ``tx_timed`` swap every beam on one sample, so no
       check of theirs can tell a beam's transmit coefficient or gain
       select from beam 0's, and no checker assertion covers them.
       ``tx_beam_selects`` swaps only some beams, each on its own sample,
       and is the catching test of the two deliberate faults that take
       every beam's select from beam 0.
   * - Verilator
     - ``make vl-all`` builds one Verilator bench per parameter set of the
       test lists, each holding the tests of every area, runs every list
       entry on them with assertions on and merges the coverage of the
       passed tests (``make vl-coverage``). It was run in full on the RTL
       before the sequencer's judgement of the epoch was delayed with its
       copy of ``now``: all 15 benches built, and 130 of 130 entries passed,
       the three of the largest build (``N_ELEM=32``, ``N_BEAM=4``,
       ``N_TAP=5``) among them (``rx_sweep`` in 211 s, ``rx_swap_timed`` in
       152 s, ``tx_sweep`` in 130 s). Its top-level coverage reached 98.7%
       of lines and 98.3% of branches once per source point. ``make
       vl-units`` ran every generator case (27) and every solver case at
       every size (25 passed, and ``low_load`` at ``N_ELEM`` 32 is the known
       failure). The largest bench first failed to build, because the
       kernel ended Verilator at 5.2 GB while it waited for its own C++
       compile on a machine shared with other runs. The benches are now
       compiled by a make of their own after Verilator exits, and a build at
       ``N_ELEM`` 32 waits for 6 GB of free memory. That bench then took
       443 s to verilate (5.2 GB) and 2,225 s to compile. Verilator draws
       other random values than the simulator for the same seed, so its
       runs are further scenarios and not repeats. Verilator 5.052 cannot
       build the geometry testbench (an internal error on an ``int`` cast
       of ``$urandom_range`` inside an expression), which is in no Verilator
       flow.

       Three faults of Verilator 5.052 are known, each with a reduced case.
       The first reads a signal declared inside a generate block from the
       first block in every block wherever its past value is sampled:
       ``$past``, ``$rose``, ``$fell``, ``$stable``, ``$changed`` and the
       antecedent of ``|=>`` (``make vl-past-repro``). The checkers therefore
       keep every per-beam signal that such an operator reads in a
       module-level vector, and a new checker must do the same. The second
       loses a nonblocking assignment that a process makes after it was
       resumed, when an earlier one of the same process to the same variable
       is pending in that time step (``make vl-nba-repro``). The AXI4-Lite
       master of the testbench now leaves its handshakes set at the end of a
       transfer and clears them at the next falling edge when no request has
       come, so it never makes two such assignments, and every access takes
       the same cycles in both simulators. The slave samples the same values
       at every rising edge as before (``ctl_axi_order`` and ``ctl_regs``
       logged the same transfers in the same cycles in the simulator), and
       ``ctl_tsload`` passes in Verilator. The third prints a signed part
       select (``$signed(data[17:0])``) in ``$display``, ``$fdisplay`` or
       ``$sformat`` together with the bits above it when its sign bit is
       clear, so a positive field reads far out of range (``make
       vl-signed-repro``). It made every case of the generator's testbench
       fail, because the log that its checker reads held wrong write data and
       Lagrange taps, while the design's outputs were right. The testbench
       now casts each printed field to ``int``, which prints right, and any
       new print of a signed part select must do the same. With the casts
       all 25 cases of the generator's list pass in Verilator.

       Verilator unrolls loops of up to 64 passes and inlines a task at each
       call. The solver testbench's reference solve, unrolled at every call,
       made one C++ source of 170 MB. Its bench is therefore built with
       ``--unroll-stmts 1000``, so loops with large bodies stay loops. Its
       largest source is then 8 MB, the bench builds in 2 to 5 minutes on the
       shared machine, and every case of its list passes at every size except
       ``low_load`` at ``N_ELEM`` 32, the known failure (beam 3's weight
       error 2^-9.6 against the 2^-10 bound).

       The evaluation code of the benches is compiled at ``-O1``. Verilator
       5.052 joins its C++ files into one group per compile job unless told
       otherwise, so the largest files were compiled optimized inside a
       group, and at ``N_ELEM`` 32 a single group's compile grew past 6 GB
       and did not end. The benches are now built without output groups
       (``--output-groups 0``, with ``--output-split 20000``), so each file
       compiles on its own, and every file over 4 MB is compiled without
       optimization. The test bodies become one coroutine of 24 MB of C++
       (25 MB at ``N_ELEM`` 32), and the coefficient bank's read
       multiplexer becomes one function of 20 MB at ``N_ELEM`` 32. Under a
       load average near 40 on eight cores, the largest compile of the
       default bench took 250 s. At ``N_ELEM`` 32 the test bodies took
       420 s, but the multiplexer's function took 853 s and 6.8 GB, more
       than the few minutes aimed at, and the Verilator process of that
       build was killed (signal 9, most likely for lack of memory) while its
       compile went on. The bench took 19 minutes to verilate and 37 to
       compile, on three jobs and on six in the last 13 minutes.
       Verilator's dataflow optimization appears to merge the multiplexer's
       bit-level assignments into expressions too large for the output
       splitting, so the benches of ``N_ELEM`` 32 are built with it off
       (``-fno-dfg``). That bench then holds 827 MB of C++ in 927 files
       against 511 MB in 518, but the multiplexer no longer forms one long
       function. On a lightly loaded machine it took 894 s in all (about
       9.5 minutes to verilate, 4.9 GB at most) and its largest file, the
       test bodies, compiled in under a minute. Its three tests passed on it
       in 72 to 166 s each, against 43 to 102 s on the first bench, under
       other loads, so the cost in simulation time was not measured
       cleanly. The default build keeps the optimization.

       The benches leave out ``a_applied_on_time``, the concurrent twin of
       the sequencer's proof that a command applies exactly at its
       timestamp, because Verilator 5.052 cannot carry a property's local
       variable through a repetition. The simulator runs it. Inside a
       function called from a concurrent assertion, the simulator reads the
       checker's own signals at their values after the clock edge rather
       than their sampled values. The twin therefore fired where a software
       NCO load and a tracker load of one beam and timestamp were accepted
       on consecutive cycles, while a procedural copy of the same rule
       passed, and in the cycle before a timestamp load's cancel. The twin
       now passes those signals to its functions as arguments and takes the
       override of an NCO load or map from a table of the last command
       accepted for each target and timestamp. The ports of the checker
       are read at their sampled values.
   * - CI time
     - The test command (lint, test, elab, coverage, formal and mutants on
       one set of eight job slots) passed in 1,370 s in a clean clone with
       an empty home folder, within the half hour aimed at, but not with
       much to spare. ``make coverage`` ended last (1,339 s), and the build
       of its default Verilator bench is the longest single step. ``make
       formal`` took under two minutes. It has not been timed on an idle
       machine. Under a load average near 80, single top-level tests at
       ``N_ELEM`` 32 ran past the 900 s wall-clock limit of one simulation.
   * - Synthesis timing
     - ``make synth`` builds the default build unit by unit, because the
       whole design in one run needed more than 11 GB. Each top-level unit
       is synthesized against the unit constraints (every port at 250 ps,
       ``rst_n`` at 900 ps, and a 300 ps setup margin), the top level around
       them with the units as black boxes, and the stitched netlist
       (3,366,508 cells, 586,776
       registers, 538,709 um2) is timed whole with ideal
       clocks at the slow corner, against 2,500 ps. Synthesis of each unit
       builds the reset tree behind the unit's reset buffer, and synthesis of
       the top level builds the tree from ``rst_n`` to the 21 buffers and
       the beam NCOs. Every path meets. The worst setup slack is
       +6.1 ps (from the ingest lane's output register into a combiner multiplier), and no
       endpoint of 591,008 fails. The worst path from
       ``rst_n`` has +91.7 ps of slack (into
       the handover unit's early-commit register), and the reset leaves the units'
       buffer cells 852 ps (handover) and 878 ps (adaptive registers) after
       the edge in the two paths read, within the 900 ps that
       each unit is built for. The largest unit run took 2,857 MB and the
       stitched timing 3,760 MB. Two things part the
       stitched slack from a unit's own. A path with logic on both sides of
       a unit port gets less than the 250 ps that each side assumed, and the
       stitched timing estimates every wire from the area of the whole
       design, which lengthens the short wires inside a unit. Neither figure
       includes the buffers and sizes that layout adds, and hold is timed
       only in layout. The stitched timing's search for races at clock, gate
       and asynchronous control pins did not complete, so that search gives
       no verdict. The table gives the worst endpoint of each unit, in its
       own run and in the stitched timing.

       .. list-table::
          :header-rows: 1

          * - Unit
            - Cells
            - Area (um2)
            - Own run (ps)
            - Stitched (ps)
          * - AXI4-Lite slave
            - 522
            - 82
            - +1068.5
            - +1022.0
          * - registers
            - 15,073
            - 2,017
            - +545.7
            - +313.8
          * - sequencer
            - 30,774
            - 4,223
            - +379.2
            - +72.0
          * - ingest
            - 76,511
            - 11,688
            - +280.0
            - +149.7
          * - beam state
            - 299
            - 40
            - +1264.8
            - +391.6
          * - adaptive-loop registers
            - 6,458
            - 866
            - +1023.2
            - +943.2
          * - navigation registers
            - 945
            - 136
            - +1263.5
            - +1082.1
          * - handover registers
            - 713
            - 114
            - +1069.4
            - +988.8
          * - geometry
            - 69,327
            - 12,267
            - +217.5
            - +121.8
          * - correlator
            - 906,370
            - 150,769
            - +69.7
            - +69.7
          * - generator
            - 38,406
            - 6,455
            - +234.5
            - +70.2
          * - time base
            - 3,433
            - 441
            - +538.2
            - +381.1
          * - coefficient banks
            - 89,551
            - 14,742
            - +416.4
            - +360.2
          * - beam output
            - 2,392
            - 430
            - +1264.6
            - +1238.3
          * - handover
            - 6,509
            - 948
            - +137.2
            - +19.3
          * - tracker
            - 14,289
            - 2,163
            - +173.6
            - +41.4
          * - solver
            - 442,069
            - 77,481
            - +106.4
            - +73.4
          * - manual training timer
            - 900
            - 143
            - +301.6
            - +42.7
          * - rotator
            - 17,797
            - 2,758
            - +428.2
            - +290.2
          * - combiner
            - 657,624
            - 100,858
            - +127.5
            - +6.1
          * - spreader
            - 964,424
            - 145,763
            - +42.2
            - +42.2
          * - top level
            - 22143
            - 4326
            - +229.1
            - +87.4
   * - Equivalence over unknown reads
     - In seven routed units (AXI4-Lite slave, handover scheduler, tracker,
       generator, geometry, correlator and solver) the RTL reads an array
       with an index that can pass its last entry, for example the mast
       fields of the range unit and the direction registers of the
       generator at a beam beyond ``N_BEAM``, and the 68-entry banks of the
       solver. The RTL gives an unknown value there, which the equivalence
       proof takes as any value, so the routed netlists are not compared
       on those reads. Whether such a value can reach an output was not
       analysed, except for the solver's banks, whose reads the RAM checker
       keeps inside the array.
   * - Fast-corner timing of XOR cells
     - At the fast (BC) corner the timer does not use the arcs of the XOR2
       and XNOR2 cells whose sense depends on the other input, because the
       slow library that it links against lacks them. The other arcs of
       those cells are timed. Hold at BC has at least
       +8.5 ps in every layout.
   * - Geometry saturation beyond the stated ranges
     - The interface specification has values beyond a field's range
       saturate, and the predictor does not do so in three cases, all
       outside the ranges for which it states its accuracy. The
       line-of-sight speed saturates at 512 m/s before the Doppler product,
       so with ``FS_REF`` at 2^-12 or more the Doppler word never exceeds
       120,177,297 (a record of 20,000 m/s should saturate it). The squared
       speed saturates at 362 m/s before the rate, so a record of 1,000 m/s
       beside a mast gives -307,653,848 instead of the negative limit. The
       extrapolated position wraps at 2^23 m, so an acceleration held for
       31 s past that gives a wrong range and stops the mast index. Within
       the stated ranges the position stays below 2,244,608 m and the
       speeds below 256 m/s, so none of these occurs there.
