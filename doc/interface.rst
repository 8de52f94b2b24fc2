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
synchronous active-low reset, ``rst_n``. A single cycle with ``rst_n`` low
resets the block. Every port is synchronous to ``clk``. A complex sample is
32 bits wide with the in-phase part in bits 15:0 and the quadrature part in
bits 31:16, both two's complement. Port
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
boundary. ``FRAME_NEXT`` changes only at a boundary, where it takes the
boundary's timestamp plus ``FRAME_LEN``.

A frame keeps the length it started with. A ``FRAME_LEN`` write during a
frame applies from the end of that frame, except that a write of 0 ends the
boundaries at once. ``FRAME_NEXT`` then keeps its value until the next
``frame_sync``.

When ``CMD.TS_LOAD_ARM`` is set, the next ``frame_sync`` also loads the
timestamp. Let ``frame_sync`` be high in the cycle where ``now`` is ``n``.
The timestamp then continues to count for ``D_LOAD`` cycles and in the cycle
where it would have read ``n + D_LOAD`` it reads ``TS_LOAD + D_LOAD`` instead.
The value loaded therefore belongs to the ``frame_sync`` cycle, and the
samples in between keep tags of the old time base. The delay lets every
command already applied land before the tags change.

The load is pending from the cycle after its ``frame_sync`` through its load
cycle. While it is pending no queued command is applied, so an entry whose
apply cycle is the ``frame_sync`` cycle is still applied, and in the load
cycle every queued command is cancelled (see Timed commands). A
``frame_sync`` while the load is pending, the load cycle included, is
ignored. The load uses ``TS_LOAD`` as it reads in the ``frame_sync`` cycle,
and a ``TS_LOAD_ARM`` write while the load is pending has no effect.
``TS_LOAD_ARM`` reads 0 from the cycle after the load cycle, and
``INT_STAT.TS_LOADED`` reads 1 from the second cycle after it (see
Interrupts).

The boundary marked by a ``frame_sync`` that starts a load has the
timestamp ``TS_LOAD``. From the next cycle ``FRAME_NEXT`` reads
``TS_LOAD + FRAME_LEN``, and the following boundaries count from
``TS_LOAD``.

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
beam's ``OUT_SAT_CNT`` and sets ``INT_STAT.RX_SAT``. A tag with ``V[t]`` low
produces no sample, so it is not counted and sets no ``RX_SAT``, even when
the combiner saturates on older taps.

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
(``MAST_IDX`` as in ``BEAM_CFG`` when the sample leaves, or in automatic mode
the mast that the handover scheduler assigned to the beam). A sample presented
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
   * - stale
     - 5
     - planned on the time base before a timestamp load whose load cycle
       is at or before the judgement
     - ``CANCEL``
   * - invalid
     - 4
     - kind 3, an NCO load for a beam ``>= N_BEAM``, a swap mask with a bit
       ``>= N_BEAM`` or empty, or a map whose enabled ports name a beam
       ``>= N_BEAM`` or one beam twice (the fields of ports from ``N_BEAM``
       on are ignored)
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

Each timestamp load starts a new epoch of the time base in its load cycle.
A command carries the epoch of the cycle in which its source read ``now`` to
plan it, and it is stale when that epoch differs from the epoch of its
judgement cycle. The tracker plans a load in its cycle ``c`` (see Doppler
tracker, NCO loads). A stale command is counted as cancelled,
so ``CANCEL_CNT`` grows by 1 and ``INT_STAT.CANCEL`` is set, and ``LATE`` is
not set even when ``T`` is also late. When the queue is cancelled in the
same cycle, ``CANCEL_CNT`` grows by both numbers. A stale swap is never
queued, so its shadows stay ready (see Coefficient banks and shadows).

An immediate command gets ``T = now + D_MIN`` and is never late. A command
with ``T = now + D_MIN`` is applied on sample ``T``, one with
``T = now + D_MIN - 1`` is late. A refused command changes nothing. A late
one also records its timestamp in ``LATE_TS`` and its kind, beam and source
in ``LATE_CMD``. That is the only lateness check.

An immediate bank swap is kept out of the measurement intervals of its beams
(see Training correlator, Commands inside a window). When ``now + D_MIN`` of
its judgement cycle ``J`` lies in the interval ``I0`` to ``I1`` of a beam of
its mask, and that interval is known in ``J``, the swap gets
``T = I1 + 1``, the first tag after the interval, instead of
``now + D_MIN``. When several beams of the mask have such an interval, the
swap gets the largest of their ``I1 + 1``. It is then judged, queued and
reported with that timestamp (``LAST_INS_T``), and it is never late. Every
other command keeps its timestamp, whether or not it lies in an interval:
an immediate NCO load or beam-map change gets ``now + D_MIN``, and a command
with a timestamp applies on that sample.

In the cycle where ``now = T - A`` every entry with timestamp ``T`` leaves
the queue and is applied at once. Entries for one target combine in queue
order: the last NCO load of a beam and the last map win, and swap masks are
ORed. No target blocks another, so a map change and a swap with one
timestamp switch on the same sample.

A timestamp load (in its load cycle) and a control-plane soft reset (in its
second cycle) each cancel every queued entry, add the number cancelled to
``CANCEL_CNT`` and set ``INT_STAT.CANCEL``. The entries that a control-plane
reset still applies are given under Resets.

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
     - reset, guard ends, discard, third cycle of a control-plane reset
     - marked ready
   * - ready
     - 1
     - ``SHADOW_CTRL.READY`` while no generator run holds the shadow, the
       generator's ready mark, or a queued swap cancelled by a timestamp
       load
     - swap queued (to queued), ``SHADOW_CTRL.DISCARD`` or the third cycle
       of a control-plane reset (to free)
   * - queued
     - 2
     - swap accepted
     - swap applied (to guard), timestamp load (to ready), third cycle of
       a control-plane reset (to free)
   * - guard
     - 3
     - swap applied, master select flipped
     - ``GUARD_LEN`` cycles later (to free)

Software writes coefficients and shifts only to the shadow of a beam in the
free state that no generator run holds (see Coefficient generator, Runs). A
write to the active bank, to a shadow that is not free or to a held shadow
gets ``SLVERR`` and changes nothing. Reads of either bank always succeed. Each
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
     - everything else, registers to their reset values and the
       coefficient banks to 0
     - training slots, mast table and snapshot RAMs, whose contents are
       unknown after power-up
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
For this rule a reset in its last cycle counts as ended, so a write whose
``BVALID`` rises in the first cycle after the reset starts a new one, and
back-to-back resets run without a gap.
The register block and the time base are reset by ``rst_n`` only.

A control-plane reset whose first cycle is ``c`` acts on the timed
commands and shadows in these cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Effect
   * - ``c`` to ``c + RST_LEN - 1``
     - no command is taken from any source
   * - ``c`` and ``c + 1``
     - commands with ``T - A`` in these cycles apply in full, with their
       bank flip, guard, NCO load and map
   * - ``c + 1``
     - every other queued command is cancelled and counted in
       ``CANCEL_CNT``
   * - ``c + 2``
     - every ready and queued shadow goes free, and a ready mark judged in
       ``c + 1`` or ``c + 2`` is dropped although its write gets ``OKAY``

A swap and a map change with one timestamp therefore either both apply or
are both cancelled. With a reset in any cycle from ``T - A - 2`` to
``T - A + 2``, they apply when ``c >= T - A - 1`` and are cancelled when
``c = T - A - 2``, and the swapped beam's shadow ends free in every case,
after its guard when the swap applied. A shadow in its guard is not changed
by the reset.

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
reads return 0. Address bits 1:0 are ignored in every register and window.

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
     - 2^N_ELEM - 1
     - bit ``e`` enables element ``e``, bits from ``N_ELEM`` on reserved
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
       last push (0 when it was queued, 5 when it was planned before a
       timestamp load and refused as stale)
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
     - 1:0 kind, 5:4 beam field as posted (``CMD_CTRL.BEAM`` for a software
       push of any kind), 8 immediate, 17:16 source (0 software, 1 handover,
       2 tracker)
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
     - running frequency, bits 55:24 of ``f[now + 15]`` for the cycle whose
       values the read returns. It moves with a nonzero rate (a load of
       ``F`` = 0x00100000 and ``R`` = 2^24 at ``T`` reads 0x00100014 for
       cycle ``T + 5``)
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
     - 0x00800700
     - 4:0 ``SHIFT`` (receive output shift), 12:8 ``TX_SHIFT`` and 23:16
       ``TX_MANT`` (transmit gain), of bank 0
   * - 0x14
     - ``SHIFT1``
     - RW, shadow rule
     - 0x00800700
     - the same for bank 1
   * - 0x18
     - ``OUT_SAT_CNT``
     - RO
     - 0
     - 15:0 saturated output samples, saturating, cleared by ``CNT_CLR``

A beam with ``BEAM_CFG.AUTO`` set is steered from the geometry predictor's
direction cosines and carrier for its mast instead of ``DIR`` and
``CARRIER``. In automatic mode (``CTRL.AUTO``) every beam that the handover
scheduler has assigned to a mast is steered that way, whatever its ``AUTO``
bit.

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

``DC``, ``GAIN``, ``SKEW`` and ``ELEM_EN`` are static settings. Samples
presented in the cycle ``BVALID`` rises or later use the new value, and
samples up to ``L_RX`` cycles older may use either. Change them while the
receive path is idle when every sample must be predictable.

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
A channel vector or weight word comes from the correlator or the solver,
which hold them, and the read waits two cycles for it. Its ``RVALID`` rises
two cycles later than for the other adaptive loop registers, and the word is
the one current four cycles before ``RVALID`` rises. Each word belongs to one
result of the beam, the old or the new one, never a mix of the two. The
``I`` and ``Q`` words and the elements of a vector are separate reads, so a
vector that you read while the beam's next result is reported can hold words
of both results.
Element ``e`` of snapshot ``n`` of beam ``b`` is at
0x8000 + 0x2000 b + 0x80 n + 4 e, as a complex sample. Addresses of beams,
elements or snapshots beyond the build get ``SLVERR``.

Interrupts
~~~~~~~~~~

Every hardware event has an event cycle ``E``, given for each bit in the
table below. The event sets its ``INT_STAT`` bit so that the bit reads 1 from
cycle ``E + 2``, provided the bit's ``INT_STAT_EN`` is 1 in cycle ``E + 1``.
The status registers that record an event change in the same cycle
``E + 2`` (see Status registers). A W1C write clears its bits in the cycle in
which ``BVALID`` rises, and a bit that a hardware event sets in that same
cycle reads 1. An ``INT_FORCE`` write sets its bits in the cycle in which
``BVALID`` rises, provided their ``INT_STAT_EN`` bits are 1 in the cycle
before.

``irq`` is registered. It is 1 in cycle ``c + 1`` exactly when
``INT_STAT & INT_SIG_EN`` is nonzero in cycle ``c``. An event whose signal
enable is set therefore raises ``irq`` in cycle ``E + 3``, and a W1C write or
an ``INT_SIG_EN`` write that leaves no enabled bit set lowers ``irq`` in the
cycle after ``BVALID`` rises.

In the table, ``J`` is the judgement cycle of a command (Timed commands),
``t`` the tag of a sample and ``B`` the timestamp of a committed handover.
Cycles given as a value of ``now`` assume no timestamp load in between.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
     - Event cycle ``E``
   * - 0
     - ``LATE``
     - a command refused as late
     - ``J``
   * - 1
     - ``QFULL``
     - a command refused on a full queue
     - ``J``
   * - 2
     - ``CANCEL``
     - one or more queued commands cancelled by a timestamp load or a
       control-plane reset, or a command refused as stale
     - the load cycle, the second cycle of the control-plane reset, or
       ``J``
   * - 3
     - ``SWAP_REFUSED``
     - a swap refused because a shadow was not ready
     - ``J``
   * - 4
     - ``CMD_INVALID``
     - a command refused as invalid
     - ``J``
   * - 5
     - ``TS_LOADED``
     - the timestamp was loaded
     - the load cycle, the first in which ``now`` reads
       ``TS_LOAD + D_LOAD``
   * - 6
     - ``RX_SAT``
     - an element sample saturated in the ingest stage, or a beam output
       sample saturated in the combiner or the rotator
     - ingest: the cycle where ``now`` is ``t + 5``, in which the
       corrected sample is rounded to 16 bits. Output: the cycle where
       ``now`` is ``t + L_RX - 2``, in which the sample enters the beam
       output stage, whether or not a port presents it
   * - 7
     - ``TX_UNDERFLOW``
     - an enabled transmit port had no sample
     - a cycle in which ``s_tx_tready`` is high and ``s_tx_tvalid`` of a
       port enabled in ``TX_EN`` is low
   * - 8
     - ``TRAIN_SKIP``
     - a training window was skipped, dropped or discarded
     - correlator: the cycle in which it takes a request that it skips,
       the first cycle in which a dropped window is no longer open (the
       second cycle after its request was taken when ``T0`` was already
       too close), or the apply cycle ``T - A`` of a swap or NCO load of
       timestamp ``T`` that discards a window (Training correlator,
       Commands inside a window). Scheduler: the cycle in which it skips or
       drops a window
   * - 9
     - ``SLOT_CONFLICT``
     - two served masts share a training slot
     - correlator: the cycle in which it takes the refused request.
       Scheduler: the cycle before ``HO_STATUS`` first shows the beam as
       blocked
   * - 10
     - ``WEAK_TRAIN``
     - training was weak
     - the cycle in which the solver reports the result (``sol_valid``)
   * - 11
     - ``FALLBACK``
     - the solver fell back to the steering vector
     - the cycle in which the solver reports the result (``sol_valid``)
   * - 12
     - ``NAV_STALE``
     - navigation older than ``COAST_AGE``
     - the first cycle in which the held record's age exceeds
       ``COAST_AGE``, one cycle before ``geo_stale`` rises
   * - 13
     - ``NAV_ALARM``
     - navigation older than ``MAX_AGE``
     - the first cycle in which the held record's age exceeds ``MAX_AGE``,
       one cycle before ``geo_alarm`` rises
   * - 14
     - ``HO_DEFER``
     - a handover was deferred
     - the cycle in which the scheduler defers, one cycle before
       ``DEFER_CNT`` counts
   * - 15
     - ``NAV_REJECT``
     - a navigation record was rejected
     - the cycle after the record was taken, in which it is judged
   * - 16
     - ``HO_DONE``
     - a handover was committed
     - the cycle where ``now`` is ``B``
   * - 17
     - ``WEIGHTS_READY``
     - the generator marked a shadow ready
     - the generator's ready-marking cycle (see Coefficient generator,
       Runs)
   * - 18
     - ``DEFER_ALARM``
     - the handover deferral limit was reached
     - the cycle of the deferral that brings ``DEFER_CNT`` to
       ``DEFER_LIMIT``
   * - 19
     - ``VEL_ALARM``
     - the velocity changed sign in automatic mode
     - the ``geo_valid`` cycle that carries the negative velocity
   * - 20
     - ``SWAP_DONE``
     - a bank swap was applied
     - the apply cycle, where ``now`` is ``T - A``

