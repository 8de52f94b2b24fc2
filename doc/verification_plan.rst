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
