// Unit testbench of the texture unit's reset: outputs in reset, the first two cycles after it and
// the register values it leaves.
module car_tex_reset_tb;

  import car_pkg::*;
  import car_tex_pkg::*;
  import car_tb_common_pkg::*;

  // Register addresses and reset values of the Registers section of the texture interface
  localparam logic [11:0] RegId      = 12'h000;
  localparam logic [11:0] RegStatus  = 12'h004;
  localparam logic [11:0] RegCtrl    = 12'h008;
  localparam logic [11:0] RegSlotOk  = 12'h00C;
  localparam logic [11:0] RegDescErr = 12'h010;
  localparam logic [11:0] RegErr     = 12'h014;
  localparam logic [11:0] RegIrqEn   = 12'h018;
  localparam logic [11:0] RegCntBase = 12'h040;
  localparam int          Counters   = 9;
  localparam logic [11:0] RegDesc    = 12'h100;
  localparam logic [31:0] IdValue    = 32'h4341_5401;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = ~clk_i;

  // DUT
  logic                      s_axis_tready;
  logic                      m_axis_tvalid;
  logic [  CarAxisDataW-1:0] m_axis_tdata;
  logic [CarTexRspUserW-1:0] m_axis_tuser;
  logic                      m_axis_tlast;
  logic                      m_axi_arvalid;
  logic [   CarTexAddrW-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic                      m_axi_rready;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [   CarApbAddrW-1:0] paddr = '0;
  logic [   CarApbDataW-1:0] pwdata = '0;
  logic [               3:0] pstrb = '0;
  logic [               2:0] pprot = '0;
  logic [   CarApbDataW-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;

  // No request is sent and no read answered, so the unit's only state is in its registers
  car_tex_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tuser_i ('0),
      .s_axis_tlast_i (1'b0),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_axi_rready),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  int     errors;
  longint cycle;
  int     early_reads;
  int     sequences_cut;

  always @(posedge clk_i) cycle++;

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // OUTPUT CHECKS
  // Taken in the middle of a cycle, after the inputs of that cycle are driven
  function automatic void check_in_reset();
    if (s_axis_tready !== 1'b0) fail("s_axis_tready_o not low in reset");
    if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid_o not low in reset");
    if (m_axi_arvalid !== 1'b0) fail("m_axi_arvalid_o not low in reset");
    if (m_axi_rready !== 1'b0) fail("m_axi_rready_o not low in reset");
    if (pready !== 1'b0) fail("pready_o not low in reset");
    if (irq !== 1'b0) fail("irq_o not low in reset");
  endfunction

  function automatic void check_idle(int after_reset);
    if (after_reset == 1) begin
      if (s_axis_tready !== 1'b0) fail("s_axis_tready_o not low in cycle 1");
      if (pready !== 1'b0) fail("pready_o not low in cycle 1");
    end else begin
      if (s_axis_tready !== 1'b1) fail($sformatf("s_axis_tready_o not high in cycle %0d", after_reset));
      if (pready !== 1'b1) fail($sformatf("pready_o not high in cycle %0d", after_reset));
      if (m_axi_rready !== 1'b1) fail($sformatf("m_axi_rready_o not high in cycle %0d", after_reset));
    end
    if (m_axis_tvalid !== 1'b0) fail($sformatf("m_axis_tvalid_o high in cycle %0d with no request", after_reset));
    if (m_axi_arvalid !== 1'b0) fail($sformatf("m_axi_arvalid_o high in cycle %0d with no request", after_reset));
    if (irq !== 1'b0) fail($sformatf("irq_o high in cycle %0d after reset", after_reset));
  endfunction

  // APB
  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_drive_setup(bit write, logic [11:0] addr, logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr | 12'(rng.range(0, 3));
    pwdata  = data;
    pstrb   = write ? 4'hf : 4'h0;
    pprot   = 3'(rng.range(0, 7));
  endtask

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic error);
    @(negedge clk_i);
    apb_drive_setup(write, addr, data);
    @(negedge clk_i);
    penable = 1'b1;
    @(posedge clk_i);
    while (pready !== 1'b1) @(posedge clk_i);
    rdata = prdata;
    error = pslverr;
    @(negedge clk_i);
    apb_idle();
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    logic        error;
    apb(1'b0, addr, rng.u32(), rdata, error);
    if (rdata !== expected || error !== 1'b0) begin
      fail($sformatf("%s: read of 0x%03h gave 0x%08h pslverr %b, expected 0x%08h", what, addr, rdata, error,
                     expected));
    end
  endtask

  // REGISTER ACTIVITY
  // Random writes leave values that the next reset must clear. A commit of random descriptors can
  // set DESC_ERR, the descriptor error flag and irq_o, and a reset can fall inside its sequence.
  task automatic write_registers(int accesses);
    logic [31:0] rdata;
    logic        error;
    for (int i = 0; i < accesses; i++) begin
      unique case (rng.range(0, 5))
        0, 1: apb(1'b1, 12'(RegDesc + 4 * rng.range(0, 63)), rng.u32(), rdata, error);
        2:    apb(1'b1, 12'(RegDesc + 32 * rng.range(0, 7) + 12), rng.u32() | 32'h1, rdata, error);
        3:    apb(1'b1, RegIrqEn, 32'(rng.range(1, 15)), rdata, error);
        4:    apb(1'b1, RegCtrl, 32'(rng.range(1, 3)), rdata, error);
        default: apb(1'b0, 12'(4 * rng.range(0, 6)), '0, rdata, error);
      endcase
    end
  endtask

  // RESET
  // The reset is asserted in the middle of a cycle and released in the middle of cycle 1. Inputs
  // change at falling edges and outputs are checked at rising edges, before the flops load. In
  // cycle 1 pready_o is low, so an access phase there waits one cycle. Every read of STATUS up to
  // cycle 12 must give zero, because no request has been accepted and no sequence written since
  // the reset.
  task automatic reset_and_read(int length, int variant, int setup_cycle);
    bit completed = 0;
    bit done = 0;

    @(negedge clk_i);
    apb_idle();
    if (u_dut.u_regs.hold_o === 1'b1) sequences_cut++;
    rst_ni = 1'b0;
    for (int i = 1; i < length; i++) begin
      @(posedge clk_i);
      check_in_reset();
      @(negedge clk_i);
    end

    // Access phase in cycle 1 for variant 0, so its setup phase is the last cycle in reset
    if (variant == 0) apb_drive_setup(1'b0, RegStatus, rng.u32());
    @(posedge clk_i);
    check_in_reset();

    // Cycle 1
    @(negedge clk_i);
    rst_ni = 1'b1;
    if (variant == 0) penable = 1'b1;
    if (variant == 1) apb_drive_setup(1'b0, RegStatus, rng.u32());
    @(posedge clk_i);
    check_idle(1);

    // Cycles 2 to 12, one STATUS access among them
    for (int after = 2; after <= 12; after++) begin
      @(negedge clk_i);
      if (completed) begin
        apb_idle();
        completed = 0;
      end else if (psel && !penable) begin
        penable = 1'b1;
      end else if (!psel && !done && variant == 2 && after == setup_cycle) begin
        apb_drive_setup(1'b0, RegStatus, rng.u32());
      end
      @(posedge clk_i);
      check_idle(after);
      if (psel && penable && pready === 1'b1) begin
        if (prdata !== 32'h0 || pslverr !== 1'b0) begin
          fail($sformatf("STATUS read in cycle %0d after reset gave 0x%08h pslverr %b, expected 0", after, prdata,
                         pslverr));
        end
        if (after == 2) early_reads++;
        completed = 1;
        done = 1;
      end
    end
    if (!done) fail("no STATUS read completed in cycles 2 to 12");
    @(negedge clk_i);
    apb_idle();

    // Reset values
    reg_expect(RegId, IdValue, "ID");
    reg_expect(RegStatus, 32'h0, "STATUS");
    reg_expect(RegCtrl, 32'h0, "CTRL");
    reg_expect(RegSlotOk, 32'h0, "SLOT_OK");
    reg_expect(RegDescErr, 32'h0, "DESC_ERR");
    reg_expect(RegErr, 32'h0, "ERR");
    reg_expect(RegIrqEn, 32'h0, "IRQ_EN");
    for (int index = 0; index < Counters; index++) begin
      reg_expect(12'(RegCntBase + 4 * index), 32'h0, "counter");
    end
    for (int i = 0; i < 4; i++) begin
      reg_expect(12'(RegDesc + 4 * rng.range(0, 63)), 32'h0, "DESC word");
    end
  endtask

  // TEST
  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned scale_pct;
    int          rounds;
    int          variant;
    scale_pct = 100;
    read_test_args("tex_reset", test_name, seed, scale_pct);
    rounds = scale_count(300, scale_pct);

    // An edge of rst_ni, so that the flops reset before the first rising clock edge
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    check_in_reset();
    for (int round = 0; round < rounds; round++) begin
      variant = round < 3 ? round : rng.range(0, 2);
      reset_and_read(rng.range(1, 4), variant, rng.range(2, 11));
      write_registers(rng.range(0, 12));
      repeat (rng.range(0, 30)) @(negedge clk_i);
    end

    $display("resets %0d, STATUS read in cycle 2 after %0d of them, %0d inside a sequence", rounds, early_reads,
             sequences_cut);
    if (early_reads == 0) fail("no STATUS read completed in cycle 2");
    unit_finish(errors);
  end

endmodule
