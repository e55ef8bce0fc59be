// Entry of the setup weighting stage: skid buffer, triangle interval and admission to stage 0.
module car_setup_weight_entry
  import car_pkg::*;
  import car_setup_weight_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          edge_valid_i,
    output logic          edge_ready_o,
    input  car_edge_rec_t edge_i,
    input  logic          en_i,          // the pipeline advances
    input  logic          ahead_i,       // stage 0 or stage 1 holds a triangle
    output csw_entry_t    head_o,
    output logic          load_o,        // the head enters stage 0
    output logic          load_prim_o,
    output logic          held_o         // the skid buffer holds an item
);

  `include "car_assert.svh"

  localparam int unsigned GapW = 2;
  localparam logic [GapW-1:0] PrimGap = 2'd2;  // cycles of ready low after a triangle

  logic                  skid_valid_q;
  csw_entry_t            skid_q;
  csw_entry_t            entry;
  logic       [GapW-1:0] gap_q;
  logic                  accept;
  logic                  head_valid;
  logic                  head_blocked;

  // HEAD
  assign edge_ready_o = !skid_valid_q && (gap_q == '0);
  assign accept       = edge_valid_i && edge_ready_o;
  assign head_valid   = skid_valid_q || accept;
  assign entry        = csw_entry_of(edge_i);
  assign head_o       = skid_valid_q ? skid_q : entry;

  // Hold a triangle back while either of the two stages ahead holds one, which keeps the
  // three-stage windows of the shared units free after a stall.
  assign head_blocked = head_o.prim && ahead_i;
  assign load_o       = en_i && head_valid && !head_blocked;
  assign load_prim_o  = load_o && head_o.prim;
  assign held_o       = skid_valid_q;

  // SKID AND INTERVAL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      gap_q        <= '0;
    end else begin
      if (skid_valid_q) begin
        skid_valid_q <= !load_o;
      end else begin
        skid_valid_q <= accept && !load_o;
      end

      if (accept && (edge_i.kind == CarItemPrim)) begin
        gap_q <= PrimGap;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && accept) begin
      skid_q <= entry;
    end
  end

  // ASSERTIONS
  logic prim_accept;

  assign prim_accept = accept && (edge_i.kind == CarItemPrim);

  `CAR_ASSERT_KNOWN(edge_ready_known_a, edge_ready_o)
  `CAR_ASSERT(edge_hold_a, edge_valid_i && !edge_ready_o |=> edge_valid_i && $stable(edge_i))
  `CAR_ASSERT(edge_kind_a, edge_valid_i |-> edge_i.kind inside {CarItemPrim, CarItemToken})
  `CAR_ASSERT(prim_interval_a, prim_accept |=> !edge_ready_o ##1 !edge_ready_o)
  `CAR_COVER(entry_blocked_c, en_i && head_valid && head_blocked)

endmodule
