// Simulation model of the ASAP7 one-port SRAM macro fakeram7_2048x39.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  // ACCESS
  // The Liberty gives rd_out a value only after a read, so the output is X after a write or a
  // cycle without the enable. An unknown enable or address of a write loses every word.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else begin
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        for (int unsigned word = 0; word < 2048; word++) begin
          mem[word] <= 'x;
        end
      end
      rd_out <= 'x;
    end
  end

endmodule
