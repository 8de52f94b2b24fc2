Landshut-BF interface specification
====================================

Landshut-BF sits between a 16-element millimetre-wave array's converters and
an OFDM modem. It combines the element streams into four receive beams,
derotates each beam with its own NCO, and spreads four transmit beams back
onto the elements with the same coefficients. Every change to the data path is
a timed command that lands on one exact sample. This document gives what you
see at the ports and registers, with the arithmetic needed to predict every
output sample bit for bit.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``N_ELEM``
     - 4 to 32
     - 16
     - Array elements (``s_elem`` and ``m_elem`` ports)
   * - ``N_BEAM``
     - 1 to 4
     - 4
     - Beams (``m_beam`` and ``s_tx`` ports)
   * - ``N_TAP``
     - 1 to 5
     - 3
     - Complex taps per beam and element
   * - ``N_MAST``
     - 16 to 256
     - 64
     - Mast table entries

Every other size is fixed. The widths and field positions shared by the RTL
are in the include file ``lsbf_defs.vh``, and software uses the register
header ``lsbf_regs.h``.

Ports
-----

There is one clock, ``clk`` (400 MHz in the reference flow), and one
synchronous active-low reset, ``rst_n``. Every port is synchronous to
``clk``. A complex sample is 32 bits wide with the in-phase part in bits
15:0 and the quadrature part in bits 31:16, both two's complement. Port
``k`` of a bundled port occupies the ``k``-th slice of each vector, counted
from bit 0.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``frame_sync``
     - in
     - 1
     - Frame boundary pulse, one cycle high
   * - ``s_elem_tvalid``
     - in
     - ``N_ELEM``
     - Element sample valid, no backpressure
   * - ``s_elem_tdata``
     - in
     - ``32*N_ELEM``
     - Element samples
   * - ``s_tx_tvalid``
     - in
     - ``N_BEAM``
     - Transmit beam sample valid
   * - ``s_tx_tready``
     - out
     - ``N_BEAM``
     - Transmit beam ready
   * - ``s_tx_tdata``
     - in
     - ``32*N_BEAM``
     - Transmit beam samples
   * - ``s_nav_tvalid``
     - in
     - 1
     - Navigation record valid
   * - ``s_nav_tready``
     - out
     - 1
     - Navigation record ready
   * - ``s_nav_tdata``
     - in
     - 160
     - Navigation record (see Navigation records)
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data: ``awaddr``,
       ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
       ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
       ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``,
       ``rresp``, ``rvalid``, ``rready``
   * - ``m_beam_tvalid``
     - out
     - ``N_BEAM``
     - Receive beam sample valid, no backpressure
   * - ``m_beam_tdata``
     - out
     - ``32*N_BEAM``
     - Receive beam samples
   * - ``m_beam_tuser``
     - out
     - ``64*N_BEAM``
     - Timestamp of the sample (its tag at ingest)
   * - ``m_beam_tid``
     - out
     - ``16*N_BEAM``
     - Bits 7:0 physical beam index, bits 15:8 mast-table index
   * - ``m_elem_tvalid``
     - out
     - ``N_ELEM``
     - Transmit element sample valid, no backpressure
   * - ``m_elem_tdata``
     - out
     - ``32*N_ELEM``
     - Transmit element samples
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

Time base
---------

The timestamp ``now`` is a 64-bit counter that advances by one every cycle,
whether or not samples are valid. It is 0 in the first cycle in which
``rst_n`` is high. A sample
presented on ``s_elem`` in a cycle is tagged with the value of ``now`` in
that cycle, and the tag travels with the sample to ``m_beam_tuser``. Read
``TS_NOW_LO`` and then ``TS_NOW_HI`` for the current value. Reading the low
word latches the high word.

``frame_sync`` marks a frame boundary in the cycle it is high. Further
boundaries follow every ``FRAME_LEN`` samples (none when ``FRAME_LEN`` is
0). ``FRAME_NEXT_LO`` and ``FRAME_NEXT_HI`` give the timestamp of the next
boundary.

When ``CMD.TS_LOAD_ARM`` is set, the next ``frame_sync`` also loads the
timestamp. Let ``frame_sync`` be high in the cycle where ``now`` is ``n``.
The timestamp then continues to count for ``D_LOAD`` cycles and in the cycle
where it would have read ``n + D_LOAD`` it reads ``TS_LOAD + D_LOAD`` instead.
The value loaded therefore belongs to the ``frame_sync`` cycle, and the
samples in between keep tags of the old time base. The delay lets every
command already applied land before the tags change. While the load is
pending no queued command is applied, and in the load cycle every queued
command is cancelled (see Timed commands). ``TS_LOAD_ARM`` clears and
``INT_STAT.TS_LOADED`` sets in the load cycle. A ``frame_sync`` while a load
is pending is ignored. After a load, the next boundary is
``TS_LOAD + FRAME_LEN``. ``FRAME_NEXT`` changes only at a boundary or a
load, and with ``FRAME_LEN`` at 0 it holds the last boundary.

