# Esja-DOA

Esja-DOA is a unitary-MUSIC direction-of-arrival engine for a 4D imaging-radar
SoC. It takes job descriptors from two rings in system memory, fetches one
snapshot of up to 32 complex virtual channels per job, or up to eight
snapshots of the same range cell in neighbouring Doppler bins, forms a
spatially smoothed, forward-backward averaged real covariance through the
unitary transform, summed over the snapshots, diagonalizes it with a cyclic
Jacobi eigensolver whose angles come from a shared hybrid CORDIC, picks the
model order, scans the MUSIC pseudo-spectrum and writes one 64-byte record per job. A job can
ask for TLS-ESPRIT instead of the scan, which takes the angles from the
rotational invariance of the signal subspace with a second solve on the same
eigensolver and no grid. A 2-D job runs
this chain once on each arm of an L-shaped subarray and pairs the two arms'
angles into (u, v) sines from the snapshots. The block runs on one
clock (360 MHz in the reference flow) with an APB4 register port and a 128-bit
AXI4 master.

Release 1.2 of the block, whose ID register reads 0x454A0102, adds 2-D angle
on an L-shaped subarray, and a check of A's parity bit on every V read of the
matrix store, to release 1.1 (ID 0x454A0101), which added parity on the
matrix store with fault reporting and Doppler-neighbour snapshots to release
1.0 (ID 0x454A0100, commit 1e57bb0), which had every feature of the
requirements. A descriptor of release 1.1 (byte 23 and bytes 28 to 31 zero)
gives its record bit for bit on release 1.2. A descriptor of release 1.0
whose reserved bytes are zero gives the same record bit for bit, unless its
snapshot runs past the top of the 40-bit address space. A configuration whose
ring runs past that top, which release 1.0 wrapped round to address 0, is
refused when `ENABLE` is written. The tree after release 1.2 adds
TLS-ESPRIT (`METHOD` 1 in bits 5:4 of descriptor byte 15). It is not yet a
release, and the ID register still reads 0x454A0102. A descriptor of release
1.2 has `METHOD` 0 and gives its record bit for bit, except one with byte 15
of 16 to 19, which release 1.2 found malformed and which is now an ESPRIT
job. The known issues at the end list every target that is not met
and every check that fails.

```
            APB4 slave                                   AXI4 master (128-bit)
                |                                                  |
            +--------+   config, tables, doorbells     +-------------------------+
            | ej_reg |-------------------------------->|         ej_dma          |
            +--------+<--+ events, ring indices        | descriptors, snapshots, |
             |  irq       |                            | records, two buffers of |
             |            |                            | eight snapshots each    |
             |        +---------+  descriptor, snapshot +-------------------------+
             |        | ej_jobq |<--------------------->   ^ snapshot       ^ record
             |        +---------+                          |                |
             |            | job context                    |                |
             |            v                                |                |
             |   +---------+  +--------+  +--------+  +--------+  +--------+  +---------+  +--------+
             |   | ej_prep |->| ej_cov |->| ej_jac |->| ej_mdl |->| ej_esp |->| ej_spec |->| ej_res |
             |   +---------+  +--------+  +--------+  +--------+  +--------+  +---------+  +--------+
             |        |           |        | ^|  |        |        | |  second   |  |
             |        |           |        | +|--|--------|--------+ |  solve    |  |
             |   =====+===========+========+==|==+========+==========+===========+==+====  owner mux
             |        |           |           |  |                     |
             |   +---------+   +-----------+  |  +------------------+  |
             |   | ej_rot  |   | ej_mstore |<-+  |    ej_cordic     |<-+
             |   | 4 lanes |   | 8 banks   |     | tagged, 1 op/cyc |
             |   +---------+   +-----------+     +------------------+
```

## Features

- Two descriptor rings (urgent and normal) with strict priority at job
  boundaries and an anti-starvation count, one job fetched ahead, records in
  acceptance order, every descriptor check of the interface specification,
  and `ENABLE` refused while a ring ends above 2^40 - 1.
- Channel map, four calibration sets, block-floating normalization.
- Unitary transform for even and odd M (4 to 16), spatial smoothing over
  L - M + 1 subarrays (L up to 32), diagonal loading, 47-bit trace, 24-bit A
  with a shared exponent, exactly symmetric.
- Doppler-neighbour snapshots: a descriptor names up to eight snapshots at
  `ADDR` + n × `STRIDE` (`NX` extra cells, a signed stride that is a
  multiple of 16). Every snapshot is calibrated with one block exponent for
  the job, their covariances are summed exactly in 43 bits, and MDL counts
  2 (L - M + 1)(NX + 1) observations. A descriptor with `NX` and `STRIDE`
  zero is a job of one snapshot.
