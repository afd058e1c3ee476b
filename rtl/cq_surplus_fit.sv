// Surplus fit of a large shortfall

module cq_surplus_fit
  import cq_pkg::*;
#(
    parameter  int VARIANT = VARIANT_XGS,
    localparam int ROOM_W  = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // The decision stage's shortfall, taken in every clock cycle without a fit: the capacity left
    // above the open codeword with and without the ONU's charge, and which of them applies
    input logic                           i_start,
    input logic                           i_form,
    input logic [        1:0][UNIT_W-1:0] i_excess,
    input logic [ ROOM_W-1:0]             i_room,
    input logic [SHIFT_W-1:0]             i_shift,

    // Fit under way, and its grant and the capacity after it in its last clock cycle
    output logic              o_fitting,
    output logic              o_done,
    output logic [UNIT_W-1:0] o_given,
    output logic [UNIT_W-1:0] o_capacity
);

  localparam int FIT_LATENCY = 4;
  localparam int HALF_W = UNIT_W / 2;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int WORD_BASE = DATA_BASE + PARITY_BASE;
  localparam int REST_W = ROOM_W + 3;

  if (WORD_BASE > (1 << HALF_W) || WORD_BASE >= (1 << ROOM_W)) begin : g_width_check
    $error("cq_surplus_fit widths do not hold a codeword");
  end

  // Steps
  logic [2:0] count_r;
  logic [UNIT_W-1:0] excess;
  logic [UNIT_W-1:0] excess_r;
  logic [UNIT_W-1:0] scaled_r;
  logic [ROOM_W-1:0] room_r;
  logic [SHIFT_W-1:0] shift_r;

  // Division in two steps, of the high half of the scaled excess and then of what it leaves with
  // the low half
  logic [UNIT_W-1:0] high_blocks;
  logic [HALF_W-1:0] high_rest;
  logic [UNIT_W-1:0] high_blocks_r;
  logic [HALF_W-1:0] high_rest_r;
  logic [HALF_W:0] low_value;
  logic [HALF_W:0] low_blocks;
  logic [HALF_W:0] low_value_r;
  logic [HALF_W:0] low_blocks_r;
  logic [HALF_W-1:0] remainder;
  logic [UNIT_W-1:0] blocks;
  logic [REST_W-1:0] rest_r;
  logic [UNIT_W-1:0] data_r;
  logic [ROOM_W-1:0] parity;

  assign o_fitting = count_r != '0;
  assign o_done = count_r == 3'(FIT_LATENCY);

  // Count the steps from the decision of the large shortfall on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (o_done) begin
      count_r <= '0;
    end else if (i_start || o_fitting) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Keep the shortfall of the decision stage until a fit starts from it
  assign excess = i_excess[i_form];

  always_ff @(posedge i_clk) begin
    if (!o_fitting) begin
      excess_r <= excess;
      scaled_r <= excess >> i_shift;
      room_r   <= i_room;
      shift_r  <= i_shift;
    end
  end

  // Divide the excess by K + P, the whole codewords that fit in it
  // FIT(R) = b x K + max(R - b x (K + P) - P, 0) with b = floor(R / (K + P)). With R >> s as
  // h x 2^8 + l, the first step divides h x 2^8 and leaves a rest below K + P, the second divides
  // that rest plus l, and each quotient is a short product. The rest R - b x (K + P) is the
  // second step's remainder with the low s bits of R below it.
  cq_codeword_div #(
      .DIVISOR(WORD_BASE),
      .IN_W   (UNIT_W)
  ) u_high_div (
      .i_value   ({scaled_r[UNIT_W-1:HALF_W], HALF_W'(0)}),
      .o_quotient(high_blocks)
  );

  assign high_rest = HALF_W'(-(high_blocks * UNIT_W'(WORD_BASE)));
  assign low_value = (HALF_W + 1)'(high_rest_r) + (HALF_W + 1)'(scaled_r[HALF_W-1:0]);

  cq_codeword_div #(
      .DIVISOR(WORD_BASE),
      .IN_W   (HALF_W + 1)
  ) u_low_div (
      .i_value   (low_value),
      .o_quotient(low_blocks)
  );

  // Take the remainder and the whole codewords a step after the second quotient
  assign remainder = HALF_W'(low_value_r - low_blocks_r * (HALF_W + 1)'(WORD_BASE));
  assign blocks = high_blocks_r + UNIT_W'(low_blocks_r);

  always_ff @(posedge i_clk) begin
    if (count_r == 3'd1) begin
      high_blocks_r <= high_blocks;
      high_rest_r   <= high_rest;
    end
    if (count_r == 3'd2) begin
      low_value_r  <= low_value;
      low_blocks_r <= low_blocks;
    end
    if (count_r == 3'd3) begin
      rest_r <= (REST_W'(remainder) << shift_r) | REST_W'(excess_r & ~(UNIT_W'('1) << shift_r));
      data_r <= (blocks * UNIT_W'(DATA_BASE)) << shift_r;
    end
  end

  // Give the room, the data of the whole codewords and the data of the rest past its parity
  assign parity = ROOM_W'(PARITY_BASE) << shift_r;
  assign o_given = UNIT_W'(room_r) + data_r
      + ((rest_r > REST_W'(parity)) ? UNIT_W'(rest_r - REST_W'(parity)) : '0);
  assign o_capacity = (rest_r > REST_W'(parity)) ? '0 : UNIT_W'(rest_r);

`ifndef SYNTHESIS
  // The rest is what the whole codewords leave of the excess, and less than one codeword
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> rest_r < REST_W'(WORD_BASE << shift_r)
      && UNIT_W'(rest_r) == excess_r - ((blocks * UNIT_W'(WORD_BASE)) << shift_r));

  // A fit takes its steps without a break and leaves at most the parity of a codeword
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_fitting);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |=> o_fitting [* FIT_LATENCY] ##1 !o_fitting);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_capacity <= UNIT_W'(parity));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));
`endif

endmodule
