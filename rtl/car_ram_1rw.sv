// One-port synchronous RAM wrapper, a read or a write a cycle, with one cycle of read latency.
module car_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // MACRO CHOICE
  // Arrays above the flow's memory limit go to the platform's one-port SRAM of 2,048 x 39 bits,
  // tiled in depth and width.
  localparam int unsigned FlopLimit = 4096;

`ifdef CAR_RAM_MACROS
  localparam bit MacroPath = 1'b1;
`else
  localparam bit MacroPath = 1'b0;
`endif

  localparam bit UseMacros = MacroPath && (longint'(Width) * Depth > longint'(FlopLimit));

  if (!UseMacros) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // A write takes the cycle, as in the macro
    always_ff @(posedge clk_i) begin
      if (re_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

`ifdef CAR_RAM_MACROS
    localparam int unsigned TileWords = 2048;
    localparam int unsigned TileBits = 39;
    localparam int unsigned Rows = (Depth + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width + TileBits - 1) / TileBits;
    localparam int unsigned TileAddrW = $clog2(TileWords);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileBits;

    // TILE ADDRESSING
    logic [     RowW-1:0] row;
    logic [TileAddrW-1:0] word;
    logic [     PadW-1:0] wdata_pad;
    logic [     PadW-1:0] row_rdata [Rows];
    logic                 read;

    assign row       = (Rows > 1) ? RowW'(addr_i >> TileAddrW) : '0;
    assign word      = TileAddrW'(addr_i);
    assign wdata_pad = PadW'(wdata_i);
    assign read      = re_i && !we_i;

    // TILES
    // Padding bits above Width are written as zero and never read.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = (we_i || re_i) && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(word),
            .wd_in  (wdata_pad[c*TileBits+:TileBits]),
            .rd_out (row_rdata[r][c*TileBits+:TileBits])
        );
      end
    end

    // READ HOLD
    // The Liberty defines the macro's output only in the cycle after a read, and the platform's
    // model drives X once the enable is low, so the wrapper keeps the last word read itself.
    logic             read_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (read) begin
          read_row_q <= row;
        end
      end

      assign macro_rdata = row_rdata[read_row_q][Width-1:0];
    end else begin : g_one_row
      assign macro_rdata = row_rdata[0][Width-1:0];
    end

    always_ff @(posedge clk_i) begin
      read_q <= read;
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;
`endif

  end

  // CHECKS
`ifndef SYNTHESIS
  one_access_a :
  assert property (@(posedge clk_i) !(we_i && re_i))
  else $error("%m: read and write in one cycle");
  range_a :
  assert property (@(posedge clk_i) (we_i || re_i) |-> 32'(addr_i) < Depth)
  else $error("%m: address out of range");
`endif

endmodule
