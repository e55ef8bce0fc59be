module car_tb_axis_driver #(
  parameter int UserW = 1
) (
  input  logic             rst_ni,
  input  logic             tready_i,

  // By reference: the wires stay the testbench's own, which a test can also drive
  ref    logic             tvalid,
  ref    logic [255:0]     tdata,
  ref    logic [UserW-1:0] tuser,
  ref    logic             tlast
);

  import car_tb_common_pkg::*;

  car_tb_pacer pacer = new();

  // The testbench calls these from its own always block at every rising edge, not from a process
  // in here, so that the random draws keep their order among its other processes.

  // No beat is offered, or the offered one is taken at this edge
  function automatic bit free();
    return !(tvalid && !(tready_i === 1'b1 && rst_ni === 1'b1));
  endfunction

  // Offer pattern: 0 back to back, 1 random gaps, 2 bursts
  function automatic bit pace(int mode, int gap_pct);
    case (mode)
      1: return !rng.chance(gap_pct);
      2: return pacer.burst(1, 40, 1, 120);
      default: return 1'b1;
    endcase
  endfunction

  task automatic send(logic [255:0] data, logic [UserW-1:0] user, bit last);
    tvalid <= 1'b1;
    tdata  <= data;
    tuser  <= user;
    tlast  <= last;
  endtask

  // Random payload behind a low tvalid
  task automatic idle();
    tvalid <= 1'b0;
    tdata  <= rng.bits256();
    tuser  <= UserW'(rng.range(0, (1 << UserW) - 1));
    tlast  <= 1'(rng.range(0, 1));
  endtask

  // At a rising edge: whether the next beat is to be sent now. While a beat waits for tready
  // nothing changes, and without a beat to send the stream idles.
  task automatic poll(input int mode, input int gap_pct, input bit have, output bit send_now);
    send_now = 1'b0;
    if (!free()) return;
    if (pace(mode, gap_pct) && have) send_now = 1'b1;
    else idle();
  endtask

endmodule
