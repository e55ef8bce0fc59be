// Control outputs of the texture unit's netlist must be known at every clock edge once it leaves reset.
module car_tex_netlist_check
  import car_pkg::*;
  import car_tex_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,

  input logic                      s_axis_tready_o,
  input logic                      m_axis_tvalid_o,
  input logic [CarTexRspUserW-1:0] m_axis_tuser_o,
  input logic                      m_axis_tlast_o,

  input logic                      m_axi_arvalid_o,
  input logic [CarTexAddrW-1:0]    m_axi_araddr_o,
  input logic [7:0]                m_axi_arlen_o,
  input logic [2:0]                m_axi_arsize_o,
  input logic [1:0]                m_axi_arburst_o,
  input logic                      m_axi_rready_o,

  input logic                      psel_i,
  input logic                      penable_i,
  input logic [CarApbDataW-1:0]    prdata_o,
  input logic                      pready_o,
  input logic                      pslverr_o,
  input logic                      irq_o
);

  bit          reset_seen;
  bit          released;
  int unsigned checked_edges;
  int unsigned failures;

  task automatic report(input string what, input string edge_name, input logic [255:0] value);
    failures++;
    if (failures <= 20) begin
      $error("netlist X check, %s unknown at the %s edge at %0t (rst_ni %b): %0h", what, edge_name, $realtime, rst_ni,
             value);
    end
  endtask

  task automatic check(input string edge_name);
    checked_edges++;

    // Handshakes, framing, interrupt and APB response
    if ($isunknown(s_axis_tready_o)) report("s_axis_tready_o", edge_name, s_axis_tready_o);
    if ($isunknown(m_axis_tvalid_o)) report("m_axis_tvalid_o", edge_name, m_axis_tvalid_o);
    if ($isunknown(m_axis_tlast_o)) report("m_axis_tlast_o", edge_name, m_axis_tlast_o);
    if ($isunknown(m_axi_arvalid_o)) report("m_axi_arvalid_o", edge_name, m_axi_arvalid_o);
    if ($isunknown(m_axi_rready_o)) report("m_axi_rready_o", edge_name, m_axi_rready_o);
    if ($isunknown(pready_o)) report("pready_o", edge_name, pready_o);
    if ($isunknown(pslverr_o)) report("pslverr_o", edge_name, pslverr_o);
    if ($isunknown(irq_o)) report("irq_o", edge_name, irq_o);

    // Error bits, burst fields and read data while they are valid
    if (m_axis_tvalid_o === 1'b1 && $isunknown(m_axis_tuser_o)) begin
      report("m_axis_tuser_o", edge_name, m_axis_tuser_o);
    end
    if (m_axi_arvalid_o === 1'b1 &&
        $isunknown({m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o})) begin
      report("AR fields", edge_name, {m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o});
    end
    if (psel_i === 1'b1 && penable_i === 1'b1 && pready_o === 1'b1 && $isunknown(prdata_o)) begin
      report("prdata_o", edge_name, prdata_o);
    end
  endtask

  always @(negedge rst_ni) reset_seen = 1'b1;

  task automatic arm(input string edge_name);
    if (released || !reset_seen || rst_ni !== 1'b1) return;
    released = 1'b1;
    $display("netlist X check: every clock edge from the %s edge at %0t", edge_name, $realtime);
  endtask

  // EVERY EDGE FROM THE FIRST RELEASE ON
  // Both clock edges are checked. The falling edge sees the values the next rising edge takes,
  // settled and clear of the order in which the cells and this block run at the rising edge.
  always @(posedge clk_i) begin
    arm("rising");
    if (released) check("rising");
  end

  always @(negedge clk_i) begin
    arm("falling");
    if (released) check("falling");
  end

  // A run in which no edge was checked has checked nothing
  final begin
    if (checked_edges == 0) $error("netlist X check: no clock edge after a reset was released");
  end

endmodule

bind car_tex_top car_tex_netlist_check u_netlist_check (.*);
