# Karratha-RSP

Karratha-RSP (`kr_rsp`) is an imaging-radar signal processor for a four-chip
cascaded front end with 12 transmitters and 16 receivers (192 TDM-MIMO virtual
channels). It takes two AXI4-Stream sample ports, writes the range-transformed
radar cube to memory over one AXI4 manager, runs the Doppler pass, 2D CFAR,
snapshot gather and 2D angle FFTs, refines marked detections with a
floating-point CORDIC eigen-solver and MUSIC, and writes a point cloud. It has
one clock (533 MHz target on ASAP7), one synchronous active-low reset and an
APB4 register port.

```
 AXIS0 -+                                                    +------------- APB4
 AXIS1 -+- kr_ingress -- kr_rfft -- kr_cube --+              |
                                              |   +--------- kr_ctl -------- IRQ x3
                                              +---+ AXI4     | registers, ring,
                                                  | manager  | contexts, scheduler,
      +-------------------------------------------+          | point-cloud writer
      |                                                      |
   kr_dfft -- kr_cfar -- kr_snap -- kr_afft ---- FFT points --+
                                       |                      |
                                       +-- kr_refine ---------+
                                           kr_cov - kr_jac - kr_music
```

## Features

- Two 128-bit AXI4-Stream sample ports, four 16-bit I/Q channels per beat,
  frame start on TX slot 0 after a programmed idle gap, per-chirp TX slot and
  channel group checks, chirp timeout, short and long chirp handling.
- Per-channel DC removal and saturation counts, range window from an 18-bit
  two-bank coefficient RAM.
- Two channel-interleaved radix-2^2 SDF range FFTs (128 to 2,048 points,
  24-bit paths, 18-bit twiddles, convergent rounding) with a 5-bit block
  exponent per chirp, RX and pair of range bins.
- Corner-turn cube writer with 512-byte tiles, 16 KB staging FIFO and
  exactly-once addressing assertions.
- Two-lane Doppler pass (32 to 512 points) at 2 samples per cycle with
  exponent alignment, in-place write-back with a block exponent per group of
  eight Doppler bins, and a 32-bit floating-point non-coherent power map.
- 2D CFAR: cell averaging, greatest-of, smallest-of and ordered statistic
  with a run-time rank, Doppler wrap and range clipping, 3x3 local maxima,
  detection list of up to 1,024 entries with overflow count.
- Snapshot gather with TDM-MIMO Doppler phase compensation on a CORDIC
  rotator, complex calibration, virtual-grid mapping, and zero-filled 2D
  angle FFT up to 128 x 16 with interpolated peaks.
- Refinement of marked detections: forward-backward smoothed covariance,
  optionally averaged over the neighbouring Doppler bins, unitary transform,
  folded 4x4 CORDIC Jacobi eigen-solver with microcode, MUSIC over a
  64-point local grid, up to three sources per detection.
- Descriptor ring with four frame contexts, in-order retirement, shadow and
  active tuning banks, two-bank configuration RAMs, status records, frame-done,
  overflow and error interrupts.
- AXI4 manager with 32 reads outstanding on distinct IDs, a 32-burst reorder
  buffer, 16 writes outstanding, strict cube-writer priority and per-client
  slot limits, stop-and-drain for reset.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, `.f` file lists (`rtl/kr_rsp.f` is the whole block) |
| `dv/` | Testbenches, reference model (`dv/model`), scene generator (`dv/scene`), test lists, mutant table |
| `doc/` | Interface specification, microarchitecture, data path, verification, review table |
| `syn/` | OpenROAD flow configuration for ASAP7 (`make synth`, `make pnr`, `make gls`, each with `UNIT=...`) |
| `formal/` | SymbiYosys proofs and their property modules |
| `sw/` | Register header `kr_rsp_regs.h` |

## Build and test

The test command is

```
make test
```

It runs every test listed in `dv/*/tests.txt` (lint, elaboration, unit and
top-level tests, model self-checks, formal proofs and the mutants) in parallel
and ends with a line `N passed, N failed`, after the wall time of the run and
the summed CPU time of its tests. Every simulation is built with coverage
points, and the last entry merges their data and checks the coverage target,
so `make coverage` is the same run with its report printed.
`.ci/run` on a clean clone of this tree took 26.9 minutes of wall time with
eight jobs and 167.1 minutes of summed CPU time (234 passed, 0 failed), on
eight cores shared with a layout run and a full-size simulation. Pinned to
two cores (`taskset -c 0,1 bash .ci/run`, two jobs) the tree before the 24
tests of this revision took 72.5 minutes and 143.0 minutes of summed CPU
time (210 passed, 0 failed). The two-core run of this tree has not finished,
and at the added 24 minutes of CPU it is expected near 85 minutes
(verification model document, section 7.4).
Tests listed in `dv/known_issues.txt`
are reported but do not fail the run. `make lint` runs Verilator `-Wall` and slang on the block,
and `make elab` reads it with Yosys and checks for latches, loops, undriven and
multiply driven nets. The tools are Verilator, slang, Yosys, SymbiYosys, eqy
and Python 3 with NumPy; `.ci/run` checks for them and installs NumPy if it is
missing.

