// FEC charge calculator

module cq_charge_calc
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    localparam int TOP_W = UNIT_W + 2,
    localparam int COST_FIG_W = UNIT_W + 1,
    localparam int ROOM_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_clear,

    // Running data total d and the two amounts it may grow by, each sum as x + K - 1: the sum of d
    // as it is, and all three shifted right by the rate shift for the quotients
    input logic [  TOP_W-1:0] i_top_data,
    input logic [  TOP_W-1:0] i_scaled_data,
    input logic [  TOP_W-1:0] i_scaled_want,
    input logic [  TOP_W-1:0] i_scaled_keep,
    input logic [ UNIT_W-1:0] i_want,
    input logic [ UNIT_W-1:0] i_keep,
    input logic               i_fec,
    input logic [SHIFT_W-1:0] i_shift,

    // Results, two enabled clock cycles later: the room left in the open codeword, that room with a
    // codeword's parity and one unit more, and with a whole codeword, the costs and the cost of
    // one unit. A clock cycle after i_clear they are all zero, so a user may OR two calculators'.
    output logic [    ROOM_W-1:0] o_room,
    output logic [      ROOM_W:0] o_room_pad,
    output logic [      ROOM_W:0] o_room_big,
    output logic [COST_FIG_W-1:0] o_cost_want,
    output logic [COST_FIG_W-1:0] o_cost_keep,
    output logic [COST_FIG_W-1:0] o_cost_first
);

  localparam int CODEWORDS_W = TOP_W - 5;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int BLOCK_W = $clog2((DATA_BASE << rate_shift_max(VARIANT)) + 1);
  localparam int EXTRA_W = COST_FIG_W;

  if (ROOM_W < BLOCK_W || DATA_BASE < 32) begin : g_width_check
    $error("cq_charge_calc widths do not hold a codeword");
  end

  // First stage, the quotients alone
  logic [SHIFT_W-1:0] shift;
  logic [CODEWORDS_W-1:0] count_data;
  logic [CODEWORDS_W-1:0] count_want;
  logic [CODEWORDS_W-1:0] count_keep;
  logic [CODEWORDS_W-1:0] count_data_r;
  logic [CODEWORDS_W-1:0] count_want_r;
  logic [CODEWORDS_W-1:0] count_keep_r;
  logic [TOP_W-1:0] top_data_r;
  logic [UNIT_W-1:0] want_r;
  logic [UNIT_W-1:0] keep_r;
  logic fec_r;
  logic [SHIFT_W-1:0] shift_r;

  // Second stage, the products by K and P
  logic [BLOCK_W-1:0] block_r;
  logic [TOP_W-1:0] data_end;
  logic [ROOM_W-1:0] room;
  logic [ROOM_W:0] parity;
  logic [ROOM_W:0] room_pad;
  logic [ROOM_W:0] room_big;
  logic [EXTRA_W-1:0] extra_want;
  logic [EXTRA_W-1:0] extra_keep;
  logic [ROOM_W-1:0] room_r;
  logic [ROOM_W:0] room_pad_r;
  logic [ROOM_W:0] room_big_r;
  logic [COST_FIG_W-1:0] cost_want_r;
  logic [COST_FIG_W-1:0] cost_keep_r;
  logic [COST_FIG_W-1:0] cost_first_r;

  // Take the rate shift only in the variant that has rates
  assign shift = (VARIANT == VARIANT_50G) ? i_shift : '0;

  // Count the codewords that each total opens, ceil(x / K) = floor((x + K - 1) / K)
  // The sums come shifted right by the rate shift, so each count is a multiply by a constant.
  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_data (
      .i_value   (i_scaled_data),
      .o_quotient(count_data)
  );

  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_want (
      .i_value   (i_scaled_want),
      .o_quotient(count_want)
  );

  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_keep (
      .i_value   (i_scaled_keep),
      .o_quotient(count_keep)
  );

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      count_data_r <= count_data;
      count_want_r <= count_want;
      count_keep_r <= count_keep;
      top_data_r <= i_top_data;
      want_r <= i_want;
      keep_r <= i_keep;
      fec_r <= i_fec;
      shift_r <= shift;
    end
  end

  // Find the room left in the open codeword and the parity of the codewords each amount opens
  // The room is K x ceil(d / K) - d, and the sum of the data total already holds K - 1.
  assign block_r = BLOCK_W'(DATA_BASE) << shift_r;
  assign data_end = (TOP_W'(count_data_r) * TOP_W'(DATA_BASE)) << shift_r;
  assign room = ROOM_W'(data_end + TOP_W'(block_r) - 1'b1 - top_data_r);
  assign parity = (ROOM_W + 1)'(PARITY_BASE) << shift_r;

  // Form the room's limits from the same sums, so they take no longer than the room
  assign room_pad = (ROOM_W + 1)'(data_end + TOP_W'(block_r) + TOP_W'(parity) - top_data_r);
  assign room_big = (ROOM_W + 1)'(data_end + (TOP_W'(block_r) << 1) + TOP_W'(parity) - 1'b1
      - top_data_r);
  assign extra_want = (EXTRA_W'(count_want_r - count_data_r) * EXTRA_W'(PARITY_BASE)) << shift_r;
  assign extra_keep = (EXTRA_W'(count_keep_r - count_data_r) * EXTRA_W'(PARITY_BASE)) << shift_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      room_r <= '0;
      room_pad_r <= '0;
      room_big_r <= '0;
      cost_want_r <= '0;
      cost_keep_r <= '0;
      cost_first_r <= '0;
    end else if (i_enable) begin
      room_r <= fec_r ? room : '0;
      room_pad_r <= fec_r ? room_pad : '0;
      room_big_r <= fec_r ? room_big : '0;
      cost_want_r <= COST_FIG_W'(want_r) + (fec_r ? extra_want : '0);
      cost_keep_r <= COST_FIG_W'(keep_r) + (fec_r ? extra_keep : '0);
      cost_first_r <= COST_FIG_W'(1)
          + ((fec_r && room == '0) ? COST_FIG_W'(PARITY_BASE) << shift_r : '0);
    end
  end

  assign o_room = room_r;
  assign o_room_pad = room_pad_r;
  assign o_room_big = room_big_r;
  assign o_cost_want = cost_want_r;
  assign o_cost_keep = cost_keep_r;
  assign o_cost_first = cost_first_r;

`ifndef SYNTHESIS
  // The open codeword never holds a whole codeword of room, and its limits are the room's
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && fec_r |-> room < ROOM_W'(block_r)
      && room_pad == (ROOM_W + 1)'(room) + parity + 1'b1
      && room_big == (ROOM_W + 1)'(room) + parity + (ROOM_W + 1)'(block_r));
`endif

endmodule
