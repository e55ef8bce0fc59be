// Block-normalized w products W0 = w1 w2, W1 = w2 w0 and W2 = w0 w1.
module car_setup_weight_wprod
  import car_pkg::*;
  import car_setup_weight_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             valid_i,
    input  car_fp_t    [2:0] w_i,
    output car_wprod_t [2:0] wprod_o
);

  `include "car_assert.svh"

  localparam int unsigned ShiftW = CswLeadW + 1;
  localparam int unsigned TopShift = CswProdW - CarWprodW;  // a largest product at bit 47
  localparam int unsigned FracW = CswManW - 1;

  typedef logic [CswExpSumW-1:0] exp_sum_t;

  // EXPONENT SUMS
  // The biases stay in, since only differences of the sums are used.
  exp_sum_t [2:0] exp_sum_d;
  exp_sum_t [2:0] exp_sum_q [CswMulLat];

  for (genvar i = 0; i < 3; i++) begin : g_exp
    assign exp_sum_d[i] = CswExpSumW'(w_i[(i+1)%3][CarFpW-2-:CswExpW]) +
                          CswExpSumW'(w_i[(i+2)%3][CarFpW-2-:CswExpW]);
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      exp_sum_q[0] <= exp_sum_d;
      for (int unsigned s = 1; s < CswMulLat; s++) begin
        exp_sum_q[s] <= exp_sum_q[s-1];
      end
    end
  end

  // MANTISSA PRODUCTS
  logic [2:0][CswProdW-1:0] product;

  for (genvar i = 0; i < 3; i++) begin : g_mul
    logic [CswManW-1:0] man_a, man_b;

    assign man_a = valid_i ? {1'b1, w_i[(i+1)%3][FracW-1:0]} : '0;
    assign man_b = valid_i ? {1'b1, w_i[(i+2)%3][FracW-1:0]} : '0;

    car_setup_weight_mul #(
        .AW     (CswManW),
        .BW     (CswManW),
        .BSigned(1'b0)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (man_a),
        .b_i  (man_b),
        .p_o  (product[i])
    );
  end

  // BLOCK NORMALIZATION
  // A product's lead is its exponent sum plus its top bit. The largest lead lands at bit 39,
  // and every product is shifted by the same amount against its own exponent sum, so the
  // smaller ones are floored at that scale and vanish once more than 40 bits below.
  logic [         2:0][CswLeadW-1:0] lead;
  logic [CswLeadW-1:0]               lead_max;
  logic [         2:0][  ShiftW-1:0] shift;

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      lead[i] = CswLeadW'(exp_sum_q[CswMulLat-1][i]) + CswLeadW'(product[i][CswProdW-1]);
    end

    lead_max = lead[0];
    if (lead[1] > lead_max) begin
      lead_max = lead[1];
    end
    if (lead[2] > lead_max) begin
      lead_max = lead[2];
    end

    for (int unsigned i = 0; i < 3; i++) begin
      shift[i] = ShiftW'(lead_max) + ShiftW'(TopShift - 1) - ShiftW'(exp_sum_q[CswMulLat-1][i]);
      if (shift[i] >= ShiftW'(CswProdW)) begin
        wprod_o[i] = '0;
      end else begin
        wprod_o[i] = CarWprodW'(product[i] >> shift[i]);
      end
    end
  end

  // CHECKS
  logic [CswMulLat-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[CswMulLat-2:0], valid_i};
    end
  end

  logic top_set;

  assign top_set = wprod_o[0][CarWprodW-1] || wprod_o[1][CarWprodW-1] || wprod_o[2][CarWprodW-1];

  `CAR_ASSERT(top_bit_a, valid_q[CswMulLat-1] |-> top_set)

endmodule
