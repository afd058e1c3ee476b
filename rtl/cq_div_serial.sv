// Serial restoring divider

module cq_div_serial #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 16,
    parameter int QUO_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [QUO_W-1:0] o_quotient
);

  localparam int WIDE_W = (NUM_W > QUO_W + DEN_W ? NUM_W : QUO_W + DEN_W) + 1;
  localparam int STEP_W = $clog2(QUO_W);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(QUO_W - 1);

  logic [WIDE_W-1:0] num_wide;
  logic start_accepted;
  logic busy_r;
  logic done_r;
  logic [STEP_W-1:0] step_r;
  logic [DEN_W-1:0] den_r;
  logic [DEN_W-1:0] remainder_r;
  logic [DEN_W-1:0] remainder_nxt;
  logic [QUO_W-1:0] shift_r;
  logic [QUO_W-1:0] shift_nxt;
  logic excess_r;
  logic overflow_r;
  logic overflow_nxt;
  logic [DEN_W:0] partial;
  logic [DEN_W+1:0] difference;
  logic fits;

  if (QUO_W < 2) begin : g_width_check
    $error("cq_div_serial needs QUO_W of at least 2");
  end

  assign num_wide = WIDE_W'(i_num);
  assign start_accepted = i_start & ~busy_r;

  // Trial subtract of one step
  assign partial = {remainder_r, shift_r[QUO_W-1]};
  assign difference = {1'b0, partial} - {2'b00, den_r};
  assign fits = ~difference[DEN_W+1];
  assign remainder_nxt = fits ? difference[DEN_W-1:0] : partial[DEN_W-1:0];

  // Detect a quotient too wide on the first step
  always_comb begin
    overflow_nxt = overflow_r;
    if (step_r == '0) begin
      overflow_nxt = (den_r == '0) | excess_r | (remainder_r >= den_r);
    end
  end

  // Shift in one quotient bit, all ones on overflow
  assign shift_nxt = {shift_r[QUO_W-2:0], fits | overflow_nxt};

  // Sequence the steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (start_accepted) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == LAST_STEP) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Load the operands or run one step
  always_ff @(posedge i_clk) begin
    if (start_accepted) begin
      den_r <= i_den;
      remainder_r <= num_wide[QUO_W+:DEN_W];
      shift_r <= num_wide[QUO_W-1:0];
      excess_r <= |num_wide[WIDE_W-1:QUO_W+DEN_W];
    end else if (busy_r) begin
      remainder_r <= remainder_nxt;
      shift_r <= shift_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = shift_r;

`ifndef SYNTHESIS
  // Start only while idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  // Done is a single pulse after the last step
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##QUO_W o_busy ##1 o_done);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));
`endif

endmodule
