# Landshut-BF

Landshut-BF is a 16-element, four-beam wideband digital beamformer for
rail-to-ground millimetre-wave links. It sits between a train's array
converters and its OFDM modem, forms space-time beams from the element
streams with adaptive MVDR weights, derotates each beam's Doppler with its own
NCO, hands beams from mast to mast on a predicted schedule, and applies every
change to the data path as a timed command that lands on one exact sample, so
the latency never moves.

This is release 1.0 with its unit boundaries reworked for the whole-design
clock: signals between units leave registers, results pass between units
through addressed read ports, and timed commands carry the epoch of the time
base they were planned on. Immediate swaps and the tracker's loads stay out
of each beam's training measurement, and a timed command inside one
discards that window. In synthesis of the default build every path meets
400 MHz, those from the reset port included. Each top-level unit and the beam
NCO are laid out on their own and proved equal to their RTL. Every feature
below is built and verified at the block's ports. The known issues document
in `doc/` names every target that the design still misses and every
weakness, among them the adaptive weights' partial cancellation of the mast,
whose own training sequence is still in the snapshots, so the output SINR
target is missed.

```
 s_elem[16] -> ingest -> skew -> combiner -> rotator -> beam map -> m_beam[4]
                 |                  ^           ^   |
                 |               coef banks   NCO x4 +--> correlator (beam taps)
                 +--> correlator -> solver -> generator -^       ^
                        ^  training RAM, snapshots                |
 s_tx[4] -> inverse map -> pre-rotation -> spreader -> tx cal -> m_elem[16]
 s_nav -> geometry predictor -> handover scheduler, tracker -> sequencer
 frame_sync -> time base -> now -> sequencer (timed queue) -> shared beam state
 s_axil -> AXI4-Lite slave -> registers, windows, interrupts -> irq
```

## Features

- 16 elements, 4 beams, 3 complex taps and a 64-entry mast table by default;
  `N_ELEM` 4 to 32, `N_BEAM` 1 to 4, `N_TAP` 1 to 5, `N_MAST` 16 to 256.
- Per-element DC removal, 18-bit complex gain, skew alignment up to 8 samples,
  timestamp tagging and saturating counters.
- Receive combiner and transmit spreader on two banks of 18-bit coefficients
  per beam, with a receive shift and a transmit gain per bank, carry-save
  adder trees and exact rounding.
- Per-beam NCO with 32-bit phase, frequency with 24 extra fraction bits and
  frequency rate; phase is continuous across every load.
- A 16-entry sorted queue of timed bank swaps, NCO loads and beam-map
  changes from software, the handover scheduler and the tracker, with late
  detection, cancellation and shadow-bank states.
- Training correlator per beam: 16-lag beam correlation, channel vector and
  64 snapshots through the beam's own Lagrange taps, phases of both training
  sequences and the residual frequency.
- Weight solver: folded complex Givens QR on CORDIC cell engines in block
  floating point, diagonal loading, two triangular solves, weak-training and
  fallback tests; the engine count follows `N_ELEM`.
- Coefficient generator: steering vector and Lagrange fractional delays,
  phase-continuous rotation, power-of-two normalization, transmit gain and
  re-steering of held weights.
- Geometry predictor on the navigation stream and the mast table, handover
  scheduler with make-before-break roles, and a per-beam Doppler tracker with
  frequency acquisition and a second-order phase loop.
- AXI4-Lite register block with the register types of the SD host
  controller conventions, interrupt status, enables and force.

The interface specification in `doc/` gives the ports, registers and
arithmetic, and the register header for software is `lsbf_regs.h`.

## Use