Because the judgement of a software push takes place two cycles before
``BVALID`` rises while no other source requests, the bit of a refused push
reads 1 in the cycle in which its ``BVALID`` rises.

Status registers
~~~~~~~~~~~~~~~~

The registers below record events of the sequencer and the navigation
input. Each shows an event from cycle ``E + 2`` on, the same cycle in which
the event's ``INT_STAT`` bit would read 1.

.. list-table::
   :header-rows: 1

   * - Register
     - Event
     - Event cycle ``E``
   * - ``SEQ_STATUS`` 4:0
     - an insertion accepted from any source, an apply that removes
       entries, a cancel
     - ``J``, the apply cycle, the load cycle or the second cycle of the
       control-plane reset
   * - ``SEQ_STATUS`` 8, 11:9
     - the judgement of a software push
     - ``J``
   * - ``LAST_INS_NOW``, ``LAST_INS_T``
     - the judgement of a software push
     - ``J``
   * - ``LATE_TS``, ``LATE_CMD``
     - a command of any source refused as late
     - ``J``
   * - ``CANCEL_CNT``
     - one or more queued commands cancelled, or a command refused as stale
     - the load cycle, the second cycle of the control-plane reset, or
       ``J``
   * - ``NAV_STATUS.REJECT_CNT``
     - a navigation record rejected
     - the cycle after the record was taken

``SEQ_STATUS`` 4:0 in cycle ``c + 2`` therefore counts the entries held
after cycle ``c``: an insertion accepted in ``c`` is counted, and the entries
applied or cancelled in ``c`` are not.
The outcome of a software push (``SEQ_STATUS`` 8 and 11:9, ``LAST_INS_NOW``,
``LAST_INS_T``, and ``LATE_TS`` with ``LATE_CMD`` when it was late) is
therefore in place in the cycle in which its ``BVALID`` rises.
``SHADOW_STATE`` and ``BEAM_MAP`` show the beam state itself, from the cycle
after each change.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Hardware set and W1C clear of one status bit in one cycle
     - bit stays set
   * - ``INT_FORCE`` and hardware set of one bit in one cycle
     - bit set
   * - Counter clear and increment
     - counter 0
   * - Insertions from two sources
     - handover, then tracker, then software, one a cycle
   * - Insertion and apply in one cycle
     - both happen, an inserted entry is never applied in the cycle it is
       judged. An entry still counts as queued in its apply cycle, so with
       16 entries queued the insertion is refused as full
   * - Insertion and the cancel of a timestamp load in one cycle
     - the load cancels what was queued before that cycle. The insertion
       judged in the load cycle uses the new ``now`` and stays, unless it
       waited for the sequencer since before that cycle, which makes it
       stale
   * - Software push and a timestamp load
     - the push is planned in the cycle in which the sequencer first sees
       it, two cycles before ``BVALID`` rises when no other source
       requests. A load cycle after that cycle and at or before the
       judgement makes the push stale (``SLVERR``, ``SEQ_STATUS`` code 5)
   * - ``SHADOW_CTRL`` and a state change of the same beam
     - the write is judged on the state before the change
   * - ``SHADOW_CTRL.READY`` and a generator run that holds the beam's
       shadow (Coefficient generator, Runs)
     - the bit does not apply (``SLVERR``), the run goes on and marks the
       shadow ready
   * - ``SHADOW_CTRL.READY`` and a run of the same beam that would start in
       the next cycle
     - the bit applies, and the run does not start while the shadow is not
       free
   * - Coefficient or shift write and a generator run that holds the
       beam's shadow
     - the write does not apply (``SLVERR``)
   * - Coefficient write and a swap of the same beam
     - cannot meet, a swap needs a ready shadow and a write a free one
   * - AXI read and write of one register in one cycle
     - the read returns the old value
   * - Channel vector or weight read and a new result of the same beam
     - the word is that of the old result or of the new one, never a mix
   * - Two timed commands for one target at one timestamp
     - queue order, last NCO load and map win, swap masks ORed

Transmit path
-------------

The transmit path takes one sample per beam port and cycle from ``s_tx``,
routes the ports to physical beams through the inverse beam map, pre-rotates
each beam by its NCO, spreads the beams over the elements with the
coefficients of the same banks that the combiner uses, scales each beam by
the transmit gain of its bank, applies the per-element calibration and
presents one sample per element and cycle on ``m_elem``. The coefficients are
used as stored, because the banks already hold the conjugate weights.

A transmit sample is named by the cycle ``n`` in which it is presented on
``s_tx``, so ``now = n`` in that cycle. Every formula below works on integers,
``>>`` is an arithmetic shift (rounding toward minus infinity), and the I and
Q parts of a complex value are computed separately wherever a formula shows
one real expression.

Taking samples
~~~~~~~~~~~~~~

``s_tx_tready`` is the same on every port. It is high in cycle ``n`` exactly
when ``CTRL.TX_EN`` is 1 and the transmit path is not in reset (neither the
reset run that follows ``rst_n`` nor ``RESET.TX``). A change of ``TX_EN``
takes effect in the cycle in which ``BVALID`` of its write rises. In a cycle
with ``s_tx_tready`` high every port takes a sample, so the path never stalls
the modem.

The sample of port ``p`` in cycle ``n`` is

.. code-block:: text

   x_p[n] = s_tx_tdata[p]   when s_tx_tready and s_tx_tvalid[p] are high
   x_p[n] = 0               otherwise

A cycle with ``s_tx_tready`` low therefore enters the path as a zero sample
on every beam, and it produces no ``m_elem`` output.

Underflow
~~~~~~~~~

A port is enabled when its ``TX_EN`` bit of the beam map is set. In a cycle
``n`` with ``s_tx_tready`` high, an enabled port ``p < N_BEAM`` with
``s_tx_tvalid[p]`` low contributes zero and is an underflow. Any number of
underflows in one cycle form one ``TX_UNDERFLOW`` event, and
``INT_STAT.TX_UNDERFLOW`` reads 1 from cycle ``n + 2`` (when its status
enable is set). A port that is not enabled never underflows, and its samples
are taken and dropped. The map used is the one of tag ``n`` (see Timed
changes).

Inverse beam map
~~~~~~~~~~~~~~~~

The transmit map has, for each port ``p < N_BEAM``, a 2-bit physical beam
``TX_MAP[p]`` and an enable ``TX_EN[p]`` (bits 23:16 and 27:24 of the map
word). Physical beam ``b`` receives

.. code-block:: text

   v_b[n] = x_p[n]   for the port p with TX_EN[p] = 1 and TX_MAP[p] = b
   v_b[n] = 0        when no enabled port names b

A map command is refused unless its enabled transmit ports name distinct
beams below ``N_BEAM``, so at most one port feeds a beam. After ``rst_n`` the
transmit map is the identity with every port enabled.

Pre-rotation
~~~~~~~~~~~~

Each beam is rotated by its NCO phase 15 samples before the sample's own
tag, with ``phi`` and ``sincos`` exactly as in the receive path:

.. code-block:: text

   (C, S) = sincos(phi[b][n - 15])
   S'     = S        when BEAM_CFG.TX_CONJ of beam b is 0
   S'     = -S       when it is 1
   ui = (vi * C - vq * S' + 2^16) >> 17
   uq = (vq * C + vi * S' + 2^16) >> 17

With ``TX_CONJ`` at 0 the beam is rotated by ``+phi``, the inverse of the
receive derotation, and with ``TX_CONJ`` at 1 by ``-phi``. ``u`` is 18 bits
wide and lies in -65535 to 65536, so it never saturates. The first sample
that the path can take is presented at ``n = RST_LEN``, whose phase tag is
already 1, so no transmit sample uses a phase from before ``rst_n``.

An NCO load with timestamp ``T`` changes ``phi[T + 1]`` onwards, so the first
transmit sample rotated with the new frequency is the one presented at
``T + 16``. The phase stays continuous on transmit as on receive.

Spreading and transmit gain
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``c`` be the coefficients, and ``M`` and ``G`` the ``TX_MANT`` and
``TX_SHIFT`` of the bank that is the transmit bank of beam ``b`` at tag
``n`` (the same bank for every tap). For element ``e``:

.. code-block:: text

   p[b][e] = sum over k < N_TAP of  c[b][e][k] * u_b[n - k]
   s[b][e] = (p[b][e] * M + 2^(G-1)) >> G     for G > 0
   s[b][e] =  p[b][e] * M                     for G = 0
   z_e     = sat18(sum over b < N_BEAM of s[b][e])

The complex product is ``(ui + j uq)(ci + j cq)`` without conjugation, and
every sum is exact. ``M`` is unsigned (0 to 255), so ``M = 128`` with
``G = 7`` is unity, the reset value. ``sat18`` limits each part to -131072 to
131071. ``u_b[n - k]`` is the pre-rotated sample presented ``k`` cycles
earlier, and it is zero for a cycle in which no sample was taken.

At unity gain a coefficient of 1 passes the beam unchanged, so you normally
store coefficients with their fraction bits and set ``G`` to remove them.
For coefficients with 17 fraction bits and a gain of ``g`` (0.5 to about 2),
use ``G = 24`` and ``M = round(128 g)``.

Calibration and output
~~~~~~~~~~~~~~~~~~~~~~

Each element has an 18-bit complex calibration coefficient ``TX_CAL_I[e]``,
``TX_CAL_Q[e]`` with 16 fraction bits (65536 is unity and the reset value of
``TX_CAL_I``):

.. code-block:: text

   yi = zi * TX_CAL_I[e] - zq * TX_CAL_Q[e]
   yq = zi * TX_CAL_Q[e] + zq * TX_CAL_I[e]
   out_i = sat16((yi + 2^15) >> 16),  out_q = sat16((yq + 2^15) >> 16)

``sat16`` limits to -32768 to 32767. The sample presented at ``n`` leaves
every element port in cycle ``n + L_TX`` with ``m_elem_tvalid`` high, exactly
when ``s_tx_tready`` was high at ``n``. All elements are valid together.
``m_elem_tdata`` carries no meaning while ``m_elem_tvalid`` is low.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``L_TX``
     - 25
     - Transmit latency from ``s_tx`` to ``m_elem``, every build, also in
       ``CAP1.L_TX``
   * - Rotation lag
     - 15
     - The sample presented at ``n`` uses ``phi[n - 15]``

The latency does not change with swaps, NCO loads, map changes, handovers or
settings.

Timed changes
~~~~~~~~~~~~~

A bank swap or a map change with timestamp ``T`` lands on the transmit sample
presented at ``T``. From that sample on, the swapped beam uses the new bank's
coefficients for every tap (including the taps of samples presented before
``T``) and the new bank's transmit gain, and the new map decides both the
routing of the ports and which ports can underflow. Samples presented before
``T`` use the old bank and map throughout. A swap and a map change with one
timestamp switch on the same transmit sample, and each is in step with the
receive path, which switches on the element sample tagged ``T``.

``BEAM_CFG.TX_CONJ``, ``TX_CAL_I`` and ``TX_CAL_Q`` are static settings.
Samples presented in the cycle in which ``BVALID`` of their write rises, or
later, use the new value, and samples up to ``L_TX`` cycles older may use
either.

Transmit gain registers
~~~~~~~~~~~~~~~~~~~~~~~

The transmit gain of each bank (``TX_SHIFT`` and ``TX_MANT``) sits beside
the receive output shift in the beam's ``SHIFT0`` and ``SHIFT1`` (see
Per-beam registers), and follows the same shadow rule: writes reach only
the shadow of a beam in the free state, and any other write gets ``SLVERR``
and changes nothing.

Each field is written when the ``WSTRB`` bit of its byte is set, so you can
write the receive shift and the transmit gain together or separately. The
coefficient generator writes all three fields of the shadow at once before it
marks the shadow ready. Reads always return the stored values of both banks.

Resets
~~~~~~

``rst_n`` drops ``s_tx_tready`` and ``m_elem_tvalid``, and the transmit path
then runs its reset for ``RST_LEN`` cycles, as the receive path does.
``RESET.TX`` clears the transmit pipeline only. It keeps the registers, the
coefficients, the shared beam state (master selects, shadow states, beam map)
and the NCOs, so the receive path and the sequencer go on undisturbed, and
after the reset both paths use the same bank and map again at once.

For a transmit reset whose first cycle is ``c``, ``s_tx_tready`` is low in
cycles ``c`` to ``c + RST_LEN - 1``. The ``m_elem`` sample already in the
output register still leaves in cycle ``c``, and no ``m_elem`` sample appears
in cycles ``c + 1`` to ``c + RST_LEN + L_TX - 1``. Samples presented from cycle
``c + RST_LEN`` on produce output as if every sample presented before were
zero. Clearing ``TX_EN`` drops ``s_tx_tready`` but lets the samples already
taken leave.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Swap of a beam and a map change with one timestamp
     - both land on the transmit sample presented at that timestamp
   * - ``RESET.TX`` during a swap, NCO load or map change
     - the change lands in the beam state as timed, and the transmit
       samples presented after the reset use it
   * - Write of ``SHIFT0`` or ``SHIFT1`` while the generator writes the
       same shadow
     - cannot meet, the generator writes a free shadow and software writes
       to it are refused meanwhile
   * - Underflow on several ports in one cycle
     - one ``TX_UNDERFLOW`` event

Training correlator
-------------------

The training correlator measures each beam on the training sequence that the
mast sends twice per frame. It has one lane per physical beam. A lane takes a
training window, correlates the beam's derotated output against the beam's
training slot at 16 lags, correlates every element at the tracked lag through
the beam's own Lagrange taps to give the channel vector ``h``, captures 64
filtered snapshots for the solver, and measures the phase of both sequences
and the residual frequency between them. The results stay in registers until
the lane's next window replaces them.

Training slots
~~~~~~~~~~~~~~

The training RAM holds four slots of 256 complex samples. You write and read
them through the window at 0x2000, one sample per word:

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - 0x2000 + 0x400 s + 4 k
     - slot ``s`` (0 to 3), sample ``k`` (0 to 255): bits 15:0 ``I``, 31:16
       ``Q``, two's complement

``WSTRB`` is honoured, so a write replaces only the strobed bytes (the
correlator reads the word, merges the bytes and writes it back). The
contents are kept by every reset, ``rst_n`` included, and are unknown after
power-up. A window reads sample ``k`` of its slot as ``s[k]`` for
``0 <= k < LEN`` and uses ``s[k] = 0`` for every other ``k``.

A lane reads its slot for ``LEN`` consecutive cycles in each sequence, and
these reads have priority. A register access that meets them waits, so an
access to a slot in use takes at most ``LEN + 4`` cycles longer than one to
an idle slot. Do not write a slot while a window uses it. A write between
the two sequences of a window changes the reference of the second sequence.

Windows
~~~~~~~

A window is requested for a physical beam ``b`` with a start tag ``T0``, a
slot and optionally a new tracked lag. In manual mode (``CTRL.AUTO`` 0) the
window timer below makes the requests, and in automatic mode the handover
scheduler does. When the request is taken, the lane latches:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value for the window
   * - ``L``
     - ``TRAIN_CFG.LEN`` of the beam (1 to 256)
   * - ``D``
     - ``max(TRAIN_CFG.STRIDE, 4)``, the snapshot stride
   * - ``SP``
     - ``max(TRAIN_SPACING, L + 64)``, the spacing of the second sequence
   * - ``lag``
     - the tracked lag (the request's lag when it sets one)
   * - ``Lt[e][j]``
     - the beam's Lagrange taps for element ``e`` and tap ``j``, Q2.16
   * - slot
     - the request's slot

The taps come from the correlator's own copy (see Coefficient generator,
Lagrange taps (bit-exact)). The copy takes each tap at the end of the cycle
in which the generator sends it, so a tap sent in the cycle in which a window
is taken is not used by that window.

Settings written later apply to the next window. A request that sets a lag
loads the tracked lag when it is taken, even if the window is dropped later.
The register block refuses (``SLVERR``, no change) a ``TRAIN_CFG`` write that
would leave ``LEN`` at 0 or above 256, or ``STRIDE`` below 4, so ``D`` is
``STRIDE`` in practice. A request is judged in the cycle it is taken, in this
order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - ``RESET.CTL`` running
     - the request is not taken (``treq_ready`` low)
   * - the beam's lane has a window open, or ``TRAIN_STAT.BUSY`` is set
     - skipped, ``INT_STAT.TRAIN_SKIP`` set
   * - another lane's open window holds the same slot
     - refused, ``INT_STAT.SLOT_CONFLICT`` set
   * - otherwise
     - taken, ``BUSY`` set

A window is open from the cycle after it is taken until its last result is
reported. It holds its slot until the last sample of its second sequence has
been read, through the cycle where ``now`` is ``T0 + SP + L + 43``, and
another lane's request for the slot is taken from ``T0 + SP + L + 44`` (no
timestamp load in between). A window whose first sample is no longer ahead,
because ``T0`` was less than ``now + 4`` when it was taken or because a
timestamp load moved the tags past it, is dropped in the cycle after it is
taken (or when the tags pass it) and counts as skipped. After such a drop
``TRAIN_SKIP`` reads 1 four cycles after the request was taken, and after a
judged skip or refusal its bit reads 1 two cycles after (see Interrupts).
Two skips in one cycle give one event.

