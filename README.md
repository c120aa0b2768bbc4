# Esja-DOA

Esja-DOA is a unitary-MUSIC direction-of-arrival engine for a 4D imaging-radar
SoC. It takes job descriptors from two rings in system memory, fetches one
snapshot of up to 32 complex virtual channels per job, or up to eight
snapshots of the same range cell in neighbouring Doppler bins, forms a
spatially smoothed, forward-backward averaged real covariance through the
unitary transform, summed over the snapshots, diagonalizes it with a cyclic Jacobi eigensolver whose angles come
from a shared hybrid CORDIC, picks the model order, scans the MUSIC
pseudo-spectrum and writes one 64-byte record per job. The block runs on one
clock (360 MHz in the reference flow) with an APB4 register port and a 128-bit
AXI4 master.

Release 1.0 of the block (tag v1.0) has every feature of the requirements,
and its ID register reads 0x454A0100 (block 0x454A, version 1.0). The tree
since then adds parity on the matrix store with fault reporting and
Doppler-neighbour snapshots, which are not yet part of a release, so the ID
register still reads 0x454A0100. The known
issues at the end list every target that is not met and every check that
fails.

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
             |   +---------+  +--------+  +--------+  +--------+  +---------+  +--------+
             |   | ej_prep |->| ej_cov |->| ej_jac |->| ej_mdl |->| ej_spec |->| ej_res |
             |   +---------+  +--------+  +--------+  +--------+  +---------+  +--------+
             |        |           |        |  |  |        |         |  |
             |   =====+===========+========+==|==+========+=========+==+====  owner mux
             |        |           |           |  |                     |
             |   +---------+   +-----------+  |  +------------------+  |
             |   | ej_rot  |   | ej_mstore |<-+  |    ej_cordic     |<-+
             |   | 4 lanes |   | 8 banks   |     | tagged, 1 op/cyc |
             |   +---------+   +-----------+     +------------------+
