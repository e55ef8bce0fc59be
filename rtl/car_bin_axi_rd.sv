// Read port of the binner: two in-order streams on two AXI IDs, each with reserved buffer space.
module car_bin_axi_rd
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned ChunkBufBeats = CarBinChunkBufBeats,
  parameter int unsigned DataBufBeats  = CarBinDataBufBeats
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  logic                     chunk_req_valid_i,
  output logic                     chunk_req_ready_o,
  input  car_bin_rd_req_t          chunk_req_i,
  output logic                     chunk_beat_valid_o,
  input  logic                     chunk_beat_ready_i,
  output car_bin_rd_beat_t         chunk_beat_o,

  input  logic                     data_req_valid_i,
  output logic                     data_req_ready_o,
  input  car_bin_rd_req_t          data_req_i,
  output logic                     data_beat_valid_o,
  input  logic                     data_beat_ready_i,
  output car_bin_rd_beat_t         data_beat_o,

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

  output logic                     busy_o
);

  `include "car_assert.svh"

  localparam int unsigned ChunkCountW = $clog2(ChunkBufBeats + 1);
  localparam int unsigned DataCountW  = $clog2(DataBufBeats + 1);

  // RESERVATIONS
  // A stream's count holds every beat that it has asked for and not yet handed on, so a read
  // goes out only when all of its beats fit in that stream's buffer.
  logic [ChunkCountW-1:0] chunk_resv_q;
  logic [DataCountW-1:0]  data_resv_q;
  logic                   chunk_fits;
  logic                   data_fits;

  assign chunk_fits = 32'(chunk_resv_q) + 32'(chunk_req_i.len) + 1 <= ChunkBufBeats;
  assign data_fits  = 32'(data_resv_q) + 32'(data_req_i.len) + 1 <= DataBufBeats;

  // ADDRESS CHANNEL
  // One request register, loaded by a round-robin choice between the streams that fit.
  logic            ar_valid_q;
  logic            ar_id_q;
  car_bin_rd_req_t ar_req_q;
  logic            prefer_data_q;
  logic            ar_load;
  logic            chunk_want;
  logic            data_want;
  logic            pick_data;

  assign ar_load    = !ar_valid_q || m_axi_arready_i;
  assign chunk_want = chunk_req_valid_i && chunk_fits;
  assign data_want  = data_req_valid_i && data_fits;
  assign pick_data  = data_want && (!chunk_want || prefer_data_q);

  assign chunk_req_ready_o = ar_load && chunk_want && !pick_data;
  assign data_req_ready_o  = ar_load && pick_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      prefer_data_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= chunk_want || data_want;
      end
      if (chunk_req_ready_o) begin
        prefer_data_q <= 1'b1;
      end else if (data_req_ready_o) begin
        prefer_data_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_req_ready_o) begin
      ar_id_q  <= CarBinIdChunk;
      ar_req_q <= chunk_req_i;
    end else if (data_req_ready_o) begin
      ar_id_q  <= CarBinIdData;
      ar_req_q <= data_req_i;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = ar_id_q;
  assign m_axi_araddr_o  = ar_req_q.addr;
  assign m_axi_arlen_o   = 8'(ar_req_q.len);
  assign m_axi_arsize_o  = CarBinAxiSize;
  assign m_axi_arburst_o = CarBinAxiIncr;

  // READ DATA
  // rready rises in cycle 2 and stays high, which the reservations make safe.
  logic             rready_q;
  logic             r_take;
  car_bin_rd_beat_t r_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;
  assign r_take         = m_axi_rvalid_i && rready_q;
  assign r_beat         = '{data: m_axi_rdata_i, err: m_axi_rresp_i != CarBinRespOkay,
                            last: m_axi_rlast_i};

  logic chunk_push;
  logic data_push;
  logic chunk_full;
  logic data_full;
  logic chunk_empty;
  logic data_empty;
  logic chunk_pop;
  logic data_pop;

  assign chunk_push = r_take && (m_axi_rid_i == CarBinIdChunk);
  assign data_push  = r_take && (m_axi_rid_i == CarBinIdData);
  assign chunk_pop  = chunk_beat_ready_i && !chunk_empty;
  assign data_pop   = data_beat_ready_i && !data_empty;

  car_fifo #(
    .Width ($bits(car_bin_rd_beat_t)),
    .Depth (ChunkBufBeats)
  ) u_chunk_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (chunk_push),
    .data_i  (r_beat),
    .full_o  (chunk_full),
    .pop_i   (chunk_pop),
    .head_o  (chunk_beat_o),
    .empty_o (chunk_empty)
  );

  car_fifo #(
    .Width ($bits(car_bin_rd_beat_t)),
    .Depth (DataBufBeats)
  ) u_data_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (data_push),
    .data_i  (r_beat),
    .full_o  (data_full),
    .pop_i   (data_pop),
    .head_o  (data_beat_o),
    .empty_o (data_empty)
  );

  assign chunk_beat_valid_o = !chunk_empty;
  assign data_beat_valid_o  = !data_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_resv_q <= '0;
      data_resv_q  <= '0;
    end else begin
      chunk_resv_q <= chunk_resv_q - ChunkCountW'(chunk_pop) +
                      (chunk_req_ready_o ? ChunkCountW'(chunk_req_i.len) + 1'b1 : '0);
      data_resv_q  <= data_resv_q - DataCountW'(data_pop) +
                      (data_req_ready_o ? DataCountW'(data_req_i.len) + 1'b1 : '0);
    end
  end

  assign busy_o = ar_valid_q || (chunk_resv_q != '0) || (data_resv_q != '0);

  // CHECKS
`ifndef SYNTHESIS
  // Beats in flight on each ID: reserved and neither buffered nor handed on.
  logic [31:0] chunk_buffered;
  logic [31:0] data_buffered;
  logic [31:0] chunk_in_flight;
  logic [31:0] data_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_buffered <= '0;
      data_buffered  <= '0;
    end else begin
      chunk_buffered <= chunk_buffered + 32'(chunk_push) - 32'(chunk_pop);
      data_buffered  <= data_buffered + 32'(data_push) - 32'(data_pop);
    end
  end

  assign chunk_in_flight = 32'(chunk_resv_q) - chunk_buffered;
  assign data_in_flight  = 32'(data_resv_q) - data_buffered;

  `CAR_ASSERT(chunk_resv_bound_a, 32'(chunk_resv_q) <= ChunkBufBeats)
  `CAR_ASSERT(data_resv_bound_a, 32'(data_resv_q) <= DataBufBeats)
  `CAR_ASSERT(chunk_resv_covers_a, chunk_buffered <= 32'(chunk_resv_q))
  `CAR_ASSERT(data_resv_covers_a, data_buffered <= 32'(data_resv_q))
  `CAR_ASSERT(chunk_beat_expected_a, chunk_push |-> chunk_in_flight != 0 && !chunk_full)
  `CAR_ASSERT(data_beat_expected_a, data_push |-> data_in_flight != 0 && !data_full)
  `CAR_ASSERT(chunk_req_fits_a, chunk_req_ready_o |-> chunk_fits)
  `CAR_ASSERT(data_req_fits_a, data_req_ready_o |-> data_fits)
  `CAR_ASSERT(one_grant_a, !(chunk_req_ready_o && data_req_ready_o))
  `CAR_ASSERT(ar_hold_a, m_axi_arvalid_o && !m_axi_arready_i |=>
              m_axi_arvalid_o && $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `CAR_ASSERT(rready_stays_a, m_axi_rready_o |=> m_axi_rready_o)
  `CAR_ASSERT(chunk_pop_valid_a, chunk_beat_ready_i |-> chunk_beat_valid_o)
  `CAR_ASSERT(data_pop_valid_a, data_beat_ready_i |-> data_beat_valid_o)
  `CAR_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)
  `CAR_ASSERT_KNOWN(r_known_a, m_axi_rvalid_i && m_axi_rready_o)

  `CAR_COVER(both_want_c, chunk_want && data_want && ar_load)
  `CAR_COVER(chunk_no_room_c, chunk_req_valid_i && !chunk_fits)
  `CAR_COVER(data_no_room_c, data_req_valid_i && !data_fits)
  `CAR_COVER(read_error_c, r_take && r_beat.err)
  `CAR_COVER(ar_stall_c, m_axi_arvalid_o && !m_axi_arready_i)
`endif

endmodule