``BUSY`` (``train_busy``) stays set from the window until the beam's result
has been used: after the window's ``res_valid``, it clears when a swap of
the beam is applied or when the beam's shadow goes from ready to free
(``SHADOW_CTRL.DISCARD``, a discard by the scheduler). It also clears when
the window is dropped, when it is discarded before its ``res_valid`` (see
Commands inside a window) and on ``RESET.CTL``.

Tags and samples
^^^^^^^^^^^^^^^^

``x_e[t]`` is the aligned element sample of tag ``t`` as in Element ingest,
and ``r_b[t]`` is the rotator output of physical beam ``b`` for tag ``t`` (the
sample before the beam map). A sample counts as zero when it is invalid. A
lane keeps running through a receive reset and uses zeros for the samples
that the reset clears. For a receive reset whose first cycle is ``c`` these
are the beam samples presented from ``c - 25`` and the element samples
presented from ``c - 6``, both through ``c + RST_LEN - 1``. The element rule
holds for the channel vector and the snapshots alike, so a snapshot row
whose tag was presented from ``c + N_TAP - 7`` to ``c + RST_LEN - 1`` is
zero (from ``c - 6`` at ``N_TAP`` 1 and from ``c - 4`` at ``N_TAP`` 3), and a
row whose taps straddle either end of that range is zero in the taps inside
it.

Tags are counted from ``T0``, sample by sample, so a timestamp load during
an open window does not move it: the second sequence starts ``SP`` samples
after the first whatever the tags do. A load only decides whether an armed
window's first sample is still ahead. While a load is pending, and until its
new tags reach the correlator, an armed window is not judged passed, so a
window requested in the new time base before a backward load waits for its
tag.

A window uses these tags:

