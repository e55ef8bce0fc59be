// Formal harness of the binner's read port: reservations cover every beat, buffers never overflow.
module car_bin_axi_rd_formal
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned ChunkBufBeats = 4,
  parameter int unsigned DataBufBeats  = 4
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    chunk_req_valid_i,
  input car_bin_rd_req_t         chunk_req_i,
  input logic                    chunk_beat_ready_i,
  input logic                    data_req_valid_i,
  input car_bin_rd_req_t         data_req_i,
  input logic                    data_beat_ready_i,
  input logic                    m_axi_arready_i,
  input logic [CarBinIdW-1:0]    m_axi_rid_i,
  input logic [CarAxisDataW-1:0] m_axi_rdata_i,
  input logic [1:0]              m_axi_rresp_i,
  input logic                    m_axi_rlast_i,
  input logic                    m_axi_rvalid_i
);

  localparam int unsigned OwedW = 8;

  logic                    chunk_req_ready;
  logic                    chunk_beat_valid;
  car_bin_rd_beat_t        chunk_beat;
  logic                    data_req_ready;
  logic                    data_beat_valid;
  car_bin_rd_beat_t        data_beat;
  logic [CarBinIdW-1:0]    arid;
  car_bin_addr_t           araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    arvalid;
  logic                    rready;
  logic                    busy;

  car_bin_axi_rd #(
    .ChunkBufBeats(ChunkBufBeats),
    .DataBufBeats (DataBufBeats)
  ) dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .chunk_req_valid_i  (chunk_req_valid_i),
    .chunk_req_ready_o  (chunk_req_ready),
    .chunk_req_i        (chunk_req_i),
    .chunk_beat_valid_o (chunk_beat_valid),
    .chunk_beat_ready_i (chunk_beat_ready_i),
    .chunk_beat_o       (chunk_beat),
    .data_req_valid_i   (data_req_valid_i),
    .data_req_ready_o   (data_req_ready),
    .data_req_i         (data_req_i),
    .data_beat_valid_o  (data_beat_valid),
    .data_beat_ready_i  (data_beat_ready_i),
    .data_beat_o        (data_beat),
    .m_axi_arid_o       (arid),
    .m_axi_araddr_o     (araddr),
    .m_axi_arlen_o      (arlen),
    .m_axi_arsize_o     (arsize),
    .m_axi_arburst_o    (arburst),
    .m_axi_arvalid_o    (arvalid),
    .m_axi_arready_i    (m_axi_arready_i),
    .m_axi_rid_i        (m_axi_rid_i),
    .m_axi_rdata_i      (m_axi_rdata_i),
    .m_axi_rresp_i      (m_axi_rresp_i),
    .m_axi_rlast_i      (m_axi_rlast_i),
    .m_axi_rvalid_i     (m_axi_rvalid_i),
    .m_axi_rready_o     (rready),
    .busy_o             (busy)
  );

  // MEMORY
  // Beats that the memory owes each ID: asked on AR and not yet sent on R. IDs are answered in
  // any interleaving, each in order.
  logic [OwedW-1:0] owed_q [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q[0] <= '0;
      owed_q[1] <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        owed_q[id] <= owed_q[id] +
                      ((arvalid && m_axi_arready_i && arid == 1'(id)) ? OwedW'(arlen) + 1'b1 : '0) -
                      OwedW'(m_axi_rvalid_i && rready && m_axi_rid_i == 1'(id));
      end
    end
  end

  // The harness starts in reset; later resets may come at any time, with the memory reset too.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!m_axi_rvalid_i || owed_q[m_axi_rid_i] != '0);
    assume (!chunk_beat_ready_i || chunk_beat_valid);
    assume (!data_beat_ready_i || data_beat_valid);
    assume (32'(chunk_req_i.len) < ChunkBufBeats);
    assume (32'(data_req_i.len) < DataBufBeats);
  end

  // PROPERTIES
  // A stream's reservation is exactly the beats still waiting in the address register, owed by
  // the memory and held in its buffer, and never more than the buffer.
  logic [31:0] chunk_waiting;
  logic [31:0] data_waiting;

  assign chunk_waiting = (arvalid && arid == CarBinIdChunk) ? 32'(arlen) + 1 : 0;
  assign data_waiting  = (arvalid && arid == CarBinIdData) ? 32'(arlen) + 1 : 0;

  always_comb begin
    if (rst_ni && started_q) begin
      assert (32'(dut.chunk_resv_q) == chunk_waiting + 32'(owed_q[CarBinIdChunk]) +
                                       32'(dut.u_chunk_buf.total_q));
      assert (32'(dut.data_resv_q) == data_waiting + 32'(owed_q[CarBinIdData]) +
                                      32'(dut.u_data_buf.total_q));
      assert (32'(dut.chunk_resv_q) <= ChunkBufBeats);
      assert (32'(dut.data_resv_q) <= DataBufBeats);
      assert (!(dut.chunk_push && dut.chunk_full));
      assert (!(dut.data_push && dut.data_full));
    end
  end

endmodule
