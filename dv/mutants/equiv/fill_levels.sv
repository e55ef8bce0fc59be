// car_tex_fill with the level of each miss limited to the levels that a descriptor can have.
module car_tex_fill_levels
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         miss_valid_i,
    output logic                                                         miss_ready_o,
    input  car_tex_miss_t                                                miss_i,
    input  car_tex_desc_t        [    CarTexSlots-1:0]                   desc_i,
    input  car_tex_level_entry_t [    CarTexSlots-1:0][CarTexLevels-1:0] levels_i,
    output logic                                                         m_axi_arvalid_o,
    input  logic                                                         m_axi_arready_i,
    output logic                 [    CarTexAddrW-1:0]                   m_axi_araddr_o,
    output logic                 [                7:0]                   m_axi_arlen_o,
    output logic                 [                2:0]                   m_axi_arsize_o,
    output logic                 [                1:0]                   m_axi_arburst_o,
    input  logic                                                         m_axi_rvalid_i,
    output logic                                                         m_axi_rready_o,
    input  logic                 [   CarAxisDataW-1:0]                   m_axi_rdata_i,
    input  logic                 [                1:0]                   m_axi_rresp_i,
    input  logic                                                         m_axi_rlast_i,
    output logic                                                         write_o,
    output car_tex_line_t                                                write_line_o,
    output logic                 [CarTexDataBanks-1:0][ CarTexWordW-1:0] write_data_o,
    output logic                                                         filled_valid_o,
    output car_tex_filled_t                                              filled_o,
    output logic                                                         busy_o,
    output logic                                                         miss_o,
    output logic                                                         fill_beat_o,
    output logic                                                         mem_error_o
);

  // A descriptor has at most 15 levels, so a miss names level 0 to 14. Level 15 is mapped to 14.
  car_tex_miss_t miss;

  always_comb begin
    miss = miss_i;
    if (miss_i.level > car_tex_level_t'(CarTexLevels - 1)) begin
      miss.level = car_tex_level_t'(CarTexLevels - 1);
    end
  end

  car_tex_fill u_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .miss_valid_i   (miss_valid_i),
      .miss_ready_o   (miss_ready_o),
      .miss_i         (miss),
      .desc_i         (desc_i),
      .levels_i       (levels_i),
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
      .write_o        (write_o),
      .write_line_o   (write_line_o),
      .write_data_o   (write_data_o),
      .filled_valid_o (filled_valid_o),
      .filled_o       (filled_o),
      .busy_o         (busy_o),
      .miss_o         (miss_o),
      .fill_beat_o    (fill_beat_o),
      .mem_error_o    (mem_error_o)
  );

endmodule
