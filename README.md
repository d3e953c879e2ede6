# Karratha-RSP

Release 1.1, in progress: release 1.0 with block-floating-point cube
compression added (VERSION 0x00010100). What release 1.1 still lacks is in
the known issues. Karratha-RSP (`kr_rsp`) is an imaging-radar signal processor for a four-chip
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
- Corner-turn cube writer with 8-element tiles, 16 KB staging FIFO and
  exactly-once addressing assertions.
- Block-floating-point cube compression chosen per frame (descriptor field
  CUBE_MANT): I and Q stored with 16, 12 or 8 mantissa bits against the range
  and Doppler block exponents, blocks of up to M bits stored exactly, rows cut
  into two bursts at 4 KB boundaries, and every result bit-exact to the model
  at every width.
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
so `make coverage` is the same run with its report printed. Tests listed in
`dv/known_issues.txt` are reported but do not fail the run. `make lint` runs
Verilator `-Wall` and slang on the block, and `make elab` reads it with Yosys
and checks for latches, loops, undriven and multiply driven nets. The tools
are Verilator, slang, Yosys, SymbiYosys, eqy and Python 3 with NumPy, and
`.ci/run` checks for them and installs NumPy if it is missing.

The `.ci/run` of this state, on a clean clone with an empty HOME, ended
with 299 passed, 0 failed, in 15.8 minutes on eight cores, beside a
whole-block synthesis, and 110.2 minutes of summed CPU time, inside the about 170 minutes that keep a two-core machine
well inside CI's 120 minutes (a two-core run was not made).

## Measured results

