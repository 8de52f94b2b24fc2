Landshut-BF microarchitecture
=============================

This document describes the units of the RTL and the signals between them.
What is seen at the block's ports and registers is in the interface
specification, which decides wherever the two differ.

Conventions
-----------

Every unit runs on ``clk`` with the synchronous active-low ``rst_n``. Buses
of several elements, beams or sources are flattened, element ``k`` in slice
``k`` counted from bit 0. Complex samples keep the in-phase part in the low
half. Widths, latencies and codes are the macros of ``lsbf_defs.vh``.

``rst_n`` reaches every unit without a register, because one cycle of it
low must reset the whole block. The top level drives the reset of each of its
21 units through a buffer cell of its own (``lsbf_rst_buf``), and synthesis
of each unit builds the buffer tree behind that cell. The top level is synthesized with the units
as black boxes and cannot see the load behind their reset pins, so the cell
is kept through synthesis to give the port's net one known load per unit.
The beam NCOs are part of the top level's own logic and take ``rst_n`` from
the tree that its synthesis builds. Each unit and the NCO are laid out for
``rst_n`` at their port 900 ps after the clock edge, which leaves 300 ps for
the top level's buffers after the block's input delay of 600 ps.

Each unit holds its outputs at least 50 ps past the edge at its clock pin and
accepts changes of its inputs from the edge on, so the clock pins of two units
that share a net may differ by up to 50 ps.

A cycle is named by ``now`` in that cycle. A sample tagged ``t`` is in the
output register of the stage at position ``P`` in the cycle ``t + P``.

.. list-table::
   :header-rows: 1

   * - Position
     - Register holding the sample tagged ``t`` in cycle ``t + P``
   * - 6
     - ingest output (rounded, saturated, zero when invalid)
   * - 7
     - skew line output, the combiner's input ``x_e[t]``
   * - 21
     - combiner output ``z``, the rotator's input
   * - 26
     - rotator output
   * - 28
     - ``m_beam`` output register

Beam state and its delays
-------------------------

The sequencer applies a command with timestamp ``T`` in the cycle
``T - A``. The beam state registers (``lsbf_beam_state`` and the NCO
frequency and rate) change at the end of that cycle, so the new value is
visible from ``T - A + 1``. A consumer that must use the new value for the
sample tagged ``T`` in the cycle ``T + P`` reads the state through
``A + P - 1`` registers. The combiner's coefficient select, its shift
select, the receive map and later the transmit consumers each have their
own delay, so coefficients and shift of one bank always meet the same
sample.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``lsbf_top``
     - ports, unit instances, reset buffers, soft reset fan-out
   * - ``lsbf_rst_buf``
     - kept ``BUFx12f_ASAP7_75t_R`` cell that drives one unit's ``rst_n``
   * - ``lsbf_timebase``
     - ``now``, one registered copy of it with its epoch per consumer, frame
       boundaries, armed timestamp load
   * - ``lsbf_ingest``
     - DC, gain, rounding, skew line, counters
   * - ``lsbf_coef_bank``
     - two banks of coefficients and shifts, per-consumer select delays
   * - ``lsbf_combiner``
     - tap lines, complex multipliers, carry-save trees, shift and round
   * - ``lsbf_nco``
     - one beam's phase, frequency and rate, sin and cos ahead of the data
   * - ``lsbf_cordic``
     - pipelined CORDIC, rotation mode
   * - ``lsbf_rotator``
     - derotation of every beam, rounding and saturation
   * - ``lsbf_beam_out``
     - receive map, enables, sidebands, saturation counters
   * - ``lsbf_sequencer``
     - sorted command queue, judgement, central apply, cancel
   * - ``lsbf_beam_state``
     - master selects, shadow states, beam map
   * - ``lsbf_axil_slave``
     - AXI4-Lite to the internal register bus
   * - ``lsbf_regs``
     - register file, windows, access rules
   * - ``lsbf_irq``
     - interrupt status, enables, force, one extra register for the events
       that pulse in their own event cycle
   * - ``lsbf_cmul``
     - pipelined complex multiplier, ``b`` taken a cycle ahead of ``a``
   * - ``lsbf_cmul_parts``
     - the eight half-width partial products of a complex multiplier,
       ``b`` recoded into radix-4 Booth digits before its register, and
       with ``A_COPIES`` set a copy of ``a`` registered for each product, and
       with ``SAVED`` set each product registered as a sum and a carry word
   * - ``lsbf_cmul_copies``
     - pipelined complex multiplier that takes ``a`` and ``b`` in one cycle
       and registers a copy of ``a`` and the digits of ``b`` for each real
       product, used where a sample or a setting would otherwise drive the
       digit selects of several products
   * - ``lsbf_delay``
     - fixed delay line
   * - ``lsbf_ram_sp``, ``lsbf_ram_1r1w``
     - RAM wrappers, flip-flops up to 4,096 bits and ASAP7 macros above
   * - ``lsbf_recip``
     - pipelined reciprocal, shared by the correlator, solver and geometry
   * - ``lsbf_spreader``, ``lsbf_tx_input``, ``lsbf_tx_rotator``,
       ``lsbf_tx_element``
     - transmit path: readiness, inverse map, pre-rotation, spreading,
       transmit gain, calibration
   * - ``lsbf_correlator``, ``lsbf_corr_lane``, ``lsbf_corr_beam``,
       ``lsbf_corr_elem``, ``lsbf_corr_mac``, ``lsbf_corr_snap``,
       ``lsbf_corr_taps``, ``lsbf_train_manual``
     - training RAM, one lane per beam (beam correlation, channel vector,
       snapshots, phases), copy of the Lagrange taps, manual window timer
   * - ``lsbf_solver`` and ``lsbf_solver_*``, ``lsbf_cordic_replay``
     - Givens QR on CORDIC cell engines, triangular solves, normalization,
       weak and fallback tests
   * - ``lsbf_coef_gen``
     - run engine, item pipeline, weight and channel reads, weight rotation,
       receive shift, bank write port, tap stream to the correlator
   * - ``lsbf_coef_gen_req``
     - requests, captured result fields, held training state, re-steering
   * - ``lsbf_coef_gen_geom``, ``lsbf_lagrange``
     - steering phases, element delays, Lagrange taps
   * - ``lsbf_coef_gen_chan``
     - channel response of the weights, channel phase, gain toward the
       direction
   * - ``lsbf_coef_gen_scale``, ``lsbf_coef_gen_txg``, ``lsbf_coef_gen_mul``
     - normalization, transmit gain, the generator's multiplier
   * - ``lsbf_geometry``, ``lsbf_nav_input``, ``lsbf_geo_*``
     - navigation records, mast table, extrapolation, range, direction,
       Doppler and rate
   * - ``lsbf_handover``
     - handover scheduler: decision, commits, swap and map requests,
       alarms, events and status
   * - ``lsbf_ho_roles``, ``lsbf_ho_decide``, ``lsbf_ho_window``,
       ``lsbf_ho_progress``, ``lsbf_ho_resteer``
     - roles, decision arithmetic, training windows, per-beam progress
       and slot conflicts, re-steer requests
   * - ``lsbf_tracker``, ``lsbf_trk_mul``
     - per-beam acquisition and phase loop, NCO loads
   * - ``lsbf_regs_adapt``, ``lsbf_regs_nav``, ``lsbf_regs_ho``
     - register windows of the adaptive loop, navigation and handover

