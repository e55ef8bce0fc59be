Texture unit reference model, memory model and checks
=====================================================

The texture filtering unit is checked at its ports against a bit-exact transaction-level
reference model and an AXI4 read memory model, both written from the texture interface
specification (``doc/tex_interface.rst``). Nothing is taken from the RTL. The testbench keeps its
own register offsets and field positions, and shares only the port list of ``car_tex_top``.

A test passes only when every response matches the model bit for bit and in order, each request
got exactly one response, the counters, flags, ``SLOT_OK``, ``DESC_ERR``, ``STATUS`` and ``irq_o``
match at the end, the memory model saw no violation, and the test reached the case it was
written for.

Reference model
---------------

The model is the package ``car_tex_ref_pkg`` in ``dv/tex/car_tex_ref_pkg.sv``. It has no state
that depends on timing. A caller builds descriptors, stages and commits them, writes texture
bytes into the shared memory store, and asks for the response to one request packet against a
committed set.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - class or function
     - contents
   * - ``fp32_add``, ``fp32_mul``, ``fp32_sanitize``, ``fp32_ratio``
     - the block's FP32 operations in integers: exact sum or product, round to nearest even with
       an unbounded exponent, then flush below 2^-126 to a signed zero and above MAXF to a
       signed infinity; denormal inputs read as zero; an exact cancellation gives +0
   * - ``fp32_lg``
     - floor(256 log2 x) by comparing the 24-bit mantissa with a table of the smallest integers
       M with M >= 2^(23 + j/256), j = 1 to 255
   * - ``fp32_fix24``, ``fp16_from_fixed36``
     - floor(x 2^24) saturated to 40 bits, and Tn 2^-36 to FP16 with subnormals
   * - ``car_tex_mem_store``
     - sparse memory bytes, a hash of the address where nothing was written, and the fault
       lists
   * - ``car_tex_ref_desc``
     - the eight words of a descriptor, its fields, the level sizes, blocks and offsets, the
       commit check, block addresses, reads, texel decoding and the filter value of a channel
   * - ``car_tex_ref_set``
     - a committed set: eight descriptors with their valid and ``DESC_ERR`` bits
   * - ``car_tex_ref_req``, ``car_tex_ref_rsp``
     - a request packet (the first beat's ``tuser`` and every beat's ``tdata``), and its
       response with the pixels' traces, probe and pass counts, its cost in cycles and the
       bursts its probes read
   * - ``car_tex_ref_model``
     - staging, commit, ``predict`` (a response, uncounted) and ``respond`` (a response,
       counted into the counters and flags that follow from the requests alone)

``predict`` follows the specification's steps in order: malformed and invalid checks,
sanitation, quad differences, the scaled squared lengths, lg, the probe count and raw LOD, the
biases and clamps, the levels and their weights, the probe positions, and per probe and level the
texel positions of each axis, the footprint, border texels, decoding and the weighted sum. The
pixel's sum is shifted, multiplied by RN_N and rounded to FP16. Each pixel keeps a trace of
these values (``car_tex_ref_pixel``), which the scoreboard prints for a mismatch and which a
second model can read for its discrete choices.

The tables are computed from their formulas when the package is first used: the lg thresholds
in real arithmetic, with an exact check by a 6144-bit integer power wherever the real value lies
within 10^-6 of an integer; T_n, C_N and RN_N, exactly for powers of two; c_Nk as the nearest
FP32 of an exact rational; the sRGB curve in real arithmetic, counting any value within 10^-6 of
a rounding half as a warning.

Memory errors
~~~~~~~~~~~~~

The store keeps faults by beat address. A persistent fault fails every read of its beat, and a
one-shot fault fails the next read only. A pixel's memory error bit is predicted only where it
does not depend on timing: a persistent fault planted before a commit or invalidate was written
fails every read of its line after it, so every pixel that reads a non-border texel of that line
has the bit and zero colors. A persistent fault planted without a later commit or invalidate,
and any block that ever had a one-shot fault, make the pixel's bit depend on timing. For such a
pixel the scoreboard accepts either the model's colors without the bit, or the bit with zero
colors.