- 2-D angle on an L-shaped subarray: the x arm is virtual channels 0 to
  L - 1 with the corner at channel 0, and the y arm is the corner and
  channels L to L + LY - 2, with LY in the register `Y_ARM`. A descriptor
  with `MY` (byte 23) not zero gives the y arm's subarray size and grid
  (`START_Y`, `STEP_Y`). Each arm runs through the chain as a 1-D job with
  its own normalization shift and block exponent, a non-zero K limits each
  arm's MDL estimate, and `ej_spec_pair` then pairs the angles by the
  least-squares map over the beams of both arms (the products on the lanes,
  the steering values from the CORDIC, no multiplier added). The record
  holds up to four (u, v) pairs with their powers, strongest first, and both
  arms' sweeps, exponents and noise, and is marked `TWO_D` in its status.
- Cyclic Jacobi eigensolver in tournament order with a phantom index for odd
  M, angles from CORDIC VECTOR and ROTATE operations, the off-norm test against
  a trace-relative threshold, a 10-sweep cap, a sort that keeps indices.
- MDL model order on the rank-limited eigenvalue set, or the descriptor's
  source count, and the mean noise eigenvalue.
- MUSIC scan of up to 512 bins with a phase accumulator, streaming minima,
  parabolic refinement, reciprocal peaks, wrap-around handling of a
  full-circle grid.
- TLS-ESPRIT (`METHOD` 1), 1-D and 2-D, in `ej_esp` between the model
  order and the scan: the invariance products of the K signal eigenvectors
  in the unitary element order, the 2K x 2K total-least-squares matrix
  accumulated on the lanes and solved on `ej_jac` (closed form for K = 1), a
  pencil rotation that keeps end-fire sources away from a singular pencil,
  the pencil matrix without a division, its eigenvalues by Hessenberg
  reduction and shifted QR steps of Givens rotations (quarter turn for
  angles beyond 45°, exceptional shift, complex-pair test, a cap of 16
  steps) and one CORDIC VECTOR per angle. The grid fields are not read. The
  record gives the angles in ascending order, the sweeps of the second solve
  and the QR steps (bytes 38 and 39). Every product runs on the lanes, so no
  multiplier is added.
- Bus errors turned into record status, abort with drain, result ring full
  stall, write-error stop, interrupt coalescing by count and timeout.
- Parity on every element of A and V in the matrix store over its data and
  its word address in the bank, checked on the elements that each Jacobi and
  spectrum read uses. A read of V also checks A's parity bit of its word, so
  a read that a bank macro serves from another word whose address differs in
  one bit is caught for A and for V, and reported as an error of A. A parity
  error ends its job with status STORE_ERROR at the next step boundary and is
  reported in `STORE_FAULT` (field, bank, word and phase of the first error),
  `STORE_COUNT` and the interrupt cause `STORE_FAULT`. `STORE_INJECT` stores
  A or V of the next computed job with inverted parity to test the path.