The figures below were measured by the named make target or test on the RTL
with cube compression, except where the row says otherwise. The `make jac_full`,
`make refine_full` and `make refine_avg` figures are of the RTL before the
`kr_jac` end-of-bank change, which the built-in microcode never reaches.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Processing after the last chirp, Nr 128, Nd 32, T 12, 5 targets | 0.523 cycles per cube sample | 1.05 cycles per sample plus 2,500 per detection | `top_e2e` (`make test`) |
| Processing after the last chirp, default frame (Nr 512, Nd 64, T 12, 1,024 detections, 64 refined), 1 us latency, 10 % stalls | 4,451,438 cycles (0.708 per cube sample) | 13.3 million | `make perf` |
| Record limit with 1,152 records from 64 three-source refinements | RECORDS 1,024, DROPPED 128, RECORD_OVERFLOW and overflow interrupt set, nothing written past the region | stop at RECORD_LIMIT 1,024 | `make perf` |
| Ingress at Nd 512, 16 channels x 20 Msps, beside the Doppler pass of the frame before | no TREADY stall in 3,519,808 input cycles, both frames exact, on release 1.0's RTL before its last changes | lossless | `make full` (`top_full_ingress`) |
| Full-size frame, Nr 2048, Nd 512, T 12, 15 detections, cube at M = 16 | pass: every cube, exponent, power-map, point-cloud and status word equal to the model (235,929,675 words); last beat at cycle 160,122,235, frame done at cycle 260,912,060, 100,789,825 cycles (0.50 per cube sample) after the last beat; 15,352 s of simulator CPU on one thread; on the RTL with cube compression before the timing changes of `kr_ingress`, `kr_cfar`, `kr_afft`, `kr_music`, `kr_ctl` and the `kr_jac` PE | bit-exact to the model, 1.05 cycles per sample | `make full` (`top_large.py full_frame`) |
| The same frame with its cube at M = 8, 365 detections | pass: every word equal to the model (135,267,779 words); last beat at cycle 159,334,963, frame done at cycle 260,127,958, 100,792,995 cycles (0.50 per cube sample) after the last beat; 15,861 s of simulator CPU; on the RTL with cube compression before the timing changes of `kr_ingress`, `kr_cfar`, `kr_afft`, `kr_music`, `kr_ctl` and the `kr_jac` PE | bit-exact to the model, 1.05 cycles per sample | `make full_mant` (`top_large.py full_frame_m8`) |
| Simulation rate of the full-size build (C++ -O2) | 11,755 cycles per wall second (19,391 per CPU second) on one thread, 2,061 on two, 1,826 on four, on eight loaded cores, on release 1.0's RTL | | `top_large.py full_ingress_short` on the `make full` build |
| Random top-level cases (sizes, CFAR, angle, refinement, banks, latency, stalls, SLVERR, reset) | 9 of 9 seeds pass in CI, and seeds 9 to 60 pass outside it (41 and 53 failed with AXI_IDLE low after CTRL.STOP before the AXI manager fix and now pass) | every output equal to the model | `top_random_1` to `top_random_8` and `top_random_22` (`make test`), `dv/top/top_random.py SEED` |
| Power-map noise floor against double precision, -1 dBFS tone on 4 LSB rms noise | +0.0016 dB | at most 0.1 dB | `top_precision` (`make test`) |
| Strongest non-target bin against double precision | -0.0001 dB | within 1 dB | `top_precision` (`make test`) |
| Noise floor, DC plus -0.5 dBFS tone at the block-exponent edge | -0.0002 dB | at most 0.1 dB | `top_precision` (`make test`) |
| AXI read bandwidth, one client, 1 us latency, out-of-order return | 13.89 GB/s | 12.8 GB/s | `ctl_axi_bw` (`make test`) |
| Doppler pass throughput in steady state | 2.000 samples per cycle | 2 | `dfft_throughput` (`make test`) |
| Angle FFT interval per detection, 128 x 16 grid | 2,224 cycles | 2,300 | `afft_interval` (`make test`) |
| Solver eigenvalue error, 1,000 matrices, 40 dB spread, 6 sweeps | 2.68e-6 of the largest (2^-18.5) | 2^-16 | `make jac_full` |
| Solver noise-subspace angle, same set | 6.89e-5 rad | 1e-3 rad | `make jac_full` |
| Solver interval per matrix, load and unload overlapped | 55,057 cycles | 60,000 | `make jac_full` |
| Two targets half a beamwidth apart, 20 dB SNR, 500 trials | 500 resolved, azimuth RMSE 5.559e-4 cycle per element, 1.000 x double precision | 90 %, within 10 % | `make refine_full` |
| Same pair between two Doppler bins, DOP_AVG_EN clear, 500 trials | 500 resolved, RMSE 8.572e-4 cycle per element, 1.000 x double precision | 90 %, within 10 % | `make refine_avg` |
| Same pair and trials, DOP_AVG_EN set | 500 resolved, RMSE 5.148e-4 cycle per element, 1.000 x double precision | 90 %, within 10 % | `make refine_avg` |
| Refinement interval per detection | 55,004 cycles at most, median 54,998 | 60,000 | `make refine_full` |
| Ingress at 16 channels x 20 Msps with 5 us write stalls | TREADY never fell, cube exact | lossless | `top_ingress_rate` (`make test`) |
| End-to-end frames with the cube at M = 12 and 8, Nd 64 and Nd 512 | every cube, exponent, power-map, point-cloud and status word equal to the model | bit-exact to the model | `top_mant12_nd64`, `top_mant12_nd512`, `top_mant8_nd64`, `top_mant8_nd512` (`make test`) |
| 4 LSB rms noise at M = 8 and 12 | every block of up to M bits stored exactly, cube equal to the model | stored exactly | `top_mant_noise` (`make test`) |
| Ingress at 16 channels x 20 Msps with 6 us write stalls at M = 12 and 8 | at most 114 and 81 of 256 staging entries used, no input wait over 4 cycles | lossless | `cube_stall_5us_m12`, `cube_stall_5us_m8` (`make test`) |
| Doppler pass beside an acquiring M = 12 frame at 16 channels x 20 Msps, 1 us latency | 1.713 samples per cycle (Nd 32, T 4); 1.062 at Nd 512, T 1 | 1.350 and 0.932 (Karratha-RSP Interface, section 6.2) | `top_mant_overlap` (`make test`), `make mant_overlap_full` |
| Doppler pass throughput in steady state at M = 12 and 8 | 1.998 (Nd 64) and 2.000 (Nd 512) samples per cycle at each | 2 | `dfft_throughput_m12`, `dfft_throughput_m8` (`make test`) |

The cube takes Nr x Nd x T x 4M bytes: at Nr 512, Nd 64 and T 12 that is
24 MiB at M = 16, 18 MiB at M = 12 and 12 MiB at M = 8, and at full size
(Nr 2048, Nd 512, T 12) 768, 576 and 384 MiB.

