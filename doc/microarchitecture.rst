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
     - ports, unit instances, soft reset fan-out
   * - ``lsbf_timebase``
     - ``now``, frame boundaries, armed timestamp load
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
     - interrupt status, enables, force
   * - ``lsbf_cmul``
     - pipelined complex multiplier
   * - ``lsbf_delay``
     - fixed delay line
   * - ``lsbf_ram_sp``, ``lsbf_ram_1r1w``
     - RAM wrappers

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
     - done in this cycle, a write takes effect at the end of it
   * - ``reg_rdata[31:0]``
     - in
     - read data with ``reg_ack``
   * - ``reg_err``
     - in
     - ``SLVERR`` with ``reg_ack``

``BVALID`` and ``RVALID`` rise in the cycle after ``reg_ack``.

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
     - regs, sequencer and beam state
     - first cycle of a control-plane reset

The beam state judges ``SHADOW_CTRL`` writes itself and returns
``sw_ctrl_err`` in the same cycle, so the register block needs no copy of
the transition rules.
