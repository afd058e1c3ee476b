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

    // Running data total d and the two amounts it may grow by, each sum as x + K - 1
    input logic [  TOP_W-1:0] i_top_data,
    input logic [  TOP_W-1:0] i_top_want,
    input logic [  TOP_W-1:0] i_top_keep,
    input logic [ UNIT_W-1:0] i_want,
    input logic [ UNIT_W-1:0] i_keep,
    input logic               i_fec,
    input logic [SHIFT_W-1:0] i_shift,

    // The cost of the want one clock cycle earlier, unregistered
    output logic [COST_FIG_W-1:0] o_cost_want_next,

    // Results, two enabled clock cycles later
    output logic [    ROOM_W-1:0] o_room,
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

  // First stage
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

  // Second stage
  logic [BLOCK_W-1:0] block_r;
  logic [TOP_W-1:0] data_end;
  logic [ROOM_W-1:0] room;
  logic [EXTRA_W-1:0] extra_want;
  logic [EXTRA_W-1:0] extra_keep;
  logic [COST_FIG_W-1:0] cost_want;
  logic [ROOM_W-1:0] room_r;
  logic [COST_FIG_W-1:0] cost_want_r;
  logic [COST_FIG_W-1:0] cost_keep_r;
  logic [COST_FIG_W-1:0] cost_first_r;

  // Take the rate shift only in the variant that has rates
  assign shift = (VARIANT == VARIANT_50G) ? i_shift : '0;

  // Count the codewords that each total opens, ceil(x / K) = floor((x + K - 1) / K)
  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_data (
      .i_value   (i_top_data),
      .i_shift   (shift),
      .o_quotient(count_data)
  );

  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_want (
      .i_value   (i_top_want),
      .i_shift   (shift),
      .o_quotient(count_want)
  );

  cq_codeword_div #(
      .DIVISOR(DATA_BASE),
      .IN_W   (TOP_W),
      .OUT_W  (CODEWORDS_W)
  ) u_count_keep (
      .i_value   (i_top_keep),
      .i_shift   (shift),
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
  assign extra_want = (EXTRA_W'(count_want_r - count_data_r) * EXTRA_W'(PARITY_BASE)) << shift_r;
  assign extra_keep = (EXTRA_W'(count_keep_r - count_data_r) * EXTRA_W'(PARITY_BASE)) << shift_r;

  assign cost_want = COST_FIG_W'(want_r) + (fec_r ? extra_want : '0);

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      room_r <= fec_r ? room : '0;
      cost_want_r <= cost_want;
      cost_keep_r <= COST_FIG_W'(keep_r) + (fec_r ? extra_keep : '0);
      cost_first_r <= COST_FIG_W'(1)
          + ((fec_r && room == '0) ? COST_FIG_W'(PARITY_BASE) << shift_r : '0);
    end
  end

  assign o_cost_want_next = cost_want;
  assign o_room = room_r;
  assign o_cost_want = cost_want_r;
  assign o_cost_keep = cost_keep_r;
  assign o_cost_first = cost_first_r;

`ifndef SYNTHESIS
  // The open codeword never holds a whole codeword of room
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && fec_r |-> room < ROOM_W'(block_r));
`endif

endmodule