## Measured results

The figures below were measured by the named make target or test.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Processing after the last chirp, Nr 128, Nd 32, T 12, 5 targets | 0.523 cycles per cube sample | 1.05 cycles per sample plus 2,500 per detection | `top_e2e` (`make test`) |
| Processing after the last chirp, default frame (Nr 512, Nd 64, T 12, 1,024 detections, 64 refined), 1 us latency, 10 % stalls | 4,446,482 cycles (0.707 per cube sample) | 13.3 million, and 13,006,028 by 1.05 per sample plus 2,500 per detection plus 60,000 per refined detection | `make perf` |
| Record limit with 1,152 records from 64 three-source refinements (design review R3) | RECORDS 1,024, DROPPED 128, RECORD_OVERFLOW and overflow interrupt set, nothing written past the region | stop at RECORD_LIMIT 1,024 | `make perf` |
| Wall time of `make perf` on eight shared, fully loaded cores | 26.6 min (7.88 million cycles in 437 s of simulator CPU) | | `make perf` |
| Ingress at Nd 512 with 5 us write stalls beside a Doppler pass (design review R8), full-size build | TREADY never fell in the paced frame (3,519,808 cycles of input, 0 stalled) while the first frame's Doppler pass ran, both frames bit-exact | lossless, TREADY never low | `make full` (top_full_ingress), `python3 dv/top/top_large.py full_ingress_short` |
| Run of top_full_ingress, one thread | about 13.9 million cycles, 1,414 s of CPU, 25 min wall on loaded cores | | `make full` |
| Simulation rate of the full-size build, first 400,000 cycles of top_full_ingress | 9,500 cycles per CPU second on one thread, 374 on four | | `make full` |
| Full-size frame, Nr 2048, Nd 512, T 12 | not completed: one run reached 61 million of its about 205 million cycles in 2.1 h of wall time (5,500 to 13,400 cycles per second on shared cores) and was then lost when the disk of the build machine filled | bit-exact to the model | `make full` |
| Scene and model of the full-size frame | 5.42 GB peak, 1,169 s of CPU | | `make full` |
| Full-size build of the testbench, one thread, C++ -O1 | 3.3 to 11.5 min wall on loaded cores, 242 to 259 s CPU, 620 MB | | `make full` |
| Random top-level cases (sizes, CFAR, angle, refinement, banks, latency, stalls, SLVERR, reset) | 8 of 8 seeds pass | every output equal to the model | `top_random_1` to `top_random_8` (`make test`) |
| Power-map noise floor against double precision, -1 dBFS tone on 4 LSB rms noise | +0.0016 dB | at most 0.1 dB | `top_precision` (`make test`) |
| Strongest non-target bin against double precision | -0.0001 dB | within 1 dB | `top_precision` (`make test`) |
| Noise floor, DC plus -0.5 dBFS tone at the block-exponent edge | -0.0002 dB | at most 0.1 dB | `top_precision` (`make test`) |
| AXI read bandwidth, one client, 1 us latency, out-of-order return | 13.89 GB/s | 12.8 GB/s | `ctl_axi_bw` (`make test`) |
| Doppler pass throughput in steady state | 2.000 samples per cycle | 2 | `dfft_throughput` (`make test`) |
| Angle FFT interval per detection, 128 x 16 grid | 2,217 cycles | 2,300 | `afft_interval` (`make test`) |
| Solver eigenvalue error, 1,000 matrices, 40 dB spread, 6 sweeps | 2.68e-6 of the largest (2^-18.5) | 2^-16 | `make jac_full` |
| Solver noise-subspace angle, same set | 6.89e-5 rad | 1e-3 rad | `make jac_full` |
| Solver interval per matrix, load and unload overlapped | 55,058 cycles | 60,000 | `make jac_full` |
| Two targets half a beamwidth apart, 20 dB SNR, 500 trials | 500 resolved, RMSE 1.000 x double precision | 90 %, within 10 % | `make refine_full` |
| Same pair between two Doppler bins, DOP_AVG_EN clear, 500 trials | 500 resolved, RMSE 8.57e-4 cycle per element, 1.000 x double precision | 90 %, within 10 % | `make refine_avg` |
| Same pair and trials, DOP_AVG_EN set | 500 resolved, RMSE 5.15e-4 cycle per element, 1.000 x double precision | 90 %, within 10 % | `make refine_avg` |
| Refinement interval per detection | 55,004 cycles at most | 60,000 | `refine_pair` (`make test`) |
| Ingress at 16 channels x 20 Msps with 5 us write stalls | TREADY never fell, cube exact | lossless | `top_ingress_rate` (`make test`) |

