// Descriptor queue and allocation accounting

module cq_burst_acct
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ID_W = 14
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_init_done,
    input  logic                                           i_desc_valid,
    input  logic           [        ID_W-1:0]              i_desc_alloc_id,
    input  logic           [      UNIT_W-1:0]              i_desc_length,
    input  logic                                           i_desc_idle,
    input  logic                                           i_desc_header_error,
    input  logic                                           i_desc_burst_start,
    input  logic           [   PROFILE_W-1:0]              i_desc_profile,
    input  logic                                           i_desc_burst_end,
    input  logic                                           i_desc_lost,
    input  logic           [NUM_PROFILES-1:0][SHIFT_W-1:0] i_profile_shift,
    output logic                                           o_lookup_valid,
    output logic           [        ID_W-1:0]              o_lookup_alloc_id,
    input  logic                                           i_lookup_ready,
    input  logic                                           i_lookup_valid,
    input  logic                                           i_lookup_found,
    input  logic           [     LOCAL_W-1:0]              i_lookup_index,
    output logic                                           o_update_valid,
    output cq_obs_update_t                                 o_update,
    input  logic                                           i_update_ready,
    output logic                                           o_overflow_sticky,
    input  logic                                           i_overflow_clear,
    output logic                                           o_fifo_overflow,
    output logic                                           o_unmapped,
    output logic                                           o_header_error,
    output logic                                           o_lost_burst
);

  // Allocations opened and not yet sent, which bounds both pairing queues
  localparam int PENDING_LIMIT = 4;
  localparam int PENDING_W = $clog2(PENDING_LIMIT + 1);
  localparam logic [PENDING_W-1:0] PENDING_FULL = PENDING_W'(PENDING_LIMIT);
  localparam logic [UNIT_W-1:0] UNIT_MAX = '1;

  // One queued descriptor
  typedef struct packed {
    logic [ID_W-1:0]      alloc_id;
    logic [UNIT_W-1:0]    length;
    logic                 idle;
    logic                 header_error;
    logic                 burst_start;
    logic [PROFILE_W-1:0] profile;
    logic                 burst_end;
    logic                 lost;
    logic                 overflow_mark;
    logic                 same_id;
  } descriptor_t;

  localparam int DESCRIPTOR_W = $bits(descriptor_t);

  // One closed allocation
  typedef struct packed {
    logic [UNIT_W-1:0] data_units;
    logic [UNIT_W-1:0] idle_units;
    logic              invalid;
  } closed_t;

  localparam int CLOSED_W = $bits(closed_t);

  // One lookup answer
  typedef struct packed {
    logic               found;
    logic [LOCAL_W-1:0] index;
  } answer_t;

  localparam int ANSWER_W = $bits(answer_t);

  // Words to quanta at a rate shift, rounded up
  function automatic logic [UNIT_W-1:0] words_to_quanta(input logic [UNIT_W-1:0] words,
                                                        input logic [SHIFT_W-1:0] shift);
    case (shift)
      2'd0: return UNIT_W'(({2'b00, words} + (UNIT_W + 2)'(3)) >> 2);
      2'd1: return UNIT_W'(({1'b0, words} + (UNIT_W + 1)'(1)) >> 1);
      default: return words;
    endcase
  endfunction

  // Descriptor queue
  descriptor_t queue_in;
  descriptor_t head;
  logic [DESCRIPTOR_W-1:0] head_bits;
  logic queue_full;
  // The queue depth is only watched through full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic [$clog2(PENDING_LIMIT+1)-1:0] closed_count;
  logic [$clog2(PENDING_LIMIT+1)-1:0] answer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_empty;
  logic queue_push;
  logic queue_pop;
  logic drop;
  logic drop_pending_r;
  logic overflow_sticky_r;
  logic [ID_W-1:0] last_id_r;

  // Open allocation
  logic open_r;
  logic head_opens;
  logic close_previous;
  logic take;
  logic open_new;
  logic close_own;
  logic [UNIT_W-1:0] counted_data;
  logic [UNIT_W-1:0] counted_idle;

  // Step of the open allocation's sums, a clock cycle behind the head
  logic step_take_r;
  logic step_close_previous_r;
  logic step_close_own_r;
  logic step_continue_r;
  logic [UNIT_W-1:0] step_data_r;
  logic [UNIT_W-1:0] step_idle_r;
  logic step_invalid_r;
  closed_t open_sum_r;
  closed_t step_sum;
  logic [UNIT_W:0] data_wide;
  logic [UNIT_W:0] idle_wide;

  // Burst profile and the closing allocation's rate
  logic [PROFILE_W-1:0] burst_profile_r;
  logic [PROFILE_W-1:0] head_profile;
  logic [PROFILE_W-1:0] closing_profile;
  // Only the 25G/50G variant converts at a rate
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHIFT_W-1:0] closing_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  closed_t closing;
  logic closing_push;

  // Lookup and pairing
  logic [PENDING_W-1:0] pending_r;
  logic lookup_valid_r;
  logic lookup_held;
  logic [ID_W-1:0] lookup_id_r;
  logic closed_push;
  closed_t closed_in;
  closed_t closed_head;
  logic [CLOSED_W-1:0] closed_head_bits;
  logic closed_full;
  logic closed_empty;
  answer_t answer_in;
  answer_t answer_head;
  logic [ANSWER_W-1:0] answer_head_bits;
  logic answer_full;
  logic answer_empty;
  logic pair_ready;
  logic pair_pop;

  // Event pulses
  logic fifo_overflow_r;
  logic unmapped_r;
  logic header_error_r;
  logic lost_burst_r;

  // Queue descriptors after the init sweep
  assign queue_push = i_desc_valid & i_init_done;
  assign drop = queue_push & queue_full;

  assign queue_in = '{
          alloc_id: i_desc_alloc_id,
          length: i_desc_length,
          idle: i_desc_idle,
          header_error: i_desc_header_error,
          burst_start: i_desc_burst_start,
          profile: i_desc_profile,
          burst_end: i_desc_burst_end,
          lost: i_desc_lost,
          overflow_mark: drop_pending_r,
          same_id: i_desc_alloc_id == last_id_r
      };

  cq_fifo #(
      .WIDTH(DESCRIPTOR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_in),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (head_bits),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign head = descriptor_t'(head_bits);

  // Keep the allocation of the last queued descriptor
  // The queue keeps the order, so the descriptor ahead of the head is the one that left the open
  // allocation, and the head compares its allocation on the way in rather than at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_id_r <= '0;
    end else if (queue_push && !queue_full) begin
      last_id_r <= i_desc_alloc_id;
    end
  end

  // Remember a drop for the next accepted descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= 1'b0;
      overflow_sticky_r <= 1'b0;
    end else begin
      if (drop) begin
        drop_pending_r <= 1'b1;
      end else if (queue_push) begin
        drop_pending_r <= 1'b0;
      end
      if (drop) begin
        overflow_sticky_r <= 1'b1;
      end else if (i_overflow_clear) begin
        overflow_sticky_r <= 1'b0;
      end
    end
  end

  assign o_overflow_sticky = overflow_sticky_r;

  // Step the head descriptor
  // A descriptor that opens an allocation while another is open first closes the old one in a
  // clock cycle of its own and stays at the head, so every clock cycle closes at most one.
  // A new allocation also waits while the lookup of the last one is held at the shared port.
  assign head_opens = ~open_r | ~head.same_id | head.burst_start;
  assign close_previous = ~queue_empty & open_r & head_opens;
  assign lookup_held = lookup_valid_r & ~i_lookup_ready;
  assign take = ~queue_empty & ~close_previous &
      (open_r | ((pending_r != PENDING_FULL) & ~lookup_held));
  assign open_new = take & ~open_r;
  assign close_own = take & (head.burst_end | head.lost);
  assign queue_pop = take;

  // Count the head descriptor's units
  always_comb begin
    counted_data = '0;
    counted_idle = '0;
    if (!head.header_error && !head.lost) begin
      if (head.idle) begin
        counted_idle = head.length;
      end else begin
        counted_data = head.length;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (close_previous) begin
      open_r <= 1'b0;
    end else if (take) begin
      open_r <= ~close_own;
    end
  end

  // Register the step of the sums
  // The head comes through the queue's read mux, which with the sums' adders did not fit one
  // clock cycle, so the sums follow the head's steps one clock cycle later, in the same order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_take_r <= 1'b0;
      step_close_previous_r <= 1'b0;
    end else begin
      step_take_r <= take;
      step_close_previous_r <= close_previous;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      step_close_own_r <= close_own;
      step_continue_r <= open_r;
      step_data_r <= counted_data;
      step_idle_r <= counted_idle;
      step_invalid_r <= head.header_error | head.lost | head.overflow_mark;
    end
  end

  // Add the step's units to the open allocation, or start it
  always_comb begin
    if (step_continue_r) begin
      data_wide = {1'b0, open_sum_r.data_units} + {1'b0, step_data_r};
      idle_wide = {1'b0, open_sum_r.idle_units} + {1'b0, step_idle_r};
      step_sum.invalid = open_sum_r.invalid;
    end else begin
      data_wide = {1'b0, step_data_r};
      idle_wide = {1'b0, step_idle_r};
      step_sum.invalid = 1'b0;
    end
    step_sum.data_units = data_wide[UNIT_W] ? UNIT_MAX : data_wide[UNIT_W-1:0];
    step_sum.idle_units = idle_wide[UNIT_W] ? UNIT_MAX : idle_wide[UNIT_W-1:0];
    step_sum.invalid = step_sum.invalid | step_invalid_r;
  end

  always_ff @(posedge i_clk) begin
    if (step_take_r) begin
      open_sum_r <= step_sum;
    end
  end

  // Keep the profile of the burst
  // Only a burst start changes it, and a burst start always opens an allocation, so the open
  // allocation's profile is the burst's.
  assign head_profile = head.burst_start ? head.profile : burst_profile_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_profile_r <= '0;
    end else if (take && head.burst_start) begin
      burst_profile_r <= head.profile;
    end
  end

  // Issue one lookup per allocation, held until the port takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else if (open_new) begin
      lookup_valid_r <= 1'b1;
    end else if (i_lookup_ready) begin
      lookup_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_new) begin
      lookup_id_r <= head.alloc_id;
    end
  end

  assign o_lookup_valid = lookup_valid_r;
  assign o_lookup_alloc_id = lookup_id_r;

  // Queue closed allocations and lookup answers in allocation order
  assign closing_push = step_close_previous_r | (step_take_r & step_close_own_r);
  assign closing = step_close_previous_r ? open_sum_r : step_sum;
  assign closing_profile = close_previous ? burst_profile_r : head_profile;
  assign closing_shift = i_profile_shift[closing_profile];

  // Convert the closing sums from words to quanta at the profile's rate
  // The conversion's carry chain does not fit behind the sums' adders in one clock cycle, so
  // the sums and the rate looked up at the close are registered and converted in the next one.
  if (VARIANT == VARIANT_50G) begin : g_quanta
    logic [SHIFT_W-1:0] step_shift_r;
    logic closing_push_r;
    closed_t converting;
    logic [SHIFT_W-1:0] converting_shift;

    always_ff @(posedge i_clk) begin
      if (close_previous || close_own) begin
        step_shift_r <= closing_shift;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        closing_push_r <= 1'b0;
      end else begin
        closing_push_r <= closing_push;
      end
    end

    always_ff @(posedge i_clk) begin
      if (closing_push) begin
        converting <= closing;
        converting_shift <= step_shift_r;
      end
    end

    assign closed_push = closing_push_r;

    always_comb begin
      closed_in = converting;
      closed_in.data_units = words_to_quanta(converting.data_units, converting_shift);
      closed_in.idle_units = words_to_quanta(converting.idle_units, converting_shift);
    end
  end else begin : g_units
    assign closed_push = closing_push;
    assign closed_in   = closing;
  end

  cq_fifo #(
      .WIDTH(CLOSED_W),
      .DEPTH(PENDING_LIMIT)
  ) u_closed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (closed_push),
      .i_data (closed_in),
      .o_full (closed_full),
      .i_pop  (pair_pop),
      .o_data (closed_head_bits),
      .o_empty(closed_empty),
      .o_count(closed_count)
  );

  assign closed_head = closed_t'(closed_head_bits);
  assign answer_in   = '{found: i_lookup_found, index: i_lookup_index};

  cq_fifo #(
      .WIDTH(ANSWER_W),
      .DEPTH(PENDING_LIMIT)
  ) u_answer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_lookup_valid),
      .i_data (answer_in),
      .o_full (answer_full),
      .i_pop  (pair_pop),
      .o_data (answer_head_bits),
      .o_empty(answer_empty),
      .o_count(answer_count)
  );

  assign answer_head = answer_t'(answer_head_bits);

  // Send mapped allocations and count the others
  assign pair_ready = ~closed_empty & ~answer_empty;
  assign o_update_valid = pair_ready & answer_head.found;
  assign pair_pop = pair_ready & (~answer_head.found | i_update_ready);

  assign o_update = '{
          index: answer_head.index,
          data_units: closed_head.data_units,
          idle_units: closed_head.idle_units,
          invalid: closed_head.invalid
      };

  // Credit the allocations in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (open_new && !pair_pop) begin
      pending_r <= pending_r + 1'b1;
    end else if (pair_pop && !open_new) begin
      pending_r <= pending_r - 1'b1;
    end
  end

  // Register the event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_overflow_r <= 1'b0;
      unmapped_r <= 1'b0;
      header_error_r <= 1'b0;
      lost_burst_r <= 1'b0;
    end else begin
      fifo_overflow_r <= drop;
      unmapped_r <= pair_pop & ~answer_head.found;
      header_error_r <= take & head.header_error;
      lost_burst_r <= take & head.lost;
    end
  end

  assign o_fifo_overflow = fifo_overflow_r;
  assign o_unmapped = unmapped_r;
  assign o_header_error = header_error_r;
  assign o_lost_burst = lost_burst_r;