Timestamps are compared as unsigned numbers and never wrap in service, so
``TS_LOAD`` must stay below 2^63.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``A``
     - 16
     - Apply lead of timed commands, cycles
   * - ``D_MIN``
     - 20
     - Smallest lead of a timed command at insertion, cycles
   * - ``D_LOAD``
     - 17
     - Delay from ``frame_sync`` to a timestamp load, cycles
   * - ``L_RX``
     - 28
     - Receive latency, every build
   * - ``RST_LEN``
     - 16
     - Length of a soft reset, cycles
   * - ``GUARD_LEN``
     - 64
     - Guard time of a swapped-out bank, cycles

Receive path
------------

Element ingest
~~~~~~~~~~~~~~

For element ``e`` with input ``x = xi + j xq`` the ingest computes, with all
values as integers:

.. code-block:: text

   di = xi - DC_I[e]                     17 bits
   dq = xq - DC_Q[e]
   pi = di * GAIN_I[e] - dq * GAIN_Q[e]  exact
   pq = di * GAIN_Q[e] + dq * GAIN_I[e]
   yi = sat16((pi + 2^15) >> 16)         arithmetic shift
   yq = sat16((pq + 2^15) >> 16)

``sat16`` limits to -32768 to 32767. The gain is 18-bit two's complement
with 16 fraction bits, so 65536 is unity and the reset value. A sample whose
``tvalid`` is low, or whose element is disabled in ``ELEM_EN``, becomes
``y = 0`` and invalid.

The skew line then delays element ``e`` by ``SKEW[e]`` samples (0 to 8). The
sample of element ``e`` used for tag ``t`` is therefore ``y_e[t - SKEW[e]]``,
called ``x_e[t]`` below, together with its valid bit ``v_e[t]``. Set the
skew of elements whose converters lead, so that all elements line up on the
latest one. Latency is given for an element with zero skew.

Per element, three 16-bit counters saturate at 65535 and clear together by
``CMD.CNT_CLR``. A clear in the same cycle as an increment wins.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts one for each
   * - ``FS_CNT``
     - valid input sample of an enabled element with ``xi`` or ``xq`` at
       -32768 or 32767
   * - ``SAT_CNT``
     - valid sample of an enabled element where ``yi`` or ``yq`` saturated
   * - ``MISS_CNT``
     - tag ``t`` with ``V[t]`` high where the element is enabled and
       ``v_e[t]`` is low

``V[t]``, the OR of ``v_e[t]`` over enabled elements, decides whether tag
``t`` produces output. Every saturation event also sets
``INT_STAT.RX_SAT``.

Combiner
~~~~~~~~

For each physical beam ``b`` and tag ``t``, with ``c`` the coefficients of the
bank that is active for beam ``b`` at tag ``t`` and ``s`` that bank's output
shift:

.. code-block:: text

   acc = sum over e < N_ELEM, k < N_TAP of  c[b][e][k] * x_e[t - k]
   zi  = sat18(round(acc_i, s)),  zq = sat18(round(acc_q, s))
   round(a, s) = (a + 2^(s-1)) >> s   for s > 0, and a for s = 0

The complex product is ``(xi + j xq)(ci + j cq)`` without conjugation, and
the sum is exact. ``sat18`` limits to -131072 to 131071. Coefficients are 18-bit
two's complement. ``x_e[t - k]`` is the aligned sample ``k`` cycles earlier,
zero when it was invalid. The tap line shifts every cycle.

Rotator
~~~~~~~

The rotator derotates ``z`` by the beam's NCO phase ``phi[b][t]``:

.. code-block:: text

   (C, S) = sincos(phi[b][t])
   ri = zi * C + zq * S
   rq = zq * C - zi * S
   out_i = sat16((ri + 2^18) >> 19),  out_q = sat16((rq + 2^18) >> 19)

A sample that saturates in the combiner or the rotator counts once in the
beam's ``OUT_SAT_CNT`` and sets ``INT_STAT.RX_SAT``.

``sincos`` is an exact integer CORDIC:

.. code-block:: text

   a  = phi >> 8                         24 bits, turns * 2^24
   q  = a >> 22                          quadrant
   x  = 5093968, y = 0, z = a mod 2^22   x, y, z signed
   for i in 0 .. 19:
       if z >= 0: x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
       else:      x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
   rotate (x, y) by q quarter turns:  q=1: (-y, x)  q=2: (-x, -y)  q=3: (y, -x)
   C = clip((x + 32) >> 6),  S = clip((y + 32) >> 6)

