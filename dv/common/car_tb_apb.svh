// APB HOST
// The host on the testbench's psel_i to pslverr_o wires, and the tasks that the tests call.
// ApbRandomLowAddr is set by the including testbench.
bit apb_busy;   // one access at a time across test threads

car_tb_apb_host #(.RandomLowAddr(ApbRandomLowAddr)) apb (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .psel      (psel_i),
  .penable   (penable_i),
  .pwrite    (pwrite_i),
  .paddr     (paddr_i),
  .pwdata    (pwdata_i),
  .pstrb     (pstrb_i),
  .pprot     (pprot_i),
  .prdata_i  (prdata_o),
  .pready_i  (pready_o),
  .pslverr_i (pslverr_o),
  .busy      (apb_busy)
);

task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit error);
  apb.access(write, addr, wdata, strb, rdata, error);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hf);
  apb.write(addr, data, strb);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
  apb.read(addr, data);
endtask