| Command | What it does |
|---|---|
| `make -k -j$(nproc) lint test elab coverage formal mutants` | the test command, run by `.ci/run`: lint of three builds, the model's own tests, the unit testbenches, 24 of the SINR scenarios, every top-level test against the reference model, structural checks, line and branch coverage with the cover points, the formal proofs, and every row of the fault table, all on make's job slots |
| `make test TESTS="name ..."` | selected top-level tests (a name, or name:seed for one entry), with the model's tests, the unit benches and the SINR subset in the same pool |
| `make units` | every case of the unit testbenches of the solver, correlator, generator, spreader, geometry predictor, scheduler and tracker, in one pool (`python3 dv/units.py --bench corr` runs one bench) |
| `make sinr-full` | all 200 SINR scenarios of the top level against a float64 MVDR of signal-free rows, outside CI |
| `make test-long` | the largest builds and the 5 ms residual-frequency run, outside CI |
| `make synth` | synthesis of the default build for ASAP7 at 400 MHz, unit by unit, and timing of the stitched netlist with a summary per unit (`SYNTH_JOBS=2` runs two units at once) |
| `make synth-unit UNIT=lsbf_correlator` | synthesis of one unit on its own with the unit constraints |
| `make pnr` | synthesis, place and route at both corners, sign-off report and equivalence proof of every top-level unit and of the beam NCO, each on its own, outside CI |
| `make gates` | the synthesized top level at a reduced size in the simulator: one listed top-level test, then reset from unknown state, outside CI |
| `make mutants` | rechecks every row of the fault table `dv/mutants.tsv`: each caught deliberate fault against its catching test, each fault proved equivalent by its proof, and each row whose line is gone |
| `make mutants-find` | searches a catching test for every row without a verdict, through the unit bench cases that compile its file and then the quick top-level tests, and records it (`MUTANTS="m33 m44"` tries only those rows and leaves the table) |
| `make mutants-eqy` | the equivalence proofs of the faults that no test can catch, one after another |
| `make coverage` | line and branch coverage of the RTL and the verification plan's cover points, on Verilator benches of the default build and the scheduler, tracker, generator and solver testbenches running the tests of `dv/vl/coverage.list`; fails below 90% or on a cover point not hit |
| `make vl-all` | the Verilator benches of every parameter set, every test on them, line and branch coverage, and every generator and solver testbench case (`make vl-units`), outside CI |
| `make formal` | the proofs of `dv/formal` at small sizes: sequencer, time base and beam state, shadow ownership, beam output, AXI4-Lite progress and the solver's arbiters |