``clip`` limits to -131071 to 131071, and ``>>`` is an arithmetic shift.
The start value 5093968 is ``round(131071 * 64 / K)`` with ``K`` the CORDIC
gain of 20 iterations. ``ATAN[i] = round(atan(2^-i) * 2^24 / (2 pi))``:

.. code-block:: text

   2097152 1238021 654136 332050 166669 83416 41718 20860 10430 5215
   2608 1304 652 326 163 81 41 20 10 5

NCO
~~~

Each beam has an NCO with a 32-bit phase ``phi``, a 56-bit extended
frequency ``f`` (the 32-bit frequency word above 24 fraction bits, in units
of fs/2^32) and a 32-bit signed rate ``r`` (units of fs/2^56 per sample, so
one step is about 2.2 Hz/s at 400 MHz). ``phi[t]`` is the phase used for the
sample tagged ``t``, and the NCO steps once a cycle, so ``t + 1`` below is the
next cycle's sample even across a timestamp load:

.. code-block:: text

   phi[t+1] = (phi[t] + (f[t] >> 24)) mod 2^32
   f[t+1]   = (f[t] + r[t]) mod 2^56          r sign-extended

An NCO load of frequency ``F`` and rate ``R`` with timestamp ``T`` sets
``f[T] = F * 2^24`` and ``r[T] = R``. It never touches ``phi``, so
``phi[T]`` belongs to the old trajectory and ``phi[T+1] = phi[T] + F``. The
phase is continuous across every load. ``rst_n`` sets phase, frequency and
rate to 0. No soft reset changes them. A frequency of plus or minus 200 kHz
is plus or minus 2,147,484 in the frequency word.

Beam output
~~~~~~~~~~~

The receive beam map has, for each port ``p < N_BEAM``, a 2-bit physical
beam ``RX_MAP[p]`` and an enable ``RX_EN[p]``. Port ``p`` presents beam
``RX_MAP[p]`` of tag ``t`` when ``RX_EN[p]`` and ``V[t]`` are both set, with
``m_beam_tuser = t`` and ``m_beam_tid = {MAST_IDX[RX_MAP[p]], RX_MAP[p]}``
(``MAST_IDX`` as in ``BEAM_CFG`` when the sample leaves). A sample presented
on ``s_elem`` in the cycle where ``now`` is ``t`` leaves ``m_beam`` in the
cycle ``L_RX`` later, for every build, every skew setting of zero and every
command. After reset the map is the identity with every port enabled.

Timed commands
--------------

Three kinds of command change the data path: a bank swap (beam mask), an NCO
load (beam, frequency, rate) and a beam-map change (receive and transmit map
with enables). Each has a 64-bit timestamp ``T``. The change lands on the
sample tagged ``T`` at every consumer: the combiner uses the new bank's
coefficients and shift from output ``T`` on (for every tap, including the
older samples of that output), the NCO load acts as given above, and the
map applies from output ``T`` on.

Commands wait in a queue of 16 entries, sorted by timestamp and stable for
equal timestamps. Sources are software, the handover scheduler and the
tracker. One insertion is taken per cycle, with fixed priority: handover
first, then tracker, then software. A source that loses waits. An insertion
is judged in the cycle it is taken, with ``now`` of that cycle, and refused
with the first reason that holds, in this order:

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Condition
     - Status bit
   * - invalid
     - 4
     - kind 3, an NCO load for a beam ``>= N_BEAM``, a swap mask with a bit
       ``>= N_BEAM`` or empty, or a map whose enabled ports name a beam
       ``>= N_BEAM`` or one beam twice
     - ``CMD_INVALID``
   * - late
     - 1
     - ``T < now + D_MIN``
     - ``LATE``
   * - full
     - 2
     - 16 entries queued
     - ``QFULL``
   * - swap
     - 3
     - a swap for a beam whose shadow is not ready
     - ``SWAP_REFUSED``

An immediate command gets ``T = now + D_MIN`` and is never late. A command
with ``T = now + D_MIN`` is applied on sample ``T``, one with
``T = now + D_MIN - 1`` is late. A refused command changes nothing. A late
one also records its timestamp in ``LATE_TS`` and its kind, beam and source
in ``LATE_CMD``. That is the only lateness check.

In the cycle where ``now = T - A`` every entry with timestamp ``T`` leaves
the queue and is applied at once. Entries for one target combine in queue
order: the last NCO load of a beam and the last map win, and swap masks are
ORed. No target blocks another, so a map change and a swap with one
timestamp switch on the same sample.

