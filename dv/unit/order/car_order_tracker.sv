// Follows one admitted packet, picked at random, to the sink with the count of owed beats ahead of it.
module car_order_tracker
  import car_pkg::*;
#(
  parameter int unsigned TagW       = CarQuadW,
  parameter int unsigned OwedW      = 8,
  parameter int unsigned StoreSlack = 5,
  localparam int unsigned WaitW     = OwedW + 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             pick_i,
  input  logic             fire_i,
  input  logic [1:0]       fire_beats_i,
  input  car_item_e        quad_kind_i,
  input  logic [1:0]       quad_nuv_i,
  input  logic [TagW-1:0]  quad_tag_i,
  input  logic [OwedW-1:0] owed_i,
  input  logic             handshake_i,
  input  logic             stored_i,       // quad entry of the packet written this cycle
  input  logic             m_ready_i,
  output logic             start_o,
  output logic             tracked_o,
  output logic             done_o,         // last beat taken this cycle
  output car_item_e        kind_o,
  output logic [TagW-1:0]  tag_o,
  output logic [OwedW-1:0] ahead_o,
  output logic [1:0]       beat_o,         // beat of the packet that is due next
  output logic [1:0]       last_beat_o,
  output logic             due_o,
  output logic             stored_o,
  output logic             held_o,         // sink ready in every cycle since the quad entry was written
  output logic [WaitW-1:0] wait_o,
  output logic [WaitW-1:0] bound_o
);

  logic             tracked_q;
  car_item_e        kind_q;
  logic [1:0]       nuv_q;
  logic [TagW-1:0]  tag_q;
  logic [OwedW-1:0] ahead_q;
  logic [1:0]       beat_q;
  logic             stored_q;
  logic             held_q;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] bound_q;
  logic [1:0]       last_beat;
  logic             tracked_d;
  logic [OwedW-1:0] ahead_d;
  logic [1:0]       beat_d;

  assign last_beat = (kind_q == CarItemPrim) ? nuv_q : 2'd0;
  assign start_o   = !tracked_q && fire_i && pick_i && fire_beats_i != 2'd0;

  // NEXT BEAT
  always_comb begin
    tracked_d = tracked_q;
    ahead_d   = ahead_q;
    beat_d    = beat_q;
    if (tracked_q && handshake_i) begin
      if (ahead_q != '0) begin
        ahead_d = ahead_q - 1'b1;
      end else if (beat_q == last_beat) begin
        tracked_d = 1'b0;
      end else begin
        beat_d = beat_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      kind_q    <= CarItemPrim;
      nuv_q     <= '0;
      tag_q     <= '0;
      ahead_q   <= '0;
      beat_q    <= '0;
      stored_q  <= 1'b0;
      held_q    <= 1'b0;
      wait_q    <= '0;
      bound_q   <= '0;
    end else begin
      tracked_q <= tracked_d;
      ahead_q   <= ahead_d;
      beat_q    <= beat_d;
      if (start_o) begin
        tracked_q <= 1'b1;
        kind_q    <= quad_kind_i;
        nuv_q     <= quad_nuv_i;
        tag_q     <= quad_tag_i;
        ahead_q   <= owed_i - OwedW'(handshake_i);
        beat_q    <= 2'd0;
        stored_q  <= 1'b0;
      end

      // Wait once the quad entry is written
      if (stored_i) begin
        stored_q <= 1'b1;
        held_q   <= m_ready_i;
        wait_q   <= WaitW'(1);
        bound_q  <= WaitW'(ahead_d) + WaitW'(last_beat) + WaitW'(1) + WaitW'(StoreSlack);
      end else begin
        held_q <= held_q && m_ready_i;
        if (wait_q != '1) wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign tracked_o   = tracked_q;
  assign done_o      = tracked_q && !tracked_d;
  assign kind_o      = kind_q;
  assign tag_o       = tag_q;
  assign ahead_o     = ahead_q;
  assign beat_o      = beat_q;
  assign last_beat_o = last_beat;
  assign due_o       = tracked_q && ahead_q == '0;
  assign stored_o    = stored_q;
  assign held_o      = held_q;
  assign wait_o      = wait_q;
  assign bound_o     = bound_q;

endmodule