The tools behind each target, with their versions, are named on the tools
page in `tools/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Receive latency, element port to beam port | 48 cycles or fewer | 28 cycles on every sample of every build tested | `make test` (`rx_latency` and every test's checker) |
| Transmit latency, beam port to element port | 48 cycles or fewer | 25 cycles on every sample of every build tested | `make test` (`tx_latency` and every test's checker) |
| NCO and rotator SFDR, up to plus or minus 200 kHz | 90 dBc or more | 114.5 to 119.6 dBc | `make test` (`rx_sfdr_coherent`, `rx_sfdr_edge`) |
| Last training sample to the fourth shadow ready, default build | 12,800 cycles or fewer | 8,949 cycles | `make test` (`adapt_train`) |
| The same at `N_ELEM` 32 | 12,800 cycles or fewer | 11,589 cycles | `make test` (`adapt_train` with `N_ELEM=32`) |
| Solver alone, four beams, first result request to last result | | 4,382 (N=4), 7,764 (N=16), 7,558 (N=23), 10,380 (N=32) cycles | `make units` (solver `interleave`) |
| Output SINR against a float64 MVDR of signal-free rows (raw rows read back less the mast at its true delay and carrier phase), both on the true covariance | within 0.5 dB on 95% of 200 scenarios | missed: 8 of 200; loss against the clairvoyant optimum 10.9 dB mean and 30.1 dB worst (reference 0.87 dB and 7.4 dB) | `make sinr-full` (CI runs 24 with `make sinr`, 3 within 0.5 dB, the misses listed as known failures) |
| Clock, ASAP7 slow corner, default build, ideal clocks, stitched netlist with wires estimated over the whole design | 400 MHz | met at every one of 591,008 endpoints, worst setup slack +6.1 ps (from the ingest lane's output register into a combiner multiplier), and +91.7 ps on the paths from `rst_n` (into the handover unit's early-commit register) | `make synth` |
| Size, default build | | 3,366,508 cells, 586,776 registers, 538,709 um2 (the stitched netlist) | `make synth` |
| Layout of each top-level unit and of the beam NCO on its own, ASAP7, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | 22 of 22 layouts pass, with every net routed and no DRC violation, worst setup slack +130.5 ps (correlator, WC), worst hold slack +8.5 ps (navigation registers, BC) | `make pnr` |
| Equivalence of each routed layout with its RTL at the layout's sizes | proved | 22 of 22 proved equal (reads past an array's end are left unknown in the reference, see the known issues) | `make pnr` |
| Gate level, synthesized top level at `N_ELEM` 4, `N_BEAM` 1, `N_TAP` 1, `N_MAST` 16, cell models without timing | one top-level test passes; every control output known after reset from unknown state | `ctl_regs` passed all 6,476 checks on the 440,600-cell netlist (with the reset buffer cells), and every control output was known in the 64 cycles after reset | `make gates` |
| Line and branch coverage of the RTL, each point once in the source over the builds of the run | 90% of lines and 90% of branches, every cover point of the verification plan hit | 98.8% of lines and 97.9% of branches; 95.6% and 94.8% counted in each instance of the default build; 26 of 26 cover points hit | `make coverage` |
| Deliberate one-line faults | 30 drawn across the units, and two in each file that a later change touched | 136 rows: 101 caught by their recorded test, 22 proved equivalent, 9 whose line is gone, 2 waived and 2 that survive (known issues) | `make mutants` |
| Residual frequency error through zero Doppler at 176 kHz/s, 0 dB element SNR | 50 Hz rms or less | 11.46 Hz rms over 905 points in the default build (frames of 1 ms, 5 ms window at closest approach, seed 351, the mast sending its training sequences at 0 dB, reset `TRAIN_SPACING`); 14.68 Hz rms in the reduced build (4 elements, 3 beams, 1 tap, frames of 80,000 samples, 24 frames before the window) | `make test` (`nav_mast_pass`), `make test-long` (`nav_mast_pass_long`) |

The synthesis and layout figures come from `make synth` and `make pnr` in a
clean clone of the RTL before its last two changes, which touch only comments
and a blank line of the top level and the reset buffer. No unit's RTL changed
after those runs.

`make pnr` lays out each top-level unit and the beam NCO on its own from one
configuration and one set of unit constraints (`syn/`). Every port but the
clock and the reset is timed at 250 ps maximum. Each input may change from the
clock edge on, and each output must hold 50 ps past it, which leaves 50 ps of
skew between the clock pins of two units. `rst_n` arrives at each unit's port
900 ps after the edge, the block's input delay of 600 ps and 300 ps for the
top level's buffers. In the stitched timing the reset leaves the units' buffer
cells 852 ps after the edge in the handover unit's worst reset path and
878 ps in the adaptive registers' (the two paths read), and a layout of the top level must keep it within 900 ps. Only the top
level's 21 reset buffers and its selections between units are in no layout.
The 14 blocks under about 40,000 cells run at the default sizes: time base,
AXI4-Lite slave, registers, adaptive-loop, navigation and handover registers,
beam state, beam output, manual training timer, sequencer, rotator, tracker,
handover, and the beam NCO (`lsbf_nco`, 5,378 cells), which the top level
places once per beam. The eight
larger units run at the smallest build of the sweep (`N_ELEM` 4, `N_BEAM` 1,
`N_TAP` 1, `N_MAST` 16): coefficient banks, ingest, combiner, spreader,
generator, geometry, correlator and solver. At that size the correlator
still holds about 100,000 cells and the solver 88,000, and the correlator's
training and snapshot memories are five RAM macros.

The residual-frequency run in CI uses a reduced build and frames of 80,000
samples so that it fits CI. The default build with 1 ms frames over a 5 ms
window (about 4.4 million cycles, about 20 minutes of simulation and three
of checking on a loaded machine) runs in `make test-long`. The known issues
document in `doc/` gives synthesis per unit and lists every missed target,
failing test and weakness. The test command passed in a clean clone with
an empty home folder in 1,370 s on eight job slots: every one of the 157
top-level entries, every unit case but the two listed known failures, the
five proofs, and a verdict for every row of the fault table. The
residual-frequency figure of the default build was measured again on this
RTL with `make test-long` (1,643 s, on a machine shared with other runs).
