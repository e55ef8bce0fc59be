`timescale 1ns / 1ps

module car_tb_apb_host #(
  parameter bit RandomLowAddr = 1'b0    // random byte offset in paddr[1:0]
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // By reference: the wires stay the testbench's own, which a test can also drive
  ref    logic        psel,
  ref    logic        penable,
  ref    logic        pwrite,
  ref    logic [11:0] paddr,
  ref    logic [31:0] pwdata,
  ref    logic [3:0]  pstrb,
  ref    logic [2:0]  pprot,
  input  logic [31:0] prdata_i,
  input  logic        pready_i,
  input  logic        pslverr_i,
  ref    bit          busy              // one access at a time across test threads
);

  import car_tb_common_pkg::*;

  // A read drives random write data and every access a random pprot
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(posedge clk_i);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= RandomLowAddr ? addr | 12'(rng.range(0, 3)) : addr;
    pwdata  <= write ? wdata : rng.u32();
    pstrb   <= write ? strb : 4'b0000;
    pprot   <= 3'(rng.range(0, 7));
    @(posedge clk_i);
    penable <= 1'b1;
    do @(negedge clk_i); while (pready_i !== 1'b1 || rst_ni !== 1'b1);
    rdata = prdata_i;
    error = pslverr_i;
    @(posedge clk_i);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;

    // Return after the monitor has seen the completing edge
    #0.1;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic        error;
    access(1'b1, addr, data, strb, rdata, error);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    access(1'b0, addr, '0, 4'h0, data, error);
  endtask

endmodule