The receive derotators and the ingest gain multiply through
``lsbf_cmul_copies``. Each operand copy drives the digit selects of one
product only, and ``GAIN_I``, ``GAIN_Q``, ``TX_CAL_I`` and ``TX_CAL_Q`` reach
their multipliers through a digit register inside the unit instead of
straight from the register block. The copies carry the ``keep`` attribute so
that synthesis does not merge them. A new ``GAIN`` or ``TX_CAL`` value still
reaches every sample that the static-setting rule of the interface
specification names.

The receive derotators set ``SAVED`` on their multipliers. Each real product
is then reduced to a sum word and a carry word at the full output width, and
these are registered instead of the two half products. The carry-propagate
add moves into the stage that joins the four products, which adds four words
as before. The derotators multiply 18-bit samples by 18-bit sin and cos
values, and their lower half products missed the clock in the timing of the
whole chip. The output bits and the latency are the same
with and without ``SAVED``.

The coefficient products of the combiner and the spreader, the transmit
pre-rotation, the transmit calibration, the receive derotators and the ingest
gain recode their ``b`` operand (coefficient, sin and cos, ``TX_CAL``,
``GAIN``) into Booth digits in the register that holds it beside the
products, so that register drives digit selects and no recoder sits in the
product stage. The combiner's multipliers stop at the partial products. Each
beam's carry-save trees take four rows per term, so no
stage holds a four-term carry-propagate sum. The real tree gets one more row,
the constant ``2 * N_ELEM * N_TAP``, which restores the ones that the inverted
imaginary products lack. The trees take the stage that the multipliers gave
up, so the combiner's latency is unchanged.

The digit registers hold only the bits that can vary. The top digit of the
signed upper half of ``b`` never selects ``2a`` when that half has an odd
width. The top digit of the unsigned lower half is never negative, and it
selects ``2a`` only when that half has an odd width. With the 18-bit
operands of the default build each product keeps 28 of its 30 digit bits.

The transmit pre-rotation forms the conjugate rotation for ``TX_CONJ`` by
swapping I and Q of the sample before the multiplier and of the product
after it, because ``j conj(v) (C + j S)`` is ``j conj(v (C - j S))``. The sine
then reaches the digit registers unchanged, and ``TX_CONJ`` drives only the
two selects.

Each ingest lane registers ``DC``, ``SKEW`` and ``ELEM_EN`` before their first
use, and masks a sample of a disabled element in the stage after the input
register. A sample meets every setting at least a cycle after it is
presented, so the static-setting rule holds as before. The ingest lanes and
the beam output register ``cnt_clr`` once before their counters, so the
element counters and the ``OUT_SAT_CNT`` counters clear one cycle after
``cnt_clr``, and the clear wins over an increment in that cycle.

The Givens and phase CORDICs of the solver choose each step's direction a
cycle ahead and register it once for each of the step's two adders. The
copies carry ``keep``, because the replayed directions of the real and
imaginary rotations are equal and synthesis would otherwise merge them into
one flop that drives four adders.

Internal register bus
---------------------