- 19 multipliers: 16 in the lanes and 3 in the CORDIC tail.
- Storage arrays (matrix store, calibration table, snapshot buffers,
  covariance group buffer, prep's normalized words, the pair sums of
  2-D jobs) in 21 ASAP7
  register-file macros behind `ej_ram_1r1w`, with flip-flops for any other
  shape or when the define `EJ_RAM_MACRO` is not set.

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptor and record layouts, job flow), `arithmetic.rst` (bit-exact
arithmetic), `microarchitecture.rst` (units and the ports between them),
`design_review.rst`, `test_plan.rst`, `formal.rst`, `mutants.rst` and
`synthesis.rst`. The
register header for software is `sw/ej_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `ej_top.f` file list, `include/` localparam files, `gen/` generators of the two constant tables |
| `dv/model/` | bit-exact C reference model, called over DPI-C |
| `dv/tb/`, `dv/vip/` | top-level testbench, AXI4 memory model, APB4 driver, bus checkers |
| `dv/cordic/`, `dv/rot/`, `dv/jac/`, `dv/front/`, `dv/back/`, `dv/jobq/`, `dv/dma/` | unit and cluster testbenches with their bound checkers |
| `dv/scen/`, `dv/tests/cases/` | scenario generator, float references, accuracy and resolution scripts, generated test inputs |
| `dv/macros/` | simulation models of the register-file macros, written from their liberty views, and the bound checker of `ej_ram_1r1w` |
| `dv/formal/`, `dv/cover/`, `dv/mutants/` | proofs, coverage flow, mutant table |
| `dv/gls/` | gate-level testbench for Icarus Verilog |
| `syn/` | elaboration scripts, OpenROAD flow configuration, constraints and report scripts |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
and eqy, Verible, Icarus Verilog for the gate-level check, Python 3 with NumPy
and SciPy, and the OpenROAD flow with the ASAP7 platform.

| command | what it does |
| --- | --- |
| `make ci` | the test command: lint, elab, every test, the proofs, coverage and the active mutants, ending with `N passed, N failed` (this is what `.ci/run` calls) |
| `make lint` | Verilator `-Wall` and slang on the shipped file list, and on `ej_jac` and `ej_rot` at the sizes of their layouts |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage over the tests |
| `make synth` | ASAP7 synthesis and timing of the whole design in the OpenROAD flow (outside CI) |
| `make pnr`, `make pnr UNIT=<unit>` | layout of every unit and of the owner multiplexers and reset synchronizer of `ej_top`, one at a time, one result line each, failing if any misses (outside CI) |
| `make gls`, `make gls-rtl` | the M = 4 job, a job of two snapshots and a 2-D job on the synthesized netlist, or on the RTL, in Icarus Verilog (outside CI) |
| `make mdl-rate`, `make resolution-auto`, `make resolution-doppler` | model-order figure with one and four snapshots, resolution with automatic K, and resolution with four snapshots (outside CI) |
| `make test-esp`, `make test-esp-tls`, `make test-esp-pen`, `make test-esp-qr`, `make test-esp-ang` | unit testbenches of `ej_esp` and its modules against the model's ESPRIT stages (in `make test`) |
| `make resolution-esprit`, `make resolution-esprit-auto`, `make esprit-qr-study` | TLS-ESPRIT resolution figure with K given and automatic against a float64 unitary TLS-ESPRIT, and the float64 study of the QR step counts (outside CI) |
| `make resolution-2d`, `make resolution-2d-auto`, `make resolution-2d-same-u`, `make resolution-2d-same-u-auto` | 2-D figures: two sources 0.1 apart in u and v, and two sources at one u, with K given and automatic (outside CI) |

## Measured results

Every figure below was measured by the make target named beside it, on the
RTL with the macro models unless it says model.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| mean cycles per job, M = 16, L = 32, K = 2, 256 bins, zero-wait memory, 200 jobs | 11,951 (worst 13,765) | at most 20,000 | `make test-top-speed` |
| cycles per job at the 10-sweep cap (convergence forced false), 12 jobs | worst 21,133 | at most 28,000 | `make test-top-speed_cap_forced` |
| mean cycles per job with eight snapshots, M = 16, L = 32, K = 2, 256 bins, zero-wait memory, 200 jobs | 13,929 (worst 16,222) | at most 20,000 | `make test-top-speed_n8` |
| cycles per job with eight snapshots at the 10-sweep cap (convergence forced false), 12 jobs | worst 23,590 | at most 28,000 | `make test-top-speed_n8_cap_forced` |
| mean cycles per 2-D job, L = LY = 16, M = MY = 12, K = 2, 256 bins, zero-wait memory, 200 jobs | one snapshot: 14,547 (worst 16,702); eight snapshots: 16,175 (worst 17,636); the 1-D figures above are unchanged | figure only | `make test-top-speed_2d`, `make test-top-speed_2d_n8` |
| TLS-ESPRIT: two sources 0.1 apart, 20 dB, L = 32, M = 16, K given as 2, 500 trials through the top level, against a float64 unitary TLS-ESPRIT on the same snapshots | both found in 100 % (float64 100 %), RMS error 0.999 times float64 | at least 90 %, at most 1.25 times (plan) | `make resolution-esprit` |
| the same with automatic K | both found in 100 %, RMS error 0.998 times float64 | figure only | `make resolution-esprit-auto` |
| TLS-ESPRIT: mean cycles per job, M = 16, L = 32, K = 2, two sources 0.1 apart at 20 dB, zero-wait memory, 200 jobs | 11,012 (worst 13,006), every record equal to the model | at most 20,000 (plan) | `make test-top-speed_esprit` |
| TLS-ESPRIT with both solves at their 10-sweep caps (convergence forced false), 12 jobs | worst 21,662 | at most 28,000 (plan) | `make test-top-speed_esprit_cap_forced` |
| TLS-ESPRIT at K = 4, M = 16, L = 32, 50 jobs | mean 15,519 (worst 17,115) | figure only | `make test-top-speed_esprit_k4` |
| TLS-ESPRIT abort latency, landings in every phase of `ej_esp` and in the second solve | worst 230 cycles (the pencil at K = 4), 99 in the second solve | at most 512 | `make test-top-esprit_abort` |
| cycles per Jacobi step, M = 16 | mean 122.9, worst 162 | 110 to 127 (plan budget) | `make test-jac` |
| eigenvalue error against `numpy.linalg.eigh`, 200 jobs, RTL of the eigensolver cluster | worst 2^-15.64, median 2^-17.62 of lambda_max | at most 2^-13 | `make test-jac-accuracy` |
| max abs(V^T V - I), 200 jobs, RTL of the eigensolver cluster | worst 2^-15.05, median 2^-16.43 | at most 2^-14 | `make test-jac-accuracy` |
| the same two figures on the bit-exact model | 2^-15.64 and 2^-15.05 | as above | `make test-top-accuracy` |
| two sources 0.1 apart, 20 dB, L = 32, M = 16, K given as 2, 500 trials through the top level | both found in 100 %, RMS error 1.00 times float64 MUSIC, every record equal to the model | at least 90 %, at most 1.25 times | `make test-top-resolution` |
| the same with automatic K | both found in 100 %, 1.002 times float64 MUSIC | | `make resolution-auto` |
| two sources 0.1 apart, four snapshots of independent amplitudes and noise, L = 32, M = 16, K given as 2, 500 trials through the top level, against float64 MUSIC on the same summed covariance | 20 dB: both found in 100 %, RMS error 1.001 times float64; 10 dB: both found in 100 %, 1.000 times float64; every record equal to the model | figure only | `make resolution-doppler` |
| 2-D: sources at (u, v) = (0, 0) and (0.1, 0.1), 20 dB per channel, L = LY = 16, M = MY = 12, K given as 2, 500 trials through the top level, against a float64 model of the same method | both found and correctly paired in 97.4 % (float64 97.4 %), RMS error of u 1.000 and of v 1.000 times float64, every record equal to the model | at least 90 %, at most 1.25 times (figures of the 2-D plan) | `make resolution-2d` |
| the same with automatic K | 98.8 % (float64 98.8 %), u 1.001 and v 1.000 times float64 | as above | `make resolution-2d-auto` |
| two sources at one u, (0, 0) and (0, 0.3), K given as 2 and automatic | 80.8 % and 82.0 % (float64 81.2 % and 82.6 %), u and v within 1.004 times float64; every record equal to the model (known issues) | figure only | `make resolution-2d-same-u`, `make resolution-2d-same-u-auto` |
| MDL picks the true K, 20 dB, M = 16, L = 32, 200 trials each on the model | one snapshot: 1 source 82.5 %, 2 76.0 %, 3 72.5 %, 4 100 %; four snapshots: 93.0 %, 88.5 %, 93.5 %, 100 % | figure only | `make mdl-rate` |
| abort latency at zero wait with ring space, landings in every phase | worst 147 cycles (a Jacobi step) | at most 512 | `make test-top-abort` |
| abort latency of 2-D jobs at NX = 7, landings in every phase of both arms and in pairing | worst 294 cycles (the calibration of eight snapshots in prep), 145 in pairing | at most 512 | `make test-top-two_d_abort` |
| matrix-store parity: one flipped bit in every phase that reads the store at M = 4, 5 and 16, injection of A and V at M = 4, 5, 12 and 16, every M from random store contents | every record, `STORE_FAULT` field, `STORE_COUNT` and interrupt as specified, no error without a fault | | `make test-top-store_flip_m4` (and `_m5`, `_m16`, `store_inject`, `store_power_up`, `store_unread`, `store_rules`, `store_abort`, `store_reset`, `store_race`), `make test-jac` |
| matrix-store reads that a bank macro serves from the word one address bit away, at M = 4 and 16 | every case caught with the addressed word in the report, as an error of A in the phase of the read, also in the V pass and the spectrum; reads two address bits away are not caught, as specified | every case caught | `make test-top-store_addr_m4`, `make test-top-store_addr_m16` |
| descriptors of release 1.0 (74 records) and of release 1.2 (115 records: 1-D jobs at every M with one to eight snapshots, 2-D jobs at LY 5, 9, 12, 16 and 29, every malformed rule, bus errors) against the records of each release's model, built from its commit | every record equal; the current model equal to both releases' models on 8,000 further drawn jobs each, and to the model of release 1.1 on 1,280,000 drawn 1-D jobs of release 1.1 with `Y_ARM` drawn from 0 to 29 (model against model, no RTL run) | every record bit for bit | `make test-top-compat10`, `make test-top-compat12`, `make compat10-model`, `make compat12-model`, `make compat11-model` |
| ring placed to end exactly at 2^40 - 1 and one slot beyond, for each ring | jobs run through the top slot and back to slot 0; `ENABLE` refused with PSLVERR beyond | | `make test-top-ring_reach` |
| `STORE_INJECT` with computed jobs back to back | only the first computed job takes the injection; the shortest gap from its handoff to the next job taken by cov was 20 cycles | | `make test-top-store_inject_back` |
| CORDIC error against double precision | ROTATE 1.24 LSB, VECTOR 0.61 LSB, RECIP 2^-17.9 | limits of `doc/arithmetic.rst` | `make test-cordic` |
| line and branch coverage, on commit c7b6678 | 99.4 % of lines (6,113 of 6,149) and 98.9 % of branches (3,038 of 3,073), 249 of 250 plan cover points (known issues) | at least 90 %, every plan point | `make coverage` (in `make ci`) |
| formal proofs (CORDIC tags and latency, bank mapping, the store schedule with its pass and step bounds at M = 4, 5 and 6 and every parity-checked element written in the job before it is read, a V read that a bank serves from another word flagged through A's parity bit, Jacobi ordering at M = 4, 5, 6 and 16, job path for 1-D and 2-D jobs with one record a job and the held arm 0 of a 2-D job reaching only its own record, every snapshot requested once and in order at `ADDR` + n × `STRIDE`, 4 KB splits and beat words of `ej_dma`, bounded response, and on a model of the unit handshakes the chain of six units with the loop through `ej_jac`, which loses, duplicates and reorders no context) | all proved except the progress bounds of the six-unit chain (known issues), unbounded or by k-induction at the stated depth; with bus and chain waits of two cycles and at most two snapshots a job, a record is reported at least every 29 cycles and an abort completes within 20 | proved | `make formal` |
| mutants, 38 live (`doc/mutants.rst`), on commit c7b6678 | 33 killed, 3 proved equivalent, 2 waived (known issues) | every one killed or proved, at most two waived | `make ci`, `make mutant-eqy-m08`, `make mutant-eqy-m14`, `make mutant-eqy-m45` |
| standard-cell area, ASAP7, after synthesis, macros excluded | 40,055 um^2, a miss (known issues) | at most 35,000 um^2 | `make synth` |
| register-file macros | 21 (9 of 32x46, 10 of 64x64, 2 of 128x64), 3,585 um^2 | | `make synth` |
| cells | 338,541 standard cells and 21 macros | | `make synth` |
| multipliers | 19 (16 lanes, 3 CORDIC) | at most 20 | `make synth` |
| worst setup slack at 2,778 ps, WC corner, before placement | +269 ps (`pwdata` to `pslverr`), no failing endpoint | at least 0 | `make synth` |
| worst hold slack, BC corner, ideal clock, before placement | -30 ps | none before placement | `make synth` |
| gate-level check from unknown state, the M = 4 job, a job of two snapshots and a 2-D job (L = LY = 8, M = MY = 6, two sources), RTL with macro models in Icarus | the three records equal to the model, written in cycles 782, 1,752 and 5,195 | | `make gls-rtl` |
| the same on the synthesized netlist of this tree | fails: record 0 with two unknown digits in its first angle (known issues) | records equal to the model | `make gls` |
| `.ci/run` wall-clock time, 8 cores, clean clone, empty HOME, no other build on the machine | 1,736 s (29 minutes), 278 passed, 0 failed, the 11 known failures run and not counted, on commit c7b6678 | about 30 minutes (aim) | `.ci/run` |

### Place and route

`make pnr` lays out, one after the other, the thirteen units and the four
modules of `ej_top` itself (the owner multiplexers `ej_top_rot_mux`,
`ej_top_ms_mux` and `ej_top_cor_mux` and the reset synchronizer
`ej_rst_sync`), each alone with its submodules and macros, from
`syn/config.mk` and `syn/constraint.sdc` (`doc/synthesis.rst`). `ej_top`
holds only these instances and wires, so every cell of the design is in one
of the layouts. The design is above the 40,000 cells that one layout can hold
on the project's machines, so it is laid out unit by unit, and `ej_rot` and
`ej_jac`, which are above that size alone, at reduced size through their
module parameters. The port budgets split the period between a sending unit,
the glue and a receiving unit. The wires between the layouts are not timed
after placement; those paths are timed only in `make synth`. `make pnr`
fails when a layout has an unrouted net, a router DRC violation or a negative
setup or hold slack at WC or BC, or when its flow stops. It uses every core
(`NUM_CORES`), and the detailed routing of the large units takes up to
13.6 GB, so nothing large should run beside it. Each line below was printed
by `syn/pnr_report.py` for a layout of `make pnr` (slack in ps at 2,778 ps).

| unit | size | cells | area (um^2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | DRC | routed | result | run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ej_jac` | M up to 8 | 42,577 | 5,043 | 43 % | +45 / +172 | +21 / +17 | 0 | yes | pass | this tree |
| `ej_esp` | full | 48,437 | 5,404 | 42 % | +40 / +174 | +35 / +22 | 0 | yes | pass | this tree |
| `ej_spec` | full | 48,273 | 5,536 | 43 % | +54 / +182 | +59 / +35 | 0 | yes | pass | this tree |
| `ej_cov` | full | 42,194 | 4,610 | 42 % | +97 / +197 | +46 / +22 | 0 | yes | pass | 97a68d4 |
| `ej_rot` | 2 lanes | 31,189 | 3,699 | 56 % | +55 / +178 | +26 / +19 | 0 | yes | pass | release 1.2 |
| `ej_cordic` | full | 26,078 | 3,165 | 41 % | +33 / +619 | +33 / +21 | 0 | yes | pass | release 1.2 |
| `ej_prep` | full | 23,677 | 2,514 | 23 % | +14 / +156 | +64 / +20 | 0 | yes | pass | f081df9 |
| `ej_mstore` | full | 11,538 | 1,185 | 57 % | +106 / +589 | +33 / +22 | 0 | yes | pass | this tree |
| `ej_mdl` | full | 10,337 | 1,123 | 23 % | +66 / +185 | +32 / +20 | 0 | yes | pass | this tree |
| `ej_reg` | full | 9,489 | 1,051 | 61 % | +80 / +188 | +35 / +17 | 0 | yes | pass | this tree |
| `ej_jobq` | full | 6,568 | 696 | 60 % | +18 / +157 | +32 / +25 | 0 | yes | pass | this tree |
| `ej_dma` | full | 5,772 | 601 | 63 % | +164 / +225 | +22 / +14 | 0 | yes | pass | this tree |
| `ej_res` | full | 4,139 | 422 | 25 % | +87 / +192 | +23 / +22 | 0 | yes | pass | this tree |
| `ej_top_rot_mux` | full | 6,620 | 533 | 8 % | +239 / +402 | +90 / +44 | 0 | yes | pass | this tree |
| `ej_top_ms_mux` | full | 2,460 | 206 | 14 % | +411 / +488 | +66 / +33 | 0 | yes | pass | this tree |
| `ej_top_cor_mux` | full | 716 | 74 | 47 % | +1529 / +1606 | +35 / +27 | 0 | yes | pass | this tree |
| `ej_rst_sync` | full | 77 | 4 | 6 % | +681 / +765 | +30 / +22 | 0 | yes | pass | this tree |

