// One-write, one-read synchronous RAM wrapper with one cycle of read latency.
module car_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // MACRO CHOICE
  // Arrays above the flow's memory limit go to the register-file macro whose tiling takes the
  // least footprint (LEF sizes in units of 0.01 um2). Macro 0 is 32x46, 1 is 64x64, 2 is 128x64.
  localparam int unsigned FlopLimit = 4096;

  localparam int unsigned Tiles32x46 = ((Depth + 31) / 32) * ((Width + 45) / 46);
  localparam int unsigned Tiles64x64 = ((Depth + 63) / 64) * ((Width + 63) / 64);
  localparam int unsigned Tiles128x64 = ((Depth + 127) / 128) * ((Width + 63) / 64);
  localparam longint unsigned Cost32x46 = longint'(Tiles32x46) * 10214;
  localparam longint unsigned Cost64x64 = longint'(Tiles64x64) * 23408;
  localparam longint unsigned Cost128x64 = longint'(Tiles128x64) * 28090;

`ifdef CAR_RAM_MACROS
  localparam bit MacroPath = 1'b1;
`else
  localparam bit MacroPath = 1'b0;
`endif

  localparam bit UseMacros = MacroPath && (longint'(Width) * Depth > longint'(FlopLimit));
  localparam int unsigned Macro = (Cost32x46 <= Cost64x64 && Cost32x46 <= Cost128x64) ? 0 :
                                  (Cost64x64 <= Cost128x64) ? 1 : 2;
  localparam int unsigned TileWords = (Macro == 0) ? 32 : (Macro == 1) ? 64 : 128;
  localparam int unsigned TileBits = (Macro == 0) ? 46 : 64;
  localparam int unsigned Rows = (Depth + TileWords - 1) / TileWords;
  localparam int unsigned Cols = (Width + TileBits - 1) / TileBits;

  // ARRAY
  // Used only where the array stays in flops. The proofs read mem_q and rdata_q by name.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  if (!UseMacros) begin : g_flops

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

`ifdef CAR_RAM_MACROS
    localparam int unsigned TileAddrW = $clog2(TileWords);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileBits;

    // TILE ADDRESSING
    // The macros read on the clock edge and hold their output while the read enable is low,
    // which gives the wrapper's latency and hold without a register of our own.
    logic [     RowW-1:0] write_row;
    logic [     RowW-1:0] read_row;
    logic [TileAddrW-1:0] write_word;
    logic [TileAddrW-1:0] read_word;
    logic [     PadW-1:0] wdata_pad;
    logic [     PadW-1:0] row_rdata  [Rows];

    // Padding bits above Width are never written.
    localparam logic [PadW-1:0] WriteMask = PadW'({Width{1'b1}});

    assign write_row  = (Rows > 1) ? RowW'(waddr_i >> TileAddrW) : '0;
    assign read_row   = (Rows > 1) ? RowW'(raddr_i >> TileAddrW) : '0;
    assign write_word = TileAddrW'(waddr_i);
    assign read_word  = TileAddrW'(raddr_i);
    assign wdata_pad  = PadW'(wdata_i);

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == RowW'(row));
      assign row_re = re_i && (read_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Macro == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_word),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_word),
              .wdata_in (wdata_pad[col*TileBits+:TileBits]),
              .wmask_in (WriteMask[col*TileBits+:TileBits])
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_word),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_word),
              .wdata_in (wdata_pad[col*TileBits+:TileBits]),
              .wmask_in (WriteMask[col*TileBits+:TileBits])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_word),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_word),
              .wdata_in (wdata_pad[col*TileBits+:TileBits]),
              .wmask_in (WriteMask[col*TileBits+:TileBits])
          );
        end
      end
    end

    // ROW SELECT
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = row_rdata[read_row_q][Width-1:0];
    end else begin : g_one_row
      assign rdata_o = row_rdata[0][Width-1:0];
    end
`endif

  end

  // CHECKS
`ifndef SYNTHESIS
  same_address_a :
  assert property (@(posedge clk_i) !(we_i && re_i && waddr_i == raddr_i))
  else $error("%m: read and write of one address in one cycle");
  write_range_a :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("%m: write address out of range");
  read_range_a :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("%m: read address out of range");
`elsif FORMAL
  // The proofs of the FIFOs and of the output queues carry the same-address rule as a goal.
  same_address_a :
  assert property (@(posedge clk_i) !(we_i && re_i && waddr_i == raddr_i));
`endif

endmodule