``lsbf_axil_slave`` turns each AXI access into one request on the register
bus. It takes one request at a time and, when a read and a write are both
waiting, issues the read first.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (slave)
     - Meaning
   * - ``reg_req``
     - out
     - request, held until ``reg_ack``
   * - ``reg_we``
     - out
     - write
   * - ``reg_addr[15:0]``
     - out
     - byte address
   * - ``reg_wdata[31:0]``
     - out
     - write data
   * - ``reg_wstrb[3:0]``
     - out
     - byte strobes
   * - ``reg_ack``
     - in
     - done, one cycle long, from a register
   * - ``reg_rdata[31:0]``
     - in
     - read data with ``reg_ack``, 0 on an error
   * - ``reg_err``
     - in
     - ``SLVERR`` with ``reg_ack``

The register block drives ``reg_ack``, ``reg_rdata`` and ``reg_err`` from its
own registers. A write has taken effect in the cycle of ``reg_ack``, and the
slave raises ``BVALID`` or ``RVALID`` in that same cycle through a gate, then
holds the response in its own registers until the master takes it. The slave
also issues its next request in the ``reg_ack`` cycle.

The register block takes ``now_reg`` one cycle ahead (``LSBF_LEAD_REG`` 1) and
registers it, so timestamp reads see this cycle's ``now``. A software push
carries ``epoch_reg`` of the request's first cycle, which is the epoch of the
cycle in which the push is first presented to the sequencer.

The register block takes a request in its first cycle and registers every
signal it sends to another unit. Writes to its own registers are staged one
cycle, so that they land with the strobes that leave the block, and every
write of the block (including a refused one) is acknowledged two cycles after
it is taken:

.. list-table::
   :header-rows: 1

   * - Access
     - ``reg_ack`` after the first request cycle ``c``
     - Sample or judgement
   * - write to the block's own registers, ``SHADOW_CTRL``, a coefficient or
       a shift
     - ``c + 2``
     - judged in ``c + 1``, effect from ``c + 2``
   * - read of the block's own registers
     - ``c + 3``
     - values of ``c``
   * - coefficient read
     - ``c + 4``
     - the bank reads in ``c + 1``
   * - window access (``win_ack`` in cycle ``a``)
     - write ``a + 1``, read ``a + 2``
     - the window's own timing, see below
   * - ``CMD_PUSH`` with ``PUSH`` set
     - two cycles after the judgement
     - the sequencer's judgement

The beam state judges a ``SHADOW_CTRL`` write in ``c + 1`` and returns
``sw_ctrl_err`` in that cycle. The coefficient and shift writes are judged in
``c + 1`` as well, on the shadow state, master select and generator hold of
that cycle, because the generator may take a shadow in the cycle the
registered write reaches the bank. That judgement is the one gate on the
register block's bank write ports.

Sequencer requests
------------------

The sequencer has three request ports, index 0 software, 1 handover and 2
tracker. A request is held until ``req_ready``, which is high in the cycle the
sequencer takes and judges it. The outcome follows one cycle later on a
shared response.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``req_valid``, ``req_ready``
     - 3
     - handshake per source
   * - ``req_kind``, ``req_beam``
     - 2 per source
     - kind and beam
   * - ``req_imm``
     - 1 per source
     - immediate
   * - ``req_ts``
     - 64 per source
     - timestamp
   * - ``req_arg0``, ``req_arg1``
     - 32 per source
     - arguments as in ``CMD_ARG0`` and ``CMD_ARG1``
   * - ``req_epoch``
     - 1 per source
     - epoch of the copy of ``now`` the command was planned with
   * - ``rsp_valid``, ``rsp_src``
     - 1, 2
     - outcome of the request judged in the previous cycle
   * - ``rsp_refused``, ``rsp_reason``
     - 1, 3
     - refusal and reason code
   * - ``rsp_now``, ``rsp_ts``
     - 64, 64
     - ``now`` of the judgement and the timestamp given

Apply and cancel
----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``apply_swap[N_BEAM]``
     - sequencer, beam state
     - swaps applied in this cycle (``now = T - A``)
   * - ``apply_nco[N_BEAM]``, ``apply_freq``, ``apply_rate``
     - sequencer, NCOs
     - NCO loads applied in this cycle, 32 bits per beam each
   * - ``apply_map``, ``apply_map_word[27:0]``
     - sequencer, beam state
     - map applied in this cycle
   * - ``swap_queued[N_BEAM]``
     - sequencer, beam state
     - swap accepted in this cycle, shadow goes queued
   * - ``swap_cancel[N_BEAM]``
     - sequencer, beam state
     - queued swap cancelled by a timestamp load, shadow goes ready
   * - ``ctl_rst_start``
     - regs, sequencer
     - first cycle of a control-plane reset
   * - ``ctl_free``
     - sequencer, beam state
     - ready and queued shadows go free, two cycles after ``ctl_rst_start``
   * - ``iv_known[N_BEAM]``
     - correlator, sequencer and tracker
     - the beam's measurement interval is known, from six cycles after its
       window was taken until the window closes
   * - ``iv_before``, ``iv_last``, ``iv_after``
     - correlator, sequencer and tracker
     - the tags ``T0 - 1``, ``T0 + SP + L + 14`` and ``T0 + SP + L + 15``
       of the interval, 64 bits per beam each
   * - ``apply_hit[N_BEAM]``
     - sequencer, correlator
     - a swap or NCO load of the beam applied in this cycle lies inside the
       interval known in the cycle before
   * - ``load_soon``, ``load_done``
     - time base, correlator
     - a timestamp load is one cycle ahead, or has just completed, so the
       correlator forgets every interval known before it