.. list-table::
   :header-rows: 1

   * - Use
     - Tags
   * - beam correlation, first sequence
     - ``r_b`` at ``T0`` to ``T0 + L + 14``
   * - beam correlation, second sequence
     - ``r_b`` at ``T0 + SP`` to ``T0 + SP + L + 14``
   * - channel vector
     - ``x_e`` at ``T0 + lag - N_TAP + 1`` to ``T0 + lag + L - 1``
   * - snapshots
     - ``x_e`` at ``T0 + n D - j`` for ``n < 64`` and ``j < N_TAP``
   * - reference phase
     - the NCO phase of tag ``T0 + p`` (``p`` the first sequence's peak)

Commands inside a window
^^^^^^^^^^^^^^^^^^^^^^^^

The measurement interval of a window of beam ``b`` runs from tag
``I0 = T0`` to tag ``I1 = T0 + SP + L + 14``, the first and the last tag of
its beam correlation. A bank swap whose mask includes ``b``, or an NCO load
of beam ``b``, with a timestamp ``T`` in ``I0 <= T <= I1`` changes the beam
during the measurement. A beam-map change never counts, because it does not
change the physical beam.

An interval is known to the sequencer and the tracker from cycle ``c + 6``,
where ``c`` is the cycle in which the correlator took the window, until the
window closes. A window that is dropped is never known. No interval is known
in the load cycle of a timestamp load, and the interval of a window taken
before that load cycle is not known again, although the lane still counts
the window's samples to its end. A window taken in the load cycle or later
is known as usual.

Immediate swaps and the tracker's loads stay out of every known interval.
The sequencer gives an immediate swap the first tag after the interval (see
Timed commands), and the tracker computes and posts its load for that tag
(see Doppler tracker, NCO loads). A command with a timestamp, from software
or timed on a frame boundary by the scheduler, is never moved. It applies
on its sample, and the lane discards the window instead.

A window is discarded when a swap or an NCO load of its beam with timestamp
``T`` applies (in cycle ``T - A``) and ``T`` lies in the window's interval
as known in cycle ``T - A - 1``, in which the sequencer finds the entry due.
The discard takes place in the apply cycle ``T - A``:

.. list-table::
   :header-rows: 1

   * - Item
     - Outcome of the discard
   * - ``INT_STAT.TRAIN_SKIP``
     - set with event cycle ``T - A``, so it reads 1 from ``T - A + 2``
   * - ``res_valid``, ``meas_valid``
     - neither is reported for the window from cycle ``T - A + 1`` on. One
       that was reported by ``T - A`` stands
   * - ``BUSY``
     - clears in cycle ``T - A + 1`` when the window's ``res_valid`` was not
       reported by ``T - A``. Otherwise it clears by its usual rule, once the
       solver's result for the window has been used
   * - results
     - the lane still runs the window to its end, so the result registers,
       the snapshot rows and the tracked lag change in their usual cycles
       and the window closes as usual. No result keeps its old value, and
       the values are those of the changed beam
   * - later commands
     - a window is discarded once, and further commands inside its
       interval add no event

A command that applies before its window's interval is known is not seen,
and the window is measured with the change. A command judged before the
interval is known is not moved. Neither can happen for a window taken at
least 26 cycles before its ``T0``. The scheduler takes every window at least
31 cycles ahead (see Handover scheduler, Training windows). In manual mode
keep ``TRAIN_OFFSET`` at ``28 + N_BEAM`` or more.

The interval must lie inside its frame, after the frame's boundary ``B`` and
before the next one, so that a command timed on a boundary (the handover's
beam map and swaps) never meets it:

.. code-block:: text

   1 <= T0 - B   and   T0 - B + SP + L + 14 <= FRAME_LEN - 1

``T0 - B`` is ``TRAIN_OFFSET`` in manual mode and
``TRAIN_OFFSET + ((geo_delay + 128) >> 8) - 8`` in automatic mode, so in
automatic mode the rule must hold over the whole range of ``geo_delay``
that the predictor gives during a mast pass. The 15 tags beyond ``L`` are
the 16-lag search. The tracker checks each load against the intervals known
3 cycles after its event, so its loads stay out of a window's interval when
the window is taken at least ``max(LOAD_OFFSET, 256) + 3`` cycles before
its ``T0``. The scheduler and the manual timer take every window
within 64 cycles after ``B``, so the tracker's loads stay out of every
interval when also

.. code-block:: text

   T0 - B >= max(LOAD_OFFSET, 256) + 67

When the registers break these rules, the block still follows the rules
above. A swap or a load that lands inside an interval, for example the
handover's swap on a boundary inside the interval, or a tracker load
planned before the window was known, applies on time and the window is
discarded.

Beam correlation and peak
~~~~~~~~~~~~~~~~~~~~~~~~~

For each sequence ``q`` (1 or 2) with start ``Tq`` (``T1 = T0``, ``T2 = T0 + SP``)
and each lag ``l`` from 0 to 15:

.. code-block:: text

   C[l] = sum over k < L of  r_b[Tq + l + k] * conj(s[k])
   ci = sum (ri si + rq sq),   cq = sum (rq si - ri sq)     exact

The peak test works on a block-scaled copy. With ``ones(v) = v`` for
``v >= 0`` and ``-v - 1`` for ``v < 0``:

.. code-block:: text

   M    = OR over l of ( ones(ci[l]) | ones(cq[l]) )
   B    = bit length of M (0 when M = 0)
   S    = max(B - 17, 0)
   a[l] = ci[l] >> S,  b[l] = cq[l] >> S                arithmetic shift
   P[l] = a[l]^2 + b[l]^2
   p    = the smallest l with P[l] = max over l of P[l]
   Psum = sum over l of P[l]

The first sequence's peak ``p`` is reported as ``TRAIN_STAT.PEAK``. It passes
its detection test when

.. code-block:: text

   P[p] > 0  and  256 * P[p] >= PEAK_THRESH * Psum

that is, when the peak is at least ``PEAK_THRESH / 16`` times the mean over
the 16 lags. ``TRAIN_STAT.DETECT`` shows the outcome, and only a detected
peak moves the tracked lag (``TRAIN_STAT.LAG``) to ``p``. The second
sequence has no detection test and does not move the lag.

Phases and residual frequency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``PHI_MEAS`` holds ``phi_meas1`` in bits 15:0 and ``phi_meas2`` in bits 31:16.
``phi_meas1`` is the angle of ``(a[p], b[p])`` of the first sequence and
``phi_meas2`` the angle of ``(a[p], b[p])`` of the second sequence, with its
own scale ``S`` but the first sequence's ``p``. Angles are in turns times
2^16, modulo 2^16. Each is within 1 of ``round(atan2(b, a) * 2^16 / 2 pi)``
modulo 2^16, and is 0 when ``a`` and ``b`` are both zero.

``THETA_REF`` is ``phi_b[T0 + p]``, the 32-bit NCO phase that derotated the
beam sample of tag ``T0 + p``. The reference sample of the window is
therefore the first sample of the first sequence at the peak lag.

``RESID_FREQ`` is the phase advance between the sequences per sample, in
frequency-word units (fs / 2^32), computed with the shared reciprocal:

.. code-block:: text

   delta = ((phi_meas2 - phi_meas1 + 2^15) mod 2^16) - 2^15
   E     = bit length of SP
   N     = SP << (24 - E)  when E <= 24,  SP >> (E - 24)  otherwise
   R     = floor(2^47 / N)
   RESID_FREQ = (delta * R + 2^(E + 6)) >> (E + 7)       arithmetic shift

It approximates ``delta * 2^16 / SP`` within 3 and is unambiguous for
residuals below ``fs / (2 SP)`` (25 kHz at the reset spacing of 8000).

Channel vector
~~~~~~~~~~~~~~

The channel vector is correlated from the same Lagrange-filtered element
signals that form the snapshots, so ``h`` and the covariance see the same
filter. With the taps ``Lt`` latched at the window:

.. code-block:: text

   G[e][m] = sum over k < L of  x_e[T0 + m + k] * conj(s[k])       exact
   V[e]    = sum over j < N_TAP of  Lt[e][j] * G[e][lag - j]          exact

so ``V[e] / 2^16 = sum over k of xf_e[T0 + lag + k] * conj(s[k])`` with
``xf_e[t] = sum over j of Lt[e][j] x_e[t - j] / 2^16``, the filtered element
signal at the scale of the element samples. ``h`` has a 24-bit mantissa per
part and one exponent per beam:

.. code-block:: text

   B     = bit length of ( OR over e of ones(Re V[e]) | ones(Im V[e]) )
   S     = B - 23                              may be negative
   m     = V * 2^-S                            for S <= 0, exact
   m     = (V + 2^(S-1)) >> S                  for S > 0
   h_mant = m limited to -2^23 .. 2^23 - 1     each part
   h_exp  = S - 16

so ``h[e] = h_mant[e] * 2^h_exp``. ``TRAIN_STAT.H_EXP`` shows ``h_exp`` as
8-bit two's complement (-39 when every ``V`` is zero). You read the
mantissas at 0x3000 + 0x100 b + 8 e (``I``) and + 4 (``Q``), sign-extended to
32 bits, in the window of channel vectors and weights that the adaptive
register block serves.

Snapshots and energies
~~~~~~~~~~~~~~~~~~~~~~

Snapshot ``n`` (0 to 63) is taken at tag ``t_n = T0 + n D``. Its element ``e``
is the filtered sample, rounded to 16 bits:

.. code-block:: text

   yi = sat16((sum over j of Lt[e][j] * xi_e[t_n - j] + 2^15) >> 16)
   yq = sat16((sum over j of Lt[e][j] * xq_e[t_n - j] + 2^15) >> 16)

``sat16`` limits to -32768 to 32767. The energies that the solver uses are

.. code-block:: text

   snap_energy = sum over n < 64, e < N_ELEM of  yi^2 + yq^2
   e_ref       = L * sum over k < L of  si[k]^2 + sq[k]^2

You read snapshot element ``e`` of snapshot ``n`` of beam ``b`` at
0x8000 + 0x2000 b + 0x80 n + 4 e, with ``I`` in bits 15:0 and ``Q`` in bits
31:16. A write to this window returns ``SLVERR`` and changes nothing, and so
does any access with ``b >= N_BEAM`` or ``e >= N_ELEM``. The snapshot RAM of
a beam is written by its lane (one row per snapshot) and read by the solver,
and both have priority over a register read. A read waits while the lane
writes or the solver reads that beam's RAM, so it is delayed by at most two
cycles plus the length of the solver's run of consecutive reads of the beam.
A read during a window returns the row as last written, old or new.

Results and their timing
~~~~~~~~~~~~~~~~~~~~~~~~

Results are reported on two events, one cycle each. Each result register
changes when its own part of the work ends, and ``res_valid`` follows the
last part of the first sequence: the peak, ``DETECT``, the tracked lag,
``THETA_REF``, ``phi_meas1``, ``h``, ``H_EXP``, ``e_ref`` and
``snap_energy``. ``phi_meas2`` and ``RESID_FREQ`` are complete with
``meas_valid``.

.. list-table::
   :header-rows: 1

   * - Event
     - Meaning
     - Cycle (value of ``now``, no timestamp load in between)
   * - ``res_valid``
     - every result of the first sequence and the snapshots are complete
     - the latest of ``T0 + lag + L + 2 N_ELEM + 23`` (channel vector),
       ``T0 + L + 89`` (peak and phase) and ``T0 + 63 D + 21`` (last
       snapshot)
   * - ``meas_valid``
     - both phases and the residual frequency are complete
     - ``T0 + SP + L + 92``

Each event of one kind is reported in its own cycle. When several lanes
finish in the same cycle the lowest beam goes first and the others follow
one cycle apart. A discarded window reports neither event from the cycle
after its discard on, and a report of another lane that waits behind it
goes out as if the discarded one had not been there (see Commands inside a
window). The last element sample of the channel vector (tag
``T0 + lag + L - 1``) reaches the correlator when ``now`` is
``T0 + lag + L + 6``, and the last beam sample (tag ``T0 + L + 14``) when
``now`` is ``T0 + L + 40``. The work after them takes ``2 N_ELEM + 17`` and
49 cycles, so 49 cycles at 16 elements and 81 at 32. ``res_valid`` waits for
the last snapshot when ``63 D`` is longer.

After ``rst_n`` every result reads 0 and the tracked lag is 0. A write to
``TRAIN_CFG`` that strobes the ``LAG`` field sets the tracked lag at once, and
a window's detected peak can move it later. ``RESET.CTL`` closes every window
without reporting it, clears ``BUSY`` and loads each tracked lag from
``TRAIN_CFG.LAG``. Results of earlier windows keep their values, and so do
the training slots and the snapshot RAMs.

Manual window timer
~~~~~~~~~~~~~~~~~~~

While ``CTRL.AUTO`` is 0, every beam with ``TRAIN_CFG.EN`` asks for one
window per frame. At a frame boundary ``B`` (the cycle after it, when the time
base's ``frame_boundary`` is high and ``frame_last`` is ``B``) the timer notes
a request for each such beam, with

.. code-block:: text

   T0   = B + TRAIN_OFFSET[b]          TRAIN_OFFSET unsigned
   slot = BEAM_CFG.TRAIN_SLOT[b]

and no lag load. For the boundary of a ``frame_sync`` that starts a
timestamp load, ``B`` is ``TS_LOAD``. The timer presents the requests one per
cycle, lowest beam first. The first is presented in the cycle where ``now``
is ``B + 3``, and each is held until it is taken. Keep ``TRAIN_OFFSET`` at 10
or more, so that every beam's window is still ahead when its request is
taken.

A new boundary ``B'`` is noted in cycle ``B' + 1``. The request presented in
that cycle is still taken, the requests not yet presented are replaced, and
the first request of ``B'`` is presented at ``B' + 3``. A change to
``CTRL.AUTO`` or ``RESET.CTL`` drops every waiting request.

Interrupt events
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``INT_STAT`` bit
     - Set by the correlator when
   * - 8 ``TRAIN_SKIP``
     - a window is skipped, dropped or discarded
   * - 9 ``SLOT_CONFLICT``
     - a window is refused because its slot is held by another lane

RAM mapping
~~~~~~~~~~~

The RAM wrappers keep arrays of 4,096 bits or fewer in flip-flops and map
larger ones to ASAP7 macros, tiled in width and depth. The read data appears
in the cycle after the read and holds until the next read.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
   * - single port
     - up to 64
     - ``fakeram7_64x256``
   * - single port
     - 65 to 128
     - ``fakeram7_128x64``
   * - single port
     - 129 to 256, width up to 32
     - ``fakeram7_256x32``
   * - single port
     - 129 to 256, wider
     - ``fakeram_256x128``
   * - single port
     - over 256
     - ``fakeram7_2048x39``
   * - 1R1W
     - up to 32
     - ``fakeregfile_32x46``
   * - 1R1W
     - 33 to 64
     - ``fakeregfile_64x64``
   * - 1R1W
     - over 64
     - ``fakeregfile_128x64``

A single-port write leaves the read data unchanged. A 1R1W read of the
address written in the same cycle returns the old word. The correlator uses
one ``fakeram7_256x32`` per training slot and, per beam, a 64-row snapshot
RAM of ``32 N_ELEM`` bits (two ``fakeram7_64x256`` at 16 elements, one at 4
to 8 elements, four at 32).

Weight solver
-------------

The weight solver turns each beam's training result into MVDR weights. When
the correlator reports that a beam's snapshots, channel vector and energies
are complete, the solver forms the loaded sample covariance from the 64
snapshots, solves for the weights that pass the channel vector with unit gain
and minimize the output power, and reports them with a shared exponent. When
the training is weak or the solution cannot be represented, it reports a
fallback instead, and the coefficient generator then uses the steering vector.

Up to ``N_BEAM`` beams are solved at once. A beam's result is reported once
for each training result of that beam.

A finished result is kept apart from the current one until the coefficient
generator is not reading the beam's weights. The weights, ``W_EXP``, ``WEAK``
and ``FALLBACK`` of the beam then become current together, and the result is
reported (``sol_valid``) in the cycle in which they do. A re-steer or a
register read that meets a new result therefore sees the old result or the
new one, never a mix.

Arithmetic
~~~~~~~~~~

Snapshot ``n`` (0 to 63) of a beam is the complex vector ``x_n`` of the
snapshot RAM row ``n``, with element ``e`` in-phase in bits 15:0 and
quadrature in bits 31:16, both two's complement integers. The channel vector
is ``h_e = (hI_e + j hQ_e) * 2^H_EXP``, where ``hI_e`` and ``hQ_e`` are the
24-bit two's complement mantissas of the channel vector window and
``TRAIN_STAT.H_EXP`` is signed. ``E`` is the snapshot energy and ``E_ref`` the
reference energy that the correlator reports with the same result, both
unsigned integers in snapshot units. The solver computes

.. code-block:: text

   R   = (1/64) * sum over n of x_n x_n^H
   d   = (LOAD / 2^12) * (E / 64) / N_ELEM
   u   = (R + d I)^-1 h
   q   = h^H u
   w   = u / q

``E`` is the sum of ``|x_n,e|^2`` over every snapshot and element, so
``E / 64`` is the trace of ``R``. The weights satisfy ``w^H h = 1``.

Training is weak when ``q < (Q_THRESH / 2^16) * E_ref``. The solver falls
back, and reports no weights, in these cases:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
     - ``WEAK``
   * - weak training
     - ``q < (Q_THRESH / 2^16) * E_ref``
     - 1
   * - non-positive ``q``
     - ``q = 0``, which happens when every channel vector mantissa is 0,
       and the threshold is 0
     - 0
   * - exponent range
     - ``E = 0``, a zero diagonal of the loaded triangle (possible only with
       ``LOAD = 0``), an intermediate vector that overflows its bound
       (possible only with ``LOAD = 0``), or ``W_EXP`` outside -128 to 127
     - 0

Because ``R + d I`` is positive definite whenever ``d > 0``, ``q`` is never
negative. Weakness is judged first, so a weak and unrepresentable result
reports ``WEAK`` = 1, and a zero channel vector with a positive threshold is
weak. The non-positive cause is therefore seen only with ``Q_THRESH`` or
``E_ref`` at 0. The weak test compares the solver's own value of ``q``,
which carries the error bound given below, exactly against
``Q_THRESH * E_ref``, so a case whose true ``q`` lies within that bound of
the threshold may go either way.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Format
     - Meaning
   * - ``LOAD``
     - 15:0
     - unsigned, 12 fraction bits
     - diagonal loading relative to the mean element power, reset value
       0x0010 (1/256)
   * - ``Q_THRESH``
     - 15:0
     - unsigned, 16 fraction bits
     - weak threshold relative to ``E_ref``, reset value 0x1000 (1/16)

The solver samples both settings when it takes a beam's result. A change
while a beam is being solved takes effect for that beam's next result.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Meaning
   * - ``TRAIN_STAT``
     - 9 ``WEAK``
     - the last result of the beam was weak
   * - ``TRAIN_STAT``
     - 10 ``FALLBACK``
     - the last result of the beam fell back to the steering vector
   * - ``TRAIN_STAT``
     - 31:24 ``W_EXP``
     - signed shared exponent of the beam's weights
   * - weights window
     - 0x3400 + 0x100 b + 8 e, 0x3404 + 0x100 b + 8 e
     - in-phase and quadrature mantissa of weight ``e`` of beam ``b``,
       sign-extended from 24 bits

Weight ``e`` of beam ``b`` is ``w_e = (wI_e + j wQ_e) * 2^W_EXP``. For an
adaptive result the largest of every ``|wI_e|`` and ``|wQ_e|`` lies between
2^20 and 2^22, so no mantissa reaches the 24-bit limits. On a fallback every
mantissa and ``W_EXP`` read 0. ``WEAK``, ``FALLBACK``, ``W_EXP`` and the
weights of a beam change together, in the cycle the result is reported, and
hold until the beam's next result. After ``rst_n`` they read 0.

Because ``W_EXP`` holds 8 bits, weights whose largest part is below about
2^-108 or above 2^149 cannot be represented. A channel exponent near its
upper limit (``H_EXP`` = 127 with full-scale mantissas) therefore falls back,
while the lower limit (``H_EXP`` = -128) still gives adaptive weights.

Each result with ``WEAK`` = 1 raises the ``WEAK_TRAIN`` event, and each
fallback raises the ``FALLBACK`` event, so a weak result raises both.

Accuracy
~~~~~~~~

The solver works in block floating point with 24-bit mantissas. The
snapshots and the loaded triangle of a beam share one exponent, chosen from
``E`` and ``LOAD`` so that no triangle entry can overflow. The intermediate
vectors of the two triangular solves carry one exponent per element, and the
weights share one exponent again. The solver is designed for a relative
weight error

.. code-block:: text

   || w_solver - w_ref || / || w_ref ||  <=  2^-10

against a float64 evaluation of the formulas above on the same snapshots,
channel vector, ``LOAD`` and ``N_ELEM``, for ``LOAD`` from its reset value
2^-8 up and a mast at an element SNR of 20 dB or less, the envelope of the
SINR requirement. The same bound holds for ``q``. Below 2^-8 the error grows
as the loading falls, because the triangle's condition number grows: at
2^-12 (register value 1), 32 elements and three 31 dB interferers it reaches
2^-9.7. With ``LOAD`` = 0 the covariance must be full rank, the bound does
not hold, and an ill-conditioned covariance falls back for the exponent
range.

A strong, clean mast, whose channel vector lies along the largest
eigenvector of ``R``, is the exception. The precision of the intermediate
vectors then depends on how far the loading bounds their size, and the
relative weight error stays within 2^-5 at every size up to 32 elements. At
``LOAD`` 2^-8, a mast of amplitude 20,000 per element with noise of 30 rms
gave errors up to 2^-9.8 at 4 elements, 2^-7.4 to 2^-7.7 at 16, and 2^-6.2
to 2^-5.8 at 23 and 32 elements (the last two measured by the solver
testbench). With one to three 30 dB interferers added the errors reached
2^-7.4. In the cases measured at 4 and 16 elements the output SINR stayed
within 0.01 dB of the float64 MVDR on the same snapshots and loading.

The solver's own testbench measured relative errors from 2^-18.8 to 2^-10.7
with ``LOAD`` at its reset value, over random covariances at 4, 8, 16, 23 and
32 elements, a dead element, a saturating 40 dB interferer and three 30 dB
interferers. The largest errors come from the 24-bit triangle at 32 elements
with three 30 dB interferers.

The bound keeps the output SINR within 0.5 dB of the float64 MVDR. A weight
error ``dw`` leaks an interferer of power ``P_i`` into the output with the
power ``|dw^H a_i|^2 P_i``, where ``a_i`` is the interferer's array response,
against a noise output of about ``||w||^2 sigma^2``. With ``||dw|| <= 2^-10
||w||`` and ``|a_i|^2 = N_ELEM`` the leak is at most ``N_ELEM * INR * 2^-20``
of the noise output, which is 0.13 dB at 32 elements and 30 dB total INR.

Latency
~~~~~~~

The triangle of a beam is built in steps of ``P`` cycles on ``E`` cell
engines. A beam joins at the first step boundary after its snapshot row 0 has
been fetched, and it needs ``64 + 2 (N_ELEM - 1)`` steps. The solves and the
normalization follow. The time from ``res_valid`` to ``sol_valid`` therefore
varies by up to one step with the phase of the arrival. The figures below
were measured with results that arrive in consecutive cycles, and count from
the first ``res_valid`` to the last ``sol_valid``.

.. list-table::
   :header-rows: 1

   * - ``N_ELEM``
     - ``E``
     - ``P`` (``N_BEAM`` = 4)
     - One beam, cycles
     - Four beams, cycles
   * - 4
     - 1
     - 57
     - 4,343
     - 4,382
   * - 16
     - 8
     - 68
     - 7,247
     - 7,764
   * - 23
     - 32
     - 57
     -
     - 7,558
   * - 32
     - 32
     - 68
     - 9,913
     - 10,380

``E`` is the smallest power of two not below ``N_ELEM (N_ELEM + 1) / 34``, so
that each engine holds about 17 cells of every beam's triangle, and
``P`` is the larger of 57 and ``N_BEAM`` times the cells per engine. The
solver's share of the 12,800-cycle budget from the last training sample to
ready weights is 10,500 cycles, which the four measured sizes meet.

The figures count to the report of a result that the generator does not
hold. A result that finishes while the generator reads the beam's weights is
reported two cycles after the generator's hold of the beam ends.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a training result of a beam whose previous result is still being
       solved
     - ignored (the correlator never sends one)
   * - a training result during a control-plane soft reset
     - dropped, no result is reported for it
   * - results of several beams ready in one cycle
     - reported one per cycle, in an order that is free
   * - a result finishes while the generator reads the beam's weights
     - reported whole after the generator's last weight read of the beam

Soft reset
~~~~~~~~~~

A control-plane soft reset clears every queued and running solve and every
finished result that waits for the generator, and no result is reported for
them. It also discards every operation in flight in the solver's pipelines,
so no result of a cleared solve is written after the reset. ``TRAIN_STAT``
and the weights window keep the last reported result. A training result that
arrives during the reset is dropped.

Reciprocal unit
~~~~~~~~~~~~~~~

The solver, the correlator and the geometry predictor share one reciprocal
primitive, ``lsbf_recip``, with a parameter ``W`` (24 in the solver). It
takes one input per cycle and returns ``floor(2^(2W-1) / v)`` for every
input ``v`` from 2^(W-1) to 2^W - 1, a value from 2^(W-1) + 1 to 2^W, exactly
``LATENCY = W + 1`` cycles later (25 cycles at ``W`` = 24). Other inputs
give an unspecified value. Only the valid bits are reset.

Coefficient generator
---------------------

The coefficient generator turns each beam's weights and direction into the
``N_ELEM x N_TAP`` coefficients of a shadow bank. It forms the steering
vector and the fractional delay of every element from the beam's direction
cosines, builds Lagrange interpolation taps for those delays, multiplies them
by the weights, rotates the result to keep the beam's output phase, and
normalizes it to the 18-bit coefficient range. It then writes the beam's
shadow bank, the bank's receive shift and transmit gain, and marks the shadow
ready. A bank swap, queued by you or by the handover scheduler, makes the new
coefficients active.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Fields
     - Reset
     - Meaning
   * - ``DIR``
     - beam 0x24
     - 15:0 ``U``, 31:16 ``V``
     - 0
     - direction cosines of the beam in the array frame, signed Q1.14
   * - ``CARRIER``
     - beam 0x28
     - 15:0
     - 0x4000
     - carrier over the reference frequency ``fc / f_ref``, unsigned Q2.14
   * - ``TRAIN_CFG``
     - beam 0x20
     - 25 ``STEER``
     - 0
     - use the steering vector instead of the solver's weights
   * - ``TRAIN_CTRL``
     - beam 0x2C
     - 0 ``RESTEER``
     - 0
     - write 1 to request a re-steer of the beam, reads 0
   * - ``POS``
     - element 0x24
     - 15:0 ``X``, 31:16 ``Y``
     - ``X = 2048 e - 1024 (N_ELEM - 1)``, ``Y = 0``
     - element position in reference wavelengths, signed Q4.12. The reset
       value places a line of elements half a wavelength apart, centred on
       the origin.
   * - ``FS_REF``
     - global 0xAC
     - 23:0
     - 0x03A83B
     - sample rate over the reference frequency ``fs / f_ref``, unsigned
       Q0.24 (400 MHz at 28 GHz)
   * - ``TX_LEVEL``
     - global 0xA8
     - 15:0
     - 0x4000
     - per-element transmit gain, unsigned Q2.14
   * - ``SHIFT0``, ``SHIFT1``
     - beam 0x10, 0x14
     - ``TX_SHIFT``, ``TX_MANT``
     - see Per-beam registers
     - transmit gain of the bank, written by the generator with the receive
       shift
   * - ``INT_STAT``
     - global 0x20
     - 17 ``WEIGHTS_READY``
     - 0
     - set each time the generator marks a shadow ready

A beam in automatic mode takes its direction cosines and carrier ratio from
the geometry predictor instead of ``DIR`` and ``CARRIER``, and its re-steer
requests from the handover scheduler. The generator samples the direction,
carrier ratio and ``STEER`` of a beam once, when it starts a run for it.
``POS``, ``FS_REF`` and ``TX_LEVEL`` are static settings. Change them only
while the generator is idle, or the run in progress may use either value.

Runs
~~~~

The generator works on one beam at a time. A run is started by one of two
requests:

- A training result. The result's fallback flag and the correlator's
  ``theta_ref`` and ``phi_meas1`` of the beam are captured when the result
  arrives, and the run is pending until it starts.
- A re-steer request (``TRAIN_CTRL.RESTEER`` or the scheduler). It recomputes
  the beam's coefficients for its current direction from the weights of its
  last training.

Both kinds of run read the beam's weights from the solver's published
result, one element a cycle, while the run is in progress. The solver
publishes a beam's result whole and only between the generator's runs on
that beam, so every run, a re-steer included, uses the weights of exactly
one result. A result that the solver finishes while a run reads the same
beam's weights is published after the run's last read, and it then aborts
the run as described below.

A pending run of beam ``b`` starts when the generator is idle and the shadow
of ``b`` is free. Pending training results start before pending re-steers,
and among requests of one kind the lowest beam index starts first. While a
training result waits for its shadow to become free, the generator does not
hold the shadow, so you can still discard it or let its queued swap apply.
A re-steer request that arrives while the beam's shadow is not free, while
the generator is running that beam, or while a training result of the beam
is pending, is dropped. A pending re-steer is also dropped when a training
result of the same beam starts first, and when the shadow is no longer free
when its turn comes. A new training result of a beam replaces a pending one
of the same beam, and aborts a run of that beam in progress, which then
starts again with the new weights.

The run writes every coefficient of the beam's shadow bank once, in the
order element 0 tap 0, element 0 tap 1, and so on. It then writes the
bank's receive shift, and after it the transmit gain (``TX_SHIFT`` and
``TX_MANT``) in the cycle before the ready-marking cycle, so all three are
in the shadow before it is marked ready. The shadow reads ready from the
cycle after the ready-marking cycle and ``INT_STAT.WEIGHTS_READY`` from the
second cycle after it.

A run holds its beam's shadow from its start cycle to its ready-marking
cycle, both included. The start cycle is the one in which the generator
takes the pending request, one cycle before the run's first cycle. A run
that a new training result of its beam aborts keeps holding the shadow until
the new training run starts. While the shadow is held, a
register write to its coefficients or shifts, and a ``SHADOW_CTRL.READY`` bit
of the beam, do not apply. Such a write or bit is judged in the cycle before
``BVALID`` rises, as every shadow rule, changes nothing and gives ``SLVERR``,
while the other bits of a ``SHADOW_CTRL`` write still take effect. The run
goes on and marks the shadow ready itself. A run starts only on a free
shadow, and nothing else can move a free shadow out of the free state, so
the shadow stays free and is written by the generator alone until the ready
mark.

In the generator's signals (see the microarchitecture document) the hold
starts in the cycle before ``gen_busy`` of the beam rises and ends in the
cycle in which ``gen_ready`` pulses, the last cycle of ``gen_busy``. After
an abort by a new training result it also covers the cycles in which
``gen_busy`` is low until the new run's start cycle. Every write of the run
on ``gen_wr_en``, whatever its field, lies within it. For a
``SHADOW_CTRL.READY`` bit of beam ``b``
judged in cycle ``j``, with a run of ``b`` whose start cycle is ``s`` and
whose ready-marking cycle is ``r``:

.. list-table::
   :header-rows: 1

   * - Judgement cycle
     - Outcome
   * - the shadow free and not held
     - the bit applies and the shadow reads ready from ``j + 1``, so no run
       of ``b`` can start from ``j + 1`` on. A training result stays
       pending until the shadow is free again (after a discard, or after
       its swap applies and the guard ends), and a re-steer request is
       dropped as above
   * - ``j = s``
     - the bit does not apply (``SLVERR``), the run goes on
   * - ``s < j < r``, before, between or after the run's writes
     - the bit does not apply (``SLVERR``), the run goes on
   * - ``j = r``
     - the bit does not apply (``SLVERR``), and the run's own mark makes the
       shadow ready from ``r + 1``
   * - ``j > r``
     - judged on the shadow state as usual, which is ready from ``r + 1``

A control-plane reset that stops a run leaves the shadow free and no longer
held, with part of the run's coefficients written. Write every coefficient
and shift of that shadow before you mark it ready.

A control-plane reset (``RESET.CTL``) drops every pending request and every
run in progress, and returns the generator to its state after ``rst_n``: the
held weights, the training direction and the held rotation are cleared, and
the correlator's copy of the Lagrange taps returns to the taps of zero
delay.

A run begins at the earliest in the second cycle after its request, and
never in the cycle after a training result arrives. It takes exactly
``2 N_ELEM N_TAP + N_ELEM + 110`` cycles from its first cycle to its ready
mark. At the default size a run takes 222 cycles, so four results that
arrive together are all ready 896 cycles after the first one arrives.

Weights and rotation
~~~~~~~~~~~~~~~~~~~~

For a run of beam ``b`` the generator uses the weight vector ``w`` and the
rotation ``rot`` (in turns) below.

.. list-table::
   :header-rows: 1

   * - Run
     - Weights ``w``
     - Rotation ``rot``
   * - training result, adaptive (no fallback, ``STEER`` = 0)
     - the solver's ``w``
     - ``theta_ref / 2^32 + phi_meas1 / 2^16 - arg(w^H h) / 2 pi``
   * - training result with fallback or ``STEER`` = 1
     - ``a / N_ELEM``
     - the same formula with this ``w``
   * - re-steer after an adaptive training
     - ``w_e a_e conj(a0_e)``, ``w`` and ``a0`` of the training
     - held from the training
   * - re-steer after a fallback or steering training, or with ``STEER`` = 1
     - ``a / N_ELEM``
     - held from the training
   * - re-steer before any training
     - ``a / N_ELEM``
     - 0

``a`` is the steering vector of the direction sampled at the start of the
run and ``a0`` that of the last training run. ``h`` is the beam's channel
vector from the correlator, read during the run, and ``arg(0)`` is taken as
0. ``theta_ref`` enters rounded to 24 bits. The exponents ``w_exp`` and
``h_exp`` do not enter, because the normalization below removes every common
scale.

Steering phase and element delay (bit-exact)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following integers are exact. ``X``, ``Y``, ``U``, ``V`` are the signed
register values, ``C`` the unsigned ``CARRIER`` and ``F`` the unsigned
``FS_REF``. ``>>`` is an arithmetic shift (rounding toward minus infinity).

.. code-block:: text

   p_e   = X_e * U + Y_e * V                       path, 2^-26 wavelengths
   phi_e = ((p_e * C + 2^15) >> 16) mod 2^24        carrier phase, 2^-24 turns
   d_e   = clamp((p_e * F + 2^33) >> 34, -2^15, 2^15)   delay, 2^-16 samples

The steering vector is ``a_e = exp(j 2 pi phi_e / 2^24)``, so a plane wave
from ``(U, V)`` reaches element ``e`` earlier than the array origin by
``p_e`` wavelengths. The element delay is limited to half a sample either
way, which keeps every tap within plus or minus 1 and the interpolation on
its most accurate interval. A beam whose elements need more than half a
sample of delay is steered in phase correctly but loses the excess delay
(beam squint).

Lagrange taps (bit-exact)
~~~~~~~~~~~~~~~~~~~~~~~~~

Element ``e`` is delayed by ``D0 + d_e / 2^16`` samples, ``D0 = (N_TAP - 1) / 2``,
so the beam's own delay is ``D0``. With ``N = N_TAP`` and the delay in units
of 2^-16, ``D = d_e + (N - 1) * 2^15``, tap ``k`` is computed as

.. code-block:: text

   t   = C_k = sign(q_k) * floor(2^20 / |q_k| + 1/2),  q_k = product over m != k of (k - m)
   for each m != k in ascending order:
       t = (t * (D - m * 2^16) + 2^15) >> 16
   L_k = (t + 2^3) >> 4                               Q2.16

For ``N_TAP = 1`` the only tap is ``L_0 = 2^16``. The tap multiplies
``x_e[t - k]``, so ``L_k`` approximates ``x_e`` delayed by ``D0 + d_e / 2^16``.
Every ``|L_k|`` is at most 2^16. With ``d_e = 0`` the taps are those
of zero element delay (for three taps ``0, 65536, 0``, for two taps
``32768, 32768``).

The correlator keeps its own copy of these taps for every beam. The
generator sends each tap as the run writes the coefficient that uses it, so
after a run the copy equals the taps in the beam's newest shadow. Before a
beam's first run, and after a control-plane reset, the copy holds the taps
of zero delay.

Coefficients
~~~~~~~~~~~~

The coefficient of element ``e`` and tap ``k`` is

.. code-block:: text

   c[e][k] = g * exp(j 2 pi (rot + eps)) * conj(w_e) * L_k / 2^16 + r[e][k]

where ``g > 0`` is one real scale for the whole bank, ``eps`` one phase error
for the whole bank with ``|eps| <= 2^-16`` turns, and ``r`` a residual of at
most 2 LSB in each of the real and imaginary parts. The coefficients are
not conjugated again by the combiner, so the beam computes
``conj(w)^T x`` with the fractional delays applied. ``g`` is chosen so that
the largest ``|Re c|`` or ``|Im c|`` of the bank lies from 2^16 to 2^17 - 1,
and every part lies within plus or minus (2^17 - 1). The scale, the receive
shift and the transmit gain depend on rounded intermediate values, so they
are given as rules on the written bank.

The steering phases and the taps enter exactly as given above. The rotation
that applies the phases to the weights adds at most ``eps`` and ``r``, so the
phase of each coefficient follows ``phi_e`` to within about
``r / |c[e][k]|`` radians.

When every weight is zero the bank is written with zeros, a receive shift of
0 and a transmit gain of 0.

The error bounds assume weight mantissas whose largest part is at least
2^16 in magnitude. The solver's normalized mantissas meet this.

Receive shift
~~~~~~~~~~~~~

Let ``c_e = sum over k of c[e][k]`` be element ``e``'s gain at the band
centre, ``s`` the receive shift written to the bank and ``a`` the steering
vector of the run's direction. The generator chooses ``s`` so that the beam's
gain toward that direction,

.. code-block:: text

   G_rx = | sum over e of c_e * a_e | / 2^s,

lies from 2 to 4: a plane wave of amplitude ``A`` at every element gives a
combiner output of amplitude ``G_rx A`` and a beam output of about
``G_rx A / 4``. The bounds hold to within a relative 2^-8. The shift is
limited to 0 to 31, so a weight vector with a deep null toward its own
direction can give ``G_rx`` below 2.

Transmit gain
~~~~~~~~~~~~~

The spreader scales beam ``b``'s partial sum ``p`` for each element as
``(p * TX_MANT + 2^(TX_SHIFT - 1)) >> TX_SHIFT``, without the rounding term
when ``TX_SHIFT`` is 0. With the element gains ``c_e`` above, the rms element
gain of the bank is ``rho = sqrt(sum over e of |c_e|^2 / N_ELEM)``. The
generator chooses ``TX_MANT`` from 128 to 255 and ``TX_SHIFT`` so that

.. code-block:: text

   rho * TX_MANT / 2^TX_SHIFT = TX_LEVEL / 2^14

within plus or minus 1 %. A beam input of rms amplitude ``A`` then reaches
each element, before ``TX_CAL``, with an rms amplitude of
``A TX_LEVEL / 2^14`` over the elements, whatever the weights' scale and so
however strongly the mast was received. When the rule needs a gain above
255 the generator writes ``TX_MANT`` 255 and ``TX_SHIFT`` 0. When it needs
``TX_SHIFT`` above 31 it writes 31 with the mantissa that rule then gives,
rounded to the nearest integer, which may be below 128. A ``TX_LEVEL`` of 0
gives a transmit gain of 0.

Phase continuity across a swap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a training run the new bank's response to the beam's channel vector
has the phase that the correlator measured for the old beam at the reference
sample:

.. code-block:: text

   | arg(sum over e of c_e h_e) / 2 pi - (theta_ref / 2^32 + phi_meas1 / 2^16) |
       <= 2^-16 + delta / 2 pi  turns (modulo one turn)
   delta = 3 N_TAP sum over e of |h_e| / | sum over e of c_e h_e |

``delta`` covers the rounding of the coefficients and is below 2^-12 turns
for any weight vector whose response to ``h`` is not near a null. This holds
for adaptive and fallback results alike. A re-steer keeps the rotation of the
last training, and because it multiplies the weights by ``a conj(a0)``, a
plane wave that moved from ``a0`` to ``a`` keeps its output phase.

The derotated beam output therefore keeps the phase of the mast's signal
across a swap to within the errors of the two measurements behind the
rotation. ``phi_meas1`` measures the old beam, and ``arg(w^H h)`` stands for
the new one. Both are correlations over the ``L`` samples of the training
sequence. With element noise of power ``N0`` per complex sample, white and
independent between the elements, every element of ``h`` carries a complex
error of variance ``N0 E_s g_e``:

.. code-block:: text

   E_s = sum over k < L of  |s[k]|^2
   g_e = sum over j of  (Lt[e][j] / 2^16)^2

A bank ``c[e][k] = u_e Lt[e][k] / 2^16`` (every generated bank is one, apart
from the rounding ``r``) then sees its measured phase in error by a zero-mean
amount with the standard deviation

.. code-block:: text

   sigma(u) = sqrt(N0 E_s sum over e of |u_e|^2 g_e / 2) / | sum over e of u_e h_e |    radians

For a training sequence of constant envelope this is ``1 / sqrt(2 L SNR)``,
where ``SNR`` is the training's signal-to-noise ratio at that beam's output.
Across an adaptive or a fallback swap between two such banks, ``u_old``
before and ``u_new`` after, the phase of the mast's signal at the derotated
beam output steps by at most

.. code-block:: text

   | step | <= (4 (sigma(u_old) + sigma(u_new)) + delta) / 2 pi + 2.5 * 2^-16 + 2^-25    turns

The first term allows four standard deviations of each measurement, added
in full because both come from the same training sequence, so the step
exceeds it with a probability below 10^-4. The constant covers ``eps``,
``phi_meas1`` (within 1 of its rounded angle) and the rounding of
``theta_ref`` to 24 bits. Weights with a poor white-noise gain, where
``|w^H a|`` is small against ``|w| |a|``, have a low ``SNR`` and so a wide
bound. MVDR weights trained with the mast's own signal in the snapshots are
often such weights, so the first swap from a steering beam to adaptive
weights, and a fallback from them, can step by more than later swaps.
Interference from other directions is not white, and it widens the bound by
what each beam passes of it.

The bound leaves out one bias. When the mast arrives between two lags, ``h``
and ``phi_meas1`` are taken off the peak of the training's correlation,
where its slope turns the high-frequency error of the Lagrange taps of each
element's delay ``d_e`` into an error of ``|h_e|`` that grows with ``d_e``
and with the distance to the peak.

Geometry predictor
------------------

The geometry predictor takes the train's position, velocity and acceleration
from ``s_nav``, extrapolates them to the present every microsecond, and
computes for the mast of every beam the range, the direction in the array
frame, the propagation delay, the Doppler shift and the Doppler rate. The
masts are described by a table that you write through the ``mst`` window.
The scheduler, the tracker and the coefficient generator use the
predictions, and you can read the position and velocity back.

Coordinates
~~~~~~~~~~~

Positions along the track are counted in the direction of travel, so the
train's position grows as it runs forward. The array frame has its origin at
the array's phase centre, ``u`` along the track (positive ahead), ``v``
lateral and ``w`` up. A mast with along-track position ``X``, lateral offset
``Y`` and height ``H`` (both relative to the array) seen from a train at
position ``p`` has

.. code-block:: text

   dx = X - p
   r  = sqrt(dx^2 + Y^2 + H^2)
   u  = dx / r
   v  = Y / r

A mast ahead of the train has ``u > 0``. Every length below is in metres and
every time in seconds unless a unit is given.

Navigation records
~~~~~~~~~~~~~~~~~~

``s_nav_tdata`` carries one record per beat:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Unit
   * - 63:0
     - timestamp ``t_rec``
     - samples, in the time base of ``now``
   * - 95:64
     - position ``p_rec``, signed
     - 2^-10 m
   * - 127:96
     - velocity ``v_rec``, signed
     - 2^-16 m/s
   * - 159:128
     - acceleration ``a_rec``, signed
     - 2^-16 m/s^2

``s_nav_tready`` is low in every cycle in which ``rst_n`` is low or the
control-plane reset (``RESET.CTL``) runs, and in the first cycle after
``rst_n`` rises. Otherwise it is high, and one record is taken in every
cycle in which ``s_nav_tvalid`` is high.

A record taken in the cycle where ``now`` is ``n`` is judged against the
record held at that time (timestamp ``t_held``). It is rejected when
``t_rec > n`` (later than now, both read as unsigned 64-bit numbers) or,
while a record is held, when ``t_rec < t_held`` (older than the held one). A record with the held
timestamp is accepted. An accepted record replaces the held record and is
used from the second cycle after it was taken, so two records taken in
consecutive cycles are judged in order, the second against the first. A
rejected record changes nothing except ``NAV_STATUS.REJECT_CNT``, which
counts up and saturates at 65535, and ``INT_STAT.NAV_REJECT``. Both change
in the third cycle after the record was taken (see Interrupts), and
``ev_nav_reject`` pulses in the second cycle after it.

The predictor keeps the age of the held record in cycles. A record taken in
the cycle where ``now`` is ``n`` has the age ``n - t_rec`` in that cycle,
and the age grows by one every cycle after it, whatever ``now`` does. A
timestamp load therefore moves the held timestamp by the load's delta
(``t_held = now - age``, an integer that a backward load can take below
zero), and records stamped in the new time base are accepted. A record taken in the load cycle or later is judged in the new
time base.

Ticks and predictions
~~~~~~~~~~~~~~~~~~~~~

The predictor ticks in the first cycle in which it is out of reset (``rst_n``
high and ``RESET.CTL`` not running) and then every ``LSBF_GEO_PERIOD`` = 400
cycles. A tick in the cycle where ``now`` is ``t_p`` refers every prediction
to ``t_p``, which is kept as ``PRED_TS``. The predictor computes a prediction
at a tick when a record is held and ``age <= MAX_AGE`` in the tick cycle. It
uses the record held in the tick cycle, ``MAX_AGE`` of the tick cycle, and
``SAMPLE_RATE`` and ``FS_REF`` as they stand in the cycle before the tick. The
new values appear together, and ``geo_valid`` pulses, ``L_GEO = 158 + N_BEAM``
cycles after the tick. A tick without a held record or with
``age > MAX_AGE`` changes no prediction and does not step the mast index. A
reset of the unit while a prediction is in progress discards it.

With ``T_S = 1 / SAMPLE_RATE``, ``tau = age * T_S`` and the record in
physical units (``p = p_rec / 2^10``, ``v = v_rec / 2^16``,
``a = a_rec / 2^16``), the train is predicted at

.. code-block:: text

   pos = p + v tau + a tau^2 / 2
   vel = v + a tau

The acceleration is held across the whole age, also while the data is
stale. ``PRED_POS`` is ``pos`` in units of 2^-10 m and ``PRED_VEL`` is
``vel`` in units of 2^-16 m/s, both rounded and kept to 32 bits.

For each beam ``b`` the predictor takes the mast index ``m`` that the beam
serves in the tick cycle (from the handover scheduler in automatic mode,
``BEAM_CFG.MAST_IDX`` otherwise). The beam gets a new prediction when the
scheduler marks the index valid (always so outside automatic mode), the index
is below ``N_MAST`` and the entry's ``VALID`` bit is set. Otherwise its
outputs keep their values. The entry of beam ``b`` is read ``b + 1`` cycles
after the tick. With the entry's ``X``, ``Y`` and ``H`` and the
predicted ``pos`` the predictor evaluates the geometry above, and with the
carrier

.. code-block:: text

   fc = CARRIER * f_ref,   f_ref = SAMPLE_RATE / FS_REF

it computes

.. code-block:: text

   doppler = vel u fc / c                                   Hz
   rate    = (a u - vel^2 (1 - u^2) / r) fc / c             Hz/s
   delay   = r SAMPLE_RATE / c                              samples

with ``c = 299792458`` m/s, ``CARRIER`` the entry's ratio (Q2.14 as a real
number) and ``FS_REF`` the global register as a real number (Q0.24). The
outputs are

