Texture system test plan
========================

The texture system testbench runs the rasterizer (``car_top``) into the texture unit
(``car_tex_top``) as a shader array would use them: every uv beat of the rasterizer's output
becomes a texture request. It is ``car_texsys_tb`` in ``dv/texsys/car_texsys_tb.sv`` with its
tests in ``dv/texsys/car_texsys_tests.svh``, written from the two interface specifications
(``doc/interface.rst`` and ``doc/tex_interface.rst``). It runs under the simulator
(``make texsys TEST=<name>``) and Verilator (``make vtexsys TEST=<name>``), and prints
``TEST PASSED`` as its last line only when every check held.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - behaviour
   * - stimulus
     - The generators of ``dv/tb/car_tb_pkg.sv`` (meshes, fans, random triangles, the perspective
       floor) with one uv set. Each draw token carries the size of one of the textures loaded for
       the test, and its derivative mode (analytic or quad differences) and sample mode are random.
   * - rasterizer
     - Its input is driven back to back, with random gaps or in bursts. Its output is checked
       against the rasterizer's reference model on its own input (``dv/ref``).
   * - forwarding
     - A quad beat gives the request's mask, a pixel being active when any of its coverage bits
       is set. A uv beat becomes a one-beat request: ``tdata`` as it is, the header's lod_p from the
       uv beat's ``tuser[66:3]``, the slot whose texture is 2^log2_w0 x 2^log2_h0 texels as the
       last token said, the test's mode (implicit, explicit LOD, or either at random), a random
       request bias in the explicit-LOD test, and a running tag. A token selects the slot for
       the quads after it. The queue between the units holds three requests, so the texture unit's
       backpressure reaches the rasterizer.
   * - texture unit
     - Requests are driven back to back or with random gaps. The sink is always ready, random or
       bursty, changing during a test. The memory model of ``dv/tex`` runs with random latency
       (1 to 200 cycles) or in runs of short and long latency, with random ``arready``.
   * - textures
     - Descriptors from the texture testbench's generator with random formats, wraps, filters,
       mip modes, anisotropy, biases and clamps, loaded over APB and committed before the draws.
       Every other texture is trilinear and every other one anisotropic. The first two are the
       largest of the test and have no bias or clamp, and the first two draws use them, so that
       some pixels are minified onto two levels.
   * - scoreboard
     - Each request captured at the texture unit's input is given to the texture reference model
       when its last beat is accepted. Responses must arrive one per request and in order, and
       match the model in all 26 bits of ``tuser`` and all 256 bits of ``tdata``.

At the end the testbench drains both units and checks ``CNT_REQUESTS``, ``CNT_PROBES`` and
``CNT_LOOKUPS`` against the model, ``STATUS`` idle, every forwarded request accepted and answered,
no quad packet without its uv beat, at least 100 requests, at least one pixel on two levels and,
with implicit requests, at least one pixel with more than one probe, the rasterizer's scoreboard
clean and the memory model without a violation. Outputs may not be unknown, and a stalled beat of either
output must stay unchanged. A watchdog fails the test after 20,000 cycles without a handshake
while work is pending, and at 2,000,000 cycles.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - checks
   * - ``texsys_implicit``
     - Twelve draws on eight textures of random sizes from 1 to 2,048 texels a side, each a mesh,
       a closed fan or twelve random triangles, as implicit requests, so that the texture unit's
       quad differences must follow the rasterizer's uv values, helper pixels included.
   * - ``texsys_explicit_lod``
     - The same as explicit-LOD requests with a random request bias, so that the rasterizer's LOD
       selects the levels.
   * - ``texsys_floor``
     - Eight draws of a floor at grazing angles with a w ratio of up to 2^16 on trilinear textures
       at anisotropy 16 (256 x 256, 1,024 x 1,024, 64 x 2,048 and 2,048 x 64), implicit and
       explicit-LOD requests mixed.

The list ``dv/regress.list`` runs these tests with kind ``texsys``, from a random start of both
designs.

Not covered
-----------

Memory error responses, commits during traffic, resets and malformed requests are left to the
texture unit's own testbench (``doc/tex_testplan.rst``); the system tests only use requests that
a rasterizer can produce.