Every apply signal and ``ctl_free`` leaves a register of the sequencer. The
sequencer decides the applies of cycle ``x`` in cycle ``x - 1``, from the
entries whose timestamp is ``now + A + 1`` there, and holds them when a
timestamp load will be pending in cycle ``x``. It registers
``ctl_rst_start`` once more and cancels the queue in the reset's second cycle,
so the applies decided before that cycle complete and the beam state frees
its shadows in the cycle after the last of them. The beam
state is outside the control-plane reset and sees only ``ctl_free``. The
queue count still includes an entry in its apply cycle, so ``SEQ_STATUS``
and the full judgement read as they did with a combinational apply.

A decided entry is marked in the queue in cycle ``x - 1`` and leaves it in
cycle ``x``, so the frame sync gates only the marks and the apply flags and
never the queue shift. An entry held because a load will be pending is not
marked. It stays queued and is cancelled in the load cycle.

Copies of now
-------------

The time base keeps one counter per consumer of ``now``, each running ahead
of ``now`` by its lead (``LSBF_LEAD_*``). A copy jumps to the loaded value
as many cycles before the load cycle as its lead, and its epoch bit toggles
with the jump. The leads are:

.. list-table::
   :header-rows: 1

   * - Copy
     - Consumer
     - Lead
   * - ``now_seq``
     - sequencer
     - 2
   * - ``now_ho``, ``now_trk``, ``now_reg``, ``now_man``, ``now_geo``,
       ``now_ing``
     - handover, tracker, register block, manual timer, geometry, ingest
     - 0

The time base keeps one more copy, one cycle ahead, for itself. It compares
that copy with the next boundary and registers the result, so the periodic
boundary of a cycle comes from a register. It also sends ``load_soon``, a
register that is high in the cycle before the load cycle, and the tracker
registers it into its own mark of the load cycle near the flops it clears.

The sequencer delays its copy by two registers to get ``now`` of the
judgement cycle, and adds ``D_MIN`` and ``A + 1`` to it in two half-width
stages, so the lateness compare and the apply compare read registers. It
delays ``epoch_seq`` by the same two registers, so it holds the epoch of the
judgement cycle, and a command whose ``req_epoch`` differs from it is refused
as stale. The tracker stamps each load with the
epoch of the cycle whose ``now`` set its timestamp, the register block each
push with the epoch of the cycle in which it is first presented, and the
scheduler each command with the epoch of the cycle in which it forms it.

The beam state judges ``SHADOW_CTRL`` writes itself and returns
``sw_ctrl_err`` in the same cycle, so the register block needs no copy of
the transition rules.

Unit register windows
---------------------

The register block decodes every address. Plain settings stay in
``lsbf_regs`` and its window files, which drive them to the units as wires.
Storage that a unit owns (training slots, snapshots, the mast table) and the
register groups of the adaptive loop and of navigation are served through a
window port of the same shape. The register block holds the request until
the unit acknowledges it, so a unit whose RAM is busy with the datapath
simply acknowledges later. The register block drives every ``win_*`` signal
from its own registers, from the cycle after the request's first cycle to the
``win_ack`` cycle, and holds read data one cycle more before ``reg_ack``, so
that a window read returns the values of the same cycle relative to
``RVALID`` as a read of the block's own registers.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning (direction seen from the unit)
   * - ``win_req``
     - in
     - request, held until ``win_ack``
   * - ``win_we``
     - in
     - write
   * - ``win_addr[15:0]``
     - in
     - byte address, bits 1:0 zero
   * - ``win_wdata[31:0]``
     - in
     - write data
   * - ``win_wmask[31:0]``
     - in
     - byte strobes expanded to bits
   * - ``win_ack``
     - out
     - one cycle, never in the first cycle of the request
   * - ``win_rdata[31:0]``
     - out
     - read data with ``win_ack``
   * - ``win_err``
     - out
     - ``SLVERR`` with ``win_ack``

A write takes effect at the end of its ``win_ack`` cycle, and ``BVALID``
rises in the next cycle. A register read returns the values of the cycle in
which ``win_req`` rose, and a RAM read the contents at the read, so
``RVALID`` rises two cycles after ``win_ack`` or later. A unit with plain
registers acknowledges in the second cycle of the request. ``lsbf_regs_adapt``
acknowledges a channel vector or weight read in the fourth cycle, after it
has read the word from the correlator or the solver.

.. list-table::
   :header-rows: 1

   * - Window
     - Addresses
     - Unit
   * - ``adp``
     - 0x098 to 0x0BC, per-beam 0x1C to
     - ``lsbf_regs_adapt`` 0x3C, per-element 0x24 to 0x3C, 0x3000 to 0x37FF
   * - ``nav``
     - 0x0C0 to 0x0DC
     - ``lsbf_regs_nav``
   * - ``ho``
     - 0x0E0 to 0x0FC
     - ``lsbf_regs_ho``
   * - ``mst``
     - 0x1000 to 0x1FFF
     - ``lsbf_geometry``
   * - ``trn``
     - 0x2000 to 0x2FFF
     - ``lsbf_correlator``
   * - ``snp``
     - 0x8000 to 0xFFFF
     - ``lsbf_correlator``

Adaptive loop signals
---------------------

The correlator taps the receive path at two points. The element samples
``x_data``, ``x_valid`` and ``x_ts`` leave the skew line at position 7, and
the derotated beams ``r_data``, ``r_valid`` and ``r_ts`` leave the rotator at
position 26, indexed by physical beam. Each lane matches tags, so the
19-cycle offset between the two points needs no other bookkeeping.