.. list-table::
   :header-rows: 1

   * - Output
     - Value
     - Unit
     - Bound
   * - ``geo_pos``
     - ``pos``
     - 2^-10 m, signed
     - 1 LSB + 2^-22 of ``pos - p``
   * - ``geo_vel``
     - ``vel``
     - 2^-16 m/s, signed
     - 1 LSB + 2^-22 of ``vel - v``
   * - ``geo_range``
     - ``r``
     - 2^-10 m, unsigned
     - 2^-18 r + 2 LSB
   * - ``geo_delay``
     - ``delay``
     - 2^-8 sample, unsigned
     - 2^-18 delay + 2 LSB
   * - ``geo_u``, ``geo_v``
     - ``u``, ``v``
     - Q1.14, signed
     - 2 LSB
   * - ``geo_doppler``
     - ``doppler * 2^32 / SAMPLE_RATE``
     - NCO frequency word, signed
     - 2^-16 of the value + 4 LSB
   * - ``geo_rate``
     - ``rate * 2^56 / SAMPLE_RATE^2``
     - NCO rate, signed
     - 2^-14 of the sum of the magnitudes of the two terms + 4 LSB
   * - ``geo_carrier``, ``geo_slot``
     - the entry's ``CARRIER`` and ``SLOT``
     - 
     - exact

