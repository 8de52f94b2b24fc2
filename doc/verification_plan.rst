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
     - ``cyc END``
     - last cycle logged
   * - ``out.txt``
     - ``cyc port tuser tid data``
     - each valid ``m_beam`` sample

The model reads these files, predicts every ``m_beam`` sample, every write
and read response, the read data of every register whose value the
specification fixes, and ``irq``, and exits non-zero with the first
mismatches listed.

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
   * - Timed command boundary, immediates, bursts, full queue, invalid
       commands
     - ``ctl_timed``, ``ctl_nco_burst``, ``ctl_invalid``
   * - Commands sharing one timestamp, map change with a swap
     - ``ctl_same_ts``
   * - Shadow states and access rules
     - ``ctl_shadow``, ``ctl_shadow_bits``
   * - Timestamp loads, also inside the apply lead
     - ``ctl_tsload``, ``ctl_tsload_lead``, ``rx_ts_load``
   * - Resets alone, in traffic, with an access right after
     - ``ctl_rst_n``, ``ctl_rst_rx``, ``ctl_rst_tx``, ``ctl_rst_ctl``,
       ``ctl_rst_rinit``, ``rx_resets``
   * - Registers, responses, interrupts
     - ``ctl_regs``, ``ctl_reg_errors``, ``ctl_axi_order``,
       ``ctl_w1c_collide``, ``ctl_int_force``, ``ctl_irq``

Planned tests
-------------

These cases wait for units that are not built yet. Each comes from a fault
found in the plan, and the rule that answers it is in the interface
specification.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - A mast carrier exactly one cycle per frame off the prediction (1 kHz
       at 1 ms frames), and 1 m of navigation error near a mast
     - The tracker acquires frequency from the two training sequences of a
       frame and ends within 50 Hz rms, starting far from lock.
   * - A mast received 25 dB weaker than another, same transmit input
     - Transmit element levels stay within the set level and never
       saturate, whatever the receive level.
   * - A 16-element line along the track, distant mast, true peak 0.4
       sample off the tracked lag, 20 dB element SNR
     - Output SINR within 0.5 dB of a float64 MVDR given the true filtered
       response, not the integer-lag channel vector.
   * - 10 ms frames, 97 m/s, mast 5 m off the track, passing closest
       approach
     - The beam keeps the mast off its first null between trainings through
       re-steering swaps, and the tracker keeps its measurement.
   * - A swap refused on a full queue by the scheduler
     - The scheduler discards the ready shadow and the next result is
       written and swapped.