Training requests come from the manual window timer (beams with
``TRAIN_CFG.EN`` while ``CTRL.AUTO`` is 0) or from the handover scheduler,
through a multiplexer in the top level that takes the scheduler's request
when ``CTRL.AUTO`` is set. The register block drives that multiplexer from
``treq_auto``, a flop of its own that always equals ``CTRL.AUTO``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``treq_valid``, ``treq_ready``
     - 1, 1
     - window request handshake
   * - ``treq_beam``
     - 2
     - physical beam
   * - ``treq_start``
     - 64
     - tag ``T0`` of the first sample of the window
   * - ``treq_slot``
     - 2
     - training slot
   * - ``treq_lag_set``, ``treq_lag``
     - 1, 4
     - load the tracked lag before the window

The correlator reports each finished first sequence and each finished
frame. Per-beam results are held in registers until the lane's next window
overwrites them.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``res_valid``, ``res_beam``
     - 1, 2
     - one cycle: snapshots, ``h`` and energies of the first sequence are
       complete
   * - ``meas_valid``, ``meas_beam``
     - 1, 2
     - one cycle: both sequences of the frame done
   * - ``gen_h_rd_*``, ``reg_h_rd_*``, ``sol_h_rd_*``
     - 1, 2, 5 in, 48 out
     - read ports of the channel vector mantissas for the generator, the
       register window and the solver, ``{Q, I}`` 24 bits each
   * - ``h_exp``
     - 8 per beam
     - shared exponent of ``h``, signed
   * - ``e_ref``
     - 48 per beam
     - reference energy of the weak test
   * - ``snap_energy``
     - 48 per beam
     - sum of the snapshots' energy
   * - ``theta_ref``
     - 32 per beam
     - NCO phase at the reference sample
   * - ``phi_meas1``, ``phi_meas2``
     - 16 per beam
     - phase of the peak correlation of each sequence, turns times 2^16
   * - ``resid_freq``
     - 32 per beam
     - residual frequency, frequency-word units
   * - ``peak_lag``, ``track_lag``
     - 4, 4 per beam
     - last peak lag and tracked lag
   * - ``peak_detect``
     - 1 per beam
     - last peak passed its detection test
   * - ``train_busy``
     - 1 per beam
     - result in flight, a new window is skipped
   * - ``ev_train_skip``
     - 1
     - one cycle per skipped window
   * - ``ev_slot_conflict``
     - 1
     - one cycle per refused window

Each channel vector and weight read port takes ``*_rd_en``, ``*_rd_beam`` and
``*_rd_elem`` from the reader's registers in cycle ``c`` and returns
``*_rd_data`` from the holder's register in cycle ``c + 1``, one element a
cycle with no stall.

The solver reads the snapshot RAM through a read port with priority over the
register window. Data for a read issued in cycle ``c`` is valid in cycle
``c + 2``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``snap_rd_en``, ``snap_rd_beam``, ``snap_rd_row``
     - 1, 2, 6
     - read one snapshot row
   * - ``snap_rd_data``
     - 32 per element
     - the row, ``{Q, I}`` per element

The solver queues ``res_valid`` events per beam and serves up to four beams
at once on its engines. For each it reports one result, in the cycle the
result becomes current.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sol_valid``, ``sol_beam``
     - 1, 2
     - one cycle: the beam's new result is current
   * - ``sol_fallback``, ``sol_weak``
     - 1, 1
     - with ``sol_valid``: use the steering vector; the weak test caused it
   * - ``gen_w_rd_*``, ``reg_w_rd_*``
     - 1, 2, 5 in, 48 out
     - read ports of the current weight mantissas for the generator and the
       register window, ``{Q, I}`` 24 bits each
   * - ``w_exp``
     - 8 per beam
     - shared exponent of ``w``, signed
   * - ``ev_weak``, ``ev_fallback``
     - 1, 1
     - one cycle per event

The generator writes the shadow bank of a beam whose shadow is free through
a registered write port, one word a cycle: the complex coefficients, then
the receive shift, then the transmit gain. It then marks the shadow ready.
The bank decodes the port, so only compares of the port's fields lie in
front of its storage registers. The generator holds the shadow
(``shadow_hold`` in the top level, the OR of ``gen_busy`` and ``gen_claim``)
from the start cycle of the run to the ready mark. Meanwhile register writes
to that beam's shadow and ``SHADOW_CTRL.READY`` bits of the beam are refused.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gen_wr_en``, ``gen_wr_beam``, ``gen_wr_bank``
     - 1, 2, 1
     - write to bank ``gen_wr_bank`` of the beam, which the generator takes
       as the bank that is not master
   * - ``gen_wr_field``
     - 2
     - ``LSBF_FIELD_COEF`` (0), ``LSBF_FIELD_SHIFT`` (1) or
       ``LSBF_FIELD_TXG`` (2)
   * - ``gen_wr_elem``, ``gen_wr_tap``
     - 5, 3
     - coefficient index, used with ``LSBF_FIELD_COEF`` only
   * - ``gen_wr_data``
     - 36
     - a coefficient ``{Q, I}``, 18 bits each, the receive shift in bits
       4:0, or the transmit gain ``{TX_MANT, TX_SHIFT}`` in bits 12:0
   * - ``gen_ready``
     - 1 per beam
     - one cycle: shadow to ready
   * - ``gen_busy``
     - 1 per beam
     - writing the beam's shadow
   * - ``gen_claim``
     - 1 per beam
     - holding the beam's shadow without running it: the start cycle of a
       run, and the cycles from an abort by a new result to the restart
   * - ``resteer_req``
     - 1 per beam
     - one cycle: re-steer the held weights
   * - ``ev_weights_ready``
     - 1
     - one cycle per ready mark