`ifndef SYNTHESIS
  // A step of the sums is a take or a close of the previous allocation, never both
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(step_take_r && step_close_previous_r));

  // Pairing queues never overflow
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_push |-> !closed_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> !answer_full);

  // Every answer follows a lookup
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> pending_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid && i_lookup_ready |-> ##MAP_LOOKUP_LATENCY i_lookup_valid);

  // Lookup held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid && !i_lookup_ready |=> o_lookup_valid && $stable(
      o_lookup_alloc_id
  ));

  // Update held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_update_valid && !i_update_ready |=> o_update_valid && $stable(
      o_update
  ));

  // Credits within the limit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PENDING_FULL);

  // An allocation closes at a rate of the variant and converts to the rounded-up quanta
  if (VARIANT == VARIANT_50G) begin : g_quanta_check
    logic [UNIT_W+1:0] data_back;
    logic [UNIT_W+1:0] idle_back;
    logic [1:0] shift_down;

    assign shift_down = 2'd2 - g_quanta.converting_shift;
    assign data_back  = (UNIT_W + 2)'(closed_in.data_units) << shift_down;
    assign idle_back  = (UNIT_W + 2)'(closed_in.idle_units) << shift_down;

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed_push |-> int'(g_quanta.converting_shift) <= rate_shift_max(
        VARIANT
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed_push |-> data_back >= (UNIT_W + 2)'(g_quanta.converting.data_units)
        && data_back < (UNIT_W + 2)'(g_quanta.converting.data_units)
        + ((UNIT_W + 2)'(1) << shift_down));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed_push |-> idle_back >= (UNIT_W + 2)'(g_quanta.converting.idle_units)
        && idle_back < (UNIT_W + 2)'(g_quanta.converting.idle_units)
        + ((UNIT_W + 2)'(1) << shift_down));
  end else begin : g_units_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_push |-> closed_in == closing);
  end

  // An allocation keeps its burst's profile
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !head.burst_start |=> $stable(
      burst_profile_r
  ));
`endif

endmodule
