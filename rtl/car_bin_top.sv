// Tile binner with an ordered replay, immediate-mode stream in to a tiled stream out.
module car_bin_top
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned OpenLines     = CarBinOpenLines,
  parameter int unsigned ChunkBufBeats = CarBinChunkBufBeats,
  parameter int unsigned DataBufBeats  = CarBinDataBufBeats
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Triangle, token and frame-end stream
  input  logic                     s_axis_tvalid_i,
  output logic                     s_axis_tready_o,
  input  logic [CarAxisDataW-1:0]  s_axis_tdata_i,
  input  logic [CarBinInUserW-1:0] s_axis_tuser_i,
  input  logic                     s_axis_tlast_i,

  // Tiled stream to the rasterizer
  output logic                     m_axis_tvalid_o,
  input  logic                     m_axis_tready_i,
  output logic [CarAxisDataW-1:0]  m_axis_tdata_o,
  output logic [CarBinOutUserW-1:0] m_axis_tuser_o,
  output logic                     m_axis_tlast_o,

  // Memory write channels
  output logic [CarBinIdW-1:0]     m_axi_awid_o,
  output car_bin_addr_t            m_axi_awaddr_o,
  output logic [7:0]               m_axi_awlen_o,
  output logic [2:0]               m_axi_awsize_o,
  output logic [1:0]               m_axi_awburst_o,
  output logic                     m_axi_awvalid_o,
  input  logic                     m_axi_awready_i,
  output logic [CarAxisDataW-1:0]  m_axi_wdata_o,
  output logic [CarBinStrbW-1:0]   m_axi_wstrb_o,
  output logic                     m_axi_wlast_o,
  output logic                     m_axi_wvalid_o,
  input  logic                     m_axi_wready_i,
  input  logic [CarBinIdW-1:0]     m_axi_bid_i,
  input  logic [1:0]               m_axi_bresp_i,
  input  logic                     m_axi_bvalid_i,
  output logic                     m_axi_bready_o,

  // Memory read channels
  output logic [CarBinIdW-1:0]     m_axi_arid_o,
  output car_bin_addr_t            m_axi_araddr_o,
  output logic [7:0]               m_axi_arlen_o,
  output logic [2:0]               m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  input  logic [CarBinIdW-1:0]     m_axi_rid_i,
  input  logic [CarAxisDataW-1:0]  m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,

  // Register port
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [CarApbAddrW-1:0]   paddr_i,
  input  logic [CarApbDataW-1:0]   pwdata_i,
  input  logic [3:0]               pstrb_i,
  input  logic [2:0]               pprot_i,
  output logic [CarApbDataW-1:0]   prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,

  output logic                     irq_o
);

  `include "car_assert.svh"

  // CONFIGURATION
  car_bin_cfg_t          cfg;
  car_bin_grid_t         grid;
  logic                  cfg_ok;

  // EVENTS
  car_bin_front_events_t front_events;
  car_bin_list_events_t  list_events;
  car_bin_mem_events_t   mem_events;
  logic                  wr_err;
  logic                  rd_err;
  logic                  list_err;

  // BANKS
  car_bin_bank_e [1:0]   bank_state;
  car_bin_pass_t [1:0]   bank_pass;
  logic [1:0]            bank_free;
  logic                  pass_open;
  logic                  pass_close;
  logic                  pass_bank;
  car_bin_pass_t         pass_info;
  logic                  flush_done;
  logic                  flush_bank;
  logic [CarBinChunkIdxW:0] chunk_top;
  logic                  replay_start;
  logic                  replay_done;
  logic                  replay_bank;

  // FRONT TO WALK
  logic                  tri_valid;
  logic                  tri_ready;
  car_bin_tri_t          tri_item;

  // WALK TO LIST
  logic                  ref_valid;
  logic                  ref_ready;
  car_bin_ref_t          ref_item;

  // CHUNK RESERVATIONS RETURNED TO THE FRONT
  logic                  unlisted_valid;
  car_bin_num_t          unlisted;
  logic                  resolved;
  logic                  resolved_alloc;

  // WRITE BURSTS
  logic                  rec_wr_valid;
  logic                  rec_wr_ready;
  car_bin_wr_beat_t      rec_wr;
  logic                  line_wr_valid;
  logic                  line_wr_ready;
  car_bin_wr_beat_t      line_wr;

  // TAIL TABLES
  logic                  tail_rd_en;
  logic                  tail_rd_bank;
  car_bin_idx_t          tail_rd_bin;
  car_bin_tail_t         tail_rd;

  // READ STREAMS
  logic                  chunk_req_valid;
  logic                  chunk_req_ready;
  car_bin_rd_req_t       chunk_req;
  logic                  chunk_beat_valid;
  logic                  chunk_beat_ready;
  car_bin_rd_beat_t      chunk_beat;
  logic                  data_req_valid;
  logic                  data_req_ready;
  car_bin_rd_req_t       data_req;
  logic                  data_beat_valid;
  logic                  data_beat_ready;
  car_bin_rd_beat_t      data_beat;

  // BUSY
  logic                  front_busy;
  logic                  walk_busy;
  logic                  list_busy;
  logic                  wr_busy;
  logic                  rd_busy;
  logic                  replay_busy;
  logic                  busy;

  // REGISTERS
  car_bin_regs u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .irq_o          (irq_o),
    .cfg_o          (cfg),
    .grid_o         (grid),
    .cfg_ok_o       (cfg_ok),
    .front_events_i (front_events),
    .list_events_i  (list_events),
    .mem_events_i   (mem_events),
    .bank_state_i   (bank_state),
    .busy_i         (busy)
  );

  // WRITE PORT, BANK AND PASS STATE
  car_bin_wr_group u_wr_group (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rec_valid_i     (rec_wr_valid),
    .rec_ready_o     (rec_wr_ready),
    .rec_i           (rec_wr),
    .line_valid_i    (line_wr_valid),
    .line_ready_o    (line_wr_ready),
    .line_i          (line_wr),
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
    .pass_open_i     (pass_open),
    .pass_close_i    (pass_close),
    .pass_bank_i     (pass_bank),
    .pass_i          (pass_info),
    .flush_done_i    (flush_done),
    .flush_bank_i    (flush_bank),
    .chunk_top_i     (chunk_top),
    .replay_start_i  (replay_start),
    .replay_done_i   (replay_done),
    .replay_bank_i   (replay_bank),
    .bank_state_o    (bank_state),
    .bank_pass_o     (bank_pass),
    .wr_err_o        (wr_err),
    .busy_o          (wr_busy)
  );

  assign bank_free[0] = (bank_state[0] == CarBankFree);
  assign bank_free[1] = (bank_state[1] == CarBankFree);

  // FRONT END
  car_bin_front u_front (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axis_tvalid_i  (s_axis_tvalid_i),
    .s_axis_tready_o  (s_axis_tready_o),
    .s_axis_tdata_i   (s_axis_tdata_i),
    .s_axis_tuser_i   (s_axis_tuser_i),
    .s_axis_tlast_i   (s_axis_tlast_i),
    .cfg_i            (cfg),
    .grid_i           (grid),
    .cfg_ok_i         (cfg_ok),
    .bank_free_i      (bank_free),
    .pass_open_o      (pass_open),
    .pass_close_o     (pass_close),
    .pass_bank_o      (pass_bank),
    .pass_o           (pass_info),
    .tri_valid_o      (tri_valid),
    .tri_ready_i      (tri_ready),
    .tri_o            (tri_item),
    .unlisted_valid_i (unlisted_valid),
    .unlisted_i       (unlisted),
    .resolved_i       (resolved),
    .resolved_alloc_i (resolved_alloc),
    .wr_valid_o       (rec_wr_valid),
    .wr_ready_i       (rec_wr_ready),
    .wr_o             (rec_wr),
    .events_o         (front_events),
    .busy_o           (front_busy)
  );

  // BIN WALK
  car_bin_walk u_walk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tri_valid_i      (tri_valid),
    .tri_ready_o      (tri_ready),
    .tri_i            (tri_item),
    .ref_valid_o      (ref_valid),
    .ref_ready_i      (ref_ready),
    .ref_o            (ref_item),
    .unlisted_valid_o (unlisted_valid),
    .unlisted_o       (unlisted),
    .busy_o           (walk_busy)
  );

  // BIN LISTS
  car_bin_list #(
    .OpenLines(OpenLines)
  ) u_list (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ref_valid_i      (ref_valid),
    .ref_ready_o      (ref_ready),
    .ref_i            (ref_item),
    .bank_pass_i      (bank_pass),
    .resolved_o       (resolved),
    .resolved_alloc_o (resolved_alloc),
    .wr_valid_o       (line_wr_valid),
    .wr_ready_i       (line_wr_ready),
    .wr_o             (line_wr),
    .flush_done_o     (flush_done),
    .flush_bank_o     (flush_bank),
    .chunk_top_o      (chunk_top),
    .tail_rd_en_i     (tail_rd_en),
    .tail_rd_bank_i   (tail_rd_bank),
    .tail_rd_bin_i    (tail_rd_bin),
    .tail_rd_o        (tail_rd),
    .events_o         (list_events),
    .busy_o           (list_busy)
  );
  // ORDERED REPLAY
  car_bin_replay u_replay (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .bank_state_i       (bank_state),
    .bank_pass_i        (bank_pass),
    .replay_start_o     (replay_start),
    .replay_done_o      (replay_done),
    .replay_bank_o      (replay_bank),
    .tail_rd_en_o       (tail_rd_en),
    .tail_rd_bank_o     (tail_rd_bank),
    .tail_rd_bin_o      (tail_rd_bin),
    .tail_rd_i          (tail_rd),
    .chunk_req_valid_o  (chunk_req_valid),
    .chunk_req_ready_i  (chunk_req_ready),
    .chunk_req_o        (chunk_req),
    .chunk_beat_valid_i (chunk_beat_valid),
    .chunk_beat_ready_o (chunk_beat_ready),
    .chunk_beat_i       (chunk_beat),
    .data_req_valid_o   (data_req_valid),
    .data_req_ready_i   (data_req_ready),
    .data_req_o         (data_req),
    .data_beat_valid_i  (data_beat_valid),
    .data_beat_ready_o  (data_beat_ready),
    .data_beat_i        (data_beat),
    .m_axis_tvalid_o    (m_axis_tvalid_o),
    .m_axis_tready_i    (m_axis_tready_i),
    .m_axis_tdata_o     (m_axis_tdata_o),
    .m_axis_tuser_o     (m_axis_tuser_o),
    .m_axis_tlast_o     (m_axis_tlast_o),
    .rd_err_o           (rd_err),
    .list_err_o         (list_err),
    .busy_o             (replay_busy)
  );

  // READ PORT
  car_bin_axi_rd #(
    .ChunkBufBeats(ChunkBufBeats),
    .DataBufBeats (DataBufBeats)
  ) u_axi_rd (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .chunk_req_valid_i  (chunk_req_valid),
    .chunk_req_ready_o  (chunk_req_ready),
    .chunk_req_i        (chunk_req),
    .chunk_beat_valid_o (chunk_beat_valid),
    .chunk_beat_ready_i (chunk_beat_ready),
    .chunk_beat_o       (chunk_beat),
    .data_req_valid_i   (data_req_valid),
    .data_req_ready_o   (data_req_ready),
    .data_req_i         (data_req),
    .data_beat_valid_o  (data_beat_valid),
    .data_beat_ready_i  (data_beat_ready),
    .data_beat_o        (data_beat),
    .m_axi_arid_o       (m_axi_arid_o),
    .m_axi_araddr_o     (m_axi_araddr_o),
    .m_axi_arlen_o      (m_axi_arlen_o),
    .m_axi_arsize_o     (m_axi_arsize_o),
    .m_axi_arburst_o    (m_axi_arburst_o),
    .m_axi_arvalid_o    (m_axi_arvalid_o),
    .m_axi_arready_i    (m_axi_arready_i),
    .m_axi_rid_i        (m_axi_rid_i),
    .m_axi_rdata_i      (m_axi_rdata_i),
    .m_axi_rresp_i      (m_axi_rresp_i),
    .m_axi_rlast_i      (m_axi_rlast_i),
    .m_axi_rvalid_i     (m_axi_rvalid_i),
    .m_axi_rready_o     (m_axi_rready_o),
    .busy_o             (rd_busy)
  );

  // STATUS
  assign mem_events = '{wr_err: wr_err, rd_err: rd_err, list_err: list_err};
  assign busy = front_busy | walk_busy | list_busy | wr_busy | rd_busy | replay_busy |
                !bank_free[0] | !bank_free[1];

  // ASSERTIONS
  // Cycle 1 after a reset, the one cycle in which the response channels may still be stalled
`ifndef SYNTHESIS
  logic after_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_first_q <= 1'b0;
    end else begin
      after_first_q <= 1'b1;
    end
  end

  `CAR_ASSERT(rready_high_a, after_first_q |-> m_axi_rready_o && m_axi_bready_o)
`endif

  `CAR_ASSERT(tri_hold_a, tri_valid && !tri_ready |=> tri_valid && $stable(tri_item))
  `CAR_ASSERT(ref_hold_a, ref_valid && !ref_ready |=> ref_valid && $stable(ref_item))
  `CAR_ASSERT(rec_wr_hold_a, rec_wr_valid && !rec_wr_ready |=> rec_wr_valid && $stable(rec_wr))
  `CAR_ASSERT(line_wr_hold_a, line_wr_valid && !line_wr_ready |=> line_wr_valid && $stable(line_wr))
  `CAR_ASSERT(chunk_req_hold_a,
              chunk_req_valid && !chunk_req_ready |=> chunk_req_valid && $stable(chunk_req))
  `CAR_ASSERT(data_req_hold_a,
              data_req_valid && !data_req_ready |=> data_req_valid && $stable(data_req))
  `CAR_ASSERT(out_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=>
              m_axis_tvalid_o && $stable({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o}))
  `CAR_ASSERT(aw_hold_a, m_axi_awvalid_o && !m_axi_awready_i |=>
              m_axi_awvalid_o && $stable({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `CAR_ASSERT(w_hold_a, m_axi_wvalid_o && !m_axi_wready_i |=>
              m_axi_wvalid_o && $stable({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `CAR_ASSERT(ar_hold_a, m_axi_arvalid_o && !m_axi_arready_i |=>
              m_axi_arvalid_o && $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `CAR_ASSERT(replay_reads_ready_bank_a,
              replay_start |-> bank_state[replay_bank] == CarBankReady)
  `CAR_ASSERT(open_free_bank_a, pass_open |-> bank_free[pass_bank])
  `CAR_ASSERT_KNOWN(out_valid_known_a, m_axis_tvalid_o)
  `CAR_ASSERT_KNOWN(in_ready_known_a, s_axis_tready_o)
  `CAR_ASSERT_KNOWN(aw_valid_known_a, m_axi_awvalid_o)
  `CAR_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)

endmodule
