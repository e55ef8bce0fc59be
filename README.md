# Caorle-RAST

Caorle-RAST is a GPU rasterizer and perspective-correct interpolation block. It takes triangles
and draw-state tokens on a 256-bit AXI4-Stream, computes coverage exactly on snapped
fixed-point edge functions, walks 8x8 tiles, runs sixteen coverage tests a cycle and sends one
interpolated 2x2 quad a cycle on a second 256-bit AXI4-Stream. Barycentrics are
perspective-correct, following "Barycentric Coordinates as Interpolants" (Russ Brown): exact
integer weighted areas, one reciprocal and three multiplies per pixel. An APB4 port holds the
viewport, scissor, sample pattern, error flags and counters.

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
| `dv/` | reference model (`dv/ref`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), register-file macro models (`dv/models`), mutation table (`dv/mutants`), coverage report (`dv/coverage`) |
| `doc/` | `interface.rst` (ports, formats, registers, behaviour), `architecture.rst`, unit notes, `memories.rst`, `synthesis.rst`, `layout.rst`, test plan, design review |
| `formal/` | proof harnesses |
| `syn/` | synthesis and layout constraints, the layout config and its scripts, the layout table |
| `sw/` | register header |
| `tools/` | every command that names a tool, with versions (`tools/README.rst`) |

## Running

The CI command is:

```
make lint test elab coverage formal mutants
```

- `make lint`: Verilator -Wall and slang on the simulation and synthesis builds.
- `make test`: every unit and top-level test in `dv/regress.list` under the simulator, including
  smoke, random and token tests with the RAM wrapper on its register-file macro models.
- `make elab`: the whole design read by synthesis, refusing latches, loops, undriven and multiply
  driven nets, and any warning that is not waived with a reason (`tools/README.rst`).
- `make coverage`, `make formal`, `make mutants`: coverage, proofs and the mutation run.
- `make top TEST=name`, `make unit UNIT=name`: one test; `make vtop`, `make vunit` run the same
  under Verilator.
- `make synth`: synthesis of the whole design at the slow corner under the balanced goal, with the
  per-unit table (`doc/synthesis.rst`). `SYNTH_TOP=car_bary` synthesizes one unit.
- `make netlist-sim`: synthesis of the whole design with the register-file macros, then the smoke
  test (or `TEST=name`) on that netlist from X, with the project's macro models.
- `make pnr`: synthesis, layout, equivalence of the routed netlist and the layout table, for every
  unit in turn (`UNIT=car_lod` for one). It runs outside CI (`doc/layout.rst`).

Which tool runs each step is written in `tools/README.rst`. A clean clone runs the CI command in
about 15 minutes on 8 cores, most of it coverage.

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
| worst slack at 400 MHz, slow corner, whole design, balanced goal | WNS 0, TNS 0, worst endpoint +94.5 ps | 2,500 ps clock | `make synth` |
| area after synthesis, whole design | 134,337 um2, 881,507 cells, 3,203 flops with reset and 193,646 without | none | `make synth` |
| layout of every unit at 400 MHz, WC and BC | every unit routed with no router DRC violation and positive setup and hold slack at both corners (worst WC setup +450.3 ps, worst hold +7.8 ps at BC) | every net routed, no DRC, no negative slack | `make pnr` |
| equivalence of each routed unit with its RTL | six of seven units proved equal; `car_setup` gave no answer within its 1,800 s budget (known issue) | every unit proved | `make pnr` |
| whole-design netlist with 53 register-file macros, from X | smoke and random pass, every control output known from the first cycle after reset | passes, control outputs known after reset | `make netlist-sim` |
| line and branch coverage of the RTL over every test | 98.1% of lines (878 of 895), 98.8% of branches (816 of 826), 30 of 30 cover points | 90%, every cover point | `make coverage` |
| mutation run, 54 deliberate test bugs, a control and a data row or more in every unit with its own testbench (two control rows in the FIFO, which has no data line) | 49 killed, 4 proved equivalent, 1 waived (a simulation-only check) | every row killed, proved or waived (at most two) | `make mutants` |
| proofs | FIFO order and flags unbounded (depth 4, 8, 64); RAM same-address rule in the FIFOs and output queues unbounded; credits unbounded (depth 64); packet order, framing, nothing lost or duplicated and progress unbounded at queue depths 2 and 4 | none | `make formal` |

`make synth` cuts every RAM above 4,096 bits to one word, so its area leaves out the queue and
slot storage. Layout and `make netlist-sim` use the register-file macros (`doc/memories.rst`).

### Synthesis per unit, before and after the reset and datapath rework

Area in um2, cells, and flops with and without asynchronous reset, from `make synth` (whole
design, balanced goal). "Before" is the design before the valid-bit rework of the datapaths,
"after" is this commit (`doc/synthesis.rst`).