The lines marked "this tree" were laid out from the present sources. The
other four units were not laid out again, because their RTL, configuration
and constraints have not changed since the release or commit in the last
column. Those layouts were run while `NUM_CORES` was 4 by default, and
whether a run on every core gives the same lines for these units was not
checked. `ej_jobq`, `ej_dma` and `ej_reg`, whose inputs have not changed
either, gave on this tree with every core the lines that the table held at
commit a7929b0.

`syn/eco_hold.tcl`, which repairs hold in a routed layout in place with hold
buffers and incremental routing of the changed nets, is run by
`make eco-hold UNIT=ej_spec` at commit a7929b0 and by no target of this tree.

## Known issues

Failing checks stay in the suite and are listed in `dv/known_failures.txt`
with the failure that each one shows. A listed check counts as a known
failure only when its log shows that failure and no other, and otherwise
fails CI (`doc/test_plan.rst`).

- `make gls` fails on the netlist of this tree. Records 1 and 2 equal the
  model, and record 0 has two unknown hexadecimal digits in the low half of
  its first angle (X91X against 0x9919). The same testbench on the RTL from
  unknown state passes (`make gls-rtl`, `make gls-rtl-flops`). The cause was
  not found.
- The standard-cell area after synthesis is 40,055 um^2 (`make synth`),
  above the target of at most 35,000 um^2. `ej_esp` takes 5,131 um^2 of it,
  against about 800 um^2 in the plan, because its working values are held
  in flip-flops (the four-row window of V, 36 pencil slots of 22 to 24 bits
  and the lane operands of the QR passes). Of that, `ej_esp_tls` takes
  1,607 um^2, `ej_esp_qr` 1,499 (101 in `ej_esp_givens`), `ej_esp_pen`
  1,140 (24 in `ej_esp_pen_src`), `ej_esp_ang` 377 and the logic of
  `ej_esp` outside its modules 507. Moving the working values into A of the
  matrix store is the plan's way to recover the area and was not done.