A fault planted while requests are in flight can fail a fill that those requests wait for. The
testbench therefore predicts every unanswered request again when a test plants a fault, and
lets each of its pixels that now reads a faulted block take the bit as well.

Self-test
~~~~~~~~~

``dv/tex/car_tex_ref_selftest.sv`` (kind ``texref``) checks the model's pieces against values
worked by hand from the specification and against independent paths:

- FP32 add and multiply: ties to even, cancellation, flush on both sides of 2^-126 (a product
  just below it rounds up to it), overflow at and below half an ulp above MAXF, denormal inputs,
  and 40,000 random pairs against the exact double result rounded to 24 bits from its own
  bits (a product is exact in double, and a sum rounded to double and then to FP32 is rounded
  correctly). Results near 2^-126 are left to the hand cases.
- lg: zero, infinity, every power of two, MAXF, the mantissas 1.0079, 1.0090 and 1.0110 (2, 3
  and 4), both sides of every threshold, every threshold against its exact power, and the
  specification's own nine-bit method against the model at every threshold and 3,000 random
  values.
- T_n, C_N and RN_N against the specification's lists, c_Nk against the double path, and
  SRGB at 0, 1, 10, 11, 50, 128, 200, 254 and 255 and its monotony.
- FP16: 1.0, 0.5, 2^-14, 2^-24, ties at 2^-25 and at the normal half ulp, and the N = 6 sum
  just above 1.0.
- Fixed point and texel positions: rounding toward minus infinity, saturation, the repeat edges
  of levels of 3, 4, 5, 8, 20 and 25 texels with their pass counts, mirrored repeat, clamp to
  edge and to border, and nearest at u = 1 - 2^-24.
- Descriptors: level offsets of three layouts, R8 block reads, the word 3 encoding, and each
  commit check on both sides of its limit.
- Whole requests: R8 texels 0 and 254 magnified at fraction 144 (red 0x387B, about 0.560),
  explicit gradients of 16 + 2^-18 and 8 texels on a 256-wide texture with anisotropy 16 (N = 2
  and LOD 768, and its first probe), malformed, invalid and empty requests,
  NaN and infinity through the quad differences, an overflowing gradient (LOD 16383, the last
  level), zero gradients (R = -16384) and a failing block.

It runs in about three seconds under Verilator.

Memory model
------------

``car_tex_mem_model`` (``dv/tex/car_tex_mem_model.sv``) is the AXI4 read slave. It returns
bursts in order, the beats of a burst on consecutive cycles, with data read from the shared store
when each beat is first offered. A reset of the unit resets the memory model with it and drops
every burst.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - mode
     - timing
   * - 0
     - 100 cycles from the address to the first beat, ``arready`` random
   * - 1
     - 1 to 200 cycles, ``arready`` random
   * - 2
     - runs of 1 to 6 cycles between runs of 150 to 400, ``arready`` in runs of stalls
   * - 3
     - 1 to 4 cycles, ``arready`` always high

A test can also hold every response back (``hold``) or hold ``arready`` low. A burst is never
made earlier than the one before it.

It fails a test for any read that is not INCR with 32-byte beats, not one beat at a 32-byte
boundary or two at a 64-byte boundary, crosses 4 KB, has the wrong beat count for its format, or
does not lie between the base and base + 64 O_L of a valid slot of the committed set or of a set
that an unanswered request uses. It also fails a read of a burst address that no unanswered
request's probes read, more than 32 reads outstanding, ``arvalid`` dropped or its payload
changed before ``arready``, and ``rready`` low from cycle 2 on. It counts bursts, beats, failed
bursts and reads per burst address, and reports them at the end of every test.

Testbench
---------

``car_tex_tb`` (``dv/tex/car_tex_tb.sv``) connects the unit, the memory model, the shared APB
host and the shared stream driver. The shader side (``car_tex_shader`` in
``dv/tex/car_tex_tb_pkg.sv``) turns requests into beats with random ``tuser`` on every beat
after the first, and the driver offers them back to back, with random gaps or in bursts. The sink
is always ready, random, bursty or stalled for long runs, and a test can hold it low.