The requirements' precision and resolution targets are measured at M = 16,
the format of release 1.0. The same figures at M = 12 and 8 are given below
as characterisation, in dB against double precision for the precision scenes
at Nr 512 (Karratha-RSP Verification Model, section 4.1, also at Nr 128).

| Figure | M = 16 | M = 12 | M = 8 | Measured by |
|---|---|---|---|---|
| Noise-floor rise, -1 dBFS tone on 4 LSB rms noise | +0.0056 | +0.0056 | +0.0129 | `make precision_mant` |
| Strongest non-target bin, same scene | -0.0001 | -0.0009 | +0.0224 | `make precision_mant` |
| Noise-floor rise, DC plus -0.5 dBFS tone at the exponent edge | -0.0003 | 0.0000 | +0.0467 | `make precision_mant` |
| Strongest non-target bin, same scene | -0.0004 | -0.0002 | -0.0140 | `make precision_mant` |
| Two targets half a beamwidth apart, 20 dB SNR, 500 trials, resolved | 500 | 500 | 500 | `make refine_mant` |
| Azimuth RMSE, same trials (x double precision on the same snapshot) | 5.218e-4 (1.000) | 5.216e-4 (1.000) | 5.229e-4 (1.000) | `make refine_mant` |

## Implementation

Each unit is synthesized on its own for ASAP7 with the OpenROAD flow scripts
(`make synth UNIT=<unit> FILELIST=<list>`) and timed at the 1,876 ps clock
before placement, at NR_MAX 512 and ND_MAX 64 where the unit has a size
parameter, and `kr_cfar` at ND_MAX 512, with the paths from the reset input
timed like every other path. The worst setup slack at the slow corner is given
below, with that of the worst path from the reset input. Every unit has at
least the 533.0 ps that a laid-out unit has lost between synthesis and routed
extraction, also at full size, where synthesis and extraction both time the
reset input. Handshakes between units are driven from state only, so the
reset input reaches an output without a flop only at the four block ports that
the interface specification gates with it. The commands, both corners, area
and the area breakdowns are in the synthesis document (Karratha-RSP
Synthesis, sections 6 to 8). The whole `kr_rsp` at full size (NR_MAX 2048,
ND_MAX 512), synthesized hierarchically (`make synth UNIT=kr_rsp
FILELIST=rtl/kr_rsp.f PARAMS="NR_MAX 2048 ND_MAX 512" HIER=1 CACHE=0`) on the
RTL before the last `kr_ctl` and `kr_cov` changes, has 1,597,462 cells and
725,916 um2, with +378.9 ps of setup slack at the slow corner and +863.2 ps at
the fast corner, below the margin on three paths between units (Karratha-RSP
Synthesis, section 6.2 and the known issues). The PE of `kr_jac` alone has
22,134 cells and +835.3 ps.

| Unit | Cells | Slow-corner setup slack (ps) | From the reset input (ps) |
|---|---|---|---|
| kr_ingress | 66,835 | +585.4 | +969.9 |
| kr_ingress, NR_MAX 2048 | 68,005 | +600.2 | +1014.5 |
| kr_rfft | 269,798 | +596.2 | +1263.2 |
| kr_rfft, NR_MAX 2048 | 330,405 | +639.0 | +1200.1 |
| kr_cube | 32,469 | +838.9 | +1230.8 |
| kr_dfft | 406,860 | +593.0 | +1200.6 |
| kr_dfft, ND_MAX 512 | 342,126 | +556.1 | +1179.7 |
| kr_cfar | 55,326 | +696.2 | +1198.9 |
| kr_snap | 54,721 | +617.6 | +1315.0 |
| kr_afft | 104,153 | +647.3 | +1198.7 |
| kr_cov | 47,752 | +717.4 | +1272.5 |
| kr_jac | 337,033 | +723.8 | +1259.6 |
| kr_music | 49,776 | +710.3 | +1225.3 |
| kr_ctl | 54,790 | +592.2 | +799.2 |