The generator reads the beam's channel vector from the correlator and its
weights from the solver, one element a cycle, through the addressed read
ports ``gen_h_rd_*`` and ``gen_w_rd_*``. It drives a read from its own
registers in cycle ``c`` and takes the word in cycle ``c + 1``. The weight
word enters a register of its own before any arithmetic, and the channel
word goes straight into the operand registers of the generator's
multipliers. Reads are placed ahead in the item pipeline, so they add no
cycles to a run.

The generator reads the weights in all three passes of a run that uses
them (an adaptive training run or a re-steer of adaptive weights), and it
holds the solver's publication of that beam with ``gen_hold``. The solver
registers ``gen_hold`` and publishes a beam's new result only in a cycle in
which its copy is low.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gen_h_rd_en``, ``gen_h_rd_beam``, ``gen_h_rd_elem``
     - 1, 2, 5
     - read of the channel vector, in the sum pass only
   * - ``gen_h_rd_data``
     - 48
     - ``{Q, I}`` of ``h``, from the correlator's register
   * - ``gen_w_rd_en``, ``gen_w_rd_beam``, ``gen_w_rd_elem``
     - 1, 2, 5
     - read of the published weights
   * - ``gen_w_rd_data``
     - 48
     - ``{Q, I}`` of ``w``, from the solver's register
   * - ``gen_hold``
     - 1 per beam
     - from the run's first cycle until the cycle after its
       last weight read, or the cycle after an abort or a control-plane
       reset. The first read comes five cycles after the rise.
   * - ``lag_wr_en``, ``lag_wr_beam``, ``lag_wr_elem``, ``lag_wr_tap``
     - 1, 2, 5, 3
     - write of one Lagrange tap to the correlator's copy, in the same cycle
       as the bank write of the coefficient that uses it
   * - ``lag_wr_data``
     - 18
     - the tap, Q2.16

Navigation signals
------------------

The geometry predictor refreshes every beam's prediction every
``LSBF_GEO_PERIOD`` cycles and raises ``geo_valid`` for one cycle after the
last beam.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``beam_mast``, ``beam_mast_valid``
     - 8, 1 per beam
     - mast-table index each beam serves, from the scheduler in automatic
       mode
   * - ``geo_valid``
     - 1
     - predictions below are new
   * - ``geo_u``, ``geo_v``
     - 16, 16 per beam
     - direction cosines, Q1.14
   * - ``geo_carrier``
     - 16 per beam
     - carrier over reference, Q2.14
   * - ``geo_slot``
     - 2 per beam
     - training slot of the mast
   * - ``geo_range``
     - 32 per beam
     - range in 2^-10 m
   * - ``geo_delay``
     - 32 per beam
     - range over c in samples, 8 fraction bits
   * - ``geo_doppler``, ``geo_rate``
     - 32, 32 per beam
     - Doppler and Doppler rate in NCO frequency and rate units
   * - ``geo_pos``, ``geo_vel``
     - 32, 32
     - predicted position and velocity, record units
   * - ``geo_mast_cur``
     - 8
     - index of the next mast ahead
   * - ``geo_stale``, ``geo_alarm``
     - 1, 1
     - navigation older than ``COAST_AGE``, ``MAX_AGE``

The handover scheduler uses sequencer port 1, the training request of
automatic mode, ``resteer_req`` of automatic beams and ``ho_discard`` of the
beam state. The tracker uses sequencer port 2 for NCO loads, and reads
``meas_valid``, ``phi_meas1``, ``phi_meas2``, ``resid_freq`` and
``peak_detect`` with the geometry's Doppler and rate.

Transmit path signals
---------------------

A transmit sample is named by the cycle ``n`` in which it is presented on
``s_tx``. The sample presented at ``n`` uses the beam state of tag ``n``
(inverse map and transmit bank select), so a command with timestamp ``T``
lands on the transmit sample presented at ``T``. The pre-rotation reuses the
receive sin and cos of each NCO. The coefficient banks give the spreader its
own bank select delay and the transmit gain of the selected bank.

Signals settled during design
-----------------------------

The units refined the signals above as follows. Where a list below and a
table above differ, the list holds.

Transmit path
~~~~~~~~~~~~~

These points extend the internal signals of the transmit path, and the
coefficient bank takes them as given here.

- The coefficient bank's shift write port gains ``shift_wr_tx_strb[1:0]``
  (bit 0 ``TX_SHIFT``, bit 1 ``TX_MANT``) and ``shift_wr_txg_data[12:0]``
  (``{TX_MANT, TX_SHIFT}``). ``shift_wr_en`` keeps its meaning as the strobe
  of the receive ``SHIFT`` field, and ``shift_wr_bank`` and ``shift_wr_beam``
  address all three fields. Readback is the new output ``txg_regs``, 13 bits
  per beam and bank in the order of ``shift_regs``.