A timestamp load (in its load cycle) and a control-plane soft reset each
cancel every queued entry, add the number cancelled to ``CANCEL_CNT`` and set
``INT_STAT.CANCEL``.

Software pushes a command by filling ``CMD_TS_LO``, ``CMD_TS_HI``,
``CMD_ARG0``, ``CMD_ARG1`` and ``CMD_CTRL`` and writing 1 to
``CMD_PUSH.PUSH``. The write response follows the judgement: ``OKAY`` when
the command was queued and ``SLVERR`` when it was refused. ``SEQ_STATUS``
then holds the outcome, and ``LAST_INS_NOW`` and ``LAST_INS_T`` hold ``now``
of the judgement and the command's timestamp. While no other source
requests, the judgement takes place two cycles before ``BVALID`` rises.

.. list-table::
   :header-rows: 1

   * - Kind
     - ``CMD_CTRL.KIND``
     - ``CMD_ARG0``
     - ``CMD_ARG1``
   * - Bank swap
     - 0
     - bit ``b`` swaps beam ``b``
     - unused
   * - NCO load
     - 1
     - frequency word
     - rate
   * - Beam-map change
     - 2
     - map word (see ``BEAM_MAP``)
     - unused

Coefficient banks and shadows
-----------------------------

Each beam has two banks (0 and 1) of ``N_ELEM x N_TAP`` complex 18-bit
coefficients, and an output shift per bank. Its master select names the
active bank and the other is the shadow. Each shadow has a state:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Entered when
     - Left when
   * - free
     - 0
     - reset, guard ends, discard, control-plane reset
     - marked ready
   * - ready
     - 1
     - ``SHADOW_CTRL.READY`` or the generator finishes, or a queued swap is
       cancelled by a timestamp load
     - swap queued (to queued), ``SHADOW_CTRL.DISCARD`` or a control-plane
       reset (to free)
   * - queued
     - 2
     - swap accepted
     - swap applied (to guard), timestamp load (to ready), control-plane
       reset (to free)
   * - guard
     - 3
     - swap applied, master select flipped
     - ``GUARD_LEN`` cycles later (to free)

Software writes coefficients and shifts only to the shadow of a beam in the
free state. A write to the active bank or to a shadow that is not free gets
``SLVERR`` and changes nothing. Reads of either bank always succeed. Each
``SHADOW_CTRL`` bit is judged on its own beam's state in the cycle before
``BVALID`` rises. A bit that does not apply is ignored and the write gets
``SLVERR``, while the bits that apply take effect. Bits of beams from
``N_BEAM`` on are reserved. The master
selects and shadow states are cleared by ``rst_n`` only, to bank 0 active and
free.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Clears
     - Keeps
     - Ports that refuse transfers
   * - ``rst_n``
     - everything, registers to their reset values
     - nothing
     - all (AXI ready signals, ``s_tx_tready``, ``s_nav_tready`` low)
   * - ``RESET.RX``
     - receive pipeline, skew and tap lines (to zero)
     - registers, counters, coefficients, beam state, NCOs, queue
     - ``s_elem`` samples are discarded
   * - ``RESET.TX``
     - transmit pipeline
     - the same
     - ``s_tx_tready`` low
   * - ``RESET.CTL``
     - queue (cancelled), correlator, solver, generator, tracker, geometry,
       handover; queued and ready shadows go free
     - registers, tables, RAM contents, beam state other than shadow states,
       NCOs
     - ``s_nav_tready`` low

A soft reset starts when 1 is written to its bit, lasts ``RST_LEN`` cycles
and reads 1 meanwhile. A write of 1 to a reset that is running is ignored.
The register block and the time base are reset by ``rst_n`` only.

For a receive reset whose first cycle is ``c``, the sample already in the
output register still leaves in cycle ``c``, and no ``m_beam`` sample appears
in cycles ``c + 1`` to ``c + RST_LEN + L_RX - 1``. Samples presented from cycle
``c + RST_LEN`` on produce output as if every sample presented before were
zero and invalid.

The receive and transmit paths also run this reset for ``RST_LEN`` cycles
after ``rst_n``, starting in the first cycle in which ``rst_n`` is high, so
the first sample that produces output is the one presented when ``now`` is
``RST_LEN``. ``RESET`` reads 1 in those bits meanwhile.

Register block
--------------

Access
~~~~~~

