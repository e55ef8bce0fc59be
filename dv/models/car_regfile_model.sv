// Behavioural model of a 1R1W register-file macro with a bit write mask.
module car_regfile_model #(
    parameter int unsigned Words = 32,
    parameter int unsigned Bits  = 46,
    parameter int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];

  // WRITE
  // An unknown enable or address loses every word, since the cell written cannot be known.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int unsigned word = 0; word < Words; word++) begin
        mem[word] <= 'x;
      end
    end
  end

  // READ
  // A read of the word written on the same edge returns X, because the macro does not define
  // which value it sees. The output holds while the read enable is low.
  logic collision;

  assign collision = wclk === 1'b1 && wen_in !== 1'b0 && (waddr_in == raddr_in) !== 1'b0;

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in) || collision) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
