// APB4 access decode and response shared by the register files.
module car_apb_access
  import car_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   psel_i,
  input  logic                   penable_i,
  input  logic                   pwrite_i,
  input  logic [CarApbAddrW-1:0] paddr_i,
  input  logic [3:0]             pstrb_i,
  output logic [CarApbDataW-1:0] prdata_o,
  output logic                   pready_o,
  output logic                   pslverr_o,
  output logic                   write_o,        // access phase of a write
  output logic [CarApbAddrW-1:0] addr_o,         // word address
  output logic [CarApbDataW-1:0] strobe_mask_o,  // byte strobes as a bit mask
  input  logic                   mapped_i,
  input  logic                   read_only_i,
  input  logic [CarApbDataW-1:0] read_value_i
);

  `include "car_assert.svh"

  // ACCESS DECODE
  logic ready_q;
  logic access;

  // Ready comes from a flop so that rst_ni reaches no data path. It is low in reset and in the
  // first cycle after it, so an access phase in that cycle takes one wait state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access  = psel_i && penable_i && ready_q;
  assign write_o = access && pwrite_i;
  assign addr_o  = {paddr_i[CarApbAddrW-1:2], 2'b00};

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      strobe_mask_o[lane*8+:8] = {8{pstrb_i[lane]}};
    end
  end

  // RESPONSE
  assign prdata_o  = (access && !pwrite_i) ? read_value_i : '0;
  assign pready_o  = ready_q;
  assign pslverr_o = access && (!mapped_i || (pwrite_i && read_only_i));

  // CHECKS
  `CAR_ASSERT(apb_setup_before_access_a, psel_i && penable_i |-> $past(psel_i))
  `CAR_ASSERT_KNOWN(pready_known_a, pready_o)

  // Byte offset, not decoded
  logic unused_bits;

  assign unused_bits = ^paddr_i[1:0];

endmodule
