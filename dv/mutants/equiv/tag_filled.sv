// car_tex_tag as car_tex_data reads it: a line is released only once it is filled, and its error
// bit is seen only while it is filled.
module car_tex_tag_filled
  import car_pkg::*;
  import car_tex_pkg::*;
#(
    parameter int unsigned Sets = CarTexSets,
    parameter int unsigned Ways = CarTexWays
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  car_tex_fetch_t                       in_i,
    output logic                                 push_o,
    output car_tex_pass_t                        pass_o,
    input  logic                                 fifo_full_i,
    output logic                                 miss_valid_o,
    input  logic                                 miss_ready_i,
    output car_tex_miss_t                        miss_o,
    input  logic                                 filled_valid_i,
    input  car_tex_filled_t                      filled_i,
    input  logic            [CarTexTagBanks-1:0] release_valid_i,
    input  car_tex_line_t   [CarTexTagBanks-1:0] release_line_i,
    output logic            [   CarTexLines-1:0] line_filled_o,
    output logic            [   CarTexLines-1:0] line_error_o,
    input  logic                                 hold_i,
    input  logic                                 invalidate_i,
    output logic                                 empty_o,
    output logic                                 probe_o,
    output logic                                 lookup_o,
    output logic                                 stall_set_o
);

  logic [   CarTexLines-1:0] filled;
  logic [   CarTexLines-1:0] error;
  logic [CarTexTagBanks-1:0] release_filled;

  // The FIFO head waits for its lines to be filled, so a release names a filled line
  always_comb begin
    for (int b = 0; b < CarTexTagBanks; b++) begin
      release_filled[b] = release_valid_i[b] && filled[release_line_i[b]];
    end
  end

  assign line_filled_o = filled;
  assign line_error_o  = error & filled;

  car_tex_tag #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_i           (in_i),
      .push_o         (push_o),
      .pass_o         (pass_o),
      .fifo_full_i    (fifo_full_i),
      .miss_valid_o   (miss_valid_o),
      .miss_ready_i   (miss_ready_i),
      .miss_o         (miss_o),
      .filled_valid_i (filled_valid_i),
      .filled_i       (filled_i),
      .release_valid_i(release_filled),
      .release_line_i (release_line_i),
      .line_filled_o  (filled),
      .line_error_o   (error),
      .hold_i         (hold_i),
      .invalidate_i   (invalidate_i),
      .empty_o        (empty_o),
      .probe_o        (probe_o),
      .lookup_o       (lookup_o),
      .stall_set_o    (stall_set_o)
  );

endmodule