The AXI4-Lite slave accepts one read and one write at a time, AW and W in
either order. Reads and writes are independent, and a read that meets a
write to the same register in one cycle returns the old value. A read
returns the values of the cycle three cycles before ``RVALID`` rises. A register
write, and any action it starts (a soft reset, a shadow change, a counter
clear), takes effect in the cycle in which ``BVALID`` rises. That cycle is the
first cycle of a soft reset. ``WSTRB`` selects the
bytes written. ``AWPROT`` and ``ARPROT`` are ignored. ``SLVERR`` is returned
for an unmapped address, an address whose index is beyond the build's size,
a refused shadow or command write, a ``SKEW`` value over 8, an offset that
no table below lists, and an access to a window of a unit that is not built
yet. Refused writes change nothing, and error
reads return 0. Address bits 1:0 are ignored.

Register types follow the Register Type Description of the SD Host
Controller Specification:

.. list-table::
   :header-rows: 1

   * - Type
     - Behaviour
   * - RO
     - read only, writes ignored
   * - RW
     - read and write
   * - RW1C
     - status, a 1 written clears the bit, a 0 has no effect
   * - RWAC
     - write 1 to start an action, the bit clears itself when it is done,
       a 0 has no effect
   * - HwInit
     - fixed by the build, writes ignored

Reserved bits read 0 and ignore writes.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Window
     - Contents
   * - 0x0000 to 0x00FF
     - global registers
   * - 0x0100 to 0x01FF
     - per-beam registers, 0x40 bytes each
   * - 0x0800 to 0x0FFF
     - per-element registers, 0x40 bytes each
   * - 0x1000 to 0x1FFF
     - mast table, 16 bytes an entry
   * - 0x2000 to 0x2FFF
     - training slots, 4 slots of 256 samples
   * - 0x3000 to 0x37FF
     - channel vectors and weights
   * - 0x4000 to 0x5FFF
     - coefficient bank 0
   * - 0x6000 to 0x7FFF
     - coefficient bank 1
   * - 0x8000 to 0xFFFF
     - snapshot readback

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C534246
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``CAP0``
     - HwInit
     -
     - 5:0 ``N_ELEM``, 10:8 ``N_BEAM``, 14:12 ``N_TAP``, 24:16 ``N_MAST``
   * - 0x00C
     - ``CAP1``
     - HwInit
     -
     - 7:0 ``L_RX``, 15:8 ``L_TX``, 23:16 ``D_MIN``, 31:24 ``A``
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - 1 ``TX_EN``, 2 ``AUTO``
   * - 0x014
     - ``RESET``
     - RWAC
     - 0
     - 0 ``RX``, 1 ``TX``, 2 ``CTL``
   * - 0x018
     - ``CMD``
     - RWAC
     - 0
     - 0 ``TS_LOAD_ARM`` (clears at the load), 1 ``CNT_CLR``
   * - 0x020
     - ``INT_STAT``
     - RW1C
     - 0
     - one bit per event, see Interrupts
   * - 0x024
     - ``INT_STAT_EN``
     - RW
     - 0x1FFFFF
     - a status bit is set only while its enable is 1
   * - 0x028
     - ``INT_SIG_EN``
     - RW
     - 0
     - ``irq`` is the OR of ``INT_STAT & INT_SIG_EN``
   * - 0x02C
     - ``INT_FORCE``
     - RWAC
     - 0
     - a 1 sets the status bit as a hardware event would, reads 0
   * - 0x030
     - ``TS_NOW_LO``
     - RO
     -
     - ``now`` 31:0, latches the high word
   * - 0x034
     - ``TS_NOW_HI``
     - RO
     -
     - latched ``now`` 63:32
   * - 0x038
     - ``TS_LOAD_LO``
     - RW
     - 0
     -
   * - 0x03C
     - ``TS_LOAD_HI``
     - RW
     - 0
     -
   * - 0x040
     - ``FRAME_LEN``
     - RW
     - 0
     - samples per frame, 0 for none
   * - 0x044
     - ``FRAME_NEXT_LO``
     - RO
     - 0
     -
   * - 0x048
     - ``FRAME_NEXT_HI``
     - RO
     - 0
     -
   * - 0x04C
     - ``ELEM_EN``
     - RW
     - all ones
     - bit ``e`` enables element ``e``
   * - 0x050
     - ``CMD_TS_LO``
     - RW
     - 0
     -
   * - 0x054
     - ``CMD_TS_HI``
     - RW
     - 0
     -
   * - 0x058
     - ``CMD_ARG0``
     - RW
     - 0
     -
   * - 0x05C
     - ``CMD_ARG1``
     - RW
     - 0
     -
   * - 0x060
     - ``CMD_CTRL``
     - RW
     - 0
     - 1:0 ``KIND``, 5:4 ``BEAM``, 8 ``IMMEDIATE``
   * - 0x064
     - ``CMD_PUSH``
     - RWAC
     - 0
     - 0 ``PUSH``
   * - 0x068
     - ``SEQ_STATUS``
     - RO
     - 0
     - 4:0 entries queued, 8 last push refused, 11:9 reason code of the
       last push (0 when it was queued)
   * - 0x06C
     - ``LATE_TS_LO``
     - RO
     - 0
     -
   * - 0x070
     - ``LATE_TS_HI``
     - RO
     - 0
     -
   * - 0x074
     - ``LATE_CMD``
     - RO
     - 0
     - 1:0 kind, 5:4 beam, 8 immediate, 17:16 source (0 software, 1
       handover, 2 tracker)
   * - 0x078
     - ``LAST_INS_NOW_LO``
     - RO
     - 0
     -
   * - 0x07C
     - ``LAST_INS_NOW_HI``
     - RO
     - 0
     -
   * - 0x080
     - ``LAST_INS_T_LO``
     - RO
     - 0
     -
   * - 0x084
     - ``LAST_INS_T_HI``
     - RO
     - 0
     -
   * - 0x088
     - ``CANCEL_CNT``
     - RO
     - 0
     - 15:0 commands cancelled, saturating
   * - 0x08C
     - ``SHADOW_CTRL``
     - RWAC
     - 0
     - 3:0 ``READY`` per beam (free to ready), 11:8 ``DISCARD`` per beam
       (ready to free)
   * - 0x090
     - ``SHADOW_STATE``
     - RO
     - 0
     - 2 bits per beam at 2b+1:2b, 19:16 master select per beam
   * - 0x094
     - ``BEAM_MAP``
     - RO
     - 0x0FE40FE4
     - 7:0 ``RX_MAP`` (2 bits per port), 11:8 ``RX_EN``, 23:16
       ``TX_MAP``, 27:24 ``TX_EN``, as last applied
   * - 0x098
     - ``TRAIN_SPACING``
     - RW
     - 8000
     - samples from the first training sequence of a frame to the second
   * - 0x09C
     - ``LOAD``
     - RW
     - 0x0010
     - 15:0 diagonal loading factor, 12 fraction bits
   * - 0x0A0
     - ``Q_THRESH``
     - RW
     - 0x1000
     - 15:0 weak-training threshold, 16 fraction bits
   * - 0x0A4
     - ``PEAK_THRESH``
     - RW
     - 0x40
     - 7:0 peak detection threshold, 4 fraction bits
   * - 0x0A8
     - ``TX_LEVEL``
     - RW
     - 0x4000
     - 15:0 transmit level per element
   * - 0x0AC
     - ``FS_REF``
     - RW
     - 0x03A83B
     - 23:0 sample rate over the reference carrier, 24 fraction bits

