// Packet framing of the vertex stream: beat count, damaged packets and primitive IDs.
module car_packet_parse
  import car_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               adv_i,        // the parse stage moves on
    input  logic               vertex_i,     // a vertex beat in the parse stage
    input  logic               break_i,      // a beat that ends an open packet
    input  logic               last_i,       // tlast of the vertex beat
    input  logic               load_id_i,    // with break_i, the ID counter takes prim_base_i
    input  car_prim_id_t       prim_base_i,
    output logic         [1:0] index_o,      // vertex beats so far, modulo 3
    output logic               open_o,       // at least one vertex beat in the packet
    output logic               damaged_o,
    output logic               hold_o,       // a first or second vertex, held in slot index_o[0]
    output car_prim_id_t       first_id_o,   // ID of the triangle that ends at tri_good_o
    output logic               tri_good_o,   // third vertex of an undamaged packet
    output logic               malformed_o
);

  `include "car_assert.svh"

  localparam logic [1:0] BeatFirst = 2'd0;
  localparam logic [1:0] BeatThird = 2'd2;

  logic         [1:0] index_q;
  logic               open_q;
  logic               damaged_q;
  car_prim_id_t       prim_q;
  car_prim_id_t       first_id_q;  // ID taken by the packet's first beat of three
  logic               consume_id;

  assign consume_id  = vertex_i & (index_q == BeatFirst);
  assign tri_good_o  = vertex_i & last_i & ~damaged_q & (index_q == BeatThird);
  assign malformed_o = (vertex_i & last_i & ~tri_good_o) | (break_i & open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q    <= '0;
      open_q     <= 1'b0;
      damaged_q  <= 1'b0;
      prim_q     <= '0;
      first_id_q <= '0;
    end else if (adv_i && break_i) begin
      index_q   <= '0;
      open_q    <= 1'b0;
      damaged_q <= damaged_q | open_q;
      if (load_id_i) begin
        prim_q <= prim_base_i;
      end
    end else if (adv_i && vertex_i) begin
      if (consume_id) begin
        prim_q     <= prim_q + 1'b1;
        first_id_q <= prim_q;
      end
      if (last_i) begin
        index_q   <= '0;
        open_q    <= 1'b0;
        damaged_q <= 1'b0;
      end else begin
        index_q   <= (index_q == BeatThird) ? BeatFirst : index_q + 1'b1;
        open_q    <= 1'b1;
        damaged_q <= damaged_q | (index_q == BeatThird);
      end
    end
  end

  assign index_o    = index_q;
  assign open_o     = open_q;
  assign damaged_o  = damaged_q;
  assign hold_o     = adv_i & vertex_i & (index_q < BeatThird);
  assign first_id_o = first_id_q;

  // CHECKS
  `CAR_ASSERT(beat_kinds_apart_a, !(vertex_i && break_i))
  `CAR_ASSERT(index_in_range_a, index_q <= BeatThird)
  `CAR_ASSERT(open_with_beats_a, index_q != BeatFirst |-> open_q)
  `CAR_ASSERT(id_kept_a, adv_i && break_i && !load_id_i |=> $stable(prim_q))
  `CAR_ASSERT(id_steps_a, adv_i && consume_id |=> prim_q == $past(prim_q) + 1'b1)
  `CAR_ASSERT_KNOWN(framing_known_a, {tri_good_o, malformed_o, hold_o})

endmodule