`make pnr` runs the same flow through routing, unit by unit, and ends with a
pass/fail check of routing, DRC and setup and hold at both corners. `kr_cube`
passes it on its release 1.0 RTL, before cube compression (`make pnr
UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f`): 27,141 cells,
every net routed, no DRC violation, and after extraction +569.5 ps setup and
+61.5 ps hold at the slow corner, +1006.5 ps setup and +7.9 ps hold at the
fast corner. It lost 351 ps of setup slack between synthesis and extraction.
The `kr_jac` PE passes it as a hardened block, routed on M2 to M5 for the
parent's grid (`make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f
ABSTRACT=1`): 22,581 cells, every net routed, no DRC violation, +508.2 ps
setup and +19.9 ps hold at the slow corner, +943.4 ps and +22.1 ps at the
fast corner, and its routed netlist passes `make gls UNIT=kr_jac_pe`. It lost
327.1 ps of setup slack from synthesis. Before its position decode was
registered it lost 533.0 ps, the largest loss measured, which sets the margin
above. The `kr_jac` top with this PE (`make pnr UNIT=kr_jac
FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe`) met setup through clock
tree synthesis and global routing (+58.0 ps, no overflow), but its detailed
routing was stopped in its first iteration, so it has no routed result.
`kr_snap` was tried twice and has no routed result: its best run had no
global-routing overflow and +6.7 ps of setup slack after global routing, and
its detailed routing did not complete on the build machine. No other unit has
been laid out (known issues).

`make gls UNIT=<unit>` runs one of the unit's own tests on its gate-level
netlist (or another named by `GLS_TEST=<test>`) and checks that every control
output is known after reset from an unknown state. On their current RTL,
`kr_cube`, `kr_snap` and `kr_rfft` pass both on their synthesis netlists at
M = 16, 12 and 8, `kr_music`, `kr_ingress`, `kr_ctl`, `kr_cov`, `kr_afft` and
`kr_cfar` (at ND_MAX 64) on their synthesis netlists, and the routed `kr_jac`
PE beside the RTL of two other PEs. `kr_cube` also passes on its release 1.0
post-clock-tree and routed netlists, the whole `kr_jac` netlist of the current
RTL passes the reset check, and `kr_dfft` passes it only on the netlist of its
earlier RTL.

## Verification

Formal proofs (SymbiYosys, in `make test` and `make formal`) cover the
shadow-bank swap and the frame-context rules by induction, exactly-once cube
addressing over beats at every mantissa width (M 8, 12 and 16), the cube
region bound and the 4 KB rule on the request stream after rows are cut, by
k-induction (T 1 to 12 at Nr 128, Nd 32, and T 1 to 4 at Nr 2048, Nd 512), ID reuse in the read reorder buffer
and the write burst rules by induction, in-order delivery and a delivery
time bound by k-induction at 2 IDs with 4-beat bursts and at 4 IDs with
2-beat bursts, the read ID rule by k-induction, and the STOP to AXI_IDLE
bound as a bounded proof of depth 29. `make formal_full`, outside CI, proves
exactly-once addressing over beats and cells at Nr 2048, Nd 512 for each T
from 5 to 12 and the
delivery proofs at 4 IDs with 4-beat bursts (Karratha-RSP Formal Proofs,
section 5). The coverage check of this state's CI run measured 99.2 % of
lines (7,222 of 7,279) and 97.4 % of branches (3,062 of 3,144) of `rtl/`
against the 90 % target, with all 36 cover points of the test plan hit. Of
the 36 mutants in `dv/mutants/mutants.tsv`, six of them drawn on the lines
changed for cube compression, 31 were killed by their tests in that run, 3
are proved equivalent by eqy and 2 are waived with their reasons
(Karratha-RSP Mutation Run). Every finding of the plan review names the test
or run that covers it (Karratha-RSP Plan Review, section 2).

## Known issues

Every failing test, missed target and feature not yet built is listed in
`dv/known_issues.txt`, one line and a reason each. None of them is a data
corruption or hang. In short: the full-size frames at M = 16 and 8 passed on the RTL before this state's timing changes and have not been rerun on it; only `kr_cube` (on its release
1.0 RTL) and the `kr_jac` PE have been laid out, the `kr_jac` top has not
been routed with the current PE, and `kr_snap` missed its layout twice; the
whole `kr_rsp` after synthesis has +378.9 ps of setup slack, below the
533.0 ps margin on three paths between units, and has not been run at gate
level; a flat `kr_cfar` netlist at ND_MAX 64 has +493.2 ps; the four block
ports that the reset input gates carry the reset tree delay in a layout; a Doppler pass beside an acquiring frame runs at the interface
specification's write-slot formula, well below the plan's early estimate of
1.95 samples per cycle; and some proofs run at full size only outside CI.