The bound is the largest difference from the formula evaluated in float64
from the register, table and record values. The bounds hold for ranges from
2 m to 2^21 m, speeds up to 256 m/s, accelerations up to 64 m/s^2,
``SAMPLE_RATE`` from 2^24 to 2^32 - 1 Hz, ``FS_REF`` from 2^-12 to 1, and
``age / SAMPLE_RATE`` below 64 s (so keep ``MAX_AGE`` below 64 s of samples).
Values outside a field's range saturate (the range and the delay at
2^32 - 1, Doppler and rate at the limits of a signed 32-bit word), and the
position wraps. For a range below 2 m the direction and the rate of that beam
are not defined. The outputs of every beam that gets a new prediction are
flagged in ``geo_beam_ok`` with ``geo_valid``.

Mast index
~~~~~~~~~~

``geo_mast_cur`` (``NAV_STATUS.MAST_CUR``) is the index of the next mast
ahead. Writing ``NAV_CTRL`` with ``LOAD`` set sets it to ``MAST_START``. At
every tick that computes a prediction, the predictor reads entry
``MAST_CUR`` and, when the entry is valid, the index is below ``N_MAST - 1``
and the unrounded ``pos`` is at or past the entry's ``X``, adds one to the
index with ``geo_valid``. It steps at most once a tick and never backwards,
so the table must be sorted by ascending ``X`` and the train must run
forward. An entry with ``VALID`` clear stops the stepping. The step shows
in the cycle in which ``geo_valid`` is high.

Staleness
~~~~~~~~~

``geo_stale`` (``NAV_STATUS.STALE``) is 1 in cycle ``k + 1`` when a record
is held and ``age > COAST_AGE`` in cycle ``k``. ``geo_alarm``
(``NAV_STATUS.ALARM``) is 1 in cycle ``k + 1`` when a record is held and
``age > MAX_AGE`` in cycle ``k``. While stale, the predictor goes on
extrapolating the held record (it coasts). While the alarm holds, ticks make
no prediction, so every output keeps its last value, and the scheduler
commits no new handover. Each flag pulses a one-cycle event
(``ev_nav_stale``, ``ev_nav_alarm``) in the cycle it rises, and its interrupt
status bit (``NAV_STALE``, ``NAV_ALARM``) reads 1 from the next cycle. An accepted record whose age is
within the limits clears both flags in the third cycle after it is taken.

Mast table
~~~~~~~~~~

Entry ``m`` (``m < N_MAST``) holds four words at 0x1000 + 16 m:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - ``X``
     - along-track position, signed, 2^-10 m
   * - 1
     - 23:0
     - ``Y``
     - lateral offset from the array, signed, 2^-10 m
   * - 2
     - 23:0
     - ``H``
     - height over the array, signed, 2^-10 m
   * - 3
     - 15:0
     - ``CARRIER``
     - carrier over ``f_ref``, unsigned Q2.14
   * - 3
     - 17:16
     - ``SLOT``
     - training slot
   * - 3
     - 27:20
     - ``MAST_ID``
     - mast identifier for software, not used by the block
   * - 3
     - 31
     - ``VALID``
     - entry in use

Bits not listed are reserved. The table has no reset and keeps its contents
across every soft reset. Accesses at or beyond entry ``N_MAST`` get
``SLVERR``. A write changes only the bytes selected by ``WSTRB``. The table
sits in a single-port RAM that the predictor reads in the tick cycle and
the ``N_BEAM`` cycles after it. The predictor has priority, so an access that
meets these reads waits. Every access is acknowledged in the fourth cycle of
its request, and one that meets the predictor's reads takes at most
``N_BEAM + 1`` cycles longer. An access never stalls a prediction. An entry
beyond the table is refused in the third cycle. A write takes effect at the
end of the cycle before its acknowledge. A tick takes each entry as it stands in the
cycle of its read, so change the entries of served masts only while their
beams are not in use, and write every entry that a beam or the mast index
can name before you start the predictor.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0C0
     - ``NAV_CTRL``
     - RW, RWAC
     - 0
     - 7:0 ``MAST_START`` (RW), 8 ``LOAD`` (RWAC, loads ``MAST_CUR`` from
       the ``MAST_START`` written with it, reads 0)
   * - 0x0C4
     - ``COAST_AGE``
     - RW
     - 4000000
     - age in samples beyond which navigation is stale (10 ms)
   * - 0x0C8
     - ``MAX_AGE``
     - RW
     - 40000000
     - age in samples beyond which the alarm rises (100 ms)
   * - 0x0CC
     - ``SAMPLE_RATE``
     - RW
     - 400000000
     - ``fs`` in Hz
   * - 0x0D0
     - ``NAV_STATUS``
     - RO
     - 0
     - 7:0 ``MAST_CUR``, 8 ``STALE``, 9 ``ALARM``, 10 ``HELD`` (a record is
       held), 31:16 ``REJECT_CNT`` (saturating, cleared by ``CMD.CNT_CLR``)
   * - 0x0D4
     - ``PRED_POS``
     - RO
     - 0
     - predicted position, 2^-10 m. A read latches ``PRED_VEL`` and
       ``PRED_TS`` of the same prediction
   * - 0x0D8
     - ``PRED_VEL``
     - RO
     - 0
     - predicted velocity, 2^-16 m/s, as latched
   * - 0x0DC
     - ``PRED_TS``
     - RO
     - 0
     - bits 31:0 of the tick's ``now`` of that prediction, as latched

The nav registers answer in the second cycle of a request. A read returns
the values of the cycle in which the request rose, and a write takes effect
at the end of its acknowledge cycle. A write of ``NAV_CTRL`` whose
``MAST_START`` (after ``WSTRB``) is at or beyond ``N_MAST`` gets ``SLVERR``
and changes nothing. Writes to read-only registers are ignored. Set
``SAMPLE_RATE`` to the clock actually used, because the extrapolation and
the delay depend on it. A ``SAMPLE_RATE`` or ``FS_REF`` of zero leaves the
predictions undefined.