```

## Features

- Two descriptor rings (urgent and normal) with strict priority at job
  boundaries and an anti-starvation count, one job fetched ahead, records in
  acceptance order, every descriptor check of the interface specification.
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
- Cyclic Jacobi eigensolver in tournament order with a phantom index for odd
  M, angles from CORDIC VECTOR and ROTATE operations, the off-norm test against
  a trace-relative threshold, a 10-sweep cap, a sort that keeps indices.
- MDL model order on the rank-limited eigenvalue set, or the descriptor's
  source count, and the mean noise eigenvalue.
- MUSIC scan of up to 512 bins with a phase accumulator, streaming minima,
  parabolic refinement, reciprocal peaks, wrap-around handling of a
  full-circle grid.
- Bus errors turned into record status, abort with drain, result ring full
  stall, write-error stop, interrupt coalescing by count and timeout.
- Even parity on every element of A and V in the matrix store, checked on
  the elements that each Jacobi and spectrum read uses. A parity error ends
  its job with status STORE_ERROR at the next step boundary and is reported
  in `STORE_FAULT` (field, bank, word and phase of the first error),
  `STORE_COUNT` and the interrupt cause `STORE_FAULT`. `STORE_INJECT` stores
  A or V of the next computed job with inverted parity to test the path.
- 19 multipliers: 16 in the lanes and 3 in the CORDIC tail.
- Storage arrays (matrix store, calibration table, snapshot buffers,
  covariance group buffer, prep's normalized words) in 20 ASAP7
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
| `make ci` | the test command: lint, elab, every test and the active mutants, ending with `N passed, N failed` (this is what `.ci/run` calls) |
| `make lint` | Verilator `-Wall` and slang on the shipped file list, and on `ej_jac` and `ej_rot` at the sizes of their layouts |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage over the tests |
| `make synth` | ASAP7 synthesis and timing of the whole design in the OpenROAD flow (outside CI) |
| `make pnr`, `make pnr UNIT=<unit>` | layout of the units one at a time, one result line per unit (outside CI) |
| `make gls`, `make gls-rtl` | the M = 4 job and a job of two snapshots on the synthesized netlist, or on the RTL, in Icarus Verilog (outside CI) |
| `make mdl-rate`, `make resolution-auto`, `make resolution-doppler` | model-order figure with one and four snapshots, resolution with automatic K, and resolution with four snapshots (outside CI) |

## Measured results

Every figure below was measured by the make target named beside it, on the
RTL with the macro models unless it says model.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| mean cycles per job, M = 16, L = 32, K = 2, 256 bins, zero-wait memory, 200 jobs | 11,951 (worst 13,765) | at most 20,000 | `make test-top-speed` |
| cycles per job at the 10-sweep cap (convergence forced false), 12 jobs | worst 21,133 | at most 28,000 | `make test-top-speed_cap_forced` |
| mean cycles per job with eight snapshots, M = 16, L = 32, K = 2, 256 bins, zero-wait memory, 200 jobs | 13,929 (worst 16,222) | at most 20,000 | `make test-top-speed_n8` |
| cycles per job with eight snapshots at the 10-sweep cap (convergence forced false), 12 jobs | worst 23,590 | at most 28,000 | `make test-top-speed_n8_cap_forced` |
| cycles per Jacobi step, M = 16 | mean 122.9, worst 162 | 110 to 127 (plan budget) | `make test-jac` |
| eigenvalue error against `numpy.linalg.eigh`, 200 jobs, RTL of the eigensolver cluster | worst 2^-15.64, median 2^-17.62 of lambda_max | at most 2^-13 | `make test-jac-accuracy` |
| max abs(V^T V - I), 200 jobs, RTL of the eigensolver cluster | worst 2^-15.05, median 2^-16.43 | at most 2^-14 | `make test-jac-accuracy` |
| the same two figures on the bit-exact model | 2^-15.64 and 2^-15.05 | as above | `make test-top-accuracy` |
| two sources 0.1 apart, 20 dB, L = 32, M = 16, K given as 2, 500 trials through the top level | both found in 100 %, RMS error 1.00 times float64 MUSIC, every record equal to the model | at least 90 %, at most 1.25 times | `make test-top-resolution` |
| the same with automatic K | both found in 100 %, 1.002 times float64 MUSIC | | `make resolution-auto` |
| two sources 0.1 apart, four snapshots of independent amplitudes and noise, L = 32, M = 16, K given as 2, 500 trials through the top level, against float64 MUSIC on the same summed covariance | 20 dB: both found in 100 %, RMS error 1.001 times float64; 10 dB: both found in 100 %, 1.000 times float64; every record equal to the model | figure only | `make resolution-doppler` |
| MDL picks the true K, 20 dB, M = 16, L = 32, 200 trials each on the model | one snapshot: 1 source 82.5 %, 2 76.0 %, 3 72.5 %, 4 100 %; four snapshots: 93.0 %, 88.5 %, 93.5 %, 100 % | figure only | `make mdl-rate` |
| abort latency at zero wait with ring space, landings in every phase | worst 149 cycles (a Jacobi step at the forced sweep cap) | at most 512 | `make test-top-abort` |
| matrix-store parity: one flipped bit in every phase that reads the store at M = 4, 5 and 16, injection of A and V at M = 4, 5, 12 and 16, every M from random store contents | every record, `STORE_FAULT` field, `STORE_COUNT` and interrupt as specified, no error without a fault | | `make test-top-store_flip_m4` (and `_m5`, `_m16`, `store_inject`, `store_power_up`, `store_unread`, `store_rules`, `store_abort`, `store_reset`, `store_race`), `make test-jac` |
| CORDIC error against double precision | ROTATE 1.24 LSB, VECTOR 0.61 LSB, RECIP 2^-17.9 | limits of `doc/arithmetic.rst` | `make test-cordic` |
| line and branch coverage | 99.8 % of lines and 99.4 % of branches, 149 of 149 plan cover points | at least 90 %, every plan point | `make coverage` |
| formal proofs (CORDIC tags and latency, bank mapping, the store schedule with its pass and step bounds at M = 4, 5 and 6 and every parity-checked element written in the job before it is read, Jacobi ordering at M = 4, 5, 6 and 16, job path with every snapshot requested once and in order at `ADDR` + n × `STRIDE`, 4 KB splits and beat words of `ej_dma`, and bounded response) | all proved, unbounded or by k-induction at the stated depth; with bus and chain waits of two cycles and at most two snapshots a job, a record is reported at least every 27 cycles and an abort completes within 20 | proved | `make formal` |
| mutants, 32 live (`doc/mutants.rst`) | 27 killed, 3 proved equivalent (m08, m14, m33), 2 waived (m13, m36); m35 and m36 were run with `dv/mutants/run.sh` after the CI run below, the others in it | every one killed or proved, at most two waived | `make ci`, `make mutant-eqy-m08`, `make mutant-eqy-m14`, `make mutant-eqy-m33` |
| standard-cell area, ASAP7, after synthesis, macros excluded | 32,818 um^2 | at most 35,000 um^2 | `make synth` |
| register-file macros | 20 (8 of 32x46, 10 of 64x64, 2 of 128x64), 3,503 um^2 | | `make synth` |
| cells | 259,853 standard cells and 20 macros | | `make synth` |
| multipliers | 19 (16 lanes, 3 CORDIC) | at most 20 | `make synth` |
| worst setup slack at 2,778 ps, WC corner, before placement | +429 ps, no failing endpoint | at least 0 | `make synth` |
| worst hold slack, BC corner, ideal clock, before placement | -30 ps | none before placement | `make synth` |
| gate-level check from unknown state, the M = 4 job and a job of two snapshots, RTL with macro models in Icarus | both records equal to the model, written in cycles 778 and 1,747 | | `make gls-rtl` |
| the same on the synthesized netlist | fails: unknown bits in the A codes of the first job, then unknown AXI write valids (known issues) | records equal to the model | `make gls` |
| `make ci` wall-clock time, 8 cores, clean clone | not measured on this tree: the last run, before the top-level testbench was compiled without C++ optimization, stopped both top-level builds at the 3,600 s limit of a check (3,615 s in all, 75 passed, 100 failed, every failure a top-level check without its testbench); the unit tests, proofs, mutants, lint and elab passed in it | about 30 minutes (aim) | `.ci/run` |

### Place and route

`make pnr` lays out the units one at a time from `syn/config.mk` and
`syn/constraint.sdc` (`doc/synthesis.rst`), each with its submodules and
macros. `ej_rot` and `ej_jac` are above the 40,000 cells that one layout can
hold on the project's machines, so they are laid out at reduced size through
their module parameters. The wires between units and the glue of `ej_top` are
not timed after placement; those paths are timed only in `make synth`. Each
line below was printed by `syn/pnr_report.py` after `make pnr UNIT=<unit>`
(slack in ps at 2,778 ps).

| unit | size | cells | area (um^2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | DRC | routed | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ej_jac` | M up to 8 | 38,210 | 4,987 | 43 % | +34 / +170 | +24 / +19 | 0 | yes | pass |
| `ej_rot` | 2 lanes | 32,835 | 3,945 | 55 % | +63 / +182 | +25 / +22 | 0 | yes | pass |
| `ej_cov` | full | 33,192 | 3,887 | 43 % | +84 / +190 | +32 / +14 | 0 | yes | pass |
| `ej_spec` | full | 25,443 | 3,410 | 43 % | +36 / +176 | +33 / +22 | 0 | yes | pass |
| `ej_cordic` | full | 23,674 | 3,121 | 41 % | +9 / +600 | +21 / +18 | 0 | yes | pass |
| `ej_mstore` | full | 8,032 | 771 | 56 % | +124 / +606 | +47 / +22 | 0 | yes | pass |
| `ej_reg` | full | 8,931 | 1,010 | 60 % | +63 / +184 | +42 / +19 | 0 | yes | pass |
| `ej_prep` | full | 14,997 | 1,766 | 24 % | +37 / +171 | +64 / +20 | 0 | yes | pass |
| `ej_dma` | full | 5,057 | 584 | 63 % | +151 / +220 | +38 / +16 | 0 | yes | pass |
| `ej_mdl` | full | 8,201 | 976 | 23 % | +80 / +191 | +35 / +24 | 0 | yes | pass |
| `ej_jobq` | full | 4,132 | 443 | 63 % | +55 / +176 | +29 / +22 | 0 | yes | pass |
| `ej_res` | full | 2,799 | 343 | 24 % | +87 / +195 | +22 / +19 | 0 | yes | pass |