| unit | before: area, cells, reset flops, other flops | after: area, cells, reset flops, other flops |
| --- | --- | --- |
| car_setup | 30,466, 171,754, 6,513, 47,602 | 28,863, 192,850, 512, 44,717 |
| car_coarse | 11,635, 71,664, 76, 17,983 | 13,560, 88,519, 76, 18,190 |
| car_fine | 10,470, 65,636, 569, 15,248 | 10,310, 63,208, 569, 15,137 |
| car_issue | 239, 1,132, 2, 533 | 238, 1,137, 2, 533 |
| car_bary | 44,479, 247,581, 64,154, 1,402 | 44,906, 293,407, 836, 62,566 |
| car_lod | 40,233, 231,425, 55,816, 1,959 | 33,588, 224,519, 551, 47,871 |
| car_order | 1,911, 11,814, 65, 3,612 | 1,904, 11,499, 65, 3,608 |
| car_regs | 319, 1,627, 565, 0 | 339, 1,812, 566, 0 |
| token FIFO | 527, 2,870, 26, 1,024 | 524, 2,820, 26, 1,024 |
| between units | 72, 955, 0, 0 | 105, 1,736, 0, 0 |
| whole design | 140,349, 806,458, 127,786, 89,363 | 134,337, 881,507, 3,203, 193,646 |

Before the rework the whole design missed the clock under this goal by 116.1 ps.

### Layout per unit

Each unit is laid out alone with the stock OpenROAD flow on ASAP7 at 400 MHz, from one config and
one set of constraints in `syn/` (`make pnr`, `doc/layout.rst`). The whole block, about 900,000
cells, is not laid out as one. `car_order_group` is `car_issue`, `car_order` and the token FIFO,
laid out together. Slacks are in ps, after routing, at the slow (WC) and fast (BC) corners.

| unit | WC setup | WC hold | BC setup | BC hold | router DRC | unrouted | area um2 | macros | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| car_regs | 607.1 | 42.2 | 1,021.1 | 18.6 | 0 | 0 | 471 | 0 | equivalent |
| car_setup | 459.9 | 52.8 | 1,093.5 | 12.8 | 0 | 0 | 37,715 | 0 | no answer |
| car_coarse | 450.3 | 54.5 | 1,381.2 | 15.8 | 0 | 0 | 17,705 | 0 | equivalent |
| car_fine | 472.9 | 46.2 | 1,386.3 | 14.5 | 0 | 0 | 13,941 | 0 | equivalent |
| car_order_group | 894.9 | 38.5 | 1,145.6 | 11.0 | 0 | 0 | 9,592 | 20 | equivalent |
| car_bary | 503.0 | 36.2 | 1,237.8 | 11.7 | 0 | 0 | 59,791 | 16 | equivalent |
| car_lod | 706.8 | 36.9 | 1,349.1 | 7.8 | 0 | 0 | 44,477 | 17 | equivalent |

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
  edits. The macro mode of the same synthesis (`make netlist-sim`) misses by 33.5 ps at the corner
  sums of `car_coarse`, a stage that meets in `make synth` (`doc/synthesis.rst`).
- `inv_area2` from setup is within 1.5 ulp of the exact 1/(2A), not 1 ulp, in about 2% of
  triangles (`doc/setup_weight.rst`). The barycentric bound holds with a wide margin.
- For the triangle-in, malformed, rejected and culled counters the cycle in which a count lands
  cannot be seen at the ports, so the counter-read collision test sweeps every offset from 0 to 64
  cycles after the input beat and checks the outcome, not the cycle.
- In the mutation run (`make mutants`) the FIFO has no data row, because its draw finds only
  control lines, and the delay line, `car_setup` and the binner's AXI ports, bank and registers
  have no row, having no testbench of their own.
  The RAM wrapper's only control row, M44, is proved equivalent for the block's five RAM shapes
  and from the first read on, not killed. M48 is waived, because its line is a simulation-only
  check of `car_recip` (`doc/mutants.rst`).
- The equivalence check of the routed `car_setup` gave no answer within its 1,800 s budget
  (8,792 registers without a partner), so that unit is not proved equal to its RTL. Earlier
  attempts without the reset and with a longer budget also ended without an answer. The check
  reports that the reset leaves the unreset data registers unset and proposes to let it choose
  their values after reset, which has not been tried. Every other unit is proved. Because of this
  one open sign-off check the block is not yet tagged as release 1.0.
- Layout is checked by the router's DRC count only, without the flow's KLayout DRC and LVS, and the
  whole block is not laid out as one; each unit is laid out alone with its port constraints
  standing in for its neighbours (`doc/layout.rst`).