Each unit was synthesized on its own for ASAP7 with the OpenROAD flow scripts
(`make synth`, reduced sizes NR_MAX 512 and ND_MAX 64, `kr_cfar` at
ND_MAX 512) and timed at the
1,876 ps clock before placement. `kr_rfft` and `kr_ingress` were also run at
the full size of NR_MAX 2048, and `kr_dfft` at ND_MAX 512. The whole
`kr_rsp` has not been synthesized. The worst setup slack at the slow corner is
given below. The full table and commands are in `doc/synthesis.rst`, with
an area breakdown of `kr_jac`, `kr_cfar` and `kr_afft`. `make pnr` runs the same flow
through routing, unit by unit, and ends with a pass/fail check. `kr_cube`
passes it (`make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f`): 27,141
cells, every net routed, no DRC violation, and after extraction +569.5 ps
setup and +61.5 ps hold at the slow corner, +1006.5 ps setup and +7.9 ps
hold at the fast corner. No other unit has been laid out. `make gls
UNIT=<unit>` runs one of the unit's own tests on its gate-level netlist and
checks that every control output is known after reset from an unknown
state. `kr_cube` passed both on its synthesis, post-clock-tree and routed netlists,
and `kr_snap`, `kr_music`, `kr_ingress`, `kr_cov`, `kr_ctl`, `kr_afft`,
`kr_rfft` and `kr_cfar` (at ND_MAX 64) passed both on their synthesis
netlists. The netlist of one `kr_jac` PE passed the PE test beside the RTL of
two other PEs, and the whole `kr_jac` netlist has not been run. `kr_dfft`
passed the reset check, and its unit test was stopped in a Verilator build
that had not finished after 45 minutes. The whole `kr_rsp` netlist (about 1.9
million cells) is too large to simulate on the build machine.

| Unit | Cells | Slow-corner setup slack (ps) |
|---|---|---|
| kr_ingress | 63,679 | +135.3 |
| kr_ingress, NR_MAX 2048 | 64,805 | +125.5 |
| kr_rfft | 295,629 | +150.5 (`make gls_synth UNIT=kr_rfft`) |
| kr_rfft, NR_MAX 2048 | 351,226 | +66.5 |
| kr_cube | 24,040 | +920.5 |
| kr_dfft | 500,004 | +37.6 |
| kr_dfft, ND_MAX 512 | 446,713 | +27.1 |
| kr_cfar | 57,236 | +433.1 |
| kr_snap | 47,800 | +124.4 |
| kr_afft | 143,128 | +94.4 |
| kr_cov | 98,827 | +187.9 |
| kr_jac | 344,457 | +694.6 |
| kr_music | 51,507 | +40.7 |
| kr_ctl | 106,669 | +73.4 |

Formal proofs (SymbiYosys, in `make test` and `make formal`) cover the
shadow-bank swap and the frame-context rules by induction, exactly-once cube
addressing and the cube region bound by k-induction (T 1 to 12 at Nr 128,
Nd 32, and T 1 to 4 at Nr 2048, Nd 512), ID reuse in the read reorder buffer
and the write burst rules by induction, in-order delivery and a delivery
time bound by k-induction at 2 IDs with 4-beat bursts and at 4 IDs with
2-beat bursts, the read ID rule by k-induction, and the STOP to AXI_IDLE
bound as a bounded proof of depth 29. `make formal_full`, outside CI, proves
exactly-once addressing at Nr 2048, Nd 512 for each T from 5 to 12 and the
delivery proofs at 4 IDs with 4-beat bursts, as `doc/formal.rst` states. The coverage check of `.ci/run` on this tree
measured 99.2 % of lines and 97.7 % of branches, every unit above 90 %, and
every cover point of the test plan was hit (`doc/coverage.rst`). Of the 30 mutants
in `dv/mutants/mutants.tsv`, 26 are killed by their tests, three are proved
equivalent by eqy and one is waived (`doc/mutation.rst`).

## Known issues

Every failing test, missed target and feature not yet built is listed in
`dv/known_issues.txt`, one line and a reason each.