``BEAM_MAP`` and ``SHADOW_STATE`` show the shared beam state as applied,
ahead of the consumers by up to ``A`` plus the stage's position. Fields of
ports and beams beyond ``N_BEAM`` read 0.

Per-beam registers
~~~~~~~~~~~~~~~~~~

Beam ``b`` starts at 0x100 + 0x40 b.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``NCO_FREQ``
     - RO
     - 0
     - frequency word as applied
   * - 0x04
     - ``NCO_RATE``
     - RO
     - 0
     - rate as applied
   * - 0x08
     - ``NCO_PHASE``
     - RO
     - 0
     - phase, sampled at the read
   * - 0x0C
     - ``BEAM_CFG``
     - RW
     - 0
     - 0 ``TX_CONJ``, 1 ``AUTO``, 5:4 ``TRAIN_SLOT``, 15:8 ``MAST_IDX``
   * - 0x10
     - ``SHIFT0``
     - RW, shadow rule
     - 0
     - 4:0 output shift of bank 0
   * - 0x14
     - ``SHIFT1``
     - RW, shadow rule
     - 0
     - 4:0 output shift of bank 1
   * - 0x18
     - ``OUT_SAT_CNT``
     - RO
     - 0
     - 15:0 saturated output samples, saturating, cleared by ``CNT_CLR``

