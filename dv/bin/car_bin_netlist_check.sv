// Control outputs of the binner's netlist must be known from the first edge after a reset.
module car_bin_netlist_check
  import car_pkg::*;
  import car_bin_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,

  input logic                      s_axis_tready_o,
  input logic                      m_axis_tvalid_o,
  input logic [CarBinOutUserW-1:0] m_axis_tuser_o,
  input logic                      m_axis_tlast_o,

  input logic [CarBinIdW-1:0]      m_axi_awid_o,
  input car_bin_addr_t             m_axi_awaddr_o,
  input logic [7:0]                m_axi_awlen_o,
  input logic [2:0]                m_axi_awsize_o,
  input logic [1:0]                m_axi_awburst_o,
  input logic                      m_axi_awvalid_o,
  input logic [CarBinStrbW-1:0]    m_axi_wstrb_o,
  input logic                      m_axi_wlast_o,
  input logic                      m_axi_wvalid_o,
  input logic                      m_axi_bready_o,
  input logic [CarBinIdW-1:0]      m_axi_arid_o,
  input car_bin_addr_t             m_axi_araddr_o,
  input logic [7:0]                m_axi_arlen_o,
  input logic [2:0]                m_axi_arsize_o,
  input logic [1:0]                m_axi_arburst_o,
  input logic                      m_axi_arvalid_o,
  input logic                      m_axi_rready_o,

  input logic                      psel_i,
  input logic                      penable_i,
  input logic [CarApbDataW-1:0]    prdata_o,
  input logic                      pready_o,
  input logic                      pslverr_o,
  input logic                      irq_o
);

  bit reset_seen;
  int unsigned checked_edges;
  int unsigned failures;

  task automatic report(input string what, input logic [255:0] value);
    failures++;
    if (failures <= 20) begin
      $error("netlist X check, %s unknown at %0t (rst_ni %b): %0h", what, $time, rst_ni, value);
    end
  endtask

  always @(negedge rst_ni) reset_seen = 1'b1;

  // EVERY EDGE FROM THE FIRST RESET ON
  always @(posedge clk_i) begin
    if (reset_seen) begin
      checked_edges++;

      // Handshakes, interrupt and APB response
      if ($isunknown(s_axis_tready_o)) report("s_axis_tready_o", s_axis_tready_o);
      if ($isunknown(m_axis_tvalid_o)) report("m_axis_tvalid_o", m_axis_tvalid_o);
      if ($isunknown(m_axi_awvalid_o)) report("m_axi_awvalid_o", m_axi_awvalid_o);
      if ($isunknown(m_axi_wvalid_o)) report("m_axi_wvalid_o", m_axi_wvalid_o);
      if ($isunknown(m_axi_bready_o)) report("m_axi_bready_o", m_axi_bready_o);
      if ($isunknown(m_axi_arvalid_o)) report("m_axi_arvalid_o", m_axi_arvalid_o);
      if ($isunknown(m_axi_rready_o)) report("m_axi_rready_o", m_axi_rready_o);
      if ($isunknown(pready_o)) report("pready_o", pready_o);
      if ($isunknown(pslverr_o)) report("pslverr_o", pslverr_o);
      if ($isunknown(irq_o)) report("irq_o", irq_o);

      // Framing and burst fields while their channel is valid
      if (m_axis_tvalid_o === 1'b1 && $isunknown({m_axis_tuser_o, m_axis_tlast_o})) begin
        report("stream tuser or tlast", {m_axis_tuser_o, m_axis_tlast_o});
      end
      if (m_axi_awvalid_o === 1'b1 &&
          $isunknown({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o})) begin
        report("AW fields", {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o});
      end
      if (m_axi_wvalid_o === 1'b1 && $isunknown({m_axi_wstrb_o, m_axi_wlast_o})) begin
        report("W strobes or wlast", {m_axi_wstrb_o, m_axi_wlast_o});
      end
      if (m_axi_arvalid_o === 1'b1 &&
          $isunknown({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o})) begin
        report("AR fields", {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o});
      end
      if (psel_i === 1'b1 && penable_i === 1'b1 && pready_o === 1'b1 && $isunknown(prdata_o)) begin
        report("prdata_o", prdata_o);
      end
    end
  end

  // A run in which no edge was checked has checked nothing
  final begin
    if (checked_edges == 0) $error("netlist X check: no clock edge after a reset");
  end

endmodule

bind car_bin_top car_bin_netlist_check u_netlist_check (.*);
