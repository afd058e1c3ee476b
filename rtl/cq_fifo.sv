// First-word-fall-through flop FIFO

module cq_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int POINTER_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] mem_view[2**POINTER_W];
  logic [POINTER_W-1:0] write_pointer_r;
  logic [POINTER_W-1:0] write_pointer_nxt;
  logic [POINTER_W-1:0] read_pointer_r;
  logic [POINTER_W-1:0] read_pointer_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push_accepted;
  logic pop_accepted;

  if (DEPTH < 2) begin : g_depth_check
    $error("cq_fifo needs DEPTH of at least 2");
  end

  // Accept a push only while not full
  assign push_accepted = i_push & ~o_full;
  assign pop_accepted  = i_pop & ~o_empty;

  // Advance the pointers with wrap
  always_comb begin
    write_pointer_nxt = write_pointer_r;
    read_pointer_nxt = read_pointer_r;
    count_nxt = count_r;
    if (push_accepted) begin
      write_pointer_nxt = write_pointer_r == LAST ? '0 : write_pointer_r + 1'b1;
    end
    if (pop_accepted) begin
      read_pointer_nxt = read_pointer_r == LAST ? '0 : read_pointer_r + 1'b1;
    end
    if (push_accepted & ~pop_accepted) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_accepted & ~push_accepted) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      count_r <= '0;
    end else begin
      write_pointer_r <= write_pointer_nxt;
      read_pointer_r <= read_pointer_nxt;
      count_r <= count_nxt;
    end
  end

  // Store pushed words
  always_ff @(posedge i_clk) begin
    if (push_accepted) begin
      mem[write_pointer_r] <= i_data;
    end
  end

  // Pad the read view to a power of two, so a read past the end gives zero
  for (genvar i = 0; i < 2 ** POINTER_W; i++) begin : g_view
    if (i < DEPTH) begin : g_entry
      assign mem_view[i] = mem[i];
    end else begin : g_pad
      assign mem_view[i] = '0;
    end
  end

  assign o_data  = mem_view[read_pointer_r];
  assign o_full  = count_r == FULL_COUNT;
  assign o_empty = count_r == '0;
  assign o_count = count_r;

`ifndef SYNTHESIS
  // Pop only when not empty
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  // Pointers consistent with the count
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_empty | o_full) |-> write_pointer_r == read_pointer_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_empty & !o_full) |-> write_pointer_r != read_pointer_r);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));
`endif

endmodule
