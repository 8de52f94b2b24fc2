Landshut-BF verification plan
=============================

The block is verified at its ports. A module-based SystemVerilog testbench
drives the ports through bus-functional models, checks what can be checked
on the fly (latency, one output per valid sample, handshakes, register
responses), and logs every transfer. A transaction-level reference model in
Python with NumPy then replays the log from the interface specification and
compares every output sample bit for bit. The bench and the model are
written from the interface specification alone.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Job
   * - ``tb_lsbf``
     - clock, reset, the block, the models below, cycle watchdog, test
       selection by ``+TEST=name``
   * - ``lsbf_axil_master``
     - AXI4-Lite read and write tasks, AW and W in either order, random
       ``BREADY`` and ``RREADY`` delays
   * - ``lsbf_array_model``
     - element streams: random samples, or plane waves from the mast
       geometry with delay, Doppler, multipath, interferers and noise, dead
       elements and dropped valids
   * - ``lsbf_beam_sink``
     - modem sink, logs every ``m_beam`` sample, checks latency and that
       every valid tag yields exactly one sample per enabled port
   * - ``lsbf_modem_source``
     - transmit beam streams (idle until the transmit path is built)
   * - ``lsbf_nav_driver``
     - navigation records (idle until the geometry predictor is built)
   * - ``lsbf_tb_seq_mon``, ``lsbf_tb_gen_mon``, ``lsbf_tb_discard_mon``,
       ``lsbf_tb_trk_mon``
     - monitors bound into the sequencer, the coefficient generator, the
       beam state and the tracker, which log the signals between units that
       automatic mode needs (see below)

Log files
---------