- `cover-report` fails because no run hits the plan cover point
  `cg_pair.counts.x_3_y_1` (coverage row of the measured results).
- The MUSIC and 2-D cycle figures above were measured on release 1.2 and not
  again with `ej_esp` in the chain, which a MUSIC context passes through one
  register stage (`test-top-compat12` took 493,196 cycles against 493,071
  for its 115 records).
- `formal-chain-progress` fails: the abort bound of the six-unit chain model
  is left undecided, and CI stops each of its two tasks after 15 minutes
  (`dv/known_failures.txt`). The chain task itself (`formal-chain`) proves
  that the loop through `ej_jac` loses, duplicates and reorders no context on
  a model of the unit handshakes, which the chain checker asserts on the RTL
  in every simulation.
- With K = 3 and 4 the QR iteration can reach its cap of 16 steps: in a
  float64 study of the exact rule, 1 of 20,000 trials at K = 3 and 4 of
  20,000 at K = 4 (40 dB, eight snapshots), and such a job reports the
  diagonal with SWEEP_CAP set, which put two angles off by about 0.1 in two
  of three capped trials. No K = 2 trial reached the cap (at most 14 steps).
- The saturation count of the accumulation passes of G is defined only when
  no lane accumulator clamps (`doc/arithmetic.rst`). With orthonormal
  columns of V none clamps, and no test drives a clamp.