- The coefficient bank gives the spreader ``tx_coef`` (the layout of
  ``comb_coef``) and ``tx_gain`` (13 bits per beam, ``{TX_MANT, TX_SHIFT}``).
  ``tx_coef`` is selected for transmit position 10 and ``tx_gain`` for
  position 14, one stage ahead of its use at 15, because the spreader copies
  the gain into every element to keep the fan-out off the multipliers.
- A generator write and a register write in the same cycle to one
  coefficient or shift register leave the generator's value. The register
  block refuses such writes, and an assertion checks that they never meet.
- ``ev_tx_underflow`` is one cycle high in cycle ``n + 1`` for an underflow
  in cycle ``n``.
- ``BEAM_CFG.TX_CONJ`` and the transmit calibration are read by the transmit
  path as plain static settings.

Training correlator
~~~~~~~~~~~~~~~~~~~

- The correlator has two window ports, ``trn_win_*`` (0x2000 to 0x2FFF) and
  ``snp_win_*`` (0x8000 to 0xFFFF), each of the shape in "Unit register
  windows".
- ``treq_ready`` is low only during ``RESET.CTL``. Every request is judged
  in the cycle it is taken, so none waits.
- The lane keeps the request's ``T0`` as it came and subtracts its lead of
  10 behind that register, because the request passes the top level's
  multiplexer and the judgement before it and has no time left for a 64-bit
  subtract.
- ``lsbf_corr_taps`` holds the correlator's copy of the Lagrange taps. It
  writes each tap in the cycle ``lag_wr_en`` carries it, and ``rst_n`` and
  ``ctl_rst`` load the taps of zero delay. A lane latches its beam's taps
  when its window opens.
- The channel vectors stay in the lanes. Each read port selects one element
  of one beam into its own data register.
- The lane needs the NCO phases, ``nco_phase`` (32 bits per beam, the phase
  of the sample presented in this cycle, as ``lsbf_nco`` gives it on
  ``phase_now``) to form ``theta_ref``.
- The tracked lag is also loaded by ``cfg_train_lag_set`` from the register
  block, the one-cycle strobe of a ``TRAIN_CFG`` write that covers ``LAG``.
- The correlator takes ``apply_swap``, ``shadow_state`` and ``ctl_rst`` to
  derive ``train_busy``. The manual timer takes ``frame_boundary`` and
  ``frame_last`` from the time base. The timer uses ``frame_last`` rather than
  ``frame_next``, because ``frame_next`` already names the following
  boundary when ``frame_boundary`` is high.
- The manual timer reads no ``now``, so its copy ``now_man`` is left
  unconnected and ``LSBF_LEAD_MAN`` stays 0. It adds ``TRAIN_OFFSET`` to the
  low half of ``frame_last`` and picks the high half or the high half plus
  one, formed beside the add, by the carry.
- The correlator takes the time base's ``load_pending`` to hold the late
  test of armed windows across a timestamp load.
- The shared reciprocal ``lsbf_recip`` (W = 24) sits inside the correlator.
- ``r_ts`` is taken but only the checker uses it, to assert that the beam
  tap is exactly 19 cycles behind the element tap. The lane counts samples
  from its start and needs no second tag comparison.
- ``res_valid`` also waits for the first sequence's peak and phase, so every
  first-sequence result is complete when the solver starts.
- The beam lags and the element taps share one complex multiply-accumulate,
  ``lsbf_corr_mac``. It registers both operands beside its multipliers, so
  an operand that many MACs share (the beam sample, the training sample of
  the element side, an entry of the shared element line) drives only copy
  registers. The lane therefore presents the training taps of the beam side
  and the element line one place earlier on their shift registers. Products,
  their sum and the accumulate each have a stage, and the accumulator adds
  its low and high halves in consecutive cycles. A sum is complete three
  cycles after the last sample that a single-stage MAC would have taken.
- The channel vector multiplies each correlation by its tap in two halves,
  and each of the four products of a tap takes its own copy of the tap.
  The halves are joined in two parts, and the carry between the parts goes
  into the following sum of two taps, so no carry-propagate add of the join
  spans more than half a product. The beam side sums the powers of its lags
  in two halves in the same way, and the last carry of the low half joins
  the sum ahead of the multiply by ``PEAK_THRESH``.
- Before its angle is measured, the vector of the peak lag is shifted left
  until one of its parts fills 18 bits, so the phase of a small correlation
  keeps the specified accuracy.

Weight solver
~~~~~~~~~~~~~

- ``e_ref`` and ``snap_energy`` are taken as unsigned integers in snapshot
  units, as the interface specification defines them, with no exponent.
- A ``res_valid`` for a beam whose previous result is still being solved
  is ignored, and the solver's checker flags it.
- The current weights and ``w_exp`` of a beam take their new values at the
  clock edge that raises ``sol_valid``, so they are current while
  ``sol_valid`` is high, and they are zero on a fallback.
- ``res_valid``, ``res_beam`` and the reported beam's ``snap_energy`` are
  registered on entry. The solver samples ``cfg_load``, ``cfg_q_thresh``,
  ``h_exp`` and ``e_ref`` in the cycle after the beam's ``res_valid``.
- On taking a result the solver copies the beam's channel vector through
  ``sol_h_rd_*``, one element a cycle and one beam after the other. The copy
  of four beams at 32 elements ends long before the first triangle, and the
  checker asserts that no solve starts on a beam whose copy is running.
