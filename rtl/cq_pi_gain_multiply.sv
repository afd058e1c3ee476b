// PI lane error products

module cq_pi_gain_multiply
  import cq_pkg::*;
#(
    localparam int GAIN_PRODUCT_W   = ERROR_W + GAIN_W + 1,
    localparam int PROPORTIONAL_W   = GAIN_PRODUCT_W - GAIN_FRAC,
    localparam int INCREMENT_FULL_W = GAIN_PRODUCT_W - (GAIN_FRAC - INTEGRAL_FRAC)
) (
    input  logic                               i_clk,
    input  logic                               i_stall,
    // Reset and valid reach the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [         ERROR_W-1:0] i_error,
    input  logic        [          GAIN_W-1:0] i_kp,
    input  logic        [          GAIN_W-1:0] i_ki,
    output logic signed [  PROPORTIONAL_W-1:0] o_proportional,
    output logic signed [INCREMENT_FULL_W-1:0] o_increment
);

  localparam int HALF_W = 8;
  localparam int DIGIT_W = 2;
  localparam int TRIPLE_W = ERROR_W + 2;
  localparam int DIGITS = GAIN_W / DIGIT_W;
  localparam int DIGITS_PER_HALF = DIGITS / 2;
  localparam int GAIN_PART_W = ERROR_W + DIGIT_W + 1;
  localparam int GAIN_HALF_W = ERROR_W + HALF_W + 1;
  localparam int GAIN_LOWER_W = 16;
  localparam int GAIN_UPPER_W = GAIN_HALF_W - GAIN_LOWER_W;

  if (DIGITS_PER_HALF != 4 || GAIN_LOWER_W + GAIN_UPPER_W + HALF_W != GAIN_PRODUCT_W)
  begin : g_gain_check
    $error("cq_pi_gain_multiply sums a gain half as four digits in two carry-save steps");
  end

  // Products of the error and two bits, and eight bits, of a gain
  typedef logic signed [GAIN_PART_W-1:0] gain_part_t;
  typedef logic signed [GAIN_HALF_W-1:0] gain_half_t;

  // Error times one digit of a gain, from the error and its triple
  function automatic gain_part_t digit_product(input logic signed [ERROR_W-1:0] error,
                                               input logic signed [TRIPLE_W-1:0] triple,
                                               input logic [DIGIT_W-1:0] digit);
    case (digit)
      2'd0: return '0;
      2'd1: return GAIN_PART_W'(error);
      2'd2: return GAIN_PART_W'(error) <<< 1;
      default: return GAIN_PART_W'(triple);
    endcase
  endfunction

  // Sum of two words of a gain product, modulo 2^33
  // A 33-bit carry chain is too long for the clock cycle, so the lower 16 bits and the upper 17
  // bits are added apart, the upper part for both carries in, and the lower carry picks one.
  function automatic logic [GAIN_HALF_W-1:0] split_sum(input logic [GAIN_HALF_W-1:0] a,
                                                       input logic [GAIN_HALF_W-1:0] b);
    logic [  GAIN_LOWER_W:0] lower;
    logic [GAIN_UPPER_W-1:0] upper_plain;
    // The low bit of the carried sum only brings the carry in
    // verilator lint_off UNUSEDSIGNAL
    logic [  GAIN_UPPER_W:0] upper_carried;
    // verilator lint_on UNUSEDSIGNAL
    lower = {1'b0, a[GAIN_LOWER_W-1:0]} + {1'b0, b[GAIN_LOWER_W-1:0]};
    upper_plain = a[GAIN_HALF_W-1-:GAIN_UPPER_W] + b[GAIN_HALF_W-1-:GAIN_UPPER_W];
    upper_carried = {a[GAIN_HALF_W-1-:GAIN_UPPER_W], 1'b1} + {b[GAIN_HALF_W-1-:GAIN_UPPER_W], 1'b1};
    return {
      lower[GAIN_LOWER_W] ? upper_carried[GAIN_UPPER_W:1] : upper_plain, lower[GAIN_LOWER_W-1:0]
    };
  endfunction

  // Sum of the four digit products of a gain half, each at its digit's weight
  // Two carry-save steps take the four words to two, so one split sum remains.
  function automatic logic [GAIN_HALF_W-1:0] half_sum(
      input gain_part_t [DIGITS_PER_HALF-1:0] parts);
    logic [GAIN_HALF_W-1:0] term[DIGITS_PER_HALF];
    logic [GAIN_HALF_W-1:0] sum_first;
    logic [GAIN_HALF_W-1:0] carry_first;
    logic [GAIN_HALF_W-1:0] sum_second;
    logic [GAIN_HALF_W-1:0] carry_second;
    for (int d = 0; d < DIGITS_PER_HALF; d++) begin
      term[d] = GAIN_HALF_W'(parts[d]) << (d * DIGIT_W);
    end
    sum_first = term[0] ^ term[1] ^ term[2];
    carry_first = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum_second = sum_first ^ carry_first ^ term[3];
    carry_second = ((sum_first & carry_first) | (sum_first & term[3]) | (carry_first & term[3]))
        << 1;
    return split_sum(sum_second, carry_second);
  endfunction

  logic signed [ERROR_W-1:0] error_r;
  logic signed [TRIPLE_W-1:0] triple_r;
  logic [GAIN_W-1:0] kp_r;
  logic [GAIN_W-1:0] ki_r;
  gain_part_t [DIGITS-1:0] kp_part_r;
  gain_part_t [DIGITS-1:0] ki_part_r;
  gain_half_t [1:0] kp_half_r;
  gain_half_t [1:0] ki_half_r;
  logic signed [PROPORTIONAL_W-1:0] proportional_r;
  logic signed [INCREMENT_FULL_W-1:0] increment_r;
  // The fraction bits of the products are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  logic signed [GAIN_PRODUCT_W-1:0] kp_product;
  logic signed [GAIN_PRODUCT_W-1:0] ki_product;
  // verilator lint_on UNUSEDSIGNAL

  // Finish Kp x e and Ki x e, the lower half's eight low bits passing straight through
  assign kp_product = {
    split_sum(GAIN_HALF_W'($signed(kp_half_r[0]) >>> HALF_W), kp_half_r[1]),
    kp_half_r[0][HALF_W-1:0]
  };
  assign ki_product = {
    split_sum(GAIN_HALF_W'($signed(ki_half_r[0]) >>> HALF_W), ki_half_r[1]),
    ki_half_r[0][HALF_W-1:0]
  };

  // Triple the error, take each 2-bit digit of the gains, sum each gain byte, then the bytes
  // The error's multiples by a digit are selected, so no add remains in the digit stage.
  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      error_r <= i_error;
      triple_r <= TRIPLE_W'(i_error) + (TRIPLE_W'(i_error) <<< 1);
      kp_r <= i_kp;
      ki_r <= i_ki;
      for (int d = 0; d < DIGITS; d++) begin
        kp_part_r[d] <= digit_product(error_r, triple_r, kp_r[d*DIGIT_W+:DIGIT_W]);
        ki_part_r[d] <= digit_product(error_r, triple_r, ki_r[d*DIGIT_W+:DIGIT_W]);
      end
      for (int half = 0; half < 2; half++) begin
        kp_half_r[half] <= half_sum(kp_part_r[half*DIGITS_PER_HALF+:DIGITS_PER_HALF]);
        ki_half_r[half] <= half_sum(ki_part_r[half*DIGITS_PER_HALF+:DIGITS_PER_HALF]);
      end
      proportional_r <= kp_product[GAIN_PRODUCT_W-1:GAIN_FRAC];
      increment_r <= ki_product[GAIN_PRODUCT_W-1:GAIN_FRAC-INTEGRAL_FRAC];
    end
  end

  assign o_proportional = proportional_r;
  assign o_increment = increment_r;

`ifndef SYNTHESIS
  // No unknown operand
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_stall |-> !$isunknown(
      {i_error, i_kp, i_ki}
  ));
`endif

endmodule