Every unit passes, `ej_jac` and `ej_rot` at reduced size and the others at
full size. The table is that of release 1.0. Matrix-store parity changed
`ej_mstore`, `ej_jac`, `ej_cov`, `ej_spec` and `ej_reg`, and
Doppler-neighbour snapshots changed `ej_jobq`, `ej_dma`, `ej_prep`, `ej_cov`
and `ej_mdl`. None of these units has been laid out again since.

## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.txt`, so
that they run in CI without failing it.

- `test-top-sweep_cap` and `test-top-speed_cap` fail: no input is known that
  stops at the 10-sweep cap unless the convergence test is forced false. A
  search on the model (400,000 random jobs over every M, hill-climbing on
  M = 16 snapshots and 232,000 variants of the slowest ones, run outside the
  make targets with a script that is not in the repository) found jobs that
  converge in the tenth sweep but none at the cap. The cap, its flag and its
  timing are tested with the convergence test forced false
  (`test-top-sweep_cap_forced`, `test-top-speed_cap_forced`, and the cluster
  test).
- In the layout of release 1.0 the write data of the group buffer macros of
  `ej_cov` came straight from flops, and the macros' 50 ps hold time, with
  their clock arriving later than that of the flops (65 ps in the layout of
  `ej_prep`), needed 1,206 hold buffers at BC. That layout passed only at
  40 % utilization and a placement density of 0.60. The clock tree
  synthesis of the flow matches the macro clock pins to the average latency
  of the flops, not to the flops that write the macros. The group buffer's
  write data now come from the adders of its read, add and write, but
  `ej_cov` has not been laid out since, so the number of hold buffers it
  needs now is not known.
