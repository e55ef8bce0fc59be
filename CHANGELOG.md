# Changelog

## Unreleased

### Added

- The texture filtering unit, `car_tex_top`, usable alone: request parsing in three gradient
  modes, footprint, exact log2, probe count and LOD, up to 16 anisotropic probes on one or two
  levels, wrap modes and border texels, a 256-line texel cache with reference-counted tags, a
  32-line miss queue and a 128-entry latency FIFO, fills over a 256-bit AXI4 read port with six
  formats decoded to RGBA8, sRGB, exact filter sums and FP16 responses, eight staged descriptors
  with commit, invalidate and a descriptor check, errors and counters (`doc/tex_interface.rst`,
  `sw/car_tex_regs.h`). Its cache's miss protocol and lookup pipeline are model-checked
  (`make model`), its reference counts and pass order proved (`make formal`), and its tests,
  coverage block and mutation rows run in CI.
- Layout, equivalence and KLayout DRC of the binner's units (`make pnr`), with the write port and
  bank state laid out together (`car_bin_wr_group`). All seven units are routed with positive
  slack at both corners and proved equal to their RTL (`doc/layout.rst`).
- `make netlist-sim-bin`: the binner's netlist with its register-file macros runs `smoke` and
  `sys_smoke` from X, with a bound check that every control output is known from the first reset.
- The routing part of the KLayout DRC runs in six groups of rules, each in bands of the die as jobs
  of their own, three at a time, with the rail cuts that no rule can flag left out of the V1
  groups, and finishes (64 minutes on `car_bary`). A job stops after 3,600 s of processor time,
  and a job that stops or fails fails the unit.

- `make block-timing`: a whole block timed at both corners on the routed netlists and
  parasitics of its layout units, through every cut with both of its sides as built
  (`doc/layout.rst`, section Block timing), on each of the three blocks.
- Texture tests `perf_pairs` and `perf_split`, which time resident runs of mixed requests against
  the sum of max(beats, passes).
- Layout, equivalence and block timing of the texture unit's nine units (`make pnr`), with the
  register file and the drain flag laid out together (`car_tex_regs_group`), and its netlist test
  from X (`make netlist-sim-tex`).
- Binner tests `binner_bank_overlap`, `binner_bank_overlap_random` and
  `binner_bank_overlap_bursty`, in which one bank flushes while the other replays.
- Plain `make synth` synthesizes the three blocks in turn and fails on a negative setup slack.
  Plain `make pnr` lays out every unit of the three blocks three at a time, runs the three netlist
  tests and times each block on its routed units, and fails if any of them fails.

### Changed

- The binner list's two tail tables are one-port RAMs (`car_ram_1rw`) on two 2048x39 SRAMs each,
  in place of 32 register files each, since a bank's table is never flushed and replayed at once.
  The list now routes with no violation, and with a clock latency for its global placement and a
  skew bound on its clock tree it meets setup and hold at both corners. The binner is timed at the
  block level.
- The texture unit's two constant tables over 4,096 bits are split into tables under the flow's
  limit, and its output FIFOs and the data unit's output queue hold RAMs of a power of two of
  entries for the equivalence check.

- The setup front end and the binner's front end share one packet parser (`car_packet_parse`),
  one segmented adder (`car_segment_add`) and, with the bin walk, one input skid (`car_skid`),
  and the two register files one block of sticky
  errors, interrupt enables and counters (`car_event_regs`). The binner's front end and bin walk
  are split along their stages into files under 600 lines of logic.

- The setup weighting stage stores only the fields that later stages read and no unread or
  constant register, and its entry and last stage are files of their own
  (`doc/setup_weight.rst`). The routed `car_setup` is now proved equal to its RTL with the same
  equivalence job as every other unit, and `car_setup` and `car_bary` are laid out again
  (`doc/layout.rst`).

- The setup front end and its edge unit store no constant register bit, and no unread one beyond
  the gamma, cull mode and winding that the edge record carries (`doc/setup.rst`). `car_setup` and
  `car_bin_front`, which shares the edge unit, are laid out again (`doc/layout.rst`).

- `car_issue` takes its quads through the shared skid register, so the quad ready that `car_fine`
  sees comes from a flop and no cycle runs through both units.
- The issue point, order queues and token FIFO form `car_order_group`, and the binner's write
  port and bank state `car_bin_wr_group`, modules that the tops instantiate, so each block's
  hierarchy is the set of its layout units.
