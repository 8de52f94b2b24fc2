Landshut-BF design review
=========================

The architecture was reviewed before design work by reviewers who had no part
in it and had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan against the requirements added cases 14 to 19, and case 20 comes
from a weakness that the first release listed in its known issues. A review
of the unit boundaries added cases 21 to 24, and a review of training
without self-cancellation added cases 25 to 29, whose fixes are not built
yet. The table gives each
failing case, its severity, the fix in the design and the test or run that
covers it. A finding whose test fails or is missing is also listed in the
known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A command exactly ``D_MIN`` ahead, and every immediate command, was
       judged late a second time at a dispatch stage and never applied. Five
       loads to one NCO filled a staging FIFO and made later commands late.
     - high
     - No staging or dispatch. Every entry applies centrally at
       ``now = T - A``, and lateness is judged once, at insertion.
     - ``ctl_timed``, ``ctl_nco_burst``, ``rx_swap_immediate``
   * - 2
     - Four single-beam swaps for one frame boundary: the first applied, the
       rest met the next sample as late, and their shadows stayed locked.
     - high
     - Every entry with one timestamp applies in the same cycle, combined in
       queue order. Per-beam shadow states replace the lock.
     - ``ctl_same_ts``
   * - 3
     - A result queued for the next boundary was overwritten in the ready
       shadow while its swap was queued, so the swapped bank mixed two
       solutions.
     - high
     - Only a free shadow is written. A swap needs a ready shadow. A beam in
       flight is not retrained.
     - ``ctl_shadow``, ``ctl_shadow_bits``, ``adapt_skip`` (a window while
       the beam's result is in flight is skipped), generator testbench
       ``gen_wait`` (a result waits for a busy shadow)
   * - 4
     - The spreader summed beams without their shifts, and on receive the
       old bank's shift met the new coefficients for about 10 samples.
     - high
     - Each consumer reads the bank select through its own delay. The
       spreader shifts each beam before the sum over beams.
     - ``rx_swap_timed`` (banks with shifts 15 and 13), ``tx_gain`` (banks
       with different transmit gains, each beam scaled before the sum),
       ``tx_timed``
   * - 5
     - New weights were rotated by the recorded NCO phase only, so the
       derotated output stepped by the residual phase at every swap.
     - medium
     - Coefficients are rotated by ``theta_ref + phi_meas - arg(w^H h)``.
       The interface specification bounds the step that remains by the
       training SNR at the output of the old and the new beam and by the
       rounding of the rotation.
     - ``adapt_phase`` (five seeds, simulator and Verilator) checks the step
       across an adaptive and a fallback swap against that bound. The
       generator testbench holds its own rotation to 1e-6 turns.
   * - 6
     - A transmit soft reset across a swap lost the transmit flip and let the
       generator overwrite live coefficients. A path reset cleared NCO state
       that the other path used.
     - high
     - Master selects, shadow states, beam map and NCO state form a shared
       beam state cleared by ``rst_n`` only, read by each path through fixed
       delays.
     - ``ctl_rst_rx``, ``ctl_rst_tx``, ``ctl_rst_ctl``, ``ctl_rst_n``,
       ``rx_resets``, ``tx_reset``, ``adapt_rst_ctl``
   * - 7
     - Three 30 dB interferers at 0 dB element SNR put the pre-adaptation
       correlation peak at noise level, so weak training forced a fallback
       every time and the beam never adapted.
     - high
     - Weakness is judged after the solve on ``h^H u``. The tracked lag moves
       only on a detected peak. The loading resets to 2^-8 of the trace,
       because 2^-5 loaded the -5 dB mast below the weak threshold.
     - ``adapt_sinr_0`` (three 30 dB interferers at -5 dB, adaptive, within
       0.02 dB), SINR scenarios 10 to 19 (``make sinr``)
   * - 8
     - A backward timestamp load left queued commands to fire 12.5 s later
       and made every later navigation record look old.
     - medium
     - A load cancels the whole queue with its own status. The predictor
       rebases its last record by the load's delta.
     - ``ctl_tsload``, ``rx_ts_load``, ``nav_tsload`` (forward and backward
       loads with navigation running), scheduler testbench ``ho_tsload``
   * - 9
     - Weights solved on unfiltered snapshots lost up to 1.3 dB when applied
       through fractional-delay taps.
     - high
     - Snapshots are the element tap lines filtered by the beam's own
       Lagrange taps.
     - SINR scenarios with an end-fire mast at 26 GHz and broadside
       interferers (``make sinr-full``), ``adapt_sinr_2``, correlator
       testbench
   * - 10
     - Eight QR engines need 16,896 cycles at 32 elements, over 12,800.
     - medium
     - The engine count is derived from ``N_ELEM``.
     - Solver testbench ``interleave`` at N = 4, 16, 23 and 32 (10,379 cycles
       at 32), ``adapt_train`` with ``N_ELEM=32`` (11,589 cycles)
   * - 11
     - The element path runs 17 cycles ahead of the beam path, so a training
       register of ``W`` lags held the wrong samples for the channel vector.
     - medium
     - The training shift register spans the lags and the path offset.
     - ``adapt_hvec`` (channel vector bit-exact at lags 0, 5, 11 and 15),
       correlator testbench ``lags``
   * - 12
     - Doppler curvature near a mast takes a straight-line NCO 50 Hz off
       after 5.8 ms.
     - medium
     - The tracker posts prediction-only loads every 2^18 samples.
     - Tracker testbench ``trk_pass_10ms`` (0.15 to 0.3 Hz rms with exact
       navigation; 112 Hz with 0.3 m bias, a known issue)
   * - 13
     - Two 41-bit carry-propagate adds per adder-tree stage leave no room in
       2.5 ns.
     - low
     - Carry-save trees with at most one carry-propagate add per stage.
     - ``make synth``
   * - 14
     - With one training per frame, a residual of exactly one cycle per frame
       (1 kHz at 1 ms frames) gives no phase error, so the loop holds a
       1 kHz error.
     - high
     - Two training sequences per frame. Frequency is acquired from their
       phase difference before the phase loop takes over.
     - Tracker testbench ``trk_acq_1k`` and ``trk_acq_1k8`` (about 1.2 Hz
       rms after acquisition)
   * - 15
     - Weights normalized to ``w^H h = 1`` grow as ``1/|h|``, so a weak
       mast drives the transmit elements into saturation.
     - high
     - A transmit gain per beam and bank, set from the weight norm, replaces
       the receive shift in the spreader.
     - ``adapt_txgain`` (masts received 25 dB apart, transmit level within
       1%), generator testbench ``gen_txlevel``
   * - 16
     - A control-plane reset with a swap queued left the shadow queued for
       ever, and a swap refused on a full queue left the shadow ready with no
       way back but to swap.
     - high
     - A control-plane reset returns queued and ready shadows to free. A
       discard moves a ready shadow to free, by software or by the
       scheduler after a refused swap.
     - ``ctl_rst_ctl``, ``ctl_shadow``, ``ctl_shadow_bits``, scheduler
       testbench ``ho_discard`` (refused swap, then discard)
   * - 17
     - The channel vector came from unfiltered elements at one lag while the
       snapshots were filtered, so the solver partly cancelled the wanted
       signal.
     - high
     - The channel vector is correlated from the same Lagrange-filtered
       signals as the snapshots.
     - SINR scenarios with fractional arrival delays, the reference given the
       true filtered response (``make sinr``), correlator testbench
       (filtered channel vector within 1.5% of the aligned channel)
   * - 18
     - Weights changed only on frame boundaries put a passing mast in the
       beam's first null within one 10 ms frame.
     - high
     - Between trainings the generator re-steers the held weights and
       queues swaps at a rate set by the predicted angular speed. A training
       result is swapped as soon as it is ready, and re-steering continues
       from its direction.
     - Scheduler testbench ``ho_resteer_pass`` with a training every frame
       and with one training per mast: the gain toward the mast stays within
       0.06 dB through closest approach, and falls to -101.8 dB when
       re-steers are dropped. ``adapt_resteer``, generator testbench
       ``gen_resteer``.
   * - 19
     - A timestamp load inside the apply lead let an applied command land on
       a sample of the new time base, neither applied at its timestamp nor
       flagged.
     - medium
     - The load takes effect ``D_LOAD = A + 1`` cycles after ``frame_sync``
       and nothing applies meanwhile, so applied commands land first and the
       rest are cancelled.
     - ``ctl_tsload_lead``
   * - 20
     - Software marking a shadow ready while the generator wrote it stopped
       the run and left a bank of mixed coefficients in the ready state,
       from which a swap made it active.
     - high
     - A generator run holds its beam's shadow from its start cycle to its
       ready mark. Meanwhile a ``SHADOW_CTRL.READY`` bit of that beam and
       every coefficient or shift write to it get ``SLVERR`` and change
       nothing, and the run marks the shadow ready itself.
     - ``ctl_shadow_gen`` (marks judged before the start, in the start
       cycle, before and among the writes, in the last write, in the ready
       mark and after it), generator testbench ``gen_abort``, the shadow
       ownership proof of ``make formal``
   * - 21
     - A command planned on the old time base sat in a source's output
       register during a timestamp load and was inserted after the queue was
       cancelled. It passed the late check by millions of cycles and applied
       10 ms late, and a stale swap left its beam queued and blocked
       retraining.
     - high
     - Each load toggles an epoch bit that travels with every copy of
       ``now``. Every source stamps its commands with the epoch it planned
       in, and the sequencer refuses a command of another epoch before any
       other judgement, as stale (reason 5), with ``INT_STAT.CANCEL`` and
       ``CANCEL_CNT``. A stale swap never queues, so its shadow stays ready
       and is discarded.
     - ``bnd_epoch`` (forward and backward loads, and their frame pulses,
       in each cycle from two before to two after a tracker load, a
       scheduler swap and a scheduler map are posted; no command is in
       flight across a load there, see the known issues), the epoch
       assertions of the scheduler and the register block, the scheduler
       testbench, the reference model's tests and the sequencer's proof
   * - 22
     - A re-steer read the solver's weights one element a cycle while a
       retraining of the same beam finished, so the shadow took half of each
       solution and was marked ready.
     - high
     - The solver writes each result into a back buffer and publishes it
       whole only while the generator holds no weight read of that beam.
     - solver testbench ``hold`` and ``hold_sweep`` (a result ready in
       every cycle of a weight read of its beam), generator testbench
       ``gen_publish``, and ``bnd_publish_0`` to ``bnd_publish_3`` (a
       retraining result in each cycle of a re-steer's run, every bank
       judged against one solution; these pass on the first release too)
   * - 23
     - A control-plane reset reached the bank a cycle after the sequencer
       applied a swap. Either the queued mark was freed while the select
       flipped, or the flip was dropped while the map change of the same
       timestamp applied.
     - high
     - Beam state, banks and shadow states are outside the control-plane
       reset, which reaches the queue and the queued marks through the
       apply's own register stage. An apply that has left the sequencer
       completes with its flip and guard.
     - ``bnd_ctl_reset`` (reset in each cycle from ``T - A - 2`` to
       ``T - A + 2`` around a swap and a map change of one timestamp)
   * - 24
     - The registered coefficient write port had no address for the receive
       shift or the transmit gain, so a retrained beam kept the old shift
       (6 dB hot) and the old transmit level.
     - high
     - The write port carries a field select, and the generator writes the
       shift and the gain of a run before its ready mark.
     - ``bnd_gen_fields`` (generated swaps from adaptive to fallback weights
       and back, every ``m_beam`` and ``m_elem`` sample compared)
   * - 25
     - A delay error leaves part of the wanted signal in the covariance
       after the known sequence is subtracted (0.43 of its power at half a
       sample), so the first window on a new mast, half a sample off its
       prediction at 20 dB element SNR, lost 10.6 dB more than an exact
       solve at 16 elements.
     - high
     - The lane measures the lag, the fraction and a phase on the first
       sequence, and captures the channel vector, the snapshots and the
       training samples on the second at the corrected fraction, through an
       interpolator matching the delayed sequence to about -50 dB.
     - Not built (known issues). Planned: SINR scenarios at fractional
       arrivals of 0, 0.25 and 0.5 samples and a first window half a sample
       off its prediction, against the independent reference of case 28
   * - 26
     - The element path is not derotated, so the Doppler and carrier offset
       turn the element phase over the window, and about phi^2/12 of the
       signal stays in the covariance (0.053 at 200 kHz). At 9.1 kHz alone
       32 elements at 20 dB lost 0.73 dB.
     - medium
     - The lane rotates the interpolated training samples by the beam's
       NCO phase at the element path's timing, and the channel vector, the
       sequence energy and the stored samples use the rotated sequence.
     - Not built (known issues). Planned: SINR scenarios with carrier
       offsets up to the NCO's range
   * - 27
     - With a 128-sample slot at stride 4, or a 256-sample slot at stride 8,
       snapshot rows 32 to 63 fall outside the correlated span, keep the
       payload at full strength and have no training sample to subtract,
       costing 10 to 23 dB at 20 dB.
     - high
     - Capture starts at the paired lag, ``63 x stride + 1 <= L`` must
       hold, a window that breaks it is refused with an error status, and
       strides below 4 are allowed.
     - Not built (known issues). Planned: short slots at the strides that
       fit, and a refused configuration
   * - 28
     - A reference MVDR fed with the rows that the solver read takes its
       expected value from the design's own subtraction, so every fault of
       cases 25 to 27 would pass the SINR target, and with loading on raw
       energy a check against the mean loss of a sample-covariance solve
       hides 1.5 to 2.9 dB.
     - high
     - The reference model forms the signal-free rows in float64 from the
       raw rows read back, the slot's sequence at the true arrival delay
       and the true carrier phase, and both SINRs are taken with the true
       covariance. Every scenario prints its loss against the clairvoyant
       optimum.
     - Reference built (``make sinr``, ``make sinr-full``): a top-level
       bench reads the raw rows, ``h`` and the weights back, and the
       reference forms the signal-free rows from the channel model. The
       lane that it judges is not rebuilt yet, so most scenarios miss
       (known issues)
   * - 29
     - Moving a timestamped swap to the end of a measurement interval split
       it from the beam-map change of the same timestamp by up to 8,270
       samples, without applying it on time or flagging it late.
     - high
     - A timestamped command is never moved. The scheduler and the tracker
       time their own swaps and loads outside the intervals, an immediate
       swap gets the interval's end at insertion, and a software command
       inside an interval applies on time while the lane discards that
       frame's measurement as a counted skip.
     - Built. ``adapt_cmd_inside`` (a swap and a map change of one
       timestamp inside each sequence apply together on time, and the
       window is discarded as a skip), ``nav_interval_software``,
       ``nav_interval_training`` and ``nav_interval_resteer`` (immediate
       swaps made ready around both ends of an interval land outside it),
       ``nav_interval_rule`` and ``nav_interval_tracker``
