# Caorle-RAST

Caorle-RAST is a GPU rasterizer and perspective-correct interpolation block. It takes triangles
and draw-state tokens on a 256-bit AXI4-Stream, computes coverage exactly on snapped
fixed-point edge functions, walks 8x8 tiles, runs sixteen coverage tests a cycle and sends one
interpolated 2x2 quad a cycle on a second 256-bit AXI4-Stream. Barycentrics are
perspective-correct, following "Barycentric Coordinates as Interpolants" (Russ Brown): exact
integer weighted areas, one reciprocal and three multiplies per pixel. An APB4 port holds the
viewport, scissor, sample pattern, error flags and counters.

This is release 1.0 of the rasterizer, `car_top`. `CHANGELOG.md` lists its features and known
issues, and the figures below were measured at this commit or at the RTL named beside them. The
tile binner in the same repository (`car_bin_top`, below) is not released yet. Its seven layout
units route with no router violation, meet setup and hold at both corners and are proved equal to
their RTL, and its netlist passes from X, but `make pnr` has not yet been seen to pass (known
issues below). The texture
filtering unit (`car_tex_top`, below) is new in this repository and not released.

```
            +-----------+   +------------+   +----------+   +-------+   +----------+   +---------+
 s_axis --> | car_setup |-->| car_coarse |-->| car_fine |-->| issue |-->| car_bary |-->| car_lod |
            +-----------+   +------------+   +----------+   +-------+   +----------+   +---------+
              |  |  ^                                           ^           |   |          |  |
              |  |  +------------------- slot free -------------+-----------+---+----------+  |
              |  +-- token FIFO -----------------------------------------> |                 |
              +----- triangle slots (one RAM per reader) ----------------> +------> <--------+
                                                                  credits  |                 |
  APB4 --> car_regs --> committed set (snapshot per token)          +--> car_order (quad and uv queues) --> m_axis
```

## Features

- Vertices as FP32 screen x, y, z, w and two uv sets, three beats a triangle; tokens in band.
- Snapping to signed 16.8 with round to nearest even; guard band of [-32768, +32768) pixels
  checked after rounding; viewports up to 16,384 square.
- Exact edge functions (25-bit alpha and beta, 48-bit gamma), top-left fill rule, face culling
  by winding, zero-area and empty-box culling, viewport and scissor clipping.
- 1x or 4x MSAA with a programmable sample pattern; partly covered 4x pixels are evaluated at a
  covered sample.
- Exact weighted areas walked per tile beside the edge values; per-pixel FP32 barycentrics,
  depth, uv, analytic or quad-difference derivatives and LOD with 8 fractional bits.
- Strict primitive and token order under output backpressure; malformed-stream recovery with
  defined primitive IDs.
