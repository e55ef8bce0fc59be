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
| `dv/` | reference model (`dv/ref`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), mutation table (`dv/mutants`), coverage report (`dv/coverage`) |
| `doc/` | `interface.rst` (ports, formats, registers, behaviour), `architecture.rst`, `memories.rst` (RAM macros), `synthesis.rst`, unit notes, test plan, design review |
| `formal/` | proof harnesses |
| `syn/` | timing constraints |
| `sw/` | register header |
| `tools/` | every command that names a tool, with versions (`tools/README.rst`) |

## Running

The CI command is:

```
make lint test elab coverage formal mutants
```

- `make lint`: Verilator -Wall and slang on the simulation and synthesis builds.
- `make test`: every unit and top-level test in `dv/regress.list` under the simulator.
- `make elab`: the whole design read by synthesis, refusing latches, loops, undriven and multiply
  driven nets, and any warning that is not waived with a reason (`tools/README.rst`).
- `make coverage`, `make formal`, `make mutants`, `make synth`: coverage, proofs, mutation run and
  synthesis with timing at the slow corner (`doc/synthesis.rst`).
- `make top TEST=name`, `make unit UNIT=name`: one test; `make vtop`, `make vunit` run the same
  under Verilator.
- `make netlist-sim`: synthesis of the whole design with the register-file macros, then the smoke
  test (or `TEST=name`) on that netlist from X, with the project's macro models.

Which tool runs each step is written in `tools/README.rst`. A clean clone runs the CI command in
about 18 minutes on 8 cores, most of it coverage.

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
| barycentric error at covered positions, w ratios up to 2^16 | worst 2^-22.6 over 1,234,393 checked pixels, no miss | 2^-18 | `make test` (SB-STAT lines) |
| LOD within 1/32 of the model | 100% of 1,255,558 checked pixels | 99% | `make test` (SB-STAT lines) |
| worst slack at 400 MHz, slow corner, whole design | WNS -48.5 ps, TNS -305.9 ps, known miss | 2,500 ps clock | `make synth` |
| area after synthesis, whole design | 141,090 um2, 813,670 cells, 216,969 flops; per unit in `doc/synthesis.rst` | none | `make synth` |
| whole-design netlist with 52 register-file macros, smoke test from X | passes, every control output known from the first cycle after reset | passes, control outputs known after reset | `make netlist-sim` |
| line and branch coverage of the RTL over every test | 98.1% of lines, 98.8% of branches, 28 of 28 cover points, measured before the coarse and fine timing rework | 90%, every cover point | `make coverage` |
| mutation run, 30 deliberate test bugs | 28 killed and 2 proved equivalent, none waived, after seven rows were retired and redrawn (`doc/mutants.rst`) | every row killed, proved or waived (at most two) | `make mutants` |
| proofs | FIFO order and flags unbounded (depth 4, 8, 64); RAM same-address rule in the FIFOs and output queues unbounded; credits unbounded; packet order, framing and progress unbounded at queue depths 2 and 4 | none | `make formal` |

`make synth` cuts every RAM above 4,096 bits to one word, so its area leaves out the queue and
slot storage. `make netlist-sim` synthesizes with the register-file macros instead
(`doc/memories.rst`). Layout (`make pnr`) has not been run.

## Known issues

- `make elab` fails on four warnings that an array read can pass the end of the array, three in
  `rtl/car_fp_mul.sv` and one in `rtl/car_lod.sv`. They are not waived, because their indexes are
  being made provably in range.
- The whole design misses the 400 MHz clock at the slow corner under the balanced synthesis goal
  by 48.5 ps, on 15 endpoints in `car_setup`, `car_coarse` and `car_lod` (`doc/synthesis.rst`).
  `car_coarse` and `car_fine` alone meet it.

- With one or two uv sets a quad packet is two or three beats of the 256-bit output, so output
  reaches 0.50 and 0.33 quads a cycle against the 0.9 target. The port width bounds it.
- Analytic LOD saturates when |u| or |v| exceeds about 2^63, because the FP32 derivative
  constants overflow in setup. Quad-difference LOD and uv are not affected.
- The uv and LOD bounds of the interface fail for three kinds of finite input, each a known
  failure in `make test` (`doc/design_review.rst`, rows D1 to D4): u2 - u1 overflowing while
  the differences from vertex 0 are finite (`uv_anchor_span`), a helper pixel whose du
  overflows in quad-difference mode (`uv_helper_span`), and differences near or below 2^-106,
  alone or beside a second set that spans 2^127 (`uv_tiny`).
- Packet order, framing and progress through the output queues are proved with queues of 2 and
  4 entries, not at the design's 64 (`formal/car_order.sby`). Credit conservation is proved at 64.
- The testbench does not place an ERR write-one-to-clear in the same cycle as a new error of that
  bit, nor a counter read in the same cycle as its event; both collisions are specified but
  only checked at idle points.
- Layout and equivalence of the routed netlist have not been run. Of the top-level tests only
  smoke and random have been run on the synthesized netlist.