- `ej_rot` is laid out with 2 of its 4 lanes and `ej_jac` with M up to 8
  (`doc/synthesis.rst`), not at full size. The reduced `ej_jac` has shallower
  multiplexers than the full one, so its slack is optimistic for the full
  unit. The reduced sizes are simulated by `test-rot-layout` and
  `test-jac-layout`, and `make lint` also checks `ej_jac` at M_MAX = 8 and
  `ej_rot` at two lanes.
- The wires between units and the glue of `ej_top` are not timed after
  placement, because the units are laid out one at a time.
- Automatic model order over-estimates or under-estimates K for some single
  smoothed snapshots (figure above), because MDL counts the overlapping
  subarrays as independent observations. With L = M + 1 the criterion picks
  K = 2 for one source in about 1 of 20 noise draws.
- A Jacobi step at M = 16 takes up to 162 cycles, and the prep and cov phases
  take 51 and 335 cycles at M = 16, L = 32 with one snapshot, and 32 and 319
  more for each further snapshot (`make test-jac`, `make test-front`), above
  the plan's budgets of 127, about 40 and about 320 for one snapshot and
  within those of 40 and 320 for each further one. The job targets hold.
- The random test checks each ring choice against every reading of the
  doorbells that the interface allows, because the ports do not show when the
  engine saw a doorbell. Only one ring is allowed in 156 of 169 choices on
  seed 1, and in 151 of 164, 158 of 178 and 137 of 147 on seeds 2 to 4
  (`make test-top-random-1` to `-4`). The other choices pass if the ring taken
  is allowed by some reading.
- `ej_mstore`, `ej_jac`, `ej_cov`, `ej_spec` and `ej_reg` changed for
  matrix-store parity, and `ej_jobq`, `ej_dma`, `ej_prep`, `ej_cov` and
  `ej_mdl` for Doppler-neighbour snapshots. None of them has been laid out
  again. The parity trees add nine logic levels to the path from `ej_jac`
  into the store macros, which keeps 640 ps of setup slack in `make synth`.
- A descriptor whose snapshot runs past the top of the 40-bit address space
  is now MALFORMED, also with one snapshot. Release 1.0 read such a snapshot
  with its address wrapped round to 0, so a descriptor of that release keeps
  its record bit for bit only if its snapshot lies inside the address space.
- The job-path proof bounds the gap between records (27 cycles) and the
  abort (20 cycles) only for jobs of at most two snapshots. With eight
  snapshots a gap of 39 cycles is reached and no bound is proved
  (`doc/formal.rst`). The abort bound of 512 cycles is tested at every
  snapshot count by `make test-top-doppler_abort`.
- Parity covers the matrix store only. The calibration table, the snapshot
  buffers, the covariance group buffer and prep's normalized words have no
  check.
- `ej_reg` holds about 680 lines of logic with the parity registers, past the
  split at about 600 lines that the coding rules set.
- Mutant m36 is waived: it changes only the report word of the matrix store
  in the second cycle after reset, while the report's valid is low, which no
  port shows, and no miter proof of it was written (`doc/mutants.rst`).
- Mutant m13 is waived and m08 and m14 are proved equivalent
  (`doc/mutants.rst`).
- `make ci` has not completed on this tree. Its last run stopped the
  top-level builds at the 3,600 s limit, because gcc at -Os took more than an
  hour for the testbench process that holds the tests. The top-level
  testbench is now compiled at -O0 (about 7 minutes on an idle machine), and
  its tests were run from that build outside CI, but not the whole of
  `make ci`, so neither its result nor its time is measured.
- `make gls` fails on the synthesized netlist. In the first job (M = 4) a
  few low bits of the A codes that `ej_cov` writes are unknown, and the
  unknown value spreads through the parity report of the store into the
  Jacobi state and the AXI write valids. The group buffer word of that job
  is read back with unknown bits although the sums written into it are
  known. The same two jobs pass on the RTL with every register unknown at
  the start (`make gls-rtl`, `make gls-rtl-flops`), and every simulation of
  the RTL passes from random initial state, so the cause is not yet known to
  be a design fault or the pessimism of unknown values in the gate models.
- V is held with 21 bits (Q1.20), one more than the 20 bits of the
  requirements, because 20 bits missed the orthogonality target
  (max|V^T V - I| at most 2^-14) in about one job in 400
  (`doc/design_review.rst`). A and V share one 46-bit store word, so the bit
  costs no macro.
- Two cover statements of the bound checkers, outside the test plan's cover
  points, are never reached: the largest number of jobs in flight and a
  descriptor request withdrawn because acceptance stopped before the DMA took
  it (`doc/test_plan.rst`). No test aims at either.
- `make synth` maps a flip-flop without reset to `DFFHQx4` rather than the
  smaller `DFFHQNx1` with an inverter, so removing a reset saved about 4 % of
  a flop instead of the 30 % the storage plan assumed.