``geo_mast_cur`` changes at the end of the acknowledge cycle of a load. A
load in the cycles from a tick to the cycle before its ``geo_valid`` cancels
that tick's step.

Resets
~~~~~~

``rst_n`` clears everything: no record is held, the flags and the mast index
are 0, every prediction output is 0, and the registers take their reset
values. The control-plane reset (``RESET.CTL``) clears the held record, the
flags and every prediction in progress, sets ``MAST_CUR`` to ``MAST_START``
and restarts the ticks when it ends. It keeps the registers,
``REJECT_CNT``, the mast table and the last prediction outputs. A record
taken in the cycle before the control-plane reset starts is dropped without
a judgement.

Handover scheduler
------------------

In automatic mode (``CTRL.AUTO`` set) the handover scheduler owns every
beam. It gives each beam a role and a mast, opens the training windows,
queues the bank swaps of trained and re-steered shadows, and moves the
traffic from mast to mast with one beam-map command on a frame boundary.
It needs at least three beams and frames of at least 4,096 samples. With
``CTRL.AUTO`` clear it issues nothing, and every beam is run by its own
registers.

Positions grow in the direction of travel and the mast table is sorted by
ascending position, as the geometry predictor requires. The next mast ahead
therefore has the next higher index.

Roles
~~~~~

.. list-table::
   :header-rows: 1

   * - Role
     - Code
     - Beam-map port
     - Mast
   * - idle
     - 0
     - none
     - none
   * - spare
     - 1
     - 2 (nearest spare), 3
     - a mast ahead of the AHEAD mast
   * - AHEAD
     - 2
     - 0
     - the next mast ahead of the train
   * - BEHIND
     - 3
     - 1
     - the mast the train passed last

A beam keeps its mast while it goes from spare to AHEAD to BEHIND, so it
tracks through zero Doppler without being retrained for a new mast. Only a
beam released from BEHIND gets a new mast. The mast index of beam ``b`` is
driven to the geometry predictor and shown in bits 15:8 of ``m_beam_tid``.
A beam whose mast index would be ``N_MAST`` or more serves no mast (its
``MAST_VALID`` status bit is clear). It keeps its role but gets no training
window.

Start
~~~~~

Load the mast table, set the predictor's mast index with ``NAV_CTRL.LOAD``,
set ``CTRL.AUTO`` and write 1 to ``HO_CTRL.INIT``. The scheduler waits for
the next ``geo_valid``, reads the predicted next mast ``m0``
(``NAV_STATUS.MAST_CUR``) and assigns:

.. list-table::
   :header-rows: 1

   * - Beam
     - Role
     - Mast
   * - 0
     - AHEAD
     - ``m0``
   * - 1
     - BEHIND
     - ``m0 - 1`` (none when ``m0`` is 0)
   * - 2
     - spare
     - ``m0 + 1``
   * - 3
     - spare
     - ``m0 + 2``

In the same cycle it clears the deferral count and both alarms, sets
``HO_STATUS.ACTIVE``, and posts an immediate beam-map command with the map
of the next section. ``INIT`` reads 1 until then. An ``INIT`` written
while a handover is queued waits until that handover has switched. A write
of 1 to ``INIT`` while ``CTRL.AUTO`` is 0 or in a build with ``N_BEAM``
below 3 gets ``SLVERR`` and changes nothing. Clearing ``CTRL.AUTO`` returns
the scheduler to its reset state (no roles, no masts, not active). The beam
map stays as last applied.

Beam map
~~~~~~~~

Every map command of the scheduler routes port 0 to the AHEAD beam, port 1
to the BEHIND beam and ports 2 and 3 to the spares, nearest mast first. The
receive enables cover every port below ``N_BEAM``. The transmit map equals
the receive map, and the transmit enables cover ports 0 and 1 only, so the
modem sends on the two traffic beams.

Training windows
~~~~~~~~~~~~~~~~

At every frame boundary, with ``B`` its timestamp, the scheduler decides
which beams train in the frame that starts at ``B``. Beam ``b`` trains when
all of these hold:

- the scheduler is active and the beam serves a mast;
- at least two ``geo_valid`` pulses have passed since the beam's mast was
  assigned, so that the predictions refer to that mast;
- the beam is not blocked by a slot conflict (see Slot conflicts);
- it has had no window since its mast was assigned, or ``TRAIN_INTERVAL``
  boundaries have passed since its last window (0 acts as 1).

For a beam that trains and whose ``train_busy`` is set, the window is
skipped and ``INT_STAT.TRAIN_SKIP`` is set. The beam tries again at the next
boundary. Otherwise the scheduler requests a window from the correlator
with

.. code-block:: text

   T0   = B + TRAIN_OFFSET[b] + ((geo_delay[b] + 128) >> 8) - 8
   slot = geo_slot[b]
   lag  = 8, loaded only for the beam's first window on its mast

``TRAIN_OFFSET`` is the beam's adaptive-loop register, and must stay below
2^31. The window is
centred on the predicted arrival of the first training sequence, 8 lags
being half the search window. Requests are made one at a time, lowest beam
first, in the cycles after the boundary. A request that would be made when
``T0 < now + 32`` is dropped as a skipped window instead. A request still
waiting at the next boundary is dropped and counted as skipped.

A request is presented in the cycle after its ``now + 32`` check and the
correlator takes it in that cycle, so every window is taken at least 31
cycles before its ``T0``, and within 64 cycles after ``B``. Its measurement
interval is then known before any immediate swap that could land in it is
judged (see Training correlator, Commands inside a window, which also gives
the rule that keeps the interval inside the frame).

Swaps
~~~~~

When a beam's shadow becomes ready, the scheduler queues one swap for that
beam through the sequencer. The swap is an immediate command
(``T = now + D_MIN``), so new weights take effect as soon as the sequencer
allows, whether they come from a training, from a re-steer or from you
through ``SHADOW_CTRL``. When ``now + D_MIN`` falls inside the beam's
measurement interval, the sequencer gives the swap the first tag after the
interval instead (see Timed commands). A training's own swap therefore
lands after the frame's second sequence, and a re-steer's swap waits until
the beam's window has been measured.

One case is timed instead, so that a handover and new weights switch
together. While a handover is queued for boundary ``B`` (``HO_STATUS``
bit 28), a swap is given the timestamp ``B`` of the handover's map command
when ``B >= now + 32`` in the cycle the scheduler forms the request. The
map and the swap then switch on the same sample. A handover is decided at
most 2,048 samples before its boundary, so such a swap waits at most that
long. A shadow that you mark ready while a handover is queued is therefore
swapped on the handover's sample. Such a swap is never moved. It stays out of
every measurement interval while the interval lies inside its frame, and
when the registers break that rule the swap applies on ``B`` and the
window is discarded.

A swap that the sequencer refuses is followed by a discard of the ready
shadow, so the generator can write the next result. A timestamp load
cancels the queued swaps together with the queued handover. The shadows
stay ready, and the scheduler queues their swaps again by the same rule
against the new time base.

A beam remembers whether a swap of its shadow has landed (the shadow entered
guard) since its mast was assigned. A spare that has had such a swap is
ready for handover. When a beam gets a new mast while its shadow is ready or
queued or its ``train_busy`` is set, a result for the old mast may still
land, so the first swap that lands after the assignment is not counted.

Re-steering
~~~~~~~~~~~

Between trainings, the coefficient generator re-steers a beam's held
weights on request. At every ``geo_valid`` the scheduler requests a
re-steer for each beam that has had a window on its present mast, whose
shadow is free, whose ``train_busy`` is clear and for which no window
request is waiting, when

.. code-block:: text

   |geo_u[b] - u_ref[b]| + |geo_v[b] - v_ref[b]| >= RESTEER_STEP

``u_ref`` and ``v_ref`` are the predicted direction at the latest of these
events of the beam: its last window request, the cycle its last training
result became ready (the shadow entered ready while ``train_busy`` was set),
and its last re-steer request. Re-steering therefore continues from the
direction of the new weights once the training's swap has landed and
``train_busy`` has cleared. The request follows the ``geo_valid`` by two
cycles.

``RESTEER_STEP`` is in Q1.14 direction-cosine units. For a phase step
``dphi`` (in turns) at the element farthest from the array's phase centre,
``d`` wavelengths away, set ``RESTEER_STEP = round(dphi / d * 2^14)``. The
step then sets the re-steering rate in proportion to the angular speed.
A 16-element line at half-wavelength spacing (``d = 3.75``) with a step of
1/36 turn (10 degrees) gives 121.

A ``RESTEER_STEP`` of 0 turns re-steering off. No re-steer is requested,
and a beam's weights then change only with its trainings. A nonzero value
written later applies from the next ``geo_valid``, measured from the
reference of the beam's last window, result or re-steer.

Handover
~~~~~~~~

A handover moves the traffic from the AHEAD mast to the next one. For every
frame boundary ``B`` the scheduler decides once, at the first ``geo_valid``
at which ``B - now <= 2048`` and ``B >= now + 64``. With the AHEAD beam
``a``, the prediction's ``geo_u[a]``, ``geo_range[a]`` and ``geo_vel``, and
``t_g`` the cycle of that ``geo_valid``, it computes in integers (``>>`` is
an arithmetic shift):

.. code-block:: text

   r    = min(geo_range[a] >> 4, 2^16 - 1)       range, 2^-6 m
   dx   = (geo_u[a] * r) >> 10                   mast ahead of the train, 2^-10 m
   v    = clamp(geo_vel >> 12, -2^15, 2^15 - 1)  speed, 2^-4 m/s
   dt   = B - t_g                                samples, 64 to 2048
   adv  = (v * dt * 687) >> 32                   advance to B, 2^-10 m
   past = (adv - dx) > HO_MARGIN

``adv`` is the distance run from the prediction to ``B`` at 400 Msps
(687 / 2^32 approximates 2^6 x 2.5 ns). The range is clamped at 1 km and
the speed at 2048 m/s, far beyond a handover's geometry. The decision is
skipped while ``geo_alarm`` is set (no ``geo_valid`` arrives then), while
``VEL_ALARM`` is set, while a handover is already queued, and while the
scheduler is not active.

When ``past`` holds, the next spare is the spare beam whose mast is the AHEAD
mast plus one. When that spare is ready for handover, the scheduler commits:
it posts one beam-map command with timestamp ``B`` in which the spare is
AHEAD, the old AHEAD beam is BEHIND and the old BEHIND beam is released to a
spare on the mast after the farthest spare (``m + 2`` with three beams,
``m + 3`` with four, for the old AHEAD mast ``m``). When the sequencer
accepts the command, the handover is queued. In the cycle where ``now`` is
``B`` the scheduler switches the roles, so the new roles, masts and
``HO_STATUS`` show from the next cycle, when ``HO_DONE`` pulses and the
deferral count clears. Every shadow that becomes ready while the handover is queued, and at
least 32 samples before ``B``, is swapped with timestamp ``B`` (see
Swaps), so it switches on the same sample as the map.

When ``past`` holds but there is no ready next spare, or the sequencer
refuses the map command, the handover is deferred to the next boundary:
``DEFER_CNT`` counts up (saturating at 255) and ``HO_DEFER`` pulses. When
``DEFER_CNT`` reaches ``DEFER_LIMIT`` (not 0), ``DEFER_ALARM`` sets and
pulses once. The scheduler keeps trying every frame and commits as soon as
the spare is ready. ``DEFER_ALARM`` clears only at ``INIT``.

Slot conflicts
~~~~~~~~~~~~~~

Two masts served at once must not share a training slot. The beams are
ranked AHEAD, BEHIND, nearest spare, farthest spare. At every ``geo_valid``,
and again when the roles change at a committed boundary, a beam that serves a
mast, whose mast assignment has settled (two
``geo_valid`` pulses) and whose ``geo_slot`` equals that of a higher-ranked
settled beam is blocked: it gets no training window, and so it can never
become ready for handover. ``INT_STAT.SLOT_CONFLICT`` sets when a beam
becomes blocked. The block lifts when the other beam leaves its mast, for
example when it is released at the next handover.

Velocity and navigation alarms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At every ``geo_valid`` while the scheduler is active, a negative
``geo_vel`` sets ``VEL_ALARM`` and pulses ``INT_STAT.VEL_ALARM`` once. The
alarm freezes handovers (no decision, no deferral) until software writes
``INIT`` again. Training, swaps and re-steering go on.

While ``geo_stale`` is set the predictor coasts and the scheduler uses its
predictions as usual. While ``geo_alarm`` is set no prediction arrives, so
no handover is committed. A beam-map command already accepted still
executes at its timestamp, and the roles change with it.

Timestamp load and resets
~~~~~~~~~~~~~~~~~~~~~~~~~

While a timestamp load is pending the scheduler posts nothing. In the load
cycle the sequencer cancels every queued command, and the scheduler drops
its queued handover (the roles stay as they were), its waiting window
requests and its record of queued swaps. It plans again from the new
boundaries: cancelled swaps are queued again, and the next handover
decision is made for the first boundary of the new time base.

Each command is planned in the cycle in which the scheduler forms it, so
only a command that waits for the sequencer across a load cycle is refused
as stale. A stale swap is treated like any refused swap, and its shadow is
discarded to free.

The control-plane reset (``RESET.CTL``) and ``rst_n`` return the scheduler
to its reset state: no roles, no masts, not active, alarms and counts
cleared. The registers of the ``ho`` window keep their values under the
control-plane reset. Write ``INIT`` to start again.

Commands posted
~~~~~~~~~~~~~~~

The scheduler uses sequencer source 1 (handover), which has the highest
priority.

.. list-table::
   :header-rows: 1

   * - Command
     - When
     - Timestamp
     - ``CMD_ARG0``
   * - beam map
     - ``INIT``
     - immediate
     - map of the initial roles
   * - beam map
     - handover commit
     - boundary ``B``
     - map of the roles after the handover
   * - bank swap
     - a shadow of a beam with a role becomes ready
     - boundary or immediate, as in Swaps
     - ``1 << b``

Registers
~~~~~~~~~