The adaptive loop adds these per-beam registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x1C
     - ``TRAIN_OFFSET``
     - RW
     - 0
     - first sample of the training window after the frame boundary
   * - 0x20
     - ``TRAIN_CFG``
     - RW
     - 0x00040100
     - 8:0 ``LEN`` (1 to 256), 15:12 ``LAG``, 23:16 ``STRIDE`` (4 or more),
       24 ``EN``, 25 ``STEER``
   * - 0x24
     - ``DIR``
     - RW
     - 0
     - 15:0 ``U``, 31:16 ``V``, direction cosines with 14 fraction bits
   * - 0x28
     - ``CARRIER``
     - RW
     - 0x4000
     - 15:0 carrier over the reference carrier, 14 fraction bits
   * - 0x2C
     - ``TRAIN_CTRL``
     - RWAC
     - 0
     - 0 ``RESTEER``
   * - 0x30
     - ``TRAIN_STAT``
     - RO
     - 0
     - 3:0 ``LAG`` tracked, 7:4 ``PEAK`` last peak lag, 8 ``DETECT``, 9
       ``WEAK``, 10 ``FALLBACK``, 11 ``BUSY``, 23:16 ``H_EXP``, 31:24
       ``W_EXP``
   * - 0x34
     - ``RESID_FREQ``
     - RO
     - 0
     - residual frequency of the last frame, frequency-word units
   * - 0x38
     - ``PHI_MEAS``
     - RO
     - 0
     - 15:0 phase of the first sequence, 31:16 of the second, turns times
       2^16
   * - 0x3C
     - ``THETA_REF``
     - RO
     - 0
     - NCO phase at the reference sample of the last window

A ``TRAIN_CFG`` write that would leave ``LEN`` at 0 or above 256, or
``STRIDE`` below 4, gets ``SLVERR`` and changes nothing. A write that
includes byte 1 also loads ``LAG`` into the tracked lag. ``WEAK`` and
``FALLBACK`` describe the beam's last solver result.

Per-element registers
~~~~~~~~~~~~~~~~~~~~~

Element ``e`` starts at 0x800 + 0x40 e.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``DC``
     - RW
     - 0
     - 15:0 ``DC_I``, 31:16 ``DC_Q``
   * - 0x04
     - ``GAIN_I``
     - RW
     - 0x10000
     - 17:0
   * - 0x08
     - ``GAIN_Q``
     - RW
     - 0
     - 17:0
   * - 0x0C
     - ``SKEW``
     - RW
     - 0
     - 3:0, 0 to 8
   * - 0x10
     - ``FS_CNT``
     - RO
     - 0
     - 15:0
   * - 0x14
     - ``SAT_CNT``
     - RO
     - 0
     - 15:0
   * - 0x18
     - ``MISS_CNT``
     - RO
     - 0
     - 15:0
   * - 0x1C
     - ``TX_CAL_I``
     - RW
     - 0x10000
     - 17:0
   * - 0x20
     - ``TX_CAL_Q``
     - RW
     - 0
     - 17:0
   * - 0x24
     - ``POS``
     - RW
     - see below
     - 15:0 ``X``, 31:16 ``Y``, position in reference wavelengths with 12
       fraction bits

After reset ``X`` of element ``e`` is ``(e - (N_ELEM - 1)/2)/2``, a line of
elements half a wavelength apart centred on the origin, and ``Y`` is 0.

``DC``, ``GAIN``, ``SKEW``, ``ELEM_EN`` and ``MAST_IDX`` are static
settings. Samples presented in the cycle ``BVALID`` rises or later use the
new value, and samples up to ``L_RX`` cycles older may use either. Change
them while the receive path is idle when every sample must be predictable.

Coefficient banks
~~~~~~~~~~~~~~~~~

Coefficient ``k`` of element ``e`` in beam ``b`` of bank ``n`` is at
0x4000 + 0x2000 n + 0x800 b + 0x40 e + 8 k, with the in-phase part in that
word and the quadrature part in the next, both in bits 17:0.

Adaptive loop windows
~~~~~~~~~~~~~~~~~~~~~

Sample ``k`` of training slot ``s`` is at 0x2000 + 0x400 s + 4 k, as a
complex sample. Element ``e`` of beam ``b``'s channel vector is at
0x3000 + 0x100 b + 8 e and its weight at 0x3400 + 0x100 b + 8 e, the
in-phase mantissa in that word and the quadrature mantissa in the next,
sign-extended from 24 bits. ``TRAIN_STAT.H_EXP`` and ``W_EXP`` hold the
exponents. These two windows are read only and a write gets ``SLVERR``.
Element ``e`` of snapshot ``n`` of beam ``b`` is at
0x8000 + 0x2000 b + 0x80 n + 4 e, as a complex sample. Addresses of beams,
elements or snapshots beyond the build get ``SLVERR``.

Interrupts
~~~~~~~~~~