- Staged registers with a single commit, sticky errors with interrupt, counters, a C header in
  `sw/car_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `rtl/car.f` is the file list, `rtl/gen/` the table generators |
| `dv/` | reference model (`dv/ref`), top-level testbench (`dv/tb`), the binner's testbench and models (`dv/bin`), the system testbench (`dv/sys`), the texture unit's models and testbench (`dv/tex`) and its system testbench (`dv/texsys`), unit testbenches (`dv/unit`), register-file macro models (`dv/models`), mutation table (`dv/mutants`), coverage report (`dv/coverage`) |
| `doc/` | `interface.rst` (ports, formats, registers, behaviour), `architecture.rst`, unit notes, `memories.rst`, `synthesis.rst`, `layout.rst`, test plan, design review |
| `formal/` | proof harnesses |
| `model/` | the protocol models of the binner and of the texture cache (Murphi) |
| `syn/` | synthesis and layout constraints, the layout config and its scripts, the layout table |
| `sw/` | register headers (`car_regs.h`, `car_bin_regs.h`) |
| `tools/` | every command that names a tool, with versions (`tools/README.rst`) |

## Running

The CI command is `.ci/run`, which installs what the flow needs and then runs:

```
make -k -j $(nproc) --output-sync=target coverage test lint elab formal mutants
```

All the steps share the one pool of jobs (the test and coverage runners take their slots from
the make's jobserver), so the coverage builds overlap the simulator's tests and the proofs.

- `make lint`: Verilator -Wall and slang on the simulation and synthesis builds.
- `make test`: every unit and top-level test in `dv/regress.list` under the simulator, including
  smoke, random and token tests with the RAM wrapper on its register-file macro models.
- `make elab`: the whole design read by synthesis, refusing latches, loops, undriven and multiply
  driven nets, and any warning that is not waived with a reason (`tools/README.rst`).
- `make coverage`: every test of `dv/regress.list` under Verilator with line, branch and
  cover-point coverage, each testbench built once, judged per block (rasterizer, binner, texture
  unit) against 90% of lines and branches and every cover point.
- `make formal`, `make mutants`: the proofs (`doc/formal.rst`) and the mutation run
  (`doc/mutants.rst`).
- `make long`: the tests too long for CI, listed in `dv/long.list`, under the simulator and then
  under Verilator at full size. It runs before each release and after a change to the RTL that
  they cover.
- `make top TEST=name`, `make unit UNIT=name`: one test; `make vtop`, `make vunit` run the same
  under Verilator. `make bin TEST=name` and `make sys TEST=name` (`vbin`, `vsys` under
  Verilator) run one test of the binner's testbench and of the system testbench.
- `make model`: the protocol models of the binner and the texture cache, outside CI
  (`doc/bin_model.rst`, `doc/tex_model.rst`).
- `make synth`: synthesis of each block (`car_top`, `car_bin_top`, `car_tex_top`) in turn at the
  slow corner under the balanced goal, with its per-unit table (`doc/synthesis.rst`); it fails on
  a negative setup slack. `SYNTH_TOP=car_bary` synthesizes one top or unit.
- `make synth-macros SYNTH_TOP=car_bin_top`: synthesis of the binner's top with the RAMs above
  4,096 bits on the RAM macros, timed with them, and its per-unit table
  (`doc/bin_synthesis.rst`).
- `make netlist-sim`: synthesis of the whole design with the register-file macros, then the smoke
  test (or `TEST=name`) on that netlist from X, with the project's macro models.
- `make netlist-sim-bin`: the same for the binner, with one binner test (`TEST`, smoke by default)
  and the system test `sys_smoke` (`SYS_TEST`) on its netlist, the rasterizers from the RTL.
- `make pnr`: synthesis, layout, equivalence of the routed netlist, the KLayout DRC of the final
  GDS and the layout table for every unit of the three blocks, three units at a time, then the
  netlist test of each block and the block timing of each block on its routed units. It prints
  the whole table and one line per block and fails if anything failed (`UNIT=car_lod`,
  `UNIT=bin_list` or `UNIT=tex_tag` for one unit). It runs outside CI (`doc/layout.rst`).
- `make block-timing BLOCK=car_top` (or `car_bin_top`, `car_tex_top`): the whole block timed at both corners on the routed netlists
  and parasitics of its layout units from `make pnr`, through every cut between them, outside CI
  (`doc/layout.rst`, section Block timing).

Which tool runs each step is written in `tools/README.rst`.

### CI time

The requirement is CI within half an hour once every unit runs at the top level, and never over
two hours. Before the runners were reworked, `.ci/run` took 50 to 66 minutes on 8 cores on a
clean clone, most of it in the coverage run, whose builds were compiled unoptimized and in which
`binner_frames_wrap` alone ran up to 37 minutes. The coverage builds now compile the design at
`-O1`: `mesh_1x` at 30% took 2.9 s of CPU against 18.8 s unoptimized, with the same coverage.
`binner_frames_wrap` runs in `make long` instead, and every step shares one pool of jobs.

`.ci/run` on a clean clone of the last commit before the README's own figures were brought up to
date, with an empty `HOME`, alone on this 8-core machine, passed in 1,511 s (25 minutes): lint, 207
tests under the simulator, elab, coverage of the three blocks (rasterizer 97.1% of lines and
95.1% of branches, binner 97.8% and 99.7%, texture unit 98.4% and 99.1%, 181 of 181 cover
points), every proof and 81 mutation rows with their 7 equivalence proofs.

### Long tests

`make long` runs the tests of `dv/long.list` under the simulator and then under Verilator at full
size, with coverage on and no time limit. It runs before each release and at the end of a landing
that changes the RTL that they cover.

| test | what it checks | last results |
| --- | --- | --- |
| `binner_frames_wrap` | 65,540 empty frames, about 1.49 million cycles, so that the 16-bit frame number wraps | 2026-12-21, at the RTL of the last landing: passed under the simulator (16 s) and under Verilator at full size (300 s after a 215 s build), 65,540 frames checked, no mismatch |

## Measured results

Each figure names the make target that measured it. The requirement is given beside it.

| quantity | measured | requirement | target |
| --- | --- | --- | --- |
| single-quad triangles, sink always ready, 1x and 4x with 0, 1 and 2 uv sets | 3.00 cycles a triangle in every mode (10,000 triangles) | one triangle every three cycles | `make top TEST=perf_single` |
| triangles of 64 to 80 pixels, no uv | 0.988 quads a cycle in 1x, 0.955 in 4x | 0.9 | `make top TEST=perf_large` |
| triangles of 64 pixels or more, no uv | 0.997 quads a cycle in 1x, 0.991 in 4x | 0.9 | `make top TEST=perf_large` |
| triangles of 64 pixels or more, one uv set | 0.50 quads a cycle (1x and 4x) | 0.9, known miss | `make top TEST=perf_large` |
| triangles of 64 pixels or more, two uv sets | 0.33 quads a cycle (1x and 4x) | 0.9, known miss | `make top TEST=perf_large` |
| back-to-back tokens | 1.00 token a cycle | one a cycle | `make top TEST=perf_tokens` |
| barycentric error at covered positions, w ratios up to 2^16 | worst 2^-22.6 over 1,544,606 checked pixels, no miss | 2^-18 | `make test` (SB-STAT lines) |
| LOD within 1/32 of the model, inside the interface's uv range | 100% of 1,648,608 checked pixels | 99% | `make test` (SB-STAT lines) |
| worst slack at 400 MHz, slow corner, whole design, balanced goal | WNS 0, TNS 0, worst endpoint +31.5 ps | 2,500 ps clock | `make synth` |
| the same with the register-file macros as cells | WNS 0, TNS 0, worst endpoint +81.9 ps | 2,500 ps clock | `make netlist-sim` (its synthesis) |
| area after synthesis, whole design | 135,840 um2, 894,223 cells, 3,266 flops with reset and 194,932 without | none | `make synth` |
| layout of every unit at 400 MHz, WC and BC, with the port window at every cut | all 7 units routed with no router DRC violation and positive setup and hold slack at both corners (worst WC setup +2.5 ps, worst hold +20.6 ps) | every net routed, no DRC, no negative slack | `make pnr` (its steps, `doc/layout.rst`) |
| the whole block timed on its routed units, every cut with both sides as built | every slack positive: worst setup +45.3 ps (WC), worst hold +50.1 ps at WC and +22.9 ps at BC | no negative slack | `make block-timing` (in `make pnr`) |
| equivalence of each routed unit with its RTL | all seven units proved equal with the same job | every unit proved | `make pnr` (its steps) |
| KLayout DRC of each unit's final GDS with the platform's deck, in its routing and cell parts | routing part finished on 5 of 7 units and not run on `car_bary` and `car_lod`; every violation inside a library cell, inside a via definition, or on M4 and M5 router wires under rules that the router's technology view does not carry (`doc/layout.rst`) | no violation, or each listed with its reason | `make pnr` (`make drc`) |
| whole-design netlist with 53 register-file macros, from X | smoke passes at this commit and random passed before the bin-token change, every control output known from the first cycle after reset | passes, control outputs known after reset | `make netlist-sim` |
| line and branch coverage of the RTL over every test | rasterizer 97.1% of lines (890 of 917), 95.1% of branches (835 of 878), 30 of 30 cover points; binner 97.8% of lines (354 of 362), 99.7% of branches (576 of 578), 110 of 110; texture unit 98.4% of lines (1,787 of 1,817), 99.1% of branches (426 of 430), 41 of 41; the texture tables' unreachable rows excluded with their reasons | 90% for each block, every cover point | `make coverage` |
| mutation run, 81 deliberate test bugs, a control and a data row or more in every unit with its own testbench or top-level test of all three blocks (two control rows in the FIFO, which has no data line; no control line in the texture log2 block, no data line in the texture top) | 72 killed, 7 proved equivalent, 2 waived (`doc/mutants.rst`) | every row killed, proved or waived (at most two) | `make mutants` |
| proofs | FIFO order and flags unbounded (depth 4, 8, 64); RAM same-address rule in the FIFOs and output queues unbounded; credits unbounded (depth 64); packet order, framing, nothing lost or duplicated and progress unbounded at queue depths 2 and 4; the binner's read reservations and write response counts unbounded at small sizes | none | `make formal` |

`make synth` cuts every RAM above 4,096 bits to one word, so its area leaves out the queue and
slot storage. Layout and `make netlist-sim` use the register-file macros (`doc/memories.rst`).

### Synthesis per unit, before and after the reset and datapath rework

Area in um2, cells, and flops with and without asynchronous reset, from `make synth` (whole
design, balanced goal). "Before" is the design before the valid-bit rework of the datapaths,
"after" is this commit (`doc/synthesis.rst`).

| unit | before: area, cells, reset flops, other flops | after: area, cells, reset flops, other flops |
| --- | --- | --- |
| car_setup | 30,466, 171,754, 6,513, 47,602 | 28,903, 193,857, 575, 44,586 |
| car_coarse | 11,635, 71,664, 76, 17,983 | 13,584, 89,586, 76, 18,238 |
| car_fine | 10,470, 65,636, 569, 15,248 | 10,341, 63,402, 569, 15,137 |
| car_issue | 239, 1,132, 2, 533 | 507, 2,787, 4, 1,066 |
| car_bary | 44,479, 247,581, 64,154, 1,402 | 46,018, 302,006, 832, 63,402 |
| car_lod | 40,233, 231,425, 55,816, 1,959 | 33,616, 224,381, 551, 47,871 |
| car_order | 1,911, 11,814, 65, 3,612 | 1,897, 11,690, 65, 3,608 |
| car_regs | 319, 1,627, 565, 0 | 335, 1,776, 568, 0 |
| token FIFO | 527, 2,870, 26, 1,024 | 526, 2,861, 26, 1,024 |
| between units | 72, 955, 0, 0 | 112, 1,877, 0, 0 |
| whole design | 140,349, 806,458, 127,786, 89,363 | 135,840, 894,223, 3,266, 194,932 |

Before the rework the whole design missed the clock under this goal by 116.1 ps. The `car_issue`
row has grown by the skid register at its quad input, which holds one quad so that the quad
ready comes from a flop.

### Layout per unit

Each unit is laid out alone with the stock OpenROAD flow on ASAP7 at 400 MHz, from one config and
one set of constraints in `syn/` (`make pnr`, `doc/layout.rst`). The whole block, about 900,000
cells, is not laid out as one, and neither are the binner and the texture unit, each past the
40,000 cells above which the requirements allow a block to be laid out unit by unit. `car_order_group` is `car_issue`, `car_order` and the token FIFO,
laid out together. Slacks are in ps, after routing, at the slow (WC) and fast (BC) corners.

| unit | WC setup | WC hold | BC setup | BC hold | router DRC | KLayout DRC | unrouted | area um2 | macros | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| car_regs | 38.5 | 49.7 | 338.5 | 36.2 | 0 | routing part 3,333, cell part 293 | 0 | 640 | 0 | equivalent |
| car_coarse | 94.3 | 68.9 | 335.1 | 20.6 | 0 | routing part 93,195, cell part 601 | 0 | 19,952 | 0 | equivalent |
| car_fine | 96.3 | 66.6 | 339.8 | 21.7 | 0 | routing part 74,370, cell part 603 | 0 | 15,791 | 0 | equivalent |
| car_setup | 93.0 | 85.0 | 320.7 | 32.8 | 0 | routing part 210,350, cell part 756 | 0 | 43,071 | 0 | equivalent |
| car_order_group | 2.5 | 53.6 | 158.5 | 34.8 | 0 | routing part 102,089, cell part 400 | 0 | 10,754 | 20 | equivalent |
| car_bary | 70.5 | 57.7 | 380.5 | 28.4 | 0 | cell part 728, routing part not run | 0 | 68,558 | 16 | equivalent |
| car_lod | 41.6 | 62.3 | 299.1 | 29.9 | 0 | cell part 723, routing part not run | 0 | 50,000 | 17 | equivalent |

The tables are from one plain `make synth` and `make pnr` on a clean checkout of the commit that
brought the binner list's timing settings (57 minutes for `make pnr` on this 8-core machine).
Later commits change only the KLayout DRC scripts and documents. That run laid out every unit of
the three blocks, proved each routed netlist equal to its RTL, ran the three netlist tests and
timed each block on its routed units, and every one of these passed. Its KLayout DRC was the
earlier two-part run, whose routing part stopped at its limit on every unit; the KLayout DRC
column gives the routing part of the current scripts where it was run afterwards on those
layouts, and the cell part of that run.

Every unit keeps the port window of `syn/car_layout.sdc`: both sides of each cut keep a port
signal from changing before 200 ps and have it settle by 650 ps after the ideal edge, or by a
listed later arrival where logic forms it, at both corners (`doc/layout.rst`, section
Constraints). The quad ready of `car_issue` comes from a flop, so the quad handshake is timed on
both sides of its cut. `make block-timing` then times the whole block on the routed units with
every clock tree as built: every slack is positive, worst setup 45.3 ps, worst hold 50.1 ps at WC
and 22.9 ps at BC.

The binner's units are laid out the same way (`doc/layout.rst`, section Binner).
`car_bin_wr_group` is `car_bin_axi_wr` and `car_bin_bank`, laid out together. The list's tail
tables are on four one-port SRAMs, and its layout has a clock latency for global placement and a
skew bound on its clock tree of its own. The whole binner, timed on these units, has every slack
positive: worst setup 61.4 ps, worst hold 56.7 ps at WC and 6.9 ps at BC.

| unit | WC setup | WC hold | BC setup | BC hold | router DRC | KLayout DRC | unrouted | area um2 | macros | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| car_bin_regs | 54.5 | 78.9 | 336.7 | 30.6 | 0 | routing part 11,009, cell part 491 | 0 | 2,000 | 0 | equivalent |
| car_bin_front | 47.5 | 69.3 | 131.0 | 20.6 | 0 | routing part 41,732, cell part 609 | 0 | 8,018 | 6 | equivalent |
| car_bin_walk | 96.9 | 64.3 | 350.0 | 29.5 | 0 | routing part 32,839, cell part 528 | 0 | 6,675 | 0 | equivalent |
| car_bin_list | 48.4 | 116.9 | 293.7 | 30.9 | 0 | routing part 303,253, cell part 771 | 0 | 51,376 | 68 | equivalent |
| car_bin_wr_group | 25.8 | 55.3 | 217.7 | 25.7 | 0 | routing part 13,399, cell part 404 | 0 | 3,365 | 0 | equivalent |
| car_bin_replay | 51.2 | 56.7 | 314.8 | 20.6 | 0 | routing part 70,083, cell part 605 | 0 | 7,466 | 14 | equivalent |
| car_bin_axi_rd | 64.7 | 54.3 | 266.4 | 16.6 | 0 | routing part 48,875, cell part 416 | 0 | 3,347 | 11 | equivalent |

## Tile binner

`car_bin_top` is a tile binner with an ordered replay, usable alone or in front of `car_top`. It
takes the rasterizer's input stream plus a frame-end beat, stores every kept triangle once in
memory over a 256-bit AXI4 port, appends a reference to it in the list of every bin that it can
touch, and replays the frame bin by bin: a bin token with the bin's rectangle, then the bin's
triangles and state in submission order, in the rasterizer's input format. Binning of the next
pass runs while the previous pass replays from the other of two memory banks. With its `BIN_CTRL`
enable set, `car_top` clips each bin's triangles to the bin, so a frame through both blocks
covers every sample exactly once, as immediate mode does. The specification is
`doc/bin_interface.rst`, the register header `sw/car_bin_regs.h`, the file list `rtl/car_bin.f`.

```
 s_axis --> car_bin_front --> car_bin_walk --> car_bin_list ----> car_bin_axi_wr --> AW/W/B
              |  records and tokens -------------------------------^
 APB4 --> car_bin_regs     car_bin_bank        car_bin_replay <-> car_bin_axi_rd <-- AR/R
                                                      +--> m_axis (to car_top's s_axis)
```

- Parsing, snapping, rejection and culling shared with the rasterizer (`car_setup_vertex`,
  `car_setup_edge`); bin box clipped to a grid of up to 16,384 pixels square and 4,096 bins of 16
  to 256 pixels a side.
- Row-interval bin walk with exact corner tests, one candidate bin a cycle.
- Per-bin state RAM with forwarding, lazy state entries, a held triangle entry so that a token
  change seldom costs an extra write beat, 16 open 64-byte lines written as beats with byte
  strobes, bump-allocated 512-byte chunks with links, end entries and a tail table per bank.
- Reservation of record, token and chunk space before a triangle enters; overflow passes that
  depend only on the input; per-frame copy of the configuration.
- Replay with chunk reads of only the beats that hold entries, two read streams with their own
  buffers and reservations, list checks that end a corrupt list without reading outside the bank.
- Staged registers with a consistency check, sticky errors with interrupt, 14 counters.

`make bin TEST=name` runs one binner test, `make sys TEST=name` one system test (binner into the
rasterizer against the rasterizer alone), and `make model` the two protocol models
(`doc/bin_model.rst`, outside CI).

### Binner results

| quantity | measured | requirement | target |
| --- | --- | --- | --- |
| binning of single-bin mesh triangles, eight or more consecutive in each bin, memory never stalling | 3.364 cycles a triangle | at most 3.4 | `make bin TEST=perf_bin_mesh` |
| binning of triangles listed in 1,000 bins or more | 1.908 listed bins a cycle | at least 0.9 | `make bin TEST=perf_bin_wide` |
| the same, with a token change before every third triangle (list unit alone) | 0.996 listed bins a cycle | at least 0.9 | `make unit UNIT=bin_list PLUSARGS=+rate_tokens` |
| replay of a mesh pass, 100-cycle read latency, memory never stalling | 0.977 output beats a cycle | at least 0.9 | `make bin TEST=perf_replay` |
| flush of a full 4,096-bin grid | 4,096 cycles (1.000 a bin) under the simulator and under Verilator | at most 1 | `make bin TEST=perf_flush`, `make coverage` |
| binning of the next frame during the replay | every beat of the next frame taken while the previous frame replays | both at once | `make bin TEST=perf_overlap` |
| worst slack at 400 MHz, slow corner, balanced goal | WNS 0, worst endpoint +228.3 ps, 30,269.5 um2, 189,662 cells | 2,500 ps clock | `make synth SYNTH_TOP=car_bin_top` |
| the same with the RAMs on macros | WNS 0, worst endpoint +85.5 ps, 99 macros (95 register files and 4 one-port SRAMs), 63,963.2 um2, 188,669 cells | 2,500 ps clock | `make netlist-sim-bin` (its synthesis) |
| layout of every unit at 400 MHz, WC and BC, with the port window at every cut | all seven units routed with no router violation and positive setup and hold slack at both corners (worst WC setup +25.8 ps, worst hold +16.6 ps) | every net routed, no DRC, no negative slack | `make pnr` (its steps, `doc/layout.rst`) |
| the whole binner timed on its routed units, every cut with both sides as built | every slack positive: worst setup +61.4 ps (WC), worst hold +56.7 ps at WC and +6.9 ps at BC | no negative slack | `make block-timing BLOCK=car_bin_top` (in `make pnr`) |
| equivalence of each routed unit with its RTL | all seven units proved equal | every unit proved | `make pnr` (its steps) |
| KLayout DRC of each unit's final GDS, in its routing and cell parts | routing part finished on 7 of 7 units; every violation inside a library cell, inside a via definition, on M4 and M5 router wires under rules that the router's technology view does not carry, or (M4.S.2, 60 in `car_bin_list`) at the pins of register-file macros (`doc/layout.rst`) | no violation, or each listed with its reason | `make pnr` (`make drc`) |
| netlist with 99 RAM macros, from X | `smoke` and `sys_smoke` pass, every control output known from the first reset on | passes, control outputs known after reset | `make netlist-sim-bin` |
| protocol models | bank and pass protocol: 5,096,156 states, no error or deadlock; per-bin state pipeline and read streams: 207,247 states, no error or deadlock | none | `make model` |
| proofs | read reservations (buffers of 2 and 3, 4 and 4 beats) and write response counts (2 and 4 a bank) unbounded; the front end's beat ring holds at most 25 of its 32 words, unbounded | none | `make formal` |

## Texture filtering unit

`car_tex_top` is a texture filtering unit with anisotropic sampling and its texel cache, usable
alone or behind `car_top`. It takes texture requests for 2x2 quads on a 256-bit AXI4-Stream (u and
v per pixel, with implicit quad-difference derivatives, explicit gradients or an explicit LOD, so
that the rasterizer's uv beat can be forwarded as a request), finds each pixel's footprint, takes
up to 16 probes along its major axis, filters each probe bilinearly on one or two mip levels, and
returns one beat of four RGBA FP16 colors a request, in order. Texels come from 4x4-texel blocks
fetched over a 256-bit AXI4 read port into a 256-line cache decoded to RGBA8. The specification is
`doc/tex_interface.rst`, the register header `sw/car_tex_regs.h`, the file list `rtl/car_tex.f`.

```
 s_axis --> car_tex_in --> car_tex_lod --> car_tex_probe --> car_tex_addr --> car_tex_tag --> latency FIFO --> car_tex_data --> car_tex_filter --> m_axis
                                                                               | misses   ^ filled, released        ^
 APB4 --> car_tex_regs (descriptors, level table, commit)                      +--> car_tex_fill --- line writes --------+   AR/R
```

- Eight staged descriptors of 2D textures from 1 to 16,384 texels a side, any size, up to 15
  levels, in RGBA8 (with sRGB), RGB565, RGBA4444, RGBA5551, RG8 and R8; repeat, mirrored repeat,
  clamp to edge and clamp to border; nearest and linear filters, none, nearest and linear mips,
  anisotropy 1 to 16, LOD bias and clamps, border color.
- Exact arithmetic defined step by step: an exact log2 with 8 fractional bits from a 512-entry
  table, probe count and LOD from the log difference, texel positions rounded at 8 fractional
  bits, exact integer filter sums, 1/N and FP16 conversion.
- Tags in four banks by block parity with reference counts, a two-stage lookup with forwarding,
  victims only with no waiting probe, a 32-line miss queue and a 128-entry latency FIFO, so hits
  and misses flow at one probe a cycle; a probe at a repeat edge splits into two or four passes.
- Commit and invalidate with a drain, malformed packets and invalid slots answered with their
  error bits, memory errors per pixel, sticky errors with interrupt, nine counters.

`make tex TEST=name` runs one test of the texture unit's testbench and `make texsys TEST=name` one
of the texture system testbench (the rasterizer's uv beats forwarded to the texture unit);
`vtex` and `vtexsys` run them under Verilator. `make model` also runs the cache's two protocol
models (`doc/tex_model.rst`).

### Texture unit results

| quantity | measured | requirement | target |
| --- | --- | --- | --- |
| bilinear probes, texture resident, response never stalling, 10,000 quads | 1.000 probes a cycle | at least 0.95 | `make tex TEST=perf_bilinear` |
| trilinear with up to 16 anisotropic probes, resident | 1.000 probes a cycle | at least 0.95 | `make tex TEST=perf_aniso` |
| bilinear at one texel per pixel over a 1,024 x 1,024 RGBA8 texture in quad rows, 100-cycle read latency, memory never stalling (4,096 quads) | 1.000 probes a cycle, at most 27 reads outstanding | at least 0.9 | `make tex TEST=perf_stream` |
| perspective floor, trilinear, anisotropy 16, 100-cycle read latency | 1.000 probes a cycle at the list's seed (48,874 probes in 48,886 cycles, at most 29 reads outstanding); 0.800 at another seed drawn earlier | reported | `make tex TEST=perf_floor` |
| request cost | exactly max(beats, probes plus extra passes) cycles in every case run (one-pixel gradient requests, the 4 x 4 repeat corner, split probes at 5 x 5, 20 x 20 and 25 x 15 corners, two levels, empty and invalid requests) | max(beats, passes) | `make tex TEST=perf_overhead` |
| runs of mixed requests, resident, response never stalling | exactly the sum of max(beats, passes) over the counted requests: three-beat gradient requests alternating with empty or invalid-slot requests (150 cycles for 30 pairs, four variants), and requests whose probes split at a repeat edge, 7 x 9 R8 (341 cycles for 31 requests) and 9 x 7 RGBA4444 (589 cycles for 31) | at most the sum of max(beats, passes) | `make tex TEST=perf_pairs`, `make tex TEST=perf_split` |
| filtered color against the reference model | bit-exact in every texture and system test | bit-exact | `make test` |
| against double precision: LOD, probe positions, color | every checked pixel within the bounds; worst LOD 0.0056, probe position 0.0020 texel, color 0.0023 of full scale | 1/64, 1/256 texel, 2^-8 | `make tex TEST=accuracy_floor`, `accuracy_random`, `accuracy_cases` |
| discrete choices equal to double precision's | floor 99.65% of 1,433 pixels (four N misses and one level miss printed), random 100% of 2,141, cases 100% of 1,938 | at least 99% | the same tests |
| worst slack at 400 MHz, slow corner, balanced goal | WNS 0, worst endpoint +114.9 ps, 40,437.8 um2, 269,858 cells | 2,500 ps clock | `make synth SYNTH_TOP=car_tex_top` |
| the same with the RAMs on register-file macros | WNS 0, worst endpoint +99.0 ps, 44,938.6 um2 with 18 macros | 2,500 ps clock | `make synth-macros SYNTH_TOP=car_tex_top` |
| protocol models | miss protocol 567,488 states, lookup pipeline 337,500 states, no error or deadlock | none | `make model` |
| proofs | reference counts of the tag unit by k-induction (2 sets of 2 and of 4 ways); in-order passes through the latency FIFO and data unit, none lost or duplicated, by pdr at depths 2 and 4 | none | `make formal` |
| layout of every unit at 400 MHz, WC and BC, with the port window at every cut | all 9 units routed with no router DRC violation and positive setup and hold slack at both corners (worst WC setup +33.6 ps, worst hold +12.7 ps) | every net routed, no DRC, no negative slack | `make pnr` (its steps, `doc/layout.rst`, section Texture unit) |
| equivalence of each routed unit with its RTL | all nine units proved equal with the common job | every unit proved | `make pnr` (its steps) |
| KLayout DRC of each unit's final GDS, in its routing and cell parts | routing part finished on 9 of 9 units; every violation inside a library cell, inside a via definition, or on M4 and M5 router wires under rules that the router's technology view does not carry (`doc/layout.rst`) | no violation, or each listed with its reason | `make pnr` (`make drc`) |
| the whole unit timed on its routed units, every cut with both sides as built | every slack positive: worst setup +81.0 ps (WC), worst hold +50.8 ps at WC and +8.8 ps at BC | no negative slack | `make block-timing BLOCK=car_tex_top` |

The texture unit's units are laid out from the same config and constraints (`doc/layout.rst`,
section Texture unit). `car_tex_regs_group` is `car_tex_regs` and the drain flag that it reads,
laid out together. The layout work split two constant tables, moved the drain flag into the
group and gave the front end's output FIFOs and the data unit's output queue RAMs of a power of
two of entries; the synthesis rows above are of that RTL.

| unit | WC setup | WC hold | BC setup | BC hold | router DRC | KLayout DRC | unrouted | area um2 | macros | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| car_tex_regs_group | 63.1 | 63.0 | 320.7 | 12.7 | 0 | routing part 91,182, cell part 589 | 0 | 8,038 | 0 | equivalent |
| car_tex_in | 97.9 | 63.7 | 349.8 | 28.4 | 0 | routing part 42,504, cell part 524 | 0 | 9,123 | 0 | equivalent |
| car_tex_lod | 113.9 | 80.9 | 351.9 | 16.0 | 0 | routing part 61,264, cell part 606 | 0 | 13,070 | 0 | equivalent |
| car_tex_probe | 53.3 | 66.7 | 205.9 | 32.9 | 0 | routing part 19,605, cell part 481 | 0 | 4,216 | 0 | equivalent |
| car_tex_addr | 66.3 | 58.4 | 344.0 | 35.5 | 0 | routing part 10,159, cell part 449 | 0 | 2,243 | 0 | equivalent |
| car_tex_tag | 109.3 | 63.0 | 265.8 | 17.2 | 0 | routing part 64,564, cell part 643 | 0 | 11,968 | 0 | equivalent |
| car_tex_fill | 33.6 | 96.8 | 123.6 | 44.9 | 0 | routing part 83,784, cell part 526 | 0 | 2,704 | 0 | equivalent |
| car_tex_data | 71.1 | 50.8 | 309.5 | 19.4 | 0 | routing part 86,886, cell part 539 | 0 | 8,118 | 18 | equivalent |
| car_tex_filter | 93.1 | 66.0 | 351.0 | 27.6 | 0 | routing part 32,461, cell part 510 | 0 | 6,546 | 0 | equivalent |

## Known issues

- With one or two uv sets a quad packet is two or three beats of the 256-bit output, so output
  reaches 0.50 and 0.33 quads a cycle against the 0.9 target. The port width bounds it.
- Packet order, framing, nothing lost or duplicated and progress through the output queues are
  proved with queues of 2 and 4 entries, not at the design's 64 (`doc/formal.rst`). Credit
  conservation and the FIFOs are proved at 64. Two deliberate faults that only slow the output
  are not caught by the depth-4 proof, and the SVA testbench at full depth catches both.
- The same-address rule of the RAM wrapper is proved for the FIFOs and output queues, but for the
  slot RAMs it rests on a simulation assertion.
- The register-file macro models assume an active-high write mask and an output that holds while
  the read enable is low, because the macros' Liberty files do not say (`doc/memories.rst`).
- The netlist simulation checks function only, without timing, and only the smoke and random
  tests run on it.
- Synthesis under the balanced goal meets the clock with thin margins that move with unrelated
  edits: `make synth` by 31.5 ps in `car_lod`, and the synthesis of `make netlist-sim`, with the
  register-file macros, by 81.9 ps at a macro read of `car_bary` (`doc/synthesis.rst`).
- `inv_area2` from setup is within 1.5 ulp of the exact 1/(2A), not 1 ulp, in about 2% of
  triangles (`doc/setup_weight.rst`). The barycentric bound holds with a wide margin.
- For the triangle-in, malformed, rejected and culled counters the cycle in which a count lands
  cannot be seen at the ports, so the counter-read collision test sweeps every offset from 0 to 64
  cycles after the input beat and checks the outcome, not the cycle.
- In the mutation run (`make mutants`) the FIFO has no data row, because its draw finds only
  control lines, and the delay line and `car_setup` have no row, having no testbench of their own.
  The RAM wrapper's only control row, M44, is proved equivalent for the block's five RAM shapes
  and from the first read on, not killed. M48 is waived, because its line is a simulation-only
  check of `car_recip` (`doc/mutants.rst`).
- `make pnr` has not been seen to pass at this commit, because the KLayout DRC's routing part was
  not run on every unit. It now finishes where it runs (groups of rules in bands of the die, three jobs at a
  time), but it takes about 64 minutes and 10,800 s of processor time on `car_bary`, so a whole
  run with it takes hours. The last full run had the earlier routing part, which stopped at its
  limit on every unit; the new one was then run on 21 of its 23 layouts and not on
  `car_bary` and `car_lod`. Every other check of that run passed. The violations it
  finds lie inside library cells, inside the platform's via definitions, on M4 and M5 router
  wires under spacing rules that the router's technology view does not carry, or (60 in
  `car_bin_list`) at the pins of register-file macros, and none is fixed.
  Interactions between neighbouring cells were judged in full only on an earlier layout of
  `car_regs`. LVS is not run, because the platform has no LVS deck or cell netlists and the
  macros exist only as LEF views.
- No block is laid out as one (the rasterizer comes to about 900,000 cells after synthesis, the
  binner to 190,000 and the texture unit to 270,000, all past the 40,000 above which the
  requirements allow it); each unit is laid out alone with the port window standing in for its
  neighbours (`doc/layout.rst`). `make block-timing` joins the routed units
  with an ideal clock edge at each unit's clock pin and ideal wires between them, so a top-level
  clock tree and those wires are not timed.
- The port window takes a neighbour's clock tree to be 150 ps deep. The trees of
  `car_order_group` and `car_bary` came to about 400 ps and 460 ps, so four of their registered
  outputs have later arrivals, each on both sides of its cut.
- Binner: `binner_frames_wrap` (65,540 frames, to wrap the 16-bit frame number) takes about
  1.49 million cycles at any scale, so it runs in `make long` and not in CI, and the frame-number
  wrap is not in the coverage figures.
- Texture unit: `make coverage` judges its RTL (`rtl/car_tex_*.sv`) as a block of its own. It
  reached 98.4% of lines (1,787 of 1,817), 99.1% of branches (426 of 430) and 41 of 41 cover
  points. The rows of the three generated
  tables that are never asked for (the probe offsets with an index at or above the probe count,
  and the defaults of cases that list every index) are excluded with their reasons in
  `dv/coverage/exclusions.txt`.
- Binner: the front end's record and token ring cannot fill. `make formal` proves that it holds
  at most 25 of its 32 words, so its stall and the cover point `ring_full_c`, which no test
  reached, were removed with their exclusion. A commit during the three-cycle configuration
  check (`commit_while_checking_c`) is reached by `binner_commit_checking`.
- Binner: the protocol models are cut down to run within five minutes (two banks, two bins, pass
  numbers modulo 2, one read in flight a stream, no list contents in the bank model), as
  `doc/bin_model.rst` lists.
- Binner: `car_bin_list` meets timing only with two settings of its own: a clock latency of
  500 ps for its global placement, a figure taken from its layouts that must be set again if its
  clock tree changes depth, and a skew bound of 60 ps on its tree. Its tree is about 460 ps deep
  against the 150 ps that the port window takes for a neighbour (`doc/layout.rst`, section
  Binner).
- Binner: the netlist simulation runs `smoke` and `sys_smoke` only, without timing, with both
  rasterizers of the system test simulated from the RTL.
- `car_setup_front` and `car_setup_edge` still hold 291 register bits that nothing reads (the
  gamma terms, cull mode and winding carried in the edge record, which is a record type of
  `car_pkg` checked whole by the `setup_front` testbench), and the shared FP32 blocks about 90
  unread or constant bits. Those blocks sit in laid-out units of both blocks, so they were left
  for a change that lays those units out again.
- The duplicates report still lists pairs that one function could serve: the clip bounds of
  `car_setup_edge` and `car_setup_front`, and the rejection checks of the two front ends. Both
  sit in `car_setup`, which was laid out and proved at this commit, so they wait for its next
  layout. The other pairs in `rtl/` and `dv/` are instance port lists, declarations, file lists
  and logic of the same shape over different types, which one function cannot serve.
- Texture unit: the proofs of the reference counts and the pass order are at small sizes (two
  sets of two and four ways, FIFO depths 2 and 4), not at the design's 16 sets and 128 entries.
  Mutant M99 is proved equivalent at the tag unit's proof size only, and M94 is waived (a
  level-table entry written after reset that every commit rewrites), so the mutation table has
  used both of its waivers (`doc/mutants.rst`).
- Texture unit: the rate of the perspective floor with trilinear filtering, anisotropy 16 and a
  100-cycle read latency depends on the stimulus: 1.000 probes a cycle at the list's seed and
  0.800 at another seed, where the 32-line miss queue filled. The plan sets no target for it.
- Texture unit: the block timing's worst hold slack is 8.8 ps at BC, at the block's `irq_o`, and
  the cut arrivals were set from the depths of a synthesis under the default window and not
  revisited from layout results. Its output FIFOs and the data unit's output queue hold RAMs of
  16, 32, 16 and 8 entries for 10, 25, 15 and 5 credits, so that the equivalence check of their
  layouts has no read past the end of a RAM to rule out (about 2,600 um2 of cells).
- Texture unit: Verilator merges the copies of a cover point inside a generate loop, so the
  coverage report shows "every victim way" and "a full set in each bank" for some way and bank;
  the cache testbench counts each way and bank itself and fails if one stays at zero.
