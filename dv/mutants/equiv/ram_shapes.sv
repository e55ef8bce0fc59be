// Every RAM shape of the block on the macro path, side by side for the wrapper's proofs.
module car_ram_shapes
  import car_pkg::*;
(
    input  logic                               clk_i,
    input  logic [4:0]                         we_i,
    input  logic [4:0]                         re_i,
    input  logic [6:0]                         waddr_i,
    input  logic [6:0]                         raddr_i,
    input  logic [$bits(car_lod_slot_t)-1:0]   wdata_i,
    output logic [CarAxisDataW-1:0]            token_rdata_o,
    output logic [$bits(car_qq_entry_t)-1:0]   quad_rdata_o,
    output logic [$bits(car_uvq_entry_t)-1:0]  uv_rdata_o,
    output logic [$bits(car_bary_slot_t)-1:0]  bary_rdata_o,
    output logic [$bits(car_lod_slot_t)-1:0]   lod_rdata_o
);

  // TOKEN FIFO
  car_ram_1r1w #(
      .Width(CarAxisDataW),
      .Depth(CarTokenFifoDepth)
  ) u_token (
      .clk_i  (clk_i),
      .we_i   (we_i[0]),
      .waddr_i(waddr_i[$clog2(CarTokenFifoDepth)-1:0]),
      .wdata_i(wdata_i[CarAxisDataW-1:0]),
      .re_i   (re_i[0]),
      .raddr_i(raddr_i[$clog2(CarTokenFifoDepth)-1:0]),
      .rdata_o(token_rdata_o)
  );

  // OUTPUT QUEUES
  car_ram_1r1w #(
      .Width($bits(car_qq_entry_t)),
      .Depth(CarQuadQDepth)
  ) u_quad (
      .clk_i  (clk_i),
      .we_i   (we_i[1]),
      .waddr_i(waddr_i[$clog2(CarQuadQDepth)-1:0]),
      .wdata_i(wdata_i[$bits(car_qq_entry_t)-1:0]),
      .re_i   (re_i[1]),
      .raddr_i(raddr_i[$clog2(CarQuadQDepth)-1:0]),
      .rdata_o(quad_rdata_o)
  );

  car_ram_1r1w #(
      .Width($bits(car_uvq_entry_t)),
      .Depth(CarUvQDepth)
  ) u_uv (
      .clk_i  (clk_i),
      .we_i   (we_i[2]),
      .waddr_i(waddr_i[$clog2(CarUvQDepth)-1:0]),
      .wdata_i(wdata_i[$bits(car_uvq_entry_t)-1:0]),
      .re_i   (re_i[2]),
      .raddr_i(raddr_i[$clog2(CarUvQDepth)-1:0]),
      .rdata_o(uv_rdata_o)
  );

  // SLOT RAMS
  car_ram_1r1w #(
      .Width($bits(car_bary_slot_t)),
      .Depth(CarSlotsDefault)
  ) u_bary_slot (
      .clk_i  (clk_i),
      .we_i   (we_i[3]),
      .waddr_i(waddr_i[$clog2(CarSlotsDefault)-1:0]),
      .wdata_i(wdata_i[$bits(car_bary_slot_t)-1:0]),
      .re_i   (re_i[3]),
      .raddr_i(raddr_i[$clog2(CarSlotsDefault)-1:0]),
      .rdata_o(bary_rdata_o)
  );

  car_ram_1r1w #(
      .Width($bits(car_lod_slot_t)),
      .Depth(CarSlotsDefault)
  ) u_lod_slot (
      .clk_i  (clk_i),
      .we_i   (we_i[4]),
      .waddr_i(waddr_i[$clog2(CarSlotsDefault)-1:0]),
      .wdata_i(wdata_i),
      .re_i   (re_i[4]),
      .raddr_i(raddr_i[$clog2(CarSlotsDefault)-1:0]),
      .rdata_o(lod_rdata_o)
  );

endmodule
