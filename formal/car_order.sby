[tasks]
credit
order
prove

[options]
credit:
mode prove
depth 4
timeout 600
--
order:
mode bmc
depth 14
timeout 900
aigsmt none
--
prove:
mode prove
timeout 900
aigsmt none
--
multiclock off

[engines]
credit:
smtbmc yices
--
order:
abc bmc3
--
prove:
abc pdr
--

[script]
credit:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_issue.sv car_order.sv car_order_formal.sv --top car_order_formal -G CheckOrder=0
--
~credit:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_issue.sv car_order.sv car_order_formal.sv --top car_order_formal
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
../rtl/car_issue.sv
../rtl/car_order.sv
../rtl/car_assert.svh
car_order_formal.sv