The monitor sees every accepted beat at its edge. A packet takes the committed set current at
its first beat, and its response is predicted when its last beat is accepted. The APB monitor
updates staging, ``IRQ_EN`` and the error model at the edge that completes the access, after
the stream, so a beat accepted at the edge of a ``CTRL`` write belongs to the old set. A commit
copies the staging of that moment. Tests change staging during a pending sequence only when
another commit follows before the input opens.

A ``CTRL`` write that starts a sequence holds the input from the end of its access. The
monitor fails any packet whose first beat is accepted after that edge while a request accepted
before it is still unanswered, because the sequence cannot have ended before its drain.

Every access's ``pslverr_o`` is checked, and so is every read of ``ID``, ``CTRL``, ``IRQ_EN``, a
descriptor word or an unmapped address. The other registers are read when the unit is idle.
Responses are compared in order with the expected queue, all 26 bits of ``tuser`` and all 256
bits of ``tdata``. A stalled response must stay unchanged, ``tlast`` must be high, and no
handshake output may be unknown. Outputs that must be low in reset are checked in reset, and
cycle 1 and 2 after reset are checked for ``s_axis_tready_o``, ``pready_o`` and ``rready``.

At the end the testbench drains the unit, waits for ``STATUS`` to read zero, waits 70 cycles, and
checks:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - register
     - expected
   * - ``CNT_REQUESTS``, ``CNT_PROBES``, ``CNT_LOOKUPS``, ``CNT_MALFORMED``, ``CNT_INVALID``
     - the model's counts since the last reset
   * - ``CNT_FILL_BEATS``, ``CNT_MEM_ERRORS``
     - the memory model's beats and failed bursts
   * - ``CNT_MISSES``
     - the bursts the memory model took, which are at least the distinct burst addresses
   * - ``SLOT_OK``, ``DESC_ERR``
     - the model's last committed set
   * - ``ERR``
     - the model's flags, and bit 3 when a burst failed since the last clear of that bit
   * - ``STATUS``, ``ID``, ``IRQ_EN``
     - zero, 0x43415401, the written enables
   * - ``irq_o``
     - one when a flag and its enable are both set

``CNT_STALL_SET`` is read and printed but not checked, because it depends on timing.

A watchdog stops a test after 30,000 cycles without a handshake while work is pending, and at a
cycle limit of 1,000,000 plus 20,000 per percent of scale.

Netlist simulation
------------------

``make netlist-sim-tex`` synthesizes ``car_tex_top`` with its register-file macros kept as cells
into ``build/netlist_tex`` and runs one test of this testbench on that netlist (``TEST``, smoke by
default, file list ``dv/tex/netlist.f``), with the ASAP7 standard-cell models and our macro
models. The run starts from X, with no random start state, and without timing.

The file list binds ``dv/tex/car_tex_netlist_check.sv`` to the netlist's ``car_tex_top``. From the
first clock edge after reset is released it checks, at every rising and falling edge, that
``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``m_axi_arvalid_o``,
``m_axi_rready_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are known. ``m_axis_tuser_o`` is
checked while the response is valid, the read address fields while ``m_axi_arvalid_o`` is high,
and ``prdata_o`` in the last cycle of an access. Any unknown bit fails the run with an error, even
when the testbench itself ends with ``TEST PASSED``. The testbench's own checks of reset values
and handshakes run as in every other test.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - run
     - result
   * - synthesis of ``make netlist-sim-tex``
     - 18 macros of 128x64, 43,146.3 um^2 with the macros, WNS 0
   * - ``make netlist-sim-tex`` (smoke)
     - passes: 3,472 cycles, 200 requests, every checked output known from the first falling edge
       after reset
   * - ``make netlist-sim-tex TEST=...`` with ``reset_mid``, ``random``, ``regs``,
       ``read_errors`` and ``malformed``
     - each passes
   * - a copy of the netlist with ``irq_o`` driven from ``1'bx``
     - fails: the check reports ``irq_o`` unknown at the first falling edge after reset, and the
       testbench's handshake check fails as well
   * - a copy with ``pslverr_o`` unknown outside the last cycle of an access
     - fails on the check alone: the testbench prints ``TEST PASSED``, the check reports
       ``pslverr_o`` from the first falling edge on, and the simulator exits with 1

The two copies were made in the build folder for this probe and are not kept. Only
these tests have been run on the texture unit's netlist.
