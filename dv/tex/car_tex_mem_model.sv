// AXI4 read memory for the texture unit: in-order bursts with random timing, faults and checks.
module car_tex_mem_model
  import car_tex_ref_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         m_axi_arvalid_i,
  output logic         m_axi_arready_o,
  input  logic [39:0]  m_axi_araddr_i,
  input  logic [7:0]   m_axi_arlen_i,
  input  logic [2:0]   m_axi_arsize_i,
  input  logic [1:0]   m_axi_arburst_i,
  output logic         m_axi_rvalid_o,
  input  logic         m_axi_rready_i,
  output logic [255:0] m_axi_rdata_o,
  output logic [1:0]   m_axi_rresp_o,
  output logic         m_axi_rlast_o
);

  // MODES
  localparam int ModeFixed  = 0;   // 100 cycles
  localparam int ModeRandom = 1;   // 1 to 200 cycles
  localparam int ModeBursty = 2;   // runs of short latency between long stalls
  localparam int ModeFast   = 3;   // 1 to 4 cycles, arready always high

  car_tex_mem_store store;         // shared with the reference model
  int               mode = ModeRandom;
  int               ready_pct = 70;
  bit               hold;          // the test holds every read response back
  bit               ar_hold;       // the test holds arready low
  int               max_outstanding = 32;
  longint           cycle;         // cycles since the last reset

  // Checks supplied by the testbench: a read must lie inside a texture of a valid slot of one
  // of these sets, and be a burst that an unanswered request needs
  car_tex_ref_set   live_sets[$];
  int               needed[longint];

  // STATISTICS, since the last reset
  int unsigned      bursts;
  int unsigned      beats;
  int unsigned      failed_bursts;
  int unsigned      outstanding;
  int unsigned      peak_outstanding;
  int unsigned      reads_by_addr[longint];
  int unsigned      errors;
  int unsigned      total_bursts;  // over every reset

  bit [63:0] rng_state = 64'h7a3d_1c95_e0b4_f261;

  function automatic bit [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic void set_mode(int new_mode, bit [63:0] seed);
    mode      = new_mode;
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 64'd1;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 50) $display("ERROR MEM: cycle %0d: %s", cycle, message);
  endfunction

  // TIMING
  int  run_left;
  bit  run_slow;
  int  ar_run_left;
  bit  ar_run_stall;

  function automatic int latency();
    case (mode)
      ModeFixed: return 100;
      ModeRandom: return rand_range(1, 200);
      ModeBursty: begin
        if (run_left <= 0) begin
          run_slow = !run_slow;
          run_left = run_slow ? rand_range(1, 8) : rand_range(4, 40);
        end
        run_left--;
        return run_slow ? rand_range(150, 400) : rand_range(1, 6);
      end
      default: return rand_range(1, 4);
    endcase
  endfunction

  function automatic bit ar_open();
    if (ar_hold) return 1'b0;
    case (mode)
      ModeFast: return 1'b1;
      ModeBursty: begin
        if (ar_run_left <= 0) begin
          ar_run_stall = !ar_run_stall;
          ar_run_left  = ar_run_stall ? rand_range(1, 50) : rand_range(1, 60);
        end
        ar_run_left--;
        return !ar_run_stall;
      end
      default: return chance(ready_pct);
    endcase
  endfunction

  // READ CHECKS
  function automatic void check_read(longint addr, int len, logic [2:0] size, logic [1:0] burst);
    int  nbeats = len + 1;
    bit  in_texture = 1'b0;
    if (burst !== 2'd1) fail($sformatf("read 0x%010h: arburst %0d, expected INCR", addr, burst));
    if (size !== 3'd5) fail($sformatf("read 0x%010h: arsize %0d, expected 5", addr, size));
    if (len > 1) fail($sformatf("read 0x%010h: arlen %0d", addr, len));
    if (len == 0 && addr % 32 != 0) fail($sformatf("one-beat read at 0x%010h, not at a 32-byte boundary", addr));
    if (len == 1 && addr % 64 != 0) fail($sformatf("two-beat read at 0x%010h, not at a 64-byte boundary", addr));
    if ((addr >> 12) != ((addr + 32 * nbeats - 1) >> 12)) fail($sformatf("read 0x%010h crosses 4 KB", addr));
    foreach (live_sets[i]) begin
      for (int s = 0; s < 8; s++) begin
        car_tex_ref_desc d = live_sets[i].desc[s];
        if (live_sets[i].valid[s] && addr >= d.base && addr + 32 * nbeats <= d.end_addr() &&
            nbeats == d.read_beats()) begin
          in_texture = 1'b1;
        end
      end
    end
    if (!in_texture) fail($sformatf("read 0x%010h of %0d beats: not inside a texture of a valid slot", addr, nbeats));
    if (!needed.exists(addr) || needed[addr] <= 0) begin
      fail($sformatf("read 0x%010h of %0d beats: no unanswered request reads that block", addr, nbeats));
    end
  endfunction

  // BURST QUEUE
  typedef struct {
    longint addr;
    int     beats;
    longint due;
    bit     failed;
  } burst_t;

  burst_t r_q[$];
  int     beat_index;
  bit     r_busy;        // a beat is on the R channel

  function automatic void reset_state();
    r_q.delete();
    beat_index       = 0;
    r_busy           = 1'b0;
    cycle            = 0;
    bursts           = 0;
    beats            = 0;
    failed_bursts    = 0;
    outstanding      = 0;
    peak_outstanding = 0;
    reads_by_addr.delete();
    needed.delete();
  endfunction

  initial reset_state();

  // Holds and drives the AR and R channels; a reset drops every burst, as the interconnect is reset
  // with the unit
  longint       ar_wait_addr;
  logic [7:0]   ar_wait_len;
  bit           ar_waiting;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      ar_waiting      <= 1'b0;
      m_axi_arready_o <= 1'b0;
      m_axi_rvalid_o  <= 1'b0;
      m_axi_rlast_o   <= 1'b0;
      m_axi_rresp_o   <= 2'b00;
      m_axi_rdata_o   <= '0;
    end else begin
      cycle++;

      // Ready from cycle 2 on
      if (cycle >= 2 && m_axi_rready_i !== 1'b1) fail($sformatf("rready %b in cycle %0d", m_axi_rready_i, cycle));

      // AR stays offered, unchanged, until taken
      if (ar_waiting && (m_axi_arvalid_i !== 1'b1 || longint'(m_axi_araddr_i) != ar_wait_addr ||
                         m_axi_arlen_i !== ar_wait_len)) begin
        fail("arvalid dropped or its payload changed before arready");
      end
      if ($isunknown(m_axi_arvalid_i)) fail("arvalid unknown");
      ar_waiting <= 1'b0;
      if (m_axi_arvalid_i === 1'b1 && !m_axi_arready_o) begin
        ar_waiting   <= 1'b1;
        ar_wait_addr = longint'(m_axi_araddr_i);
        ar_wait_len  = m_axi_arlen_i;
      end

      if (m_axi_arvalid_i === 1'b1 && m_axi_arready_o) begin
        burst_t b;
        b.addr   = longint'(m_axi_araddr_i);
        b.beats  = int'(m_axi_arlen_i) + 1;
        b.due    = cycle + latency();
        b.failed = 1'b0;
        if (r_q.size() > 0 && r_q[$].due > b.due) b.due = r_q[$].due;
        check_read(b.addr, int'(m_axi_arlen_i), m_axi_arsize_i, m_axi_arburst_i);
        r_q.push_back(b);
        bursts++;
        total_bursts++;
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
        if (outstanding > max_outstanding) fail($sformatf("%0d reads outstanding", outstanding));
        if (reads_by_addr.exists(b.addr)) reads_by_addr[b.addr]++;
        else reads_by_addr[b.addr] = 1;
      end
      m_axi_arready_o <= ar_open();

      // R: beats of a burst back to back, bursts in order
      if (r_busy && m_axi_rready_i === 1'b1) begin
        beats++;
        beat_index++;
        r_busy = 1'b0;
        if (beat_index == r_q[0].beats) begin
          if (r_q[0].failed) failed_bursts++;
          void'(r_q.pop_front());
          beat_index = 0;
          outstanding--;
        end
      end
      if (!r_busy && r_q.size() > 0 && r_q[0].due <= cycle && (!hold || beat_index > 0)) begin
        longint     addr;
        logic [1:0] resp;
        addr = r_q[0].addr + 32 * beat_index;
        resp = store.take_resp(addr);
        if (resp != 2'b00) r_q[0].failed = 1'b1;
        r_busy = 1'b1;
        m_axi_rvalid_o <= 1'b1;
        m_axi_rdata_o  <= store.read_beat(addr);
        m_axi_rresp_o  <= resp;
        m_axi_rlast_o  <= beat_index == r_q[0].beats - 1;
      end else if (!r_busy) begin
        m_axi_rvalid_o <= 1'b0;
        m_axi_rdata_o  <= {8{rand32()}};
        m_axi_rresp_o  <= 2'(rand32());
        m_axi_rlast_o  <= 1'(rand32());
      end
    end
  end

  function automatic bit idle();
    return r_q.size() == 0 && !r_busy;
  endfunction

  // Reads per block since the last reset
  function automatic void report();
    int unsigned most = 0;
    longint      most_addr = 0;
    foreach (reads_by_addr[addr]) begin
      if (reads_by_addr[addr] > most) begin
        most      = reads_by_addr[addr];
        most_addr = addr;
      end
    end
    $display("MEM: %0d bursts, %0d beats, %0d failed, %0d blocks read, most reads %0d of 0x%010h, peak %0d outstanding, mode %0d",
             bursts, beats, failed_bursts, reads_by_addr.size(), most, most_addr, peak_outstanding, mode);
  endfunction

endmodule
