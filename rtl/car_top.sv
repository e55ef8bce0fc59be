// Rasterizer and perspective-correct interpolator, stream in to quads out.
module car_top
  import car_pkg::*;
#(
  parameter int unsigned Slots = CarSlotsDefault
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // Triangle and token stream
  input  logic                    s_axis_tvalid_i,
  output logic                    s_axis_tready_o,
  input  logic [CarAxisDataW-1:0] s_axis_tdata_i,
  input  logic [CarInUserW-1:0]   s_axis_tuser_i,
  input  logic                    s_axis_tlast_i,

  // Quad and token stream
  output logic                    m_axis_tvalid_o,
  input  logic                    m_axis_tready_i,
  output logic [CarAxisDataW-1:0] m_axis_tdata_o,
  output logic [CarOutUserW-1:0]  m_axis_tuser_o,
  output logic                    m_axis_tlast_o,

  // Register port
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [CarApbAddrW-1:0]  paddr_i,
  input  logic [CarApbDataW-1:0]  pwdata_i,
  input  logic [3:0]              pstrb_i,
  input  logic [2:0]              pprot_i,
  output logic [CarApbDataW-1:0]  prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,

  output logic                    irq_o
);

  `include "car_assert.svh"

  // REGISTERS
  car_state_regs_t   committed;
  car_setup_events_t setup_events;
  car_out_events_t   out_events;
  logic              busy;

  // SETUP TO COARSE
  logic              tri_valid;
  logic              tri_ready;
  car_tri_t          tri_item;

  // TOKEN PAYLOADS
  logic                    tok_push;
  logic [CarAxisDataW-1:0] tok_push_data;
  logic                    tok_full;
  logic                    tok_pop;
  logic [CarAxisDataW-1:0] tok_head;
  logic                    tok_empty;

  // TRIANGLE SLOTS
  logic              slot_we;
  car_slot_t         slot_idx;
  car_bary_slot_t    bary_slot;
  car_lod_slot_t     lod_slot;
  logic              slot_free;

  // COARSE TO FINE
  logic              tile_valid;
  logic              tile_ready;
  car_tile_t         tile_item;

  // FINE TO ISSUE
  logic              quad_valid;
  logic              quad_ready;
  car_quad_t         quad_item;

  // ISSUE TO BARY
  logic                 issue_valid;
  car_quad_t            issue_item;

  // BARY TO LOD AND ORDER
  logic              bary_valid;
  car_bary_out_t     bary_item;
  logic              qq_we;
  car_qq_entry_t     qq_wdata;
  logic              uvq_we;
  car_uvq_entry_t    uvq_wdata;

  // UNIT BUSY FLAGS
  logic setup_busy;
  logic coarse_busy;
  logic fine_busy;
  logic issue_busy;
  logic bary_busy;
  logic lod_busy;
  logic order_busy;

  car_regs u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .committed_o (committed),
    .setup_ev_i  (setup_events),
    .out_ev_i    (out_events),
    .busy_i      (busy),
    .irq_o       (irq_o)
  );

  car_setup #(
    .Slots (Slots)
  ) u_setup (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .regs_i          (committed),
    .tri_valid_o     (tri_valid),
    .tri_ready_i     (tri_ready),
    .tri_o           (tri_item),
    .tok_push_o      (tok_push),
    .tok_data_o      (tok_push_data),
    .tok_full_i      (tok_full),
    .slot_we_o       (slot_we),
    .slot_idx_o      (slot_idx),
    .bary_slot_o     (bary_slot),
    .lod_slot_o      (lod_slot),
    .slot_free_i     (slot_free),
    .events_o        (setup_events),
    .busy_o          (setup_busy)
  );

  car_coarse u_coarse (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tri_valid_i  (tri_valid),
    .tri_ready_o  (tri_ready),
    .tri_i        (tri_item),
    .tile_valid_o (tile_valid),
    .tile_ready_i (tile_ready),
    .tile_o       (tile_item),
    .busy_o       (coarse_busy)
  );

  car_fine u_fine (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tile_valid_i (tile_valid),
    .tile_ready_o (tile_ready),
    .tile_i       (tile_item),
    .quad_valid_o (quad_valid),
    .quad_ready_i (quad_ready),
    .quad_o       (quad_item),
    .busy_o       (fine_busy)
  );

  car_bary #(
    .Slots (Slots)
  ) u_bary (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_valid_i (issue_valid),
    .issue_i       (issue_item),
    .slot_we_i     (slot_we),
    .slot_idx_i    (slot_idx),
    .slot_i        (bary_slot),
    .tok_head_i    (tok_head),
    .tok_empty_i   (tok_empty),
    .tok_pop_o     (tok_pop),
    .qq_we_o       (qq_we),
    .qq_wdata_o    (qq_wdata),
    .bary_valid_o  (bary_valid),
    .bary_o        (bary_item),
    .busy_o        (bary_busy)
  );

  car_lod #(
    .Slots (Slots)
  ) u_lod (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bary_valid_i (bary_valid),
    .bary_i       (bary_item),
    .slot_we_i    (slot_we),
    .slot_idx_i   (slot_idx),
    .slot_i       (lod_slot),
    .uvq_we_o     (uvq_we),
    .uvq_wdata_o  (uvq_wdata),
    .slot_free_o  (slot_free),
    .busy_o       (lod_busy)
  );

  car_order_group u_order_group (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .quad_valid_i    (quad_valid),
    .quad_ready_o    (quad_ready),
    .quad_i          (quad_item),
    .issue_valid_o   (issue_valid),
    .issue_o         (issue_item),
    .tok_push_i      (tok_push),
    .tok_push_data_i (tok_push_data),
    .tok_full_o      (tok_full),
    .tok_pop_i       (tok_pop),
    .tok_head_o      (tok_head),
    .tok_empty_o     (tok_empty),
    .qq_we_i         (qq_we),
    .qq_wdata_i      (qq_wdata),
    .uvq_we_i        (uvq_we),
    .uvq_wdata_i     (uvq_wdata),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .events_o        (out_events),
    .issue_busy_o    (issue_busy),
    .order_busy_o    (order_busy)
  );

  assign busy = setup_busy | coarse_busy | fine_busy | issue_busy | bary_busy | lod_busy |
                order_busy | !tok_empty;

  // PORT CHECKS
  `CAR_ASSERT_KNOWN(m_axis_tvalid_known_a, m_axis_tvalid_o)
  `CAR_ASSERT_KNOWN(s_axis_tready_known_a, s_axis_tready_o)
  `CAR_ASSERT_KNOWN(irq_known_a, irq_o)
  `CAR_ASSERT(m_axis_hold_a,
              m_axis_tvalid_o && !m_axis_tready_i |=>
              m_axis_tvalid_o && $stable(m_axis_tdata_o) && $stable(m_axis_tuser_o) &&
              $stable(m_axis_tlast_o))
  `CAR_ASSERT(token_pop_nonempty_a, tok_pop |-> !tok_empty)
  `CAR_ASSERT(token_push_not_full_a, tok_push |-> !tok_full)

  // While rst_ni is low the disabled checks above cannot look, so this one samples it directly.
`ifndef SYNTHESIS
  reset_quiet_a: assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready_o && !m_axis_tvalid_o &&
                                                   !pready_o)
    else $error("%m: a port is open during reset");
`endif

endmodule
