// Write port and bank state of the binner, laid out as one block.
module car_bin_wr_group
  import car_pkg::*;
  import car_bin_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // Record and line beats
  input  logic                      rec_valid_i,
  output logic                      rec_ready_o,
  input  car_bin_wr_beat_t          rec_i,
  input  logic                      line_valid_i,
  output logic                      line_ready_o,
  input  car_bin_wr_beat_t          line_i,

  // Memory write channels
  output logic [CarBinIdW-1:0]      m_axi_awid_o,
  output car_bin_addr_t             m_axi_awaddr_o,
  output logic [7:0]                m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,
  output logic [CarAxisDataW-1:0]   m_axi_wdata_o,
  output logic [CarBinStrbW-1:0]    m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,
  input  logic [CarBinIdW-1:0]      m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,

  // Pass and bank events
  input  logic                      pass_open_i,
  input  logic                      pass_close_i,
  input  logic                      pass_bank_i,
  input  car_bin_pass_t             pass_i,
  input  logic                      flush_done_i,
  input  logic                      flush_bank_i,
  input  logic [CarBinChunkIdxW:0]  chunk_top_i,
  input  logic                      replay_start_i,
  input  logic                      replay_done_i,
  input  logic                      replay_bank_i,

  output car_bin_bank_e [1:0]       bank_state_o,
  output car_bin_pass_t [1:0]       bank_pass_o,
  output logic                      wr_err_o,
  output logic                      busy_o
);

  logic [1:0] wr_idle;

  car_bin_axi_wr u_axi_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rec_valid_i     (rec_valid_i),
    .rec_ready_o     (rec_ready_o),
    .rec_i           (rec_i),
    .line_valid_i    (line_valid_i),
    .line_ready_o    (line_ready_o),
    .line_i          (line_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .wr_idle_o       (wr_idle),
    .wr_err_o        (wr_err_o),
    .busy_o          (busy_o)
  );

  car_bin_bank u_bank (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_open_i    (pass_open_i),
    .pass_close_i   (pass_close_i),
    .pass_bank_i    (pass_bank_i),
    .pass_i         (pass_i),
    .flush_done_i   (flush_done_i),
    .flush_bank_i   (flush_bank_i),
    .chunk_top_i    (chunk_top_i),
    .wr_idle_i      (wr_idle),
    .replay_start_i (replay_start_i),
    .replay_done_i  (replay_done_i),
    .replay_bank_i  (replay_bank_i),
    .bank_state_o   (bank_state_o),
    .bank_pass_o    (bank_pass_o)
  );

endmodule