A hardware event sets its ``INT_STAT`` bit while the bit's ``INT_STAT_EN``
is 1. The bit reads 1 no later than two cycles after the event (the
judgement of a command, its apply, the load cycle or the sample that
saturated). Status registers set by hardware (``SEQ_STATUS``, ``LATE_TS``,
``LATE_CMD``, ``LAST_INS_NOW``, ``LAST_INS_T``, ``CANCEL_CNT``) follow the
same bound. A set and a W1C clear in the same cycle leave the bit set. ``irq`` is
registered and follows ``INT_STAT & INT_SIG_EN`` one cycle later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - ``LATE``
     - a command refused as late
   * - 1
     - ``QFULL``
     - a command refused on a full queue
   * - 2
     - ``CANCEL``
     - queued commands cancelled by a timestamp load or a control-plane reset
   * - 3
     - ``SWAP_REFUSED``
     - a swap refused because a shadow was not ready
   * - 4
     - ``CMD_INVALID``
     - a command refused as invalid
   * - 5
     - ``TS_LOADED``
     - the timestamp was loaded
   * - 6
     - ``RX_SAT``
     - a receive saturation event
   * - 7
     - ``TX_UNDERFLOW``
     - an enabled transmit port had no sample
   * - 8
     - ``TRAIN_SKIP``
     - a training window was skipped
   * - 9
     - ``SLOT_CONFLICT``
     - two served masts share a training slot
   * - 10
     - ``WEAK_TRAIN``
     - training was weak
   * - 11
     - ``FALLBACK``
     - the solver fell back to the steering vector
   * - 12
     - ``NAV_STALE``
     - navigation older than ``COAST_AGE``
   * - 13
     - ``NAV_ALARM``
     - navigation older than ``MAX_AGE``
   * - 14
     - ``HO_DEFER``
     - a handover was deferred
   * - 15
     - ``NAV_REJECT``
     - a navigation record was rejected
   * - 16
     - ``HO_DONE``
     - a handover was committed
   * - 17
     - ``WEIGHTS_READY``
     - the generator marked a shadow ready
   * - 18
     - ``DEFER_ALARM``
     - the handover deferral limit was reached
   * - 19
     - ``VEL_ALARM``
     - the velocity changed sign in automatic mode
   * - 20
     - ``SWAP_DONE``
     - a bank swap was applied

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Hardware set and W1C clear of one status bit
     - bit stays set
   * - ``INT_FORCE`` and hardware set of one bit
     - bit set
   * - Counter clear and increment
     - counter 0
   * - Insertions from two sources
     - handover, then tracker, then software, one a cycle
   * - Insertion and apply in one cycle
     - both happen, an inserted entry is never applied in the cycle it is
       judged
   * - Insertion and the cancel of a timestamp load in one cycle
     - the load cancels what was queued before that cycle, and the insertion
       judged in the load cycle uses the new ``now`` and stays
   * - ``SHADOW_CTRL`` and a state change of the same beam
     - the write is judged on the state before the change
   * - Coefficient write and a swap of the same beam
     - cannot meet, a swap needs a ready shadow and a write a free one
   * - AXI read and write of one register in one cycle
     - the read returns the old value
   * - Two timed commands for one target at one timestamp
     - queue order, last NCO load and map win, swap masks ORed

Transmit path
-------------

The transmit path is not built yet. Its ports are held idle
(``s_tx_tready`` and ``m_elem_tvalid`` low). When built, ``s_tx_tready`` is
high on every port while the path is out of reset and ``CTRL.TX_EN`` is set,
and one sample per port is taken every cycle. A port with ``tvalid`` low
contributes zero and sets ``TX_UNDERFLOW``. Each beam is pre-rotated by its
NCO and spread over the elements with the beam's coefficients. Each beam's
transmit level is set by a transmit gain stored per bank, chosen from the
weight norm for a set level, and not by the receive output shift, so the
transmit level does not depend on how strongly the mast is received.
Per-element ``TX_CAL`` follows, then rounding to 16 bits with saturation.

Adaptive loop
-------------

The correlator, solver, coefficient generator, tracker, geometry predictor
and handover scheduler are not built yet. The rules below bind them.

- The channel vector is correlated from the same Lagrange-filtered element
  signals as the snapshots (at ``N_TAP`` adjacent lags combined with the
  beam's taps), so that the covariance and the channel vector see the same
  filter.
- Masts send two training sequences per frame, ``TRAIN_SPACING`` samples
  apart. The residual frequency is acquired from their phase difference and
  averaged until it is inside the phase loop's unambiguous range, and only
  then does the once-per-frame phase loop take over.
- Between trainings, the generator re-steers the held weights by the
  predicted change of the steering vector, and queues these swaps at a rate
  set by the predicted angular speed, not only on frame boundaries.
- A swap refused by the queue lets the scheduler discard the ready shadow,
  so the generator can write the next result.

Navigation records
------------------

``s_nav_tdata`` carries bits 63:0 timestamp, 95:64 along-track position in
units of 2^-10 m, 127:96 velocity in units of 2^-16 m/s and 159:128
acceleration in units of 2^-16 m/s^2, all two's complement. The port holds
``tready`` low until the geometry predictor is built.