- The float64 TLS-ESPRIT reference fails for a noise-free source exactly at
  u = 1, because its E22 is singular, so the directed end-fire tests compare
  the model and the RTL with each other and the true angles, not with it.
- `test-top-sweep_cap` and `test-top-speed_cap` fail: no input is known that
  stops at the 10-sweep cap unless the convergence test is forced false. A
  search on the model (400,000 random jobs over every M, hill-climbing on
  M = 16 snapshots and 232,000 variants of the slowest ones, run outside the
  make targets with a script that is not in the repository) found jobs that
  converge in the tenth sweep but none at the cap. The cap, its flag and its
  timing are tested with the convergence test forced false
  (`test-top-sweep_cap_forced`, `test-top-speed_cap_forced`, and the cluster
  test).
- The pairing modules take 1,727 um^2 of standard cells (`ej_spec_pair`
  959, `ej_spec_pair_map` 767, `make synth`) beside the macro of their sums,
  against about 1,200 um^2 that the plan gave all new 2-D state. The beams
  and steering values of one snapshot (432 flip-flops) and the 32 to 1
  window multiplexer of the pairing could move into an array or narrow, and
  were not changed.
- Two sources at one u and different v, (0, 0) and (0, 0.3), are both found
  and correctly paired in 80.8 % of 500 trials with K given as 2 and 82.0 %
  with automatic K, below the 90 % of the plan's main 2-D figure, which this
  case does not have as a target. The float64 model of the same method gives
  81.2 % and 82.6 %, so the shortfall is the method's: with one snapshot the
  x arm's MDL over-estimates the single direction it sees, or the two
  sources cancel on the x arm (`make resolution-2d-same-u`).
