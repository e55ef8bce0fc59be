[tasks]
credit
d2
d4
reach

[options]
multiclock off
credit:
mode prove
depth 4
timeout 600
--
d2:
mode prove
depth 10
timeout 900
--
d4:
mode prove
depth 12
timeout 900
--
reach:
mode cover
depth 20
timeout 600
--

[engines]
credit:
smtbmc yices
--
d2:
smtbmc bitwuzla
--
d4:
smtbmc bitwuzla
--
reach:
smtbmc bitwuzla
--

[script]
credit:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_skid.sv car_issue.sv car_order.sv car_order_env.sv car_order_tracker.sv car_order_formal.sv --top car_order_formal -G QqDepth=64 -G UvqDepth=64 -G CheckOrder=0
--
d2:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_skid.sv car_issue.sv car_order.sv car_order_env.sv car_order_tracker.sv car_order_formal.sv --top car_order_formal -G QqDepth=2 -G UvqDepth=2
--
d4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_skid.sv car_issue.sv car_order.sv car_order_env.sv car_order_tracker.sv car_order_formal.sv --top car_order_formal -G QqDepth=4 -G UvqDepth=4
--
reach:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_skid.sv car_issue.sv car_order.sv car_order_env.sv car_order_tracker.sv car_order_formal.sv --top car_order_formal -G QqDepth=4 -G UvqDepth=4
--
prep -top car_order_formal
async2sync
memory_map -formal
opt -fast
opt_clean

[files]
../rtl/car_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_skid.sv
../rtl/car_issue.sv
../rtl/car_order.sv
../rtl/car_assert.svh
../dv/unit/order/car_order_env.sv
../dv/unit/order/car_order_tracker.sv
car_order_formal.sv
