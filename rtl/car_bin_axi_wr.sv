// Write port: record, token and list bursts onto AXI, with the outstanding bursts of each bank.
module car_bin_axi_wr
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned Outstanding = CarBinWrOutstanding  // write bursts awaiting a response, per bank
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic                    rec_valid_i,
  output logic                    rec_ready_o,
  input  car_bin_wr_beat_t        rec_i,
  input  logic                    line_valid_i,
  output logic                    line_ready_o,
  input  car_bin_wr_beat_t        line_i,

  output logic [CarBinIdW-1:0]    m_axi_awid_o,
  output car_bin_addr_t           m_axi_awaddr_o,
  output logic [7:0]              m_axi_awlen_o,
  output logic [2:0]              m_axi_awsize_o,
  output logic [1:0]              m_axi_awburst_o,
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,
  output logic [CarAxisDataW-1:0] m_axi_wdata_o,
  output logic [CarBinStrbW-1:0]  m_axi_wstrb_o,
  output logic                    m_axi_wlast_o,
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,
  input  logic [CarBinIdW-1:0]    m_axi_bid_i,
  input  logic [1:0]              m_axi_bresp_i,
  input  logic                    m_axi_bvalid_i,
  output logic                    m_axi_bready_o,

  output logic [1:0]              wr_idle_o,
  output logic                    wr_err_o,
  output logic                    busy_o
);

  `include "car_assert.svh"

  localparam int unsigned AwDepth = 4;
  localparam int unsigned WDepth = 4;
  localparam int unsigned TagDepth = 2 * Outstanding;
  localparam int unsigned OutW = $clog2(Outstanding + 1);

  typedef struct packed {
    car_bin_addr_t addr;
    logic [1:0]    len;
  } aw_t;

  typedef struct packed {
    logic [CarAxisDataW-1:0] data;
    logic [CarBinStrbW-1:0]  strb;
    logic                    last;
  } w_t;

  // INPUT SELECTION
  // A burst is taken whole from one input. The inputs take turns at burst starts.
  logic             busy_burst_q;   // inside a burst
  logic             from_line_q;    // the burst comes from the list
  logic             prefer_line_q;
  logic [1:0]       beats_left_q;
  logic             burst_bank_q;
  logic             from_line;
  logic             in_valid;
  car_bin_wr_beat_t beat;
  logic             first_beat;
  logic             room;
  logic             take;

  logic             aw_full;
  logic             w_full;
  logic             tag_full;
  logic [OutW-1:0]  outstanding_q [2];

  always_comb begin
    if (busy_burst_q) begin
      from_line = from_line_q;
    end else if (line_valid_i && (prefer_line_q || !rec_valid_i)) begin
      from_line = 1'b1;
    end else begin
      from_line = 1'b0;
    end
  end

  assign in_valid   = from_line ? line_valid_i : rec_valid_i;
  assign beat       = from_line ? line_i : rec_i;
  assign first_beat = !busy_burst_q;

  // A burst starts only while its bank has a free response slot.
  assign room = !w_full && (!first_beat ||
                (!aw_full && !tag_full && 32'(outstanding_q[beat.bank]) < Outstanding));
  assign take = in_valid && room;

  assign rec_ready_o  = room && !from_line;
  assign line_ready_o = room && from_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_burst_q  <= 1'b0;
      from_line_q   <= 1'b0;
      prefer_line_q <= 1'b0;
      beats_left_q  <= '0;
      burst_bank_q  <= 1'b0;
    end else if (take) begin
      if (first_beat) begin
        burst_bank_q  <= beat.bank;
        from_line_q   <= from_line;
        prefer_line_q <= !from_line;
        beats_left_q  <= beat.len;
        busy_burst_q  <= !beat.last;
      end else begin
        beats_left_q  <= beats_left_q - 1'b1;
        busy_burst_q  <= !beat.last;
      end
    end
  end

  // ADDRESS AND DATA QUEUES
  aw_t  aw_in;
  aw_t  aw_head;
  logic aw_empty;
  w_t   w_in;
  w_t   w_head;
  logic w_empty;

  assign aw_in = '{addr: beat.addr, len: beat.len};
  assign w_in  = '{data: beat.data, strb: beat.strb, last: beat.last};

  car_fifo #(
    .Width ($bits(aw_t)),
    .Depth (AwDepth)
  ) u_aw_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (take && first_beat),
    .data_i  (aw_in),
    .full_o  (aw_full),
    .pop_i   (m_axi_awvalid_o && m_axi_awready_i),
    .head_o  (aw_head),
    .empty_o (aw_empty)
  );

  car_fifo #(
    .Width ($bits(w_t)),
    .Depth (WDepth)
  ) u_w_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (take),
    .data_i  (w_in),
    .full_o  (w_full),
    .pop_i   (m_axi_wvalid_o && m_axi_wready_i),
    .head_o  (w_head),
    .empty_o (w_empty)
  );

  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_head.addr;
  assign m_axi_awlen_o   = {6'd0, aw_head.len};
  assign m_axi_awsize_o  = CarBinAxiSize;
  assign m_axi_awburst_o = CarBinAxiIncr;
  assign m_axi_awvalid_o = !aw_empty;
  assign m_axi_wdata_o   = w_head.data;
  assign m_axi_wstrb_o   = w_head.strb;
  assign m_axi_wlast_o   = w_head.last;
  assign m_axi_wvalid_o  = !w_empty;

  // RESPONSES
  // One write ID, so responses come in AW order and a ring of bank tags maps them back. The ring
  // is read straight from its flops: a response can follow its burst within a few cycles, and a
  // FIFO over the RAM wrapper can show empty for a cycle while it refills its output stage.
  localparam int unsigned TagPtrW   = $clog2(TagDepth);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);

  logic                  b_take;
  logic                  tag_head;
  logic                  tag_empty;
  logic                  bready_q;
  logic [TagDepth-1:0]   tag_q;
  logic [TagPtrW-1:0]    tag_wr_q;
  logic [TagPtrW-1:0]    tag_rd_q;
  logic [TagCountW-1:0]  tag_count_q;
  logic                  tag_push;

  assign b_take    = m_axi_bvalid_i && bready_q;
  assign tag_push  = take && first_beat;
  assign tag_head  = tag_q[tag_rd_q];
  assign tag_empty = (tag_count_q == '0);
  assign tag_full  = (32'(tag_count_q) == TagDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q    <= '0;
      tag_rd_q    <= '0;
      tag_count_q <= '0;
    end else begin
      if (tag_push) begin
        tag_wr_q <= TagPtrW'((32'(tag_wr_q) + 1) % TagDepth);
      end
      if (b_take) begin
        tag_rd_q <= TagPtrW'((32'(tag_rd_q) + 1) % TagDepth);
      end
      tag_count_q <= tag_count_q + TagCountW'(tag_push) - TagCountW'(b_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_push) begin
      tag_q[tag_wr_q] <= beat.bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q         <= 1'b0;
      wr_err_o         <= 1'b0;
      outstanding_q[0] <= '0;
      outstanding_q[1] <= '0;
    end else begin
      bready_q <= 1'b1;
      wr_err_o <= b_take && (m_axi_bresp_i != CarBinRespOkay);
      for (int k = 0; k < 2; k++) begin
        outstanding_q[k] <= outstanding_q[k] +
                            OutW'(take && first_beat && (beat.bank == 1'(k))) -
                            OutW'(b_take && (tag_head == 1'(k)));
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign wr_idle_o[0]   = (outstanding_q[0] == '0);
  assign wr_idle_o[1]   = (outstanding_q[1] == '0);
  assign busy_o         = busy_burst_q || !aw_empty || !w_empty || !wr_idle_o[0] ||
                          !wr_idle_o[1] || wr_err_o;

  // CHECKS
`ifndef SYNTHESIS
  // Bursts issued and not answered, against the two bank counts
  int unsigned tags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q <= 0;
    end else begin
      tags_q <= tags_q + 32'(take && first_beat) - 32'(b_take);
    end
  end

  `CAR_ASSERT(wr_count_sum_a, tags_q == 32'(outstanding_q[0]) + 32'(outstanding_q[1]))
`endif

  `CAR_ASSERT(wr_burst_bank_a, take && !first_beat |-> beats_left_q != '0 && beat.bank == burst_bank_q)
  `CAR_ASSERT(wr_burst_last_a, take |->
              beat.last == (first_beat ? (beat.len == '0) : (beats_left_q == 2'd1)))
  `CAR_ASSERT(wr_burst_len_a, take && first_beat |-> beat.len != 2'd3)
  `CAR_ASSERT(wr_b_expected_a, b_take |-> !tag_empty && outstanding_q[tag_head] != '0)
  `CAR_ASSERT(wr_count_range_a, 32'(outstanding_q[0]) <= Outstanding &&
                                32'(outstanding_q[1]) <= Outstanding)
  `CAR_ASSERT(wr_b_id_a, m_axi_bvalid_i |-> m_axi_bid_i == '0)
  `CAR_ASSERT_KNOWN(wr_bvalid_known_a, m_axi_bvalid_i)
  `CAR_ASSERT_KNOWN(wr_awvalid_known_a, m_axi_awvalid_o)
  `CAR_ASSERT_KNOWN(wr_wvalid_known_a, m_axi_wvalid_o)
  `CAR_COVER(wr_both_inputs_c, rec_valid_i && line_valid_i)
  `CAR_COVER(wr_error_c, wr_err_o)
  `CAR_COVER(wr_aw_ahead_c, m_axi_awvalid_o && m_axi_awready_i && !m_axi_wvalid_o)
  `CAR_COVER(wr_w_ahead_c, m_axi_wvalid_o && m_axi_wready_i && m_axi_awvalid_o && !m_axi_awready_i)
  `CAR_COVER(wr_both_banks_c, !wr_idle_o[0] && !wr_idle_o[1])
  `CAR_COVER(wr_bank_full_c, 32'(outstanding_q[0]) == Outstanding ||
                             32'(outstanding_q[1]) == Outstanding)
  `CAR_COVER(wr_back_to_idle_c, $rose(wr_idle_o[0]) || $rose(wr_idle_o[1]))

endmodule