- The hold buffers of `ej_cov` (1,206 in the layout of release 1.0) were
  649 in release 1.1 and 628 in the layout of commit 97a68d4. Of
  the 898 that its clock tree synthesis inserted with the
  platform's macro liberty, 431 delayed the group buffer write data, because
  clock tree synthesis balances the macro clock pins against the average
  flop and clocked the macros up to 49 ps late. `syn/config.mk` now gives
  `ej_cov` a copy of the macro liberty with a clock tree path of 150 ps
  (`syn/macro_lib.py`), so the macros are clocked earlier, which left 12 of
  the 649 of release 1.1 on the write data. The other 634 were on the inputs `prep_snap_i`
  and `prep_ctx_i`, whose flops were clocked up to 26 ps after the flop that
  the port delays refer to. The cause was fixed in the clock-tree settings,
  not in the RTL, and is measured after clock tree synthesis only.
- `ej_rot` is laid out with 2 of its 4 lanes and `ej_jac` with M up to 8
  (`doc/synthesis.rst`), not at full size. The reduced `ej_jac` has shallower
  multiplexers than the full one, so its slack is optimistic for the full
  unit. The reduced sizes are simulated by `test-rot-layout` and
  `test-jac-layout`, and `make lint` also checks `ej_jac` at M_MAX = 8 and
  `ej_rot` at two lanes.
- The wires between the layouts are not timed after placement, because the
  units and the modules of `ej_top` are laid out one at a time. The path
  from the hold flag of `ej_spec` to the ready of `ej_res` leaves `ej_res` no
  glue share on the wire back to `ej_spec` (`doc/synthesis.rst`).
- Automatic model order over-estimates or under-estimates K for some single
  smoothed snapshots (figure above), because MDL counts the overlapping
  subarrays as independent observations. With L = M + 1 the criterion picks
  K = 2 for one source in about 1 of 20 noise draws.
- A Jacobi step at M = 16 takes up to 162 cycles, and the prep and cov phases
  take 51 and 335 cycles at M = 16, L = 32 with one snapshot, and 32 and 319
  more for each further snapshot (`make test-jac`, `make test-front`), above
  the plan's budgets of 127, about 40 and about 320 for one snapshot and
  within those of 40 and 320 for each further one. The job targets hold.