- Layout constraints: both sides of every cut keep to one port window (a change no earlier than
  200 ps and an arrival by 650 ps after the ideal edge), with a listed later arrival for each port
  that logic forms, and setup and hold are repaired to margins of 20 ps and 40 ps. Every unit but
  `car_bin_list` is laid out again with them (`doc/layout.rst`).
- The texture unit's input holds four requests, and its credit loops are sized for a one-cycle
  stall behind a FIFO's output register.

### Fixed

- The binner front end's pass control missed the clock in unit synthesis by up to 162.9 ps, from
  the walk's ready through the move of an ended pass's reservations. The move now takes place a
  cycle after the pass end is sent.

- Under Verilator with a random start state a `unique case` check in `car_setup_edge` could stop
  a run at time 0, before the first reset. The later stage of each multiplier pair is now masked
  by the earlier one in the selects.

- Depth no longer overflows where z_1 - z_0 or z_2 - z_0 lies beyond the FP32 range: `car_bary`
  forms it from the shares e_i z_i and saturates an infinity at a helper pixel, and setup passes
  z through instead of the differences (`depth_range` passes).

- `make pnr` fails a unit on a negative setup or hold slack at either corner, an unrouted net or
  a router violation, not only on a missing report.
- The single-quad rate test checks three cycles a triangle in every mode, not only without uv
  sets.
- Two resident request mixes of the texture unit took more than the sum of max(beats, passes):
  three-beat requests behind one-cycle requests, and probes split at a repeat edge.
- The interface specifications say when flags and counters land behind earlier work, which rule
  wins between rejection and culling, what a flushing bank and an ended replay are, what a run of
  texture requests costs and that a read burst may pause.

## 1.0

First release of the rasterizer, `car_top`. The measured figures, each with the make target that
measured it, are in `README.md`; the layout and its checks are in `doc/layout.rst`.

### Features

- Triangles as three FP32 vertex beats (screen x, y, z, w and up to two uv sets) and in-band
  draw-state tokens on a 256-bit AXI4-Stream input. Snapping to signed 16.8 with round to nearest
  even, and a guard band of [-32768, +32768) pixels checked after rounding.
- Exact fixed-point edge functions with the top-left fill rule, face culling by winding,
  zero-area and empty-box culling, viewport and scissor clipping.
- An 8x8 tile walk with sixteen coverage tests a cycle. 1x or 4x MSAA with a programmable sample
  pattern.
- Perspective-correct FP32 barycentrics from exact weighted areas, depth, uv, analytic or
  quad-difference derivatives and LOD with 8 fractional bits.
- One interpolated 2x2 quad a cycle on a 256-bit AXI4-Stream output, in strict primitive and token
  order under backpressure. Malformed-stream recovery with defined primitive IDs.
- APB4 registers staged behind a single commit, sticky errors with an interrupt, counters and the
  C header `sw/car_regs.h`.
- Bin tokens for tiled use behind `BIN_CTRL`, off after reset: each bin's triangles are clipped to
  the bin, so a frame replayed bin by bin covers every sample exactly once.
- RAMs above 4,096 bits on the ASAP7 register-file macros for layout.

### Sign-off

- Simulation, coverage, proofs and the mutation run of `make lint test elab coverage formal
  mutants` (the CI command) pass.
- Synthesis of the whole design meets 400 MHz at the slow corner in both modes (`make synth`,
  `make netlist-sim`), and the netlist with the macros passes smoke from X.
- Every unit is laid out at 400 MHz with every net routed, no router violation and positive setup
  and hold slack at both corners (`make pnr`). Six of seven units are proved equal to their RTL.

### Known issues

- With one or two uv sets the output reaches 0.50 and 0.33 quads a cycle against 0.9, bounded by
  the 256-bit output port.
- Depth overflows to an infinity where z_1 - z_0 or z_2 - z_0 lies beyond the FP32 range, and at
  helper pixels when all three z are near 3.4e38 (`depth_range`).
- The routed `car_setup` is not proved equal to its RTL: the equivalence check gave no answer in
  its two attempts.
- The KLayout DRC of the platform's deck, run in a routing part and a cell part, finished both
  parts on `car_regs` only; the other units have the cell part alone. Every violation found is in
  a library cell, a via definition of the platform or on M4 and M5 wires under rules that the
  router's technology view lacks, and none is fixed (`doc/layout.rst`). LVS is not run.
- The whole block is not laid out as one.

The tile binner, `car_bin_top`, is in the same repository with its own top, specification and
tests. It is not part of this release, because it has not been laid out.
