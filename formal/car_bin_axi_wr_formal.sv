// Formal harness of the binner's write port: per-bank response counts match the bursts issued.
module car_bin_axi_wr_formal
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned Outstanding = 2
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    rec_valid_i,
  input car_bin_wr_beat_t        rec_i,
  input logic                    line_valid_i,
  input car_bin_wr_beat_t        line_i,
  input logic                    m_axi_awready_i,
  input logic                    m_axi_wready_i,
  input logic [1:0]              m_axi_bresp_i,
  input logic                    m_axi_bvalid_i
);

  localparam int unsigned CountW = 10;

  logic                    rec_ready;
  logic                    line_ready;
  logic [CarBinIdW-1:0]    awid;
  car_bin_addr_t           awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    awvalid;
  logic [CarAxisDataW-1:0] wdata;
  logic [CarBinStrbW-1:0]  wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    bready;
  logic [1:0]              wr_idle;
  logic                    wr_err;
  logic                    busy;

  car_bin_axi_wr #(
    .Outstanding(Outstanding)
  ) dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rec_valid_i     (rec_valid_i),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec_i),
    .line_valid_i    (line_valid_i),
    .line_ready_o    (line_ready),
    .line_i          (line_i),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (bready),
    .wr_idle_o       (wr_idle),
    .wr_err_o        (wr_err),
    .busy_o          (busy)
  );

  // SOURCES
  // Each input sends whole bursts of one bank: len on the first beat, last on the final one.
  logic [1:0] rec_left_q;
  logic       rec_bank_q;
  logic       rec_inside_q;
  logic [1:0] line_left_q;
  logic       line_bank_q;
  logic       line_inside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_left_q    <= '0;
      rec_bank_q    <= 1'b0;
      rec_inside_q  <= 1'b0;
      line_left_q   <= '0;
      line_bank_q   <= 1'b0;
      line_inside_q <= 1'b0;
    end else begin
      if (rec_valid_i && rec_ready) begin
        rec_inside_q <= !rec_i.last;
        rec_left_q   <= rec_inside_q ? rec_left_q - 1'b1 : rec_i.len;
        rec_bank_q   <= rec_i.bank;
      end
      if (line_valid_i && line_ready) begin
        line_inside_q <= !line_i.last;
        line_left_q   <= line_inside_q ? line_left_q - 1'b1 : line_i.len;
        line_bank_q   <= line_i.bank;
      end
    end
  end

  // MEMORY
  // The memory answers bursts in AW order, each after it has taken the AW. Waiting for the last
  // W beat as well would only delay responses further.
  logic [CountW-1:0] aw_taken_q;
  logic [CountW-1:0] b_sent_q;
  logic [CountW-1:0] issued_q [2];    // bursts accepted at the inputs, per bank
  logic [CountW-1:0] answered_q [2];  // responses taken, per bank

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q    <= '0;
      b_sent_q      <= '0;
      issued_q[0]   <= '0;
      issued_q[1]   <= '0;
      answered_q[0] <= '0;
      answered_q[1] <= '0;
    end else begin
      aw_taken_q <= aw_taken_q + CountW'(awvalid && m_axi_awready_i);
      b_sent_q   <= b_sent_q + CountW'(m_axi_bvalid_i && bready);
      for (int bank = 0; bank < 2; bank++) begin
        issued_q[bank] <= issued_q[bank] + CountW'(dut.take && dut.first_beat &&
                                                   dut.beat.bank == 1'(bank));
        answered_q[bank] <= answered_q[bank] + CountW'(m_axi_bvalid_i && bready &&
                                                       dut.tag_head == 1'(bank));
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!m_axi_bvalid_i || aw_taken_q != b_sent_q);
    assume (rec_i.len != 2'd3 && line_i.len != 2'd3);
    assume (!rec_inside_q || (rec_valid_i && rec_i.bank == rec_bank_q &&
                              rec_i.last == (rec_left_q == 2'd1)));
    assume (rec_inside_q || !rec_valid_i || rec_i.last == (rec_i.len == '0));
    assume (!line_inside_q || (line_valid_i && line_i.bank == line_bank_q &&
                               line_i.last == (line_left_q == 2'd1)));
    assume (line_inside_q || !line_valid_i || line_i.last == (line_i.len == '0));
    assume (issued_q[0] < 10'd250 && issued_q[1] < 10'd250);
  end

  // Tags of one bank in the ring, oldest first
  function automatic int unsigned ring_count(int bank);
    int unsigned count = 0;
    for (int slot = 0; slot < 2 * Outstanding; slot++) begin
      if (32'(slot) < 32'(dut.tag_count_q) &&
          dut.tag_q[(32'(dut.tag_rd_q) + slot) % (2 * Outstanding)] == 1'(bank)) begin
        count++;
      end
    end
    return count;
  endfunction

  // PROPERTIES
  // Each bank's count is the bursts taken and not answered, never above its limit, and the
  // response of every burst is charged to the bank that issued it.
  always_comb begin
    if (rst_ni && started_q) begin
      for (int bank = 0; bank < 2; bank++) begin
        assert (dut.outstanding_q[bank] == issued_q[bank] - answered_q[bank]);
        assert (32'(dut.outstanding_q[bank]) <= Outstanding);
        assert (wr_idle[bank] == (issued_q[bank] == answered_q[bank]));
      end
      assert (!(m_axi_bvalid_i && bready && dut.tag_empty));
      assert (CountW'(dut.tag_count_q) == issued_q[0] + issued_q[1] - b_sent_q);
      assert (CountW'(dut.u_aw_queue.total_q) == issued_q[0] + issued_q[1] - aw_taken_q);
      assert (32'(dut.tag_count_q) <= 2 * Outstanding);
      assert (aw_taken_q <= issued_q[0] + issued_q[1]);
      assert (b_sent_q <= aw_taken_q);
      for (int bank = 0; bank < 2; bank++) begin
        assert (ring_count(bank) == 32'(dut.outstanding_q[bank]));
      end
      assert (32'(dut.tag_wr_q) == (32'(dut.tag_rd_q) + 32'(dut.tag_count_q)) % (2 * Outstanding));
    end
  end

  // Internal invariants of the two queues, as the FIFO's own proof states them, so that the
  // induction closes.
  always_comb begin
    if (rst_ni && started_q) begin
      assert (32'(dut.u_aw_queue.total_q) == 32'(dut.u_aw_queue.ram_count_q) +
              32'(dut.u_aw_queue.rd_pending_q) + 32'(dut.u_aw_queue.out_count_q));
      assert (dut.u_aw_queue.out_count_q <= 2'd2);
      assert (32'(dut.u_w_queue.total_q) == 32'(dut.u_w_queue.ram_count_q) +
              32'(dut.u_w_queue.rd_pending_q) + 32'(dut.u_w_queue.out_count_q));
      assert (dut.u_w_queue.out_count_q <= 2'd2);
      assert (32'(dut.u_aw_queue.wr_ptr_q) == (32'(dut.u_aw_queue.rd_ptr_q) +
              32'(dut.u_aw_queue.ram_count_q)) % 4);
      assert (32'(dut.u_w_queue.wr_ptr_q) == (32'(dut.u_w_queue.rd_ptr_q) +
              32'(dut.u_w_queue.ram_count_q)) % 4);
      assert (32'(dut.u_aw_queue.total_q) <= 4 && 32'(dut.u_w_queue.total_q) <= 4);
    end
  end

endmodule
