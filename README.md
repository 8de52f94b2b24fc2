# Landshut-BF

Landshut-BF is a 16-element, four-beam wideband digital beamformer for
rail-to-ground millimetre-wave links. It sits between a train's array
converters and its OFDM modem, forms space-time beams from the element
streams, derotates each beam's Doppler with its own NCO, and applies every
change to the data path as a timed command that lands on one exact sample, so
the latency never moves.

```
 s_elem[16] -> ingest -> skew -> combiner -> rotator -> beam map -> m_beam[4]
                                    ^            ^           ^
                                 coef banks     NCO x4     beam map
                                    ^            ^           ^
 frame_sync -> time base -> now -> sequencer (timed queue) -> shared beam state
 s_axil -> AXI4-Lite slave -> registers, coefficient banks, interrupts -> irq
 s_tx[4] -> (transmit path, not built yet) -> m_elem[16]
 s_nav -> (geometry predictor, not built yet)
```

## Features

- 16 elements, 4 beams, 3 complex taps and a 64-entry mast table by default;
  `N_ELEM` 4 to 32, `N_BEAM` 1 to 4, `N_TAP` 1 to 5, `N_MAST` 16 to 256.
- Per-element DC removal, 18-bit complex gain, skew alignment up to 8 samples,
  timestamp tagging and saturating counters.
- Receive combiner with two banks of 18-bit coefficients per beam and a
  per-bank output shift, carry-save adder trees and exact rounding.
- Per-beam NCO with 32-bit phase, frequency with 24 extra fraction bits and
  frequency rate; phase is continuous across every load.
- A 16-entry sorted queue of timed bank swaps, NCO loads and beam-map
  changes, with late detection, cancellation and shadow-bank states.
- AXI4-Lite register block with the register types of the SD host
  controller conventions, interrupt status, enables and force.

The interface specification in `doc/` gives the ports, registers and
bit-exact arithmetic, and the register header for software is `lsbf_regs.h`.

## Use

| Command | What it does |
|---|---|
| `make -j3 lint && make test elab mutants-ci` | the test command, run by `.ci/run`: lint of three builds, the model's own tests, every top-level test against the reference model, structural checks, and every caught deliberate fault against its catching test |
| `make test TESTS="name ..."` | selected tests |
| `make synth` | synthesis for ASAP7 at 400 MHz with the timing summary |
| `make mutants` | runs every deliberate one-line fault of `dv/mutants.tsv` through the quick tests and records the catching test |
| `make formal` | bounded proof of the sequencer, time base and beam state rules (depth 20, outside CI) |

The tools behind each target, with their versions, are named on the tools
page in `tools/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Receive latency, element port to beam port | 48 cycles or fewer | 28 cycles on every sample of every build tested | `make test` (`rx_latency` and every test's checker) |
| NCO and rotator SFDR, up to plus or minus 200 kHz | 90 dBc or more | 114.5 to 119.6 dBc | `make test` (`rx_sfdr_coherent`, `rx_sfdr_edge`) |
| Clock, ASAP7 slow corner | 400 MHz | met by 64 ps in the layout estimate; the netlist timed with ideal clocks and no buffering misses by 204 ps | `make synth` |
| Size, default build | | 701,837 cells, 113,273 registers, 110,544 um2 | `make synth` |
| Critical path with ideal clocks | | coefficient register into a combiner multiplier's partial product | `make synth` |
| Top-level tests | | 58 passed, 0 failed | `make test` |
| Deliberate one-line faults | 30 | 28 caught, 1 proved equivalent, 1 waived | `make mutants` |

The transmit latency, the weight solution time, the SINR against a float64
MVDR and the residual frequency error wait for the units that produce them.
Known issues, missing features and missed targets are listed in the known
issues document in `doc/`.
