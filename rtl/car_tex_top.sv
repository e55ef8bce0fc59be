// Texture filtering unit: request parsing, footprint, probes, texel cache, filter and registers.
module car_tex_top
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // request stream
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic [  CarAxisDataW-1:0] s_axis_tdata_i,
    input  logic [CarTexReqUserW-1:0] s_axis_tuser_i,
    input  logic                      s_axis_tlast_i,
    // response stream
    output logic                      m_axis_tvalid_o,
    input  logic                      m_axis_tready_i,
    output logic [  CarAxisDataW-1:0] m_axis_tdata_o,
    output logic [CarTexRspUserW-1:0] m_axis_tuser_o,
    output logic                      m_axis_tlast_o,
    // memory read port
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    output logic [   CarTexAddrW-1:0] m_axi_araddr_o,
    output logic [               7:0] m_axi_arlen_o,
    output logic [               2:0] m_axi_arsize_o,
    output logic [               1:0] m_axi_arburst_o,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,
    input  logic [  CarAxisDataW-1:0] m_axi_rdata_i,
    input  logic [               1:0] m_axi_rresp_i,
    input  logic                      m_axi_rlast_i,
    // registers
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [   CarApbAddrW-1:0] paddr_i,
    input  logic [   CarApbDataW-1:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [   CarApbDataW-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o
);

  `include "car_assert.svh"

  // REGISTERS
  car_tex_desc_t        [CarTexSlots-1:0]                   desc;
  car_tex_level_entry_t [CarTexSlots-1:0][CarTexLevels-1:0] levels;
  logic                                                     hold;
  logic                                                     invalidate;
  logic                                                     idle;
  car_tex_events_t                                          events;

  car_tex_regs_group u_regs (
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
      .irq_o       (irq_o),
      .desc_o      (desc),
      .levels_o    (levels),
      .hold_o      (hold),
      .invalidate_o(invalidate),
      .idle_i      (idle),
      .events_i    (events)
  );

  // REQUEST PARSER
  logic           pixel_valid;
  logic           pixel_ready;
  car_tex_pixel_t pixel;
  logic           malformed;
  logic           invalid;
  logic           in_busy;

  car_tex_in u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .desc_i         (desc),
      .hold_i         (hold),
      .out_valid_o    (pixel_valid),
      .out_ready_i    (pixel_ready),
      .out_o          (pixel),
      .malformed_o    (malformed),
      .invalid_o      (invalid),
      .busy_o         (in_busy)
  );

  // FOOTPRINT
  logic          foot_valid;
  logic          foot_ready;
  car_tex_foot_t foot;
  logic          lod_busy;

  car_tex_lod u_lod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pixel_valid),
      .in_ready_o (pixel_ready),
      .in_i       (pixel),
      .desc_i     (desc),
      .out_valid_o(foot_valid),
      .out_ready_i(foot_ready),
      .out_o      (foot),
      .busy_o     (lod_busy)
  );

  // PROBES
  logic           probe_valid;
  logic           probe_ready;
  car_tex_probe_t probe;
  logic           probe_busy;

  car_tex_probe u_probe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (foot_valid),
      .in_ready_o (foot_ready),
      .in_i       (foot),
      .out_valid_o(probe_valid),
      .out_ready_i(probe_ready),
      .out_o      (probe),
      .busy_o     (probe_busy)
  );

  // TEXEL ADDRESSES
  logic           fetch_valid;
  logic           fetch_ready;
  car_tex_fetch_t fetch;
  logic           addr_busy;

  car_tex_addr u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (probe_valid),
      .in_ready_o (probe_ready),
      .in_i       (probe),
      .desc_i     (desc),
      .out_valid_o(fetch_valid),
      .out_ready_i(fetch_ready),
      .out_o      (fetch),
      .busy_o     (addr_busy)
  );

  // TAG LOOKUP
  logic                                 pass_push;
  car_tex_pass_t                        pass;
  logic                                 pass_full;
  logic                                 miss_valid;
  logic                                 miss_ready;
  car_tex_miss_t                        miss;
  logic                                 filled_valid;
  car_tex_filled_t                      filled;
  logic            [CarTexTagBanks-1:0] release_valid;
  car_tex_line_t   [CarTexTagBanks-1:0] release_line;
  logic            [   CarTexLines-1:0] line_filled;
  logic            [   CarTexLines-1:0] line_error;
  logic                                 tag_empty;
  logic                                 ev_probe;
  logic                                 ev_lookup;
  logic                                 ev_stall_set;

  car_tex_tag u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fetch_valid),
      .in_ready_o     (fetch_ready),
      .in_i           (fetch),
      .push_o         (pass_push),
      .pass_o         (pass),
      .fifo_full_i    (pass_full),
      .miss_valid_o   (miss_valid),
      .miss_ready_i   (miss_ready),
      .miss_o         (miss),
      .filled_valid_i (filled_valid),
      .filled_i       (filled),
      .release_valid_i(release_valid),
      .release_line_i (release_line),
      .line_filled_o  (line_filled),
      .line_error_o   (line_error),
      .hold_i         (hold),
      .invalidate_i   (invalidate),
      .empty_o        (tag_empty),
      .probe_o        (ev_probe),
      .lookup_o       (ev_lookup),
      .stall_set_o    (ev_stall_set)
  );

  // LINE FILLS
  logic                                                 line_write;
  car_tex_line_t                                        write_line;
  logic          [CarTexDataBanks-1:0][CarTexWordW-1:0] write_data;
  logic                                                 fill_busy;
  logic                                                 ev_miss;
  logic                                                 ev_fill_beat;
  logic                                                 ev_mem_error;

  car_tex_fill u_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .miss_valid_i   (miss_valid),
      .miss_ready_o   (miss_ready),
      .miss_i         (miss),
      .desc_i         (desc),
      .levels_i       (levels),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .write_o        (line_write),
      .write_line_o   (write_line),
      .write_data_o   (write_data),
      .filled_valid_o (filled_valid),
      .filled_o       (filled),
      .busy_o         (fill_busy),
      .miss_o         (ev_miss),
      .fill_beat_o    (ev_fill_beat),
      .mem_error_o    (ev_mem_error)
  );

  // LATENCY FIFO AND DATA BANKS
  logic            texels_valid;
  logic            texels_ready;
  car_tex_texels_t texels;
  logic            data_busy;

  car_tex_data u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (pass_push),
      .pass_i         (pass),
      .full_o         (pass_full),
      .line_filled_i  (line_filled),
      .line_error_i   (line_error),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .write_i        (line_write),
      .write_line_i   (write_line),
      .write_data_i   (write_data),
      .desc_i         (desc),
      .out_valid_o    (texels_valid),
      .out_ready_i    (texels_ready),
      .out_o          (texels),
      .busy_o         (data_busy)
  );

  // FILTER
  logic filter_busy;
  logic sent;

  car_tex_filter u_filter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (texels_valid),
      .in_ready_o     (texels_ready),
      .in_i           (texels),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .sent_o         (sent),
      .busy_o         (filter_busy)
  );

  // DRAIN AND EVENTS
  assign idle = tag_empty && !(in_busy || lod_busy || probe_busy || addr_busy || fill_busy ||
                               data_busy || filter_busy);

  assign events = '{
          mem_error: ev_mem_error,
          invalid: invalid,
          malformed: malformed,
          stall_set: ev_stall_set,
          fill_beat: ev_fill_beat,
          miss: ev_miss,
          lookup: ev_lookup,
          probe: ev_probe,
          request: sent
      };

  // CHECKS
  `CAR_ASSERT(response_order_holds_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `CAR_ASSERT(read_address_holds_a,
              m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(m_axi_araddr_o))
  `CAR_ASSERT(closed_when_invalidated_a, invalidate |-> !s_axis_tready_o)
  `CAR_ASSERT_KNOWN(irq_known_a, irq_o)
  `CAR_ASSERT_KNOWN(tready_known_a, s_axis_tready_o)

endmodule