The scheduler's and the tracker's registers occupy global offsets 0x0E0 to
0x0FC. They acknowledge in the second cycle of the request.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0E0
     - ``HO_CTRL``
     - RWAC
     - 0
     - 0 ``INIT`` (reads 1 until the roles are assigned), 1 ``TRK_RESTART``
       (every tracked beam back to acquisition, reads 0)
   * - 0x0E4
     - ``HO_CFG``
     - RW
     - 0x2F200801
     - 7:0 ``TRAIN_INTERVAL`` (frames), 15:8 ``DEFER_LIMIT``, 23:16
       ``RESTEER_STEP`` (Q1.14), 27:24 ``TRK_EN`` (per beam), 30:28
       ``ACQ_SHIFT``
   * - 0x0E8
     - ``HO_MARGIN``
     - RW
     - 0x800
     - 19:0 handover margin past the AHEAD mast, 2^-10 m (reset 2 m)
   * - 0x0EC
     - ``TRK_GAIN``
     - RW
     - 0x053E14F9
     - 15:0 ``KP``, 31:16 ``KI`` (tracker)
   * - 0x0F0
     - ``TRK_CFG``
     - RW
     - 0x10000000
     - 15:0 ``KR``, 31:16 ``LOAD_OFFSET`` (tracker)
   * - 0x0F4
     - ``TRK_ACQ``
     - RW
     - 0x10C70432
     - 15:0 ``ACQ_THRESH``, 31:16 ``EXIT_THRESH`` (tracker)
   * - 0x0F8
     - ``HO_STATUS``
     - RO
     - 0
     - 1:0 AHEAD beam, 3:2 BEHIND beam, 4 ``ACTIVE``, 6 ``DEFER_ALARM``,
       7 ``VEL_ALARM``, 15:8 ``DEFER_CNT``, 23:16 AHEAD mast, 27:24 beams
       blocked by a slot conflict, 28 handover queued, 29 ``geo_alarm``
   * - 0x0FC
     - ``TRK_STATUS``
     - RO
     - 0
     - 2b+1:2b tracker mode of beam ``b`` (0 off, 1 acquisition, 2
       tracking), 2b+9:2b+8 role of beam ``b``, 19:16 ready for handover
       per beam, 23:20 ``MAST_VALID`` per beam

Fields of beams from ``N_BEAM`` on read 0. ``HO_STATUS`` and ``TRK_STATUS``
show the scheduler's state from the cycle after it changes, so a field that
changes with an interrupt event reads its new value one cycle before the
event's ``INT_STAT`` bit. A change of ``HO_CFG``, ``HO_MARGIN`` or the
tracker registers applies from the next decision that reads it.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Status bit
     - Set when
   * - ``HO_DEFER``
     - a handover is deferred
   * - ``HO_DONE``
     - the roles change at a committed boundary
   * - ``DEFER_ALARM``
     - ``DEFER_CNT`` reaches ``DEFER_LIMIT``
   * - ``VEL_ALARM``
     - the velocity turns negative while active
   * - ``TRAIN_SKIP``
     - a window is skipped (also set by the correlator)
   * - ``SLOT_CONFLICT``
     - a beam becomes blocked (also set by the correlator)

Reference model
~~~~~~~~~~~~~~~

Every formula above is exact on the predictor's outputs. A model that takes
the predictions from a float64 geometry within the predictor's stated
bounds can still disagree with the block near a threshold, so it should
allow for the following:

- a handover one frame earlier or later when ``adv - dx`` lies within 3 cm
  of ``HO_MARGIN`` at a decision (the direction bound times the range, and
  the 2^-6 m range step);
- a window start ``T0`` one sample off when ``geo_delay`` lies within its
  bound of a rounding step;
- a re-steer one prediction earlier or later when the moved distance lies
  within 4 LSB of ``RESTEER_STEP``.
- a shadow that becomes ready within a few samples of 32 before a queued
  handover's boundary may be swapped at once or at the boundary, because
  the scheduler forms its request a cycle or more after the shadow becomes
  ready.

Doppler tracker
---------------

The tracker keeps each beam's NCO on its mast's carrier. It adds a loop
correction, measured on the training sequences, to the Doppler and Doppler
rate that the geometry predictor forecasts, and posts the sum as timed NCO
loads through the sequencer (source 2, tracker). Each beam has its own loop.
Every quantity below is an integer, ``>>`` is an arithmetic shift (rounding
toward minus infinity), and ``sat32`` limits to the signed 32-bit range.

A beam is tracked while ``CTRL.AUTO`` is set, the handover scheduler has
given it a mast and its ``HO_CFG.TRK_EN`` bit is set. A beam that becomes
tracked, whose mast changes, or that ``HO_CTRL.TRK_RESTART`` hits, starts
again in acquisition with every correction at zero. A beam that is not
tracked is off: it posts nothing and its NCO keeps the last load.

Measurements
~~~~~~~~~~~~

The correlator reports each frame's two training sequences of beam ``b``
with ``meas_valid``. The tracker uses

.. list-table::
   :header-rows: 1

   * - Input
     - Format
     - Use
   * - ``phi_meas1``
     - turns x 2^16, taken as signed 16 bits
     - phase error ``e`` of tracking
   * - ``resid_freq``
     - frequency words, signed 32 bits, positive when the signal lies above
       the NCO
     - acquisition and the range test
   * - ``peak_detect``
     - 1 bit
     - the measurement is valid

A measurement with ``peak_detect`` low is not valid. It changes nothing
except that the proportional term ``f_prop`` drops to 0, and the beam's
load is still posted with the held corrections.

Loop state
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Meaning
   * - ``mode``
     - 0 off, 1 acquisition, 2 tracking
     - ``TRK_STATUS``
   * - ``f_int``
     - 56 bits, signed, fs/2^56 (the NCO's extended frequency)
     - integral frequency correction at time ``t_int``
   * - ``f_prop``
     - 56 bits, signed, fs/2^56
     - proportional term, held until the next measurement
   * - ``r_loop``
     - 32 bits, signed, NCO rate units (fs/2^56 per sample)
     - rate correction
   * - ``t_int``
     - 64 bits, samples
     - time to which ``f_int`` refers
   * - ``acq_sum``, ``acq_n``
     - 40 bits signed, 8 bits
     - acquisition accumulator and count

Acquisition
~~~~~~~~~~~

In acquisition, each valid measurement adds ``resid_freq`` to ``acq_sum``.
After ``N = 2^ACQ_SHIFT`` of them:

.. code-block:: text

   m      = acq_sum >> ACQ_SHIFT
   f_int  = f_int + m * 2^24
   mode   = tracking   when |m| <= ACQ_THRESH
   acq_sum = 0, acq_n = 0

``f_prop`` stays 0 in acquisition. The two sequences are ``TRAIN_SPACING``
samples apart, so ``resid_freq`` is unambiguous to about plus or minus
``fs / (2 TRAIN_SPACING)`` (25 kHz at the reset spacing). The phase loop
can only pull in residuals well inside plus or minus half the frame rate,
so set ``ACQ_THRESH`` between a tenth and a fifth of the frame rate.

Tracking
~~~~~~~~

Every valid measurement in tracking updates the loop with the phase error
``e = phi_meas1``:

.. code-block:: text

   f_int  = f_int + (e * KI) * 2^8
   f_prop = (e * KP) * 2^8
   r_loop = sat32(r_loop + ((e * KR) >> 16))

Tracking also keeps averaging ``resid_freq`` as acquisition does. When
``2^ACQ_SHIFT`` valid measurements have been summed, ``m`` is formed as
above and the accumulator clears. When ``|m| > EXIT_THRESH`` the beam
returns to acquisition, and that measurement leaves ``f_int`` and ``r_loop``
unchanged and sets ``f_prop`` to 0. The average keeps a single noisy
two-sequence estimate from ending tracking.

``KP`` and ``KI`` are in frequency words per turn of phase error and ``KR``
in 2^-16 rate units per turn. With ``KR`` at 0 the loop is a classic
second-order loop. Per frame of ``T`` seconds, with ``alpha = KP q T`` and
``beta = KI q T`` (``q = fs / 2^32`` Hz per word), the phase error obeys

.. code-block:: text

   z^2 - (2 - alpha - beta) z + (1 - alpha) = 0

The reset values (``KP`` = 5369, ``KI`` = 1342) give ``alpha`` = 0.5 and
``beta`` = 0.125 at 1 ms frames, poles at radius 0.71, and about 1.3 Hz rms
of loop frequency noise for 0.0018 turns rms of phase noise (0 dB element
SNR, 16 elements, 256-sample sequences). For 10 ms frames divide both gains
by 10. ``KR`` adds a third integrator for a residual Doppler ramp. Keep
``KR q_r T^2 < alpha beta`` (``q_r = fs^2 / 2^56`` Hz/s per unit) for a
stable loop.

NCO loads
~~~~~~~~~

A tracked beam posts an NCO load after each measurement and, between
measurements, at every timestamp that is a multiple of 2^18 (655 us at
400 Msps). The load is computed for

.. code-block:: text

   T = c + max(LOAD_OFFSET, 256)

where ``c`` is the cycle of ``meas_valid`` or of the multiple of 2^18.
When this ``T`` lies in the measurement interval ``I0`` to ``I1`` of a window
of the beam that is known in cycle ``c + 3`` (see Training correlator,
Commands inside a window), the load is computed for ``T = I1 + 1`` instead,
the first tag after the interval, and every formula below uses that ``T``.
The rule is the same for a measurement's load and a prediction-only load. A
load planned before the window is known is not moved, and when it lands
inside the interval the window is discarded.
When a load is already waiting for a beam, a multiple of 2^18 adds nothing
and a measurement replaces it (with its own ``T``). The tracker computes the
load within 64 cycles of ``c`` with the prediction in force at that moment,
which is the one of the last ``geo_valid`` before ``c`` unless a newer one
has arrived since. With ``t_g`` the cycle of that ``geo_valid`` and
``geo_doppler``, ``geo_rate`` of that prediction, the load for ``T`` is

.. code-block:: text

   dl     = min(max(T - t_int, 0), 2^20 - 1)
   dg     = min(max(T - t_g, 0), 2^20 - 1)
   f_int  = f_int + r_loop * dl          r_loop before this measurement's update
   t_int  = T
   (loop update of the measurement, if any, as above)
   F_ext  = geo_doppler * 2^24 + geo_rate * dg + f_int + f_prop      mod 2^56
   F      = ((F_ext + 2^23) >> 24) mod 2^32
   R      = sat32(geo_rate + r_loop)

and the tracker posts an NCO load of beam ``b`` with timestamp ``T``,
``CMD_ARG0 = F`` and ``CMD_ARG1 = R``. Loads are posted one at a time,
lowest beam first, within 64 cycles of ``c`` when no other source holds
the sequencer. A refused load is dropped, and the next one follows at the
next multiple of 2^18 or measurement. The prediction-only loads bound the
error of a straight-line NCO against the Doppler curvature near a mast
(about 3 MHz/s^2) to about 0.6 Hz.

Limits
~~~~~~

The loop corrects only what the prediction misses, once a frame, so the
navigation's position accuracy near a mast sets the residual frequency
error. A position error ``b`` along the track shifts the predicted Doppler
curve by ``b / v`` in time. For a mast at lateral distance ``d``, with ``x``
the along-track distance to it and ``r = sqrt(x^2 + d^2)``, the predicted
Doppler, rate and curvature then miss by

.. code-block:: text

   df   = b (v / lambda) d^2 / r^3          largest at closest approach, b v / (lambda d)
   drho = 3 b (v^2 / lambda) d^2 x / r^5    zero at closest approach, largest at x = d/2
   ddf  = 3 b v^3 / (lambda d^3)            curvature of df at closest approach

At 350 km/h, 5 m and 28 GHz these are 1,816 Hz, 30.3 kHz/s and 2.06 MHz/s^2
per metre of ``b``, and the error lasts about ``d / v`` = 51 ms on either side
of the mast.

While the loop settles in a time well below ``d / v``, it follows the error
with a phase error of ``T^2 drho / beta`` turns and leaves a mean frequency
error of ``T^2 ddf / beta`` in each frame, plus a ramp of ``drho T / 2``
either way within the frame, because the NCO rate carries the predicted rate
alone. The phase error and the mean grow with ``T^2``. Once the phase error
reaches half a turn the phase detector slips cycles, and the loop removes
nothing of the error near the mast. The 50 Hz target therefore needs

.. code-block:: text

   b <= min( beta / (2 T^2 drho1),  50 Hz / (T^2 ddf1 / beta + drho1 T / 2) )

with ``drho1`` and ``ddf1`` the rate and curvature per metre above.

.. list-table::
   :header-rows: 1

   * - Frame, gains
     - Left by the loop near the mast, per metre of ``b``
     - ``b`` for 50 Hz at closest approach
     - ``b`` for 50 Hz rms over 1.2 s centred on the mast
   * - 1 ms, reset gains (``beta`` = 0.125)
     - phase error up to 0.24 turns, residual up to 32 Hz (16.5 Hz mean and
       a 15 Hz ramp) of the 1,816 Hz
     - 1.6 m
     - 2 m, where the phase error reaches half a turn
   * - 10 ms, gains divided by 10 (``beta`` = 0.125)
     - phase error up to 24 turns, so beyond 2 cm the residual is the whole
       1,816 Hz, and 410 Hz rms over 1.2 s
     - 2 cm
     - 0.12 m

Frames of 10 ms are therefore usable through a mast pass only with
centimetre navigation near the mast, and frames of 1 ms or shorter are
recommended. Acquisition with 10 ms frames must average the noisy
two-sequence estimate to well inside plus or minus 50 Hz, so set
``ACQ_SHIFT`` to 3 or more and expect acquisition to take several
averages.

Timestamp load and resets
~~~~~~~~~~~~~~~~~~~~~~~~~

While a timestamp load is pending the tracker posts nothing. In the load
cycle it drops every waiting load and moves ``t_int`` and ``t_g`` by the
load's delta, so its corrections carry over. A load that was being computed
is dropped too, but the loop update of its measurement may already have
been made. A load posted before the load cycle and taken in it or later
belongs to the old epoch and is refused as stale. Its next load follows the next
measurement or multiple of 2^18 of the new time base. The control-plane
reset and ``rst_n`` clear every beam to off. The tracker registers the
control-plane reset once more, so its clear runs from the second cycle of
the reset to the cycle after the reset's last.

Registers
~~~~~~~~~

The tracker's settings are in the handover scheduler's window.

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - ``HO_CFG.TRK_EN``
     - 0xF
     - beams that may be tracked
   * - ``HO_CFG.ACQ_SHIFT``
     - 2
     - 2^n measurements per acquisition average
   * - ``HO_CTRL.TRK_RESTART``
     - 0
     - every beam back to acquisition
   * - ``TRK_GAIN.KP``, ``TRK_GAIN.KI``
     - 5369, 1342
     - loop gains, frequency words per turn
   * - ``TRK_CFG.KR``
     - 0
     - rate gain, 2^-16 rate units per turn
   * - ``TRK_CFG.LOAD_OFFSET``
     - 4096
     - samples from the event to the load's timestamp, at least 256
   * - ``TRK_ACQ.ACQ_THRESH``
     - 1074 (100 Hz)
     - frequency words
   * - ``TRK_ACQ.EXIT_THRESH``
     - 4295 (400 Hz)
     - frequency words, compared with the average of ``2^ACQ_SHIFT``
       measurements
   * - ``TRK_STATUS``
     -
     - mode per beam

Reference model
~~~~~~~~~~~~~~~

The formulas above are exact. A float64 model that keeps ``f_int``,
``f_prop`` and ``r_loop`` as real numbers in the same units and rounds only
``F`` differs from the block, for the same inputs, by at most 1 frequency
word in ``F`` and by at most one rate unit per measurement in ``R`` (the
floor of the ``KR`` term). The inputs from the correlator and the predictor
carry their own bounds.