- The random test checks each ring choice against a window of doorbell
  readings that is wider than the interface's rule (`doc/test_plan.rst`),
  because the ports do not show when the engine saw a doorbell. Only one ring
  is allowed in 160 of 168 choices on seed 1, and in 190 of 200, 145 of 161
  and 181 of 189 on seeds 2 to 4 (`make test-top-random-1` to `-4`). The
  other choices pass if the ring taken is allowed by some reading.
- The random test ends by checking stimulus goals (every snapshot count from
  1 to 8 among computed records, a later snapshot split at 4 KB, a computed
  2-D TLS-ESPRIT record, an abort, a reset and others). CI runs seeds 1 to 4.
  Seeds 5 to 200 were run outside CI in the same way
  (`+test=random +seed=<seed>`), on a reduced build of the top-level
  testbench rather than the build that CI uses, and 194 of the 196 passed.
  Seeds 78 and 131 each missed one goal of their own draw (no computed 2-D
  TLS-ESPRIT record), and every record of both runs matched the model. Such a
  run prints `FAIL random` like a real failure, so the log of a run on
  another seed must be read.
- The parity trees with the word address keep 661 ps of setup slack on the
  path from `ej_jac` into the store macros in `make synth`.
- A descriptor whose snapshot runs past the top of the 40-bit address space
  is now MALFORMED, also with one snapshot. Release 1.0 read such a snapshot
  with its address wrapped round to 0, so a descriptor of that release keeps
  its record bit for bit only if its snapshot lies inside the address space.
- The job-path proof bounds the gap between records (29 cycles) and the
  abort (20 cycles) only for jobs of at most two snapshots. With eight
  snapshots a 1-D job reaches a gap of 39 cycles and no bound is proved
  (`doc/formal.rst`). The abort bound of 512 cycles is tested at every
  snapshot count by `make test-top-doppler_abort`.
- Parity covers the matrix store only. The calibration table, the snapshot
  buffers, the covariance group buffer and prep's normalized words have no
  check.
- Two modules are past the split at about 600 lines of logic that the
  coding rules set, counted as non-blank, non-comment lines after the port
  list: `ej_top` with 999 lines, which hold only instances, wiring and the
  owner bits now that its owner multiplexers are modules of their own
  (`ej_top_rot_mux`, `ej_top_cor_mux`, `ej_top_ms_mux`), and `ej_jac_rows`
  with 623, which its new resets took from 613 past 600. The next largest
  are `ej_spec_pair` (600), `ej_spec` (579), `ej_reg` (572), `ej_cov` (564)
  and `ej_jac` (557).
- The word address folds into one parity bit per element, so a read served
  from another word is caught only when the two addresses differ in an odd
  number of bits, and a write that lands on the wrong word is caught only
  when a read of the job reaches the overwritten word
  (`doc/interface.rst`, Matrix-store faults).
- `STORE_INJECT` now clears one cycle after the injected job leaves the
  covariance pass, because `cov_inject_done_o` is a flop. `ej_cov` masks the
  field for a job it would take in that cycle, but no such job can reach it,
  because prep takes a job only while the chain is free, and the fewest
  cycles seen from that handoff to the next job taken by cov were 20
  (`make test-top-store_inject_back`). The assertion `a_inject_not_after_done`
  is checked in every simulation but its condition never arises, so the mask
  is not exercised by any test.
- The splits of `ej_reg` and `ej_top` and the new resets were checked by the
  unit and top-level tests, whose logs and cycle counts did not change, not
  by an equivalence proof. The second split of `ej_cov` (into `ej_cov_ops`)
  was proved equivalent to the first by a miter at k-induction depth 1 that
  is not in the repository, and the split of `ej_jac` was compared output by
  output in lockstep with the unsplit unit in a testbench that is not in the
  repository either.
- Mutants m08, m14 and m45 survive their tests and are proved equivalent
  (`make mutant-eqy-m08`, `make mutant-eqy-m14`, `make mutant-eqy-m45`).
  Mutant m13 is waived because it only lets a job aborted in its first
  subarray groups leave `ej_cov` up to two cycles earlier, a latency that
  the specification leaves free. Mutant m36 is waived because it changes the
  report word of the matrix store only in the second cycle after reset,
  while the report's valid is low, so no port shows it (`doc/mutants.rst`).
- V is held with 21 bits (Q1.20), one more than the 20 bits of the
  requirements, because 20 bits missed the orthogonality target
  (max|V^T V - I| at most 2^-14) in about one job in 400
  (`doc/design_review.rst`). A and V share one 46-bit store word, so the bit
  costs no macro.