- A finished beam's working vector is its back buffer. It is not written
  again until the beam's busy bit clears, and only the publication clears
  it. ``gen_hold`` is registered on entry, and the lowest finished beam whose
  registered hold is low is published: its weights are copied into the
  current weights, and ``sol_valid`` rises in the next cycle. The entry
  register and the publication each add a cycle to the path of a result.
- The snapshot read port is used one row at a time, at most one request in
  a cycle, and the solver never holds it for consecutive cycles of one beam.
- A control-plane reset clears the valid chains of the reciprocal, of every
  Givens engine and of the snapshot rows in flight, so no operation of a
  cleared solve writes the solver's state after the reset. The data that
  travel beside those chains have no reset.

Coefficient generator
~~~~~~~~~~~~~~~~~~~~~

- The generator takes ``master_sel`` only to name the written bank on its
  port. The master bank of a beam cannot change while the generator holds
  its free shadow, so the bank is registered with every write.
- ``w_exp`` and ``h_exp`` enter only through common scale and are not used.
- The correlator's tap copy is updated as each run writes the coefficients,
  not at a window's start. The correlator should latch the taps when a
  window opens if it needs them fixed for the window.
- A write on the port in the first cycle of a control-plane reset was
  registered before the reset and completes. The shadow is still held in
  that cycle.
- ``gen_busy`` is high for the whole run, from the cycle after the request
  is taken to the ready mark, not only while coefficients are written.
  ``gen_claim`` adds the cycle in which the request is taken, so that the
  register block and the beam state refuse a ready mark or a shadow write
  judged in that cycle as well.
- A run never sees its shadow leave the free state, so the generator stops a
  run only for a new result of the same beam or a control-plane reset.
- Only ``phi_meas1`` (the first sequence, whose snapshots and channel vector
  produced the weights) enters the rotation.

Geometry predictor
~~~~~~~~~~~~~~~~~~

These differ from the navigation signals above.

.. list-table::
   :header-rows: 1

   * - Signal
     - Change
   * - ``load_done``, ``load_delta``
     - not used. The predictor counts the age of the held record in cycles,
       which moves the held timestamp with every load exactly as a rebase
       by the load's delta would.
   * - ``geo_beam_ok``
     - added, one bit per beam, set with ``geo_valid`` for every beam whose
       outputs were refreshed
   * - ``geo_ts``
     - added, 64 bits, the tick's ``now`` that the predictions refer to
   * - ``geo_held``
     - added, a record is held (``NAV_STATUS.HELD``)
   * - ``cfg_*``, ``mast_load``, ``mast_load_index``, ``cnt_clr``
     - settings from ``lsbf_regs_nav`` to ``lsbf_geometry``, and the
       counter clear into ``lsbf_regs_nav``
   * - ``cfg_fs_ref``
     - ``FS_REF`` of the adaptive loop's registers, an input of
       ``lsbf_geometry``

Handover scheduler
~~~~~~~~~~~~~~~~~~

- The scheduler raises its own ``ev_ho_train_skip`` and
  ``ev_ho_slot_conflict``, which the top level ORs with the correlator's
  ``ev_train_skip`` and ``ev_slot_conflict``, and ``ev_ho_defer``,
  ``ev_defer_alarm`` and ``ev_vel_alarm``. Each event pulses from a register
  in the cycle after the event.
- The scheduler also reads ``load_pending``, ``frame_last``,
  ``cfg_frame_len``, the per-beam ``TRAIN_OFFSET`` and ``geo_u``, ``geo_v``,
  ``geo_range`` of every beam. It does not use ``geo_stale``. The AHEAD
  mast's along-track offset is taken as ``geo_u * geo_range``, so the
  geometry needs no mast-position output.
- ``lsbf_regs_ho`` serves the tracker's registers too. It drives the
  tracker's settings and takes the tracker's modes, and it pulses ``ho_init``
  only for an ``INIT`` that the scheduler allows (``init_allowed``).
- The top level takes the scheduler's training request while ``CTRL.AUTO``
  is set, and shows ``beam_mast`` in ``m_beam_tid`` for automatic beams.
- The scheduler takes ``now_ho`` two cycles ahead (``LSBF_LEAD_HO`` 2) and
  registers it twice, once for next cycle's ``now`` and once for this
  cycle's. The window lateness test subtracts the low halves in ``TQ_HIGH``
  against next cycle's ``now`` and registers the borrow, and ``TQ_CHECK``
  finishes with the high halves, so the request timing is unchanged. The
  early timestamp of a commit steps each half back on its own, with the low
  half's borrow noted when the request is formed.
- The scheduler stamps ``req_epoch`` with the epoch of this cycle's ``now`` in
  the cycle it forms a request.

Doppler tracker
~~~~~~~~~~~~~~~

- The tracker reads ``load_pending``, ``load_delta``, ``beam_mast`` and
  ``beam_mast_valid`` from the scheduler and ``ctrl_auto``. Its settings come
  from ``lsbf_regs_ho``. The time base forms ``load_delta`` in two halves
  after the ``frame_sync`` that starts a load, so it holds the load's shift
  from the third cycle of the load until the next load starts. The tracker
  reads it only at ``load_done``, and moves its loop times and the time of
  the last prediction by it in two halves, the upper half one cycle later.
- It does not use ``phi_meas2``, because ``resid_freq`` already holds the
  phase difference of the two sequences, nor the geometry's ``geo_ts``. The
  prediction is taken to refer to the ``geo_valid`` cycle, which keeps a
  prediction computed across a timestamp load in the new time base.