Every test writes its log to the folder given by ``+LOGDIR=``. The cycle
count ``cyc`` is 0 in the first cycle in which ``rst_n`` is high after the
initial reset. Numbers are hexadecimal unless stated.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Meaning
   * - ``params.txt``
     - ``NAME value`` (decimal)
     - ``N_ELEM``, ``N_BEAM``, ``N_TAP``, ``N_MAST``, ``SEED``, ``TEST``
   * - ``in.txt``
     - ``cyc valid d0 d1 ...``
     - every cycle from ``cyc`` 0: the ``s_elem_tvalid`` mask and each
       element's ``tdata`` as 8 digits
   * - ``ev.txt``
     - ``cyc W addr data strb resp``
     - a write, ``cyc`` the cycle ``BVALID`` rose
   * - ``ev.txt``
     - ``cyc R addr data resp``
     - a read, ``cyc`` the cycle ``RVALID`` rose
   * - ``ev.txt``
     - ``cyc F``
     - ``frame_sync`` high in that cycle
   * - ``ev.txt``
     - ``cyc RSTN 0`` or ``cyc RSTN 1``
     - ``rst_n`` driven low, or the first cycle high again
   * - ``ev.txt``
     - ``cyc IRQ v``
     - ``irq`` changed to ``v``
   * - ``ev.txt``
     - ``cyc A addr``
     - a write whose address and data have both been taken in that cycle
   * - ``ev.txt``
     - ``cyc END``
     - last cycle logged
   * - ``out.txt``
     - ``cyc port tuser tid data``
     - each valid ``m_beam`` sample
   * - ``tx.txt``
     - ``cyc ready valid d0 ...``
     - every cycle: the ``s_tx_tready`` and ``s_tx_tvalid`` masks and each
       port's ``tdata``
   * - ``elem.txt``
     - ``cyc valid d0 ...``
     - each cycle with an ``m_elem`` sample
   * - ``nav.txt``
     - ``cyc ready record``
     - each ``s_nav`` transfer, the record as 40 digits
   * - ``cmd.txt``
     - ``cyc Q src kind beam imm ts arg0 arg1``
     - an insertion that the sequencer takes (``req_valid`` and
       ``req_ready``), ``src`` 0 software, 1 handover, 2 tracker
   * - ``cmd.txt``
     - ``cyc P src refused reason``
     - the outcome on the sequencer's response
   * - ``gen.txt``
     - ``cyc C beam elem tap data``
     - a coefficient write of the generator, ``{Q, I}`` as 9 digits
   * - ``gen.txt``
     - ``cyc S beam shift txg``
     - the transmit gain write, ``txg`` as ``{TX_MANT, TX_SHIFT}``, with
       the receive shift that the run wrote before it
   * - ``gen.txt``
     - ``cyc R mask``, ``cyc B mask``
     - ``gen_ready``, and ``gen_busy`` whenever it changes
   * - ``gen.txt``
     - ``cyc W beam fallback theta phi w... h...``
     - a solver result (``sol_valid``) with the beam's ``theta_ref``,
       ``phi_meas1``, and the beam's current weights and channel vector as
       12 digits per element
   * - ``gen.txt``
     - ``cyc T mask``, ``cyc U beam u v carrier steer``
     - ``resteer_req``, and the generator's direction inputs of a beam
       whenever they change
   * - ``gen.txt``
     - ``cyc F beam weak h_exp e_ref energy``
     - after each ``W`` line: the solver's ``WEAK`` flag, the channel
       vector's exponent, ``E_ref`` and the snapshot energy of the beam
   * - ``ho.txt``
     - ``cyc A vel slot u range delay ...``
     - the scheduler's inputs at each ``geo_valid``: ``geo_vel`` and, per
       beam, ``geo_slot``, ``geo_u``, ``geo_range`` and ``geo_delay``
   * - ``ho.txt``
     - ``cyc E defer alarm vel skip conflict corr_skip corr_conflict``
     - a cycle with one of the scheduler's or the correlator's event pulses
       (``HO_DEFER``, ``DEFER_ALARM``, ``VEL_ALARM``, the scheduler's and the
       correlator's ``TRAIN_SKIP`` and ``SLOT_CONFLICT``)
   * - ``ho.txt``
     - ``cyc Y ...``, ``cyc Z beam``
     - a window request that the correlator takes, and a correlator result
       (``res_valid``)
   * - ``discard.txt``
     - ``cyc D mask``
     - the scheduler's ``ho_discard``
   * - ``trk.txt``
     - ``cyc M auto valid mast...``
     - ``ctrl_auto``, ``beam_mast_valid`` and every ``beam_mast`` whenever one
       of them changes
   * - ``trk.txt``
     - ``cyc V beam peak phi resid``, ``cyc G doppler rate ...``
     - the tracker's ``meas_valid`` with ``peak_detect``, ``phi_meas1`` and
       ``resid_freq``, and ``geo_valid`` with each beam's ``geo_doppler``
       and ``geo_rate``

The monitors sample at the rising edge that ends cycle ``cyc``.

The model reads these files, predicts every ``m_beam`` sample, every write
and read response, the read data of every register whose value the
specification fixes, and ``irq``, and exits non-zero with the first
mismatches listed.

A log longer than 262,144 cycles is checked window by window. The register
and sequencer model runs over the whole reset epoch from the events, and the
receive path, the transmit path and their comparisons run one window at a
time, reading ``in.txt``, ``out.txt``, ``tx.txt`` and ``elem.txt`` forward,
so the memory does not grow with the run. The windowed check gives the same
results as the whole one and fails every ``MEASURE`` line other than
``RESID_FREQ``. ``nav_mast_pass_long`` (4.4 million cycles) took 23 minutes
on a loaded machine, at most 2.6 GB in one process, and its check alone
169 s.

Automatic mode
~~~~~~~~~~~~~~

From the ``HO_CTRL.INIT`` write on, the model takes every insertion of the
scheduler and the tracker from ``cmd.txt`` in the cycle the sequencer took it,
and judges, queues and applies it as it does a software push. It writes the
generator's coefficients and shifts into the beam's shadow, marks the shadow
ready a cycle after ``gen_ready``, frees it a cycle after ``ho_discard``, and
takes the mast of ``m_beam_tid`` from ``beam_mast`` while ``CTRL.AUTO`` is
set. Every ``m_beam`` and ``m_elem`` sample, the beam-state reads and
``irq`` are then predicted as in manual mode. The interrupt bits of the
scheduler and the adaptive loop are placed from the logs: ``FALLBACK`` and
``WEAK_TRAIN`` from the solver results, the latter judged against bounds of
``q`` from the logged energies, ``WEIGHTS_READY`` from the ready marks,
``HO_DONE`` from the handover maps, and ``HO_DEFER``, ``DEFER_ALARM``,
``VEL_ALARM``, ``TRAIN_SKIP`` and ``SLOT_CONFLICT`` from ``ho.txt``. Each
event is judged against the rule of the interface specification before it
is placed, and an event that a rule makes certain must be logged. ``FALLBACK`` is set in the
cycle of each logged fallback result, ``WEIGHTS_READY`` in the cycle of each
logged ``gen_ready``, and ``HO_DONE`` in the cycle where ``now`` reaches the
timestamp of each applied handover map, so ``INT_STAT`` reads and ``irq``
check these bits at their exact cycles. ``WEAK_TRAIN`` must stay clear after
an adaptive result and may be set with a fallback, because the logged result
carries no weak flag. The scheduler's own bits (8, 9, 14, 18 and 19) are
left open from ``INIT`` on. Nothing in the logs is used before it has passed
these checks:

.. list-table::
   :header-rows: 1

   * - Logged item
     - Check
   * - Every insertion
     - one a cycle, software judged two cycles before ``BVALID``, the
       outcome on the response equal to the model's judgement
   * - Scheduler swap
     - one beam, immediate or timed at the boundary of a handover map
       already queued
   * - Scheduler map
     - immediate, or timed on a frame boundary at most 2,048 samples ahead.
       Every port below ``N_BEAM`` received, the transmit map equal to the
       receive map, transmit on ports 0 and 1 only
   * - Tracker load
     - a timed NCO load with ``T = c + max(LOAD_OFFSET, 256)``, ``c`` a
       multiple of 2^18 or a ``meas_valid`` cycle of the beam. ``F`` within
       one word and ``R`` within one unit per tracking update of a float64
       loop fed with the logged measurements and predictions (either
       prediction when a ``geo_valid`` falls within 64 cycles after ``c``).
       Every measurement and every multiple of 2^18 of a tracked beam posts
       a load
   * - Generator writes and ready marks
     - to a free shadow only. Each bank meets the generator's rules for the
       weights and rotation of its run (training result from the ``W``
       line, re-steer from the held training), with the steering vector of
       the direction at the run's start. The run's trigger and direction
       are taken as the ones whose bank passes
   * - Discards
     - of a ready shadow only

Tests
-----

The receive tests (``dv/tests/rx.list``) and the control tests
(``dv/tests/ctl.list``) run on fixed seeds, several of them at other builds
through parameter overrides. Tests whose name ends in ``_rinit`` start the
design from random register values.

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Latency, one output per valid sample
     - ``rx_latency``, ``rx_one_per_valid``, every test's checker
   * - Bank swaps by timed and immediate command, banks with different
       shifts
     - ``rx_swap_timed``, ``rx_swap_immediate``
   * - NCO spectral purity and phase continuity
     - ``rx_sfdr_coherent``, ``rx_sfdr_edge``, ``rx_nco_continuity``
   * - Skew, dead element, 40 dB interferer and counters
     - ``rx_skew``, ``rx_dead_element``, ``rx_interferer``,
       ``rx_counter_saturation``
   * - Random traffic, random start state, parameter sweep
     - ``rx_random``, ``rx_random_rinit``, ``rx_sweep``
   * - The static settings ``DC``, ``GAIN``, ``SKEW`` and ``ELEM_EN``, and
       ``MAST_IDX``, changed under traffic, every in-flight sample old or new
       per setting
     - ``rx_static_live``
   * - Timed command boundary, immediates, bursts, full queue, invalid
       commands
     - ``ctl_timed``, ``ctl_nco_burst``, ``ctl_invalid``
   * - Commands sharing one timestamp, map change with a swap
     - ``ctl_same_ts``
   * - Shadow states and access rules
     - ``ctl_shadow``, ``ctl_shadow_bits``
   * - A ready mark from software against a generator run of the same
       beam: judged in the cycle before the run's start, in its start
       cycle, mid-run before its writes and amid them, in its last write,
       in its ready mark and in the cycle after
     - ``ctl_shadow_gen``
   * - Timestamp loads, also inside the apply lead
     - ``ctl_tsload``, ``ctl_tsload_lead``, ``rx_ts_load``
   * - Resets alone, in traffic, with an access right after
     - ``ctl_rst_n``, ``ctl_rst_rx``, ``ctl_rst_tx``, ``ctl_rst_ctl``,
       ``adapt_rst_ctl``,
       ``ctl_rst_rinit``, ``rx_resets``
   * - Each soft reset written again with ``BVALID`` one cycle before, in
       and one cycle after the first cycle after it ends, with ``RESET``,
       the readies and the receive output checked cycle by cycle, and one
       cycle of ``rst_n`` low in traffic after a swap to bank 1 and soft
       resets
     - ``ctl_rst_again``, ``ctl_rst_pulse``
   * - Registers, responses, interrupts
     - ``ctl_regs``, ``ctl_reg_errors``, ``ctl_axi_order``,
       ``ctl_w1c_collide``, ``ctl_int_force``, ``ctl_irq``
   * - Every register and the last word of every window read and written
       with address bits 1:0 set
     - ``ctl_addr_low_bits``

``ctl_shadow_gen`` re-steers beam 0 and then beam 1, whose run waits for
beam 0's and so starts in a cycle that the interface specification fixes,
and aims one ``SHADOW_CTRL.READY`` write of beam 1 at each of those cycles in
turn. The write amid the coefficient writes is placed from where beam 0's run
wrote its own. The test watches the generator's ``gen_busy``, ``gen_wr_en``
with its field and ``gen_ready`` through hierarchical references and
fails when a run starts, writes or marks its shadow off the specified
cycles. The model predicts each write's response and the shadow states
from the same rules, judges both generated banks against the generator's
steering rules from their read-back, and checks every ``m_beam`` sample
after the two shadows are swapped in.

Each unit takes ``rst_n`` through a buffer cell of the ASAP7 library (see the
microarchitecture, Conventions). The simulators run the cell from its
behavioural model in ``dv/macros``, and the gate-level run (``make gates``)
from the kit's own cell model. The cell adds no register, and
``ctl_rst_pulse`` checks that one cycle of ``rst_n`` low in traffic still
resets the whole block.

Adaptive loop, transmit and navigation tests
--------------------------------------------

The adaptive tests (``dv/tests/adapt.list``) drive plane waves and each
mast's two training sequences per frame from the array channel model, and
the reference model checks the correlator's results and the generator's
steering and taps bit for bit, the solver's weights in float64 against
NumPy's MVDR, and the generated banks against the generator's rules.
``adapt_phase`` measures the phase of the mast's data at the derotated beam
output on both sides of an adaptive and a fallback swap. It takes the step
of the data's own component through the two banks without noise, and the
step at ``m_beam``, and checks both against the bound of the interface
specification, computed from the bench's element noise, the training
sequence, the channel vector and the two banks. The check at ``m_beam``
adds four standard deviations of its own estimate, taken from the residual
of its fit. The transmit tests (``dv/tests/tx.list``) check every
``m_elem`` sample bit for bit. The navigation tests (``dv/tests/nav.list``) stream records from the
mast geometry and check the records' rules, the mast table and, in
automatic mode, the roles and the timing of handovers on their own, while
the model checks every sample as described in Automatic mode.

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Training slots, registers, RAM accesses meeting the datapath
     - ``adapt_slots``, ``adapt_regs``, ``adapt_ram``
   * - Training to weights to a timed swap on every beam, weights-ready
       time
     - ``adapt_train``
   * - SINR on ``m_beam`` against a float64 MVDR
     - ``adapt_sinr_0``, ``adapt_sinr_1``, ``adapt_sinr_2``
   * - Phase continuity across adaptive and fallback swaps, channel vector
       at several lags
     - ``adapt_phase``, ``adapt_hvec``
   * - Windows in flight, slot conflicts, control-plane reset in mid-solve
     - ``adapt_skip``, ``adapt_slot_conflict``, ``adapt_rst_ctl``
   * - A second frame boundary one to four cycles after the first in
       manual mode, every beam's window and skip checked
     - ``adapt_manual_replace``
   * - A control-plane reset in each of the cycles in which a solve
       finishes, then a full training of the same beam with every checker
       on
     - ``adapt_rst_solve_0``, ``adapt_rst_solve_1``,
       ``adapt_rst_solve_beams`` (the entries at ``N_ELEM`` 4 miss the
       cycles in which a reciprocal is in flight, so they do not check that
       the reset clears it)
   * - Transmit gain, re-steering
     - ``adapt_txgain``, ``adapt_resteer``
   * - Transmit traffic with underflow, latency, timed changes, reset,
       gains, enable, sweep
     - ``tx_random``, ``tx_random_rinit``, ``tx_latency``, ``tx_timed``,
       ``tx_reset``, ``tx_rx``, ``tx_gain``, ``tx_enable``, ``tx_sweep``
   * - Beams on different active banks after swaps of some beams, each on
       its own sample, every bank with its own coefficients, transmit gain
       and shifts, every ``m_elem`` sample compared
     - ``tx_beam_selects``
   * - ``TX_CONJ`` and ``TX_CAL`` changed under modem traffic, every
       in-flight sample old or new per setting
     - ``tx_static_live``
   * - Navigation records, readiness, timestamp loads, mast table,
       staleness
     - ``nav_records``, ``nav_ready``, ``nav_tsload``, ``nav_mast_table``,
       ``nav_stale``
   * - Handover end to end, with a bank swap on the same sample. With
       modem traffic on every port, ``MEASURE HANDOVER_SWAP`` checks that the
       map and the swaps apply together, that the banks swapped in hold
       adaptive weights, and that the 65 samples around the boundary on every
       ``m_beam`` port and on ``m_elem`` arrive once each, at constant latency
       and bit for bit
     - ``nav_handover``, ``nav_handover_swap``
   * - A mast pass on adaptive weights, every served mast sending its
       training sequences at 0 dB element SNR, alone and with one
       interferer at 20 dB INR. ``MEASURE AUTO_ADAPTIVE`` checks that every
       training of a beam on a sending mast after acquisition gave adaptive
       weights, and the bench checks through ``INT_STAT`` that no training
       fell back from the fourth frame to the handover
     - ``nav_auto_pass``, ``nav_auto_interferer``
   * - Command sources meeting on the sequencer (handover, then tracker,
       then software, one a cycle)
     - ``nav_contention``
   * - Deferral frame by frame to the limit and on a refused map command,
       its alarm, the velocity alarm and the freeze until ``INIT``, with
       status and signal enables
     - ``nav_defer``, ``nav_defer_refused``, ``nav_vel_alarm``
   * - Residual frequency through zero Doppler
     - ``nav_mast_pass`` (reduced build), ``nav_mast_pass_long`` (default
       build, outside CI)

In the automatic-mode tests every mast that a beam serves at ``INIT`` sends
its two sequences per frame in its own training slot, with the beam's window
offset, so each training ends in adaptive weights. The bank of every
generator run is judged against the weights captured from the solver (the
``W`` line) under the generator's rules, every ``m_beam`` and ``m_elem``
sample is compared bit for bit, and the solver's own float64 check is left to
the adaptive tests and the solver testbench. ``nav_handover_swap`` first
measures, through ``SHADOW_STATE``, how long the AHEAD beam and the next
spare take from their window offset to the ready mark, and then moves both
windows so that the results land about 700 samples before a boundary. The
results of the frame in which the handover is queued are then swapped with
the handover's timestamp, and both banks switch on the map's sample.
``nav_auto_pass`` and ``nav_auto_interferer`` set ``TRAIN_SPACING`` to 4,000
samples, because at 16 elements and four beams the new weights land about
8,000 samples after the window and would fall inside the second sequence at
the reset spacing. A beam has acquired its mast once a window's peak has
passed its detection test and the next window, which uses the moved lag, has
reported its measurement. Before that the channel vector is taken at the
predicted lag, which can lie a sample off the mast's peak, and a training may
then be weak by the specification (with the 20 dB interferer the float64
model finds the far spare's second training 3.4% below ``Q_THRESH x E_ref``).

``nav_mast_pass`` sends the mast's sequences at 0 dB element SNR to a build
of four elements, in frames of 80,000 samples with the loop gains of
``alpha`` 0.5 and ``beta`` 0.125, four measurements per acquisition and
24 frames before the window. One acquisition average at this SNR can miss
by about 250 Hz. With twelve frames the loop had not removed that error by
the window, so the figure depended on where the frames fell in the noise,
and a longer register write response alone, which the specification leaves
open, moved one seed from 21 Hz to 54 Hz.
Shorter frames cannot be given these gains
within the 16-bit ``KP`` field, and the loop's frequency noise grows with the
frame rate, so at frames of 20,000 samples the same scene gave 92 Hz rms.

``nav_contention`` places the three sources in one cycle. A timestamp load
puts a multiple of 2^18, where the tracker posts a prediction-only load of
beam 0, on a chosen cycle, and a second ``INIT`` makes the scheduler post its
map command at a known ``geo_valid``. A software NCO load of beam 0 with the
tracker's timestamp is pushed so that it is judged in the same cycle. The
test reads which load came last from ``NCO_FREQ``, the software judgement
from ``LAST_INS_NOW`` and the scheduler's judgement from the tag at which
``m_beam_tid`` switches, and expects the scheduler in that cycle, the
tracker one cycle later and software two cycles later. Any other order of
the three sources fails it.

Measurement interval tests
--------------------------

``adapt_cmd_inside`` pushes a swap and a map change of one timestamp into
the first and then the second sequence of a manual window. Both apply on
that sample, and the window is discarded as a skip. The immediate swaps
around the interval's start are judged in the cycles where a window taken
late becomes known. ``nav_interval_software``, ``nav_interval_training``
and ``nav_interval_resteer`` make shadows ready by software, training and
re-steer so that ``now + D_MIN`` of the swap's judgement falls from three
before to three after each end of an interval (training at the end only,
because its own window's busy mark blocks the next one), and every swap
must land outside at the model's timestamp. ``nav_interval_rule`` breaks
the configuration rule with a window that crosses the next boundary, so
the handover's swap on the boundary discards it while map and swap apply
together. ``nav_interval_tracker`` has a prediction-only load moved past a
known interval and another, planned before its window was known, discard
it. ``nav_auto_pass`` and ``nav_auto_interferer`` run at the reset
``TRAIN_SPACING``.

Unit boundary tests
-------------------

The unit boundary tests (``dv/tests/bnd.list``) cover the review's cases 21
to 24. The model judges a command whose epoch differs from the epoch of its
judgement cycle as stale, before any other reason, and counts it in
``CANCEL_CNT`` with ``INT_STAT.CANCEL``. The epoch is 0 after ``rst_n`` and
toggles in each load cycle. A software push carries the epoch of its
planning cycle, the cycle in which the sequencer first sees it. That is its
``A`` line of ``ev.txt`` plus the shortest lag from such a line to the
judgement among the log's pushes that did not wait. A command of the scheduler or the
tracker carries the epoch that ``cmd.txt`` logs beside it. Where the log has
none, a tracker load carries the epoch of its cycle ``c``, found from its
timestamp, and a scheduler command the epoch of the cycle before the
scheduler first requested (the cycle it loaded its request register). A control-plane reset reaches the
queue one cycle after its first cycle, so an entry due in that cycle still
applies with its flip and guard, and the queued and ready shadows go free a
cycle later.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``bnd_epoch``
     - Automatic mode with beam 0 tracked alone. Forward and backward loads
       whose load cycle, and in a second pass whose frame pulse, falls in
       each cycle from two before to two after the posts of the tracker's
       load at a multiple of 2^18, the scheduler's swap of a spare marked
       ready, and the scheduler's map after ``INIT``. Each post is first
       bracketed from the queue count, the shadow state or ``HO_CTRL``, and
       the sweep spans the bracket.
     - Every judgement against the model, every sample, ``CANCEL_CNT`` and
       the shadow states. No tracker load of the sweep applies, because the
       next load comes before its timestamp. A tracker load posted before
       the frame pulse adds one to ``CANCEL_CNT`` with ``INT_STAT.CANCEL``,
       and a pulse before the post adds nothing. Every spare ends free.
   * - ``bnd_ctl_reset``
     - A swap of beam 0 to a bank with its own shift and transmit gain and a
       map change with one timestamp ``T``, and a control-plane reset whose
       first cycle is each of ``T - A - 2`` to ``T - A + 2``, twice
     - Every ``m_beam`` and ``m_elem`` sample, the map, ``CANCEL_CNT`` and
       the shadow states. The shadow ends free.
   * - ``bnd_gen_fields``
     - Four trainings of one beam with a 30 dB interferer inside its main
       lobe, the odd ones forced to fall back by ``Q_THRESH``, each
       generated bank swapped in with receive and transmit traffic
     - Each bank, shift and transmit gain against the generator's rules, and
       every ``m_beam`` and ``m_elem`` sample across each swap. At least one
       swap must change both the receive shift and the transmit gain.
   * - ``bnd_publish_0`` to ``bnd_publish_3``
     - A build of 4 elements, one beam and one tap. A re-steer request
       placed so that a retraining result arrives in each cycle from six
       before the re-steer's run to ten before its ready mark, the four
       tests taking consecutive quarters, with the mast at two directions in
       turn, so that each adaptive result differs from the adaptive weights
       that the re-steer reads
     - The first bank marked ready after each result against that result's
       solution

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``bnd_push_stale``
     - A swap of a ready shadow, an NCO load and a map change pushed by
       software across forward and backward loads, lone and held by a
       control-plane reset from their planning cycle to their judgement,
       with the load cycle in every cycle from two before the planning
       cycle to the judgement and once well after it
     - The response, ``SEQ_STATUS``, ``LAST_INS_*``, ``LATE_TS``,
       ``LATE_CMD``, ``CANCEL_CNT``, ``INT_STAT`` and the shadow states of
       each push, and after a backward load that only a push taken on the
       loaded base lands
   * - ``bnd_push_after``
     - The same pushes with the load cycle one and two cycles after their
       judgement
     - Each push is queued with ``OKAY`` and cancelled by the load

The posting cycles are not visible at the ports, so ``bnd_epoch`` measures
each one to within a read and sweeps that range widened by two cycles each
way. ``bnd_publish_0`` to ``bnd_publish_3`` place their requests from
calibration runs, which time a re-steer's run from its request and a
result's arrival from its run's ready mark. The solver delivers results on a
57-cycle cadence at this build, so the frame pulses are spaced by multiples
of 5,472 cycles and every result arrives at one offset in its frame. A ready
mark that may precede the result, because no read of the weights window
showed the new weights before the shadow was still seen not ready, is the
re-steer's own, and its bank is not judged. The tests fail when fewer than half of their banks are judged. The
checker judges adaptive measurements only in logs of up to 2^18 cycles,
which is why the sweep is split.

Unit testbenches
----------------

The hardest units have testbenches of their own (``make units``), each
checked against an independent float64 or bit-exact reference written from
the interface specification. ``dv/solver/scenarios.py`` draws the 200 SINR
scenarios: up to three interferers at up to 30 dB INR, element SNR from -5
to 20 dB, a dead element, a 40 dB saturating interferer, an end-fire mast
at 26 GHz with broadside interferers and fractional arrival delays. The
SINR bench's channel model (``dv/sinr/scene.py``) turns some of the random
ones into a mast alone at -5 to 20 dB with fractional arrivals of 0, 0.25
and 0.5 samples, a first window half a sample off its prediction, and
carrier offsets up to 200 kHz.

The SINR bench (``dv/sinr``, ``make sinr`` and ``make sinr-full``) runs
these scenarios through the whole block, up to four beams a run in manual
mode. It writes the element samples from the channel model, lets one
window train each beam, and reads back the raw snapshot rows, ``h``, the
weights and the statuses. The rows and ``h`` must match the bench's own
bit-exact capture. The reference forms the signal-free rows in float64
from the raw rows less the mast at its true arrival delay and carrier
phase, loads them as the specification loads the raw rows, and solves.
Both the design's and the reference's weights are judged on the channel
model's true covariances, and each scenario prints its loss against the
clairvoyant MVDR. A scenario listed in ``dv/sinr/known.txt`` that misses
0.5 dB is a known failure, and an unlisted miss fails the run.

Each bench lists its cases in a file beside it (``corr.list``,
``gen.list``, ``geo.list``, ``tx.list``, ``solver.list``, ``ho.list``,
``trk.list``), one case a line with its seed, parameters and flags. A case
flagged ``xfail`` is a known failure and is listed in the known issues. A
line the runner cannot read stops the run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cases
   * - Weight solver
     - random covariances at N = 4 to 32, dead element, 40 dB interferer,
       weak training and each fallback cause, exponent extremes, soft reset
       in mid-solve and in each cycle around a beam's ``q`` reciprocal
       followed by a full solve (``soft_reset_sweep``), four beams interleaved at N = 4, 16, 23 and 32, one beam
       alone at N = 4, 16 and 32, a result held back while its beam is held,
       and a new result that becomes ready in each cycle of a weight read of
       its beam, where every read must return one result whole. The bench
       models the correlator's channel vector port and the generator's weight
       reads under ``gen_hold``. A bound checker counts the writes in flight
       to every vector element, dot sum, ``q`` and reciprocal, and fails any
       read that would pass one of them.
   * - Training correlator
     - manual window timer (with boundaries one to five cycles apart at
       every ``N_BEAM``), RAM wrappers, windows at every lag, detection
       rules, timestamp jumps, consecutive windows with different spacings
       sharing the reciprocal, a control reset during the snapshots, channel
       vectors below 2^23 and an all-zero vector. The bench writes the taps
       through the generator's stream after reset, reads every channel vector
       on all three read ports, and expects the taps of zero delay in windows
       taken after a control reset.
   * - Coefficient generator
     - steering, adaptive and fallback results, re-steering, priority of a
       result over a re-steer, a result waiting for a busy shadow, ready
       marks refused while a run holds its shadow (start cycle, writes,
       ready-marking cycle, the gap after an abort), transmit level, clamped
       delays, and a new result of a beam in each cycle of its re-steer run.
       The bench models the correlator's and solver's read ports, the
       solver's publication under ``gen_hold`` and the correlator's tap copy.
   * - Transmit path
     - random traffic with swaps, map changes, enables, resets and
       underflow at five builds
   * - Geometry predictor
     - a train passing several masts, records, staleness, table sizes,
       and records and table entries beyond the stated accuracy ranges
       that drive speed, range, delay, Doppler, curvature and rate into
       saturation (``geo_limits``)
   * - Handover scheduler
     - a train passing four masts, a navigation stall, deferral to the
       limit, a velocity reversal, a refused swap and its discard, a slot
       conflict, a timestamp load, a control-plane reset in mid-handover, a
       mast passing 5 m off the track with 10 ms frames and the beam gain
       toward it through closest approach (time compressed 20 times), swaps
       of shadows that become ready while a handover is queued switching on
       its sample, re-steering turned off by a step of 0, window starts
       checked exactly, including a carry into the upper timestamp word
   * - Doppler tracker
     - acquisition from 1 kHz and 1.8 kHz residuals, mast passes with 1 ms
       and 10 ms frames, navigation bias, timestamp load, reset, missed
       detections

Formal proofs
-------------

``make formal`` runs the proof jobs of ``dv/formal`` on the job slots. Each
job reads the RTL with the checkers of ``dv/sva`` and proves its properties
for every input sequence from reset, at the small size given in the job.
Every property is complete (k-induction or ABC's property-directed
reachability), so no job has a depth limit on what it proves. A job that
fails, ends undecided or passes its wall-clock limit of 600 s fails the
target. The proofs take only immediate assertions, so each rule is written
twice in its checker: as immediate assertions for the proof and as
concurrent assertions, bound into the design, that run in every simulation.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Properties
     - Proof
   * - ``lsbf_seq``: sequencer, time base, beam state
     - queue of 4 entries, 16-bit time base held clear of its wrap, guard
       of 4 cycles, control reset of 4 cycles
     - the queue stays packed and sorted by timestamp, its count matches
       its entries and never passes the depth, its head is never late; a
       timed command earlier than ``now + D_MIN`` is refused and reported
       late or invalid; an accepted command, picked freely by the proof and
       formed from the granted source's request, stays queued until
       ``now = T - A`` and leaves in exactly that cycle with its swap, NCO
       load or map on the apply outputs, unless a timestamp load or control
       reset cancels it; among commands of one
       target and timestamp the last accepted wins; nothing applies while a
       load is pending; every shadow state change has its cause; the guard
       lasts ``GUARD_LEN`` cycles; a master select flips only on an applied
       swap; the time base steps by one and jumps by the loaded amount
     - 8-induction
   * - ``lsbf_shadow``: generator, coefficient and beam register windows,
       beam state
     - 4 elements, 2 beams, 1 tap, 4 CORDIC iterations
     - software writes coefficients and shifts only to the inactive bank of
       a free shadow that the generator does not hold; software's ready
       mark is refused while the generator holds the shadow, and a held
       shadow stays free until the generator's own ready mark; the generator
       writes and marks ready only a free shadow of the beam it runs, one
       beam at a time; a swap is queued only on a ready shadow and a discard
       frees only a ready one, by the beam state's transition rules
     - ABC ``pdr``
   * - ``lsbf_beam_out``: receive beam output
     - 4 beams, 16-bit timestamps
     - every valid tag leaves exactly the ports that the applied map
       enables, two cycles later, with the mapped beam's sample, tag and
       mast index, whatever the map does meanwhile; nothing else leaves
     - ABC ``pdr``
   * - ``lsbf_axil``: AXI4-Lite slave
     - as built
     - a write whose address and data are held waits behind at most one
       read on the register bus, a read behind at most one write, and each
       response rises in the cycle after the register bus acknowledge
     - ABC ``pdr``
   * - ``lsbf_solver_arb``: the solver's arbiters
     - 4 beams
     - only requesting beams are granted, one at a time, and a beam that
       keeps requesting is granted within ``N_BEAM`` cycles
     - ABC ``pdr``

The sequencer job also proves the time base's load bookkeeping (the count
of the load window, the old time base beside it and the precomputed target
and shift), which the load jump rests on, and a rule that only the proof
needs: no command of the watched command's target and timestamp follows it
in the queue unless it was accepted later. That rule has no concurrent twin,
because simulation follows every accepted command at once. Swaps reach the
combiner's coefficient selects only, so the beam output job covers map
changes, and the combiner's valid path across swaps is checked in
simulation only, by the combiner's own checker.

Deliberate faults
-----------------

The fault table ``dv/mutants.tsv`` holds one-line faults, each a deliberate
test bug applied to a copy of the RTL and never to the product. Rows 1 to 48
were drawn with ``shuf`` from the operator list of ``dv/mutants.py``. Rows
``m49`` and ``m50`` were written for the transmit per-beam selects: in the
first every beam's transmit coefficient bank select, and in the second its
transmit gain select, is taken from beam 0. ``tx_beam_selects`` catches
both. Rows ``m51`` to ``m70`` were drawn with the same script, a fault in a
condition or flag and a fault in a value in each file that the exact status
timing and the generator's hold on its shadow changed (11 rows in control
logic, 9 in values).

Rows ``m71`` to ``m136`` were drawn with the same script, two in each file
that the unit boundary rework and the timing fixes changed. An earlier draw
of 58 faults over the reworked files had been kept outside the table. It
was drawn again from the same seed and gave the same faults, and all of
them came into the table. Ten of them repeated an existing row, and the
script's next draws in the same files stand in their place. The four files
that changed after that draw (the generator's channel stage, the geometry
predictor, the handover decision and the rotator) got two rows each. No
fault was rewritten.

``make mutants`` rechecks every row. A caught row must fail its catching
test again, a row proved equivalent must pass its proof again, and a row
whose line is gone must still find no line. A build error or a wall-clock
time-out is never a catch, while the testbench's cycle watchdog is one. At
most two rows may be waived, each with its reason in the table and in the
known issues. A surviving row passes the recheck only while the known issues
name it. ``make mutants-find`` searches a catching test for a row that has
no verdict yet.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rows
   * - Caught by the recorded test
     - 101 (``m49`` and ``m50`` by ``tx_beam_selects``, ``m62`` by the phase
       reads of ``rx_nco_continuity``, ``m69`` by the steering checker in
       ``nav_handover``)
   * - Equivalent, proved by pairing registers
     - 22: ``m16``, ``m31``, ``m36``, ``m66``, ``m67``, ``m77``, ``m79``,
       ``m80``, ``m83``, ``m85``, ``m86``, ``m96``, ``m98``, ``m102``,
       ``m109``, ``m110``, ``m111``, ``m112``, ``m118``, ``m120``, ``m124``
       and ``m129``, each by its script in ``dv/formal`` at the sizes the
       script names (``m31`` by an equivalence job over the four one-row
       macro sizes)
   * - Waived
     - ``m116``, which shortens a beam's solve by 4 cycles and leaves every
       result unchanged, and ``m134``, whose faulty line does not elaborate
       (see the known issues)
   * - Survived
     - ``m130`` and ``m132`` (see the known issues)
   * - Line gone
     - ``m14``, ``m21``, ``m46``, ``m55``, ``m59``, ``m60``, ``m64``,
       ``m93`` and ``m95``

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator, which runs the
same testbench and unit testbenches (the simulator counts no coverage).
``make coverage`` builds one Verilator bench for each parameter set that its
tests need, runs the tests named in ``dv/vl/coverage.list`` (every top-level
entry of the default build and the scheduler, tracker, generator and solver
testbench cases listed there), merges the coverage of the passed runs and
checks it. The generator's testbench runs its cases of the default build.
The solver's testbench is built with its ``fallback`` case alone
(``SOLVER_FALLBACK_ONLY``) to keep the build short. A file
of the RTL file list that shows no point, because it holds only structure or
its statements sit in a branch of a generate that the default build does not
take, is named in the output.

A point is a line or a branch of a source file. It counts as hit when any
instance of it was hit in any build that ran, so the figure is per source
point, merged over the builds. The target is 90% of the lines and 90% of the
branches of the files under ``rtl/``. The run also prints the figure per
instance of the default build, in which every instance of a unit counts
separately, and writes per-file tables of both. Two kinds of points are left
out, each with its reason where it is left out: the testbench, the checkers
and the macro models (``dv/vl/coverage.vlt``), and functions that only size
or fill constants while the design is elaborated (``dv/vl/coverage.py``
finds them and names them in its output).

``make coverage`` fails when a build does not finish, a test that is not a
listed known failure fails or leaves no coverage data, the data holds a line
that the script cannot read, a figure is below its target or a cover point is
not hit. Only passed runs are merged, so a known failure adds nothing. ``make vl-all`` runs every list entry on the benches of every
parameter set, outside CI,
and then every case of the generator's and solver's testbenches at each size
of their lists (``make vl-units``, selected in ``dv/vl/units.list``).

The coverage tests (``dv/tests/cov.list``) run in both simulators like the
other lists: ``cov_fallback_weak`` trains on a faint mast with the highest
weak threshold, ``cov_fallback_unloaded`` trains with ``LOAD`` at 0 and one
element silent, and ``nav_handover_swap`` also runs at the default build.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in ``dv/cov/``, bound into the units
like the checkers, in the Verilator benches only. Verilator counts each
property's hits in the coverage data, and ``make coverage`` prints the count
of every point and fails on one without a hit. A command is counted as
applied when the sequencer takes it off the queue on its timestamp, and as
late when it is refused as late.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Hit by
   * - ``c_sw_swap_applied``, ``c_sw_nco_applied``, ``c_sw_map_applied``
     - a software bank swap, NCO load and beam-map change applied
     - ``adapt_train`` and most adaptive tests (swap), ``ctl_timed``,
       ``ctl_same_ts`` (NCO load and map)
   * - ``c_ho_swap_applied``, ``c_ho_map_applied``
     - a bank swap and a beam-map change of the handover scheduler applied
     - ``nav_handover``, ``nav_defer``
   * - ``c_trk_nco_applied``
     - an NCO load of the tracker applied
     - ``nav_contention``
   * - ``c_sw_swap_late``, ``c_sw_nco_late``, ``c_sw_map_late``
     - each software command kind refused as late
     - ``ctl_timed``
   * - ``c_late_by_one_cycle``
     - a command with ``T = now + D_MIN - 1``, refused as late
     - ``ctl_timed``
   * - ``c_queue_full``, ``c_refused_full``
     - 16 entries queued, and a command refused because of it
     - ``ctl_nco_burst``, ``nav_defer_refused``
   * - ``c_handover_with_swap``
     - the scheduler's map command and a bank swap applied on one sample
     - ``nav_handover_swap``
   * - ``c_coast_then_alarm``
     - ``geo_alarm`` rising after the predictor coasted on a stale record
     - ``nav_stale``
   * - ``c_alarm_across_handover``
     - ``geo_alarm`` rising while a handover is queued
     - ``ho_stall`` (scheduler testbench)
   * - ``c_dead_element``
     - an enabled element without a valid sample for 1,000 cycles while
       others deliver
     - ``rx_dead_element``, ``rx_counter_saturation``
   * - ``c_input_saturation``
     - ingest saturation, from a 40 dB interferer
     - ``rx_interferer``
   * - ``c_rst_n_alone``, ``c_rx_reset_alone``, ``c_tx_reset_alone``,
       ``c_ctl_reset_alone``
     - ``rst_n`` and each soft reset of ``RESET``, started in traffic with no
       other reset running, with an AXI4-Lite access in the first cycle
       after it
     - ``ctl_rst_n``, ``ctl_rst_rx``, ``ctl_rst_tx``, ``ctl_rst_ctl``,
       ``adapt_rst_ctl``
   * - ``c_fallback_weak``, ``c_fallback_q_zero``,
       ``c_fallback_energy_zero``, ``c_fallback_unloaded``,
       ``c_fallback_exponent``
     - each fallback cause of the solver: weak training, ``q = 0``,
       ``E = 0``, a zero diagonal or overflow with ``LOAD = 0``, and
       ``W_EXP`` out of range
     - ``cov_fallback_weak``, ``nav_handover`` (``q = 0``), ``fallback`` at
       ``N_ELEM`` 4 (solver testbench: ``q = 0``, ``E = 0`` and ``W_EXP``
       out of range), ``cov_fallback_unloaded`` (a zero diagonal)

The scheduler and the tracker cannot issue a late command: the scheduler
times a swap at least 32 samples ahead and its map commands at the boundary
it planned, and the tracker posts within 64 cycles a load timed at least 256
cycles ahead. The cover file therefore asserts that no command of theirs is
refused as late, in place of cover points that could not be hit.
