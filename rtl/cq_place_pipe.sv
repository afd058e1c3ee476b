// Placement pass pipeline

module cq_place_pipe
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int FEED_STAGE = 3,
    localparam int ANSWER_STAGE = FEED_STAGE + PLACE_LATENCY + 1,
    localparam int WRITE_STAGE = ANSWER_STAGE + 1,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int RECORDS_W = 2,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_comp_start,

    // Issue and landed data
    input  logic                     i_freeze,
    input  logic                     i_issue,
    input  logic        [LIDX_W-1:0] i_issue_index,
    output logic                     o_consume,
    input  cq_state_t                i_state,
    // The surplus round figures end at the rounds
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_scratch_t              i_scratch,
    /* verilator lint_on UNUSEDSIGNAL */

    // Packer feed and answer
    output logic                  o_feed,
    output logic [    OIDX_W-1:0] o_feed_onu,
    output logic [    UNIT_W-1:0] o_feed_units,
    output logic [ RECORDS_W-1:0] o_feed_records,
    output logic [ALLOC_ID_W-1:0] o_feed_alloc_id,
    output logic                  o_feed_dbru,
    input  logic                  i_answer_valid,
    input  logic [    UNIT_W-1:0] i_answer_units,

    // Write-back
    output logic                   o_wb,
    output logic      [LIDX_W-1:0] o_wb_index,
    output cq_state_t              o_state,

    // Figures of the pass
    output logic [ COUNT_W-1:0] o_records_expected,
    output logic [FIGURE_W-1:0] o_dropped,
    output logic [FIGURE_W-1:0] o_fc_dropped,
    output logic [ COUNT_W-1:0] o_probes
);

  localparam int ANSWER_DEPTH = PLACE_LATENCY + 2;
  localparam int SUM_W = UNIT_W + 1;
  localparam int SPEND_W = DEFICIT_W + 1;
  localparam int DIFF_W = UNIT_W + 3;
  localparam int BACKLOG_W = UNIT_W + 2;
  localparam int PREP_STAGE = FEED_STAGE + 2;
  localparam logic [SUM_W-1:0] FRAME = SUM_W'(frame_units(VARIANT));
  localparam logic [UNIT_W-1:0] SPLIT = UNIT_W'(split_units(VARIANT));
  localparam logic [UNIT_W:0] TWO_SPLITS = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam logic [CYCLE_UNITS_W:0] CYCLE_MAX = {1'b0, {CYCLE_UNITS_W{1'b1}}};
  localparam logic signed [SPEND_W-1:0] DEFICIT_MAX = SPEND_W'((1 << (DEFICIT_W - 1)) - 1);

  // Figures carried from the feed to the answer
  typedef struct packed {
    logic                        active;
    logic                        placed;
    logic                        unserved;
    logic                        forecast;
    logic                        probe;
    logic [UNIT_W-1:0]           hi;
    logic [UNIT_W-1:0]           need;
    logic [UNIT_W-1:0]           grant;
    logic [SUM_W-1:0]            surplus;
    logic [UNIT_W-1:0]           given_be;
    logic signed [DEFICIT_W-1:0] deficit_na;
    logic signed [DEFICIT_W-1:0] deficit_be;
    cq_state_t                   state;
  } side_t;

  // Answer operands formed before the answer, p being the placed units
  typedef struct packed {
    logic signed [DIFF_W-1:0] keep_limit;     // grant - surplus, p below it leaves a carry
    logic signed [DIFF_W-1:0] be_limit;       // grant - given_be, p below it returns NA units
    logic signed [DIFF_W-1:0] carry_base;     // carry + grant - surplus
    logic signed [DIFF_W-1:0] drop_base;      // carry + grant - surplus - frame
    logic [SUM_W-1:0]         carry_dropped;  // units the carry alone drops
    logic [UNIT_W-1:0]        given_na;
    logic signed [DIFF_W-1:0] backlog_base;   // backlog + surplus need
    logic signed [DIFF_W-1:0] backlog_keep;   // backlog + surplus need + grant - surplus
  } prep_t;

  // Pipeline
  logic valid_r[1:WRITE_STAGE];
  logic [LIDX_W-1:0] index_r[1:WRITE_STAGE];
  side_t side_r[FEED_STAGE+1:ANSWER_STAGE];
  side_t side;
  side_t answer;
  prep_t prep_r[PREP_STAGE:ANSWER_STAGE];
  prep_t prep;
  prep_t answer_prep;
  side_t wb_entry_r;
  logic [UNIT_W-1:0] wb_placed_r;
  logic [UNIT_W-1:0] wb_back_na_r;
  logic [UNIT_W-1:0] wb_back_be_r;
  logic [SUM_W-1:0] wb_carry_r;
  logic [CYCLE_UNITS_W:0] wb_cycle_r;
  logic [BACKLOG_W-1:0] wb_backlog_r;
  logic answer_pop;

  // Answer queue
  logic [UNIT_W-1:0] answer_head;
  logic answer_full;
  logic answer_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is only checked through the full flag
  logic [$clog2(ANSWER_DEPTH+1)-1:0] answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shortfall split
  logic [UNIT_W-1:0] placed;
  logic signed [DIFF_W-1:0] placed_wide;
  logic [UNIT_W-1:0] shortfall;
  logic [UNIT_W-1:0] returned_be;
  logic [UNIT_W-1:0] returned_na;
  logic [UNIT_W-1:0] na_left;
  logic [SUM_W-1:0] carry_left;
  logic signed [DIFF_W-1:0] drop_left;
  logic [SUM_W-1:0] carry_sum;
  logic [CYCLE_UNITS_W:0] cycle_sum;
  logic [RECORDS_W-1:0] placed_records;
  logic [COUNT_W-1:0] expected_r;
  logic [FIGURE_W-1:0] dropped_r;
  logic [SUM_W-1:0] dropped;
  logic drop_valid_r;
  logic [SUM_W-1:0] drop_r;
  logic [BACKLOG_W-1:0] backlog_sum;
  logic [BACKLOG_W-1:0] fc_drop;
  logic fc_drop_valid_r;
  logic [BACKLOG_W-1:0] fc_drop_r;
  logic [FIGURE_W-1:0] fc_dropped_r;
  logic probe_valid_r;
  logic [COUNT_W-1:0] probes_r;

  // Return units to a deficit with saturation
  function automatic logic signed [DEFICIT_W-1:0] deficit_return(
      input logic signed [DEFICIT_W-1:0] deficit, input logic [UNIT_W-1:0] amount);
    logic signed [SPEND_W-1:0] sum;
    sum = SPEND_W'(deficit) + $signed(SPEND_W'({amount, DEFICIT_FRAC'(0)}));
    return (sum > DEFICIT_MAX) ? DEFICIT_MAX[DEFICIT_W-1:0] : sum[DEFICIT_W-1:0];
  endfunction

  // Advance the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else if (!i_freeze) begin
      valid_r[1] <= i_issue;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      index_r[1] <= i_issue_index;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        index_r[stage] <= index_r[stage-1];
      end
      side_r[FEED_STAGE+1] <= side;
      for (int stage = FEED_STAGE + 2; stage <= ANSWER_STAGE; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
      prep_r[PREP_STAGE] <= prep;
      for (int stage = PREP_STAGE + 1; stage <= ANSWER_STAGE; stage++) begin
        prep_r[stage] <= prep_r[stage-1];
      end
      wb_entry_r   <= answer;
      wb_placed_r  <= placed;
      wb_back_na_r <= returned_na;
      wb_back_be_r <= returned_be;
      wb_carry_r   <= carry_sum;
      wb_cycle_r   <= cycle_sum;
      wb_backlog_r <= backlog_sum;
    end
  end

  // Feed a T-CONT that holds records to the packer
  assign o_consume = valid_r[FEED_STAGE] & ~i_freeze;
  assign o_feed = o_consume & (i_scratch.records != '0);
  assign o_feed_onu = OIDX_W'(i_scratch.onu);
  assign o_feed_units = i_scratch.grant;
  assign o_feed_records = i_scratch.records;
  assign o_feed_alloc_id = i_scratch.alloc_id;
  assign o_feed_dbru = i_scratch.dbru;

  always_comb begin
    side.active = i_scratch.active;
    side.placed = i_scratch.records != '0;
    side.unserved = i_scratch.hungry & (i_scratch.records == '0) & ~i_scratch.forecast;
    side.forecast = i_scratch.forecast;
    side.probe = i_scratch.probe;
    side.hi = i_scratch.hi;
    side.need = i_scratch.need;
    side.grant = i_scratch.grant;
    side.surplus = SUM_W'(i_scratch.given_na) + SUM_W'(i_scratch.given_be);
    side.given_be = i_scratch.given_be;
    side.deficit_na = i_scratch.deficit_na;
    side.deficit_be = i_scratch.deficit_be;
    side.state = i_state;
  end

  cq_fifo #(
      .WIDTH(UNIT_W),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_answer_valid),
      .i_data (i_answer_units),
      .o_full (answer_full),
      .i_pop  (answer_pop),
      .o_data (answer_head),
      .o_empty(answer_empty),
      .o_count(answer_count)
  );

  // Form the answer operands ahead of the answer
  // The shortfall s = grant - p is returned to the best-effort tier up to given_be, then to
  // the non-assured tier up to given_na, and the rest is carried. Each bound is a comparison
  // of p with a limit formed here, so the answer stage has no chain of subtractions.
  always_comb begin
    prep.keep_limit = $signed(DIFF_W'(side_r[FEED_STAGE+1].grant)) -
        $signed(DIFF_W'(side_r[FEED_STAGE+1].surplus));
    prep.be_limit = $signed(DIFF_W'(side_r[FEED_STAGE+1].grant)) -
        $signed(DIFF_W'(side_r[FEED_STAGE+1].given_be));
    prep.carry_base = $signed(DIFF_W'(side_r[FEED_STAGE+1].state.carry)) + prep.keep_limit;
    prep.drop_base = prep.carry_base - $signed(DIFF_W'(FRAME));
    prep.carry_dropped = (SUM_W'(side_r[FEED_STAGE+1].state.carry) > FRAME)
        ? SUM_W'(side_r[FEED_STAGE+1].state.carry) - FRAME : '0;
    prep.given_na = UNIT_W'(side_r[FEED_STAGE+1].surplus - SUM_W'(side_r[FEED_STAGE+1].given_be));
    prep.backlog_base = $signed(DIFF_W'(side_r[FEED_STAGE+1].state.fc_backlog)) +
        $signed(DIFF_W'(side_r[FEED_STAGE+1].need));
    prep.backlog_keep = prep.backlog_base + prep.keep_limit;
  end

  // Split the shortfall into surplus returns and carry
  assign answer = side_r[ANSWER_STAGE];
  assign answer_prep = prep_r[ANSWER_STAGE];
  assign answer_pop = valid_r[ANSWER_STAGE] & ~i_freeze & answer.placed;
  assign placed = answer.placed ? answer_head : '0;
  assign placed_wide = $signed(DIFF_W'(placed));
  assign shortfall = answer.grant - placed;
  assign na_left = UNIT_W'(answer_prep.be_limit - placed_wide);
  assign carry_left = SUM_W'(answer_prep.carry_base - placed_wide);
  assign drop_left = answer_prep.drop_base - placed_wide;
  assign returned_be = (placed_wide > answer_prep.be_limit) ? shortfall : answer.given_be;

  always_comb begin
    if (placed_wide >= answer_prep.be_limit) begin
      returned_na = '0;
    end else if (placed_wide > answer_prep.keep_limit) begin
      returned_na = na_left;
    end else begin
      returned_na = answer_prep.given_na;
    end
  end

  always_comb begin
    if (placed_wide < answer_prep.keep_limit) begin
      carry_sum = carry_left;
      dropped   = (drop_left > 0) ? drop_left[SUM_W-1:0] : '0;
    end else begin
      carry_sum = SUM_W'(answer.state.carry);
      dropped   = answer_prep.carry_dropped;
    end
  end

  assign cycle_sum = (CYCLE_UNITS_W + 1)'(answer.state.cycle_granted) + (CYCLE_UNITS_W + 1)'(placed);

  // Take the surplus placed, Sp = p - (grant - surplus) when above 0, off the forecast backlog
  assign backlog_sum = (placed_wide < answer_prep.keep_limit)
      ? BACKLOG_W'(answer_prep.backlog_base) : BACKLOG_W'(answer_prep.backlog_keep - placed_wide);

  // New state of one T-CONT, from the figures the answer stage does not use
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cq_state_t next_state(
      input side_t entry, input logic [UNIT_W-1:0] placed_units, input logic [UNIT_W-1:0] back_na,
      input logic [UNIT_W-1:0] back_be, input logic [SUM_W-1:0] carry,
      input logic [CYCLE_UNITS_W:0] cycle, input logic [BACKLOG_W-1:0] backlog);
    cq_state_t next;
    next = entry.state;
    if (entry.active) begin
      next.deficit_na = deficit_return(entry.deficit_na, back_na);
      next.deficit_be = deficit_return(entry.deficit_be, back_be);
      next.unserved   = entry.unserved ? entry.need : '0;
    end

    // A forecast frame keeps its shortfall in the backlog, not in the deficits
    if (entry.forecast) begin
      next.fc_backlog = (backlog > BACKLOG_W'(entry.hi)) ? entry.hi : backlog[UNIT_W-1:0];
    end

    // A probe drops its shortfall, so it returns nothing and keeps the carry
    if (entry.forecast || entry.probe) begin
      next.deficit_na = entry.deficit_na;
      next.deficit_be = entry.deficit_be;
    end
    if (entry.placed && !entry.probe) begin
      next.carry = (carry > FRAME) ? FRAME[UNIT_W-1:0] : carry[UNIT_W-1:0];
    end
    if (entry.placed) begin
      next.last_grant = placed_units;
    end
    next.cycle_granted = (cycle > CYCLE_MAX) ? CYCLE_MAX[CYCLE_UNITS_W-1:0]
        : cycle[CYCLE_UNITS_W-1:0];
    next.remaining = (entry.state.remaining > OCCUPANCY_W'(placed_units))
        ? entry.state.remaining - OCCUPANCY_W'(placed_units) : '0;
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Count the records of the placed grant
  always_comb begin
    if ({1'b0, answer_head} > TWO_SPLITS) begin
      placed_records = 2'd3;
    end else if (answer_head > SPLIT) begin
      placed_records = 2'd2;
    end else if (answer_head != '0) begin
      placed_records = 2'd1;
    end else begin
      placed_records = 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
    end else if (i_comp_start) begin
      expected_r <= '0;
    end else if (answer_pop) begin
      expected_r <= expected_r + COUNT_W'(placed_records);
    end
  end

  // Sum the dropped units and count the probes placed one clock cycle after the answer
  // The list is done at least two clock cycles after the last answer, so the totals are complete
  // by then. A probe's shortfall is no dropped guaranteed unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
      drop_r <= '0;
      dropped_r <= '0;
    end else if (i_comp_start) begin
      drop_valid_r <= 1'b0;
      drop_r <= '0;
      dropped_r <= '0;
    end else begin
      drop_valid_r <= answer_pop & ~answer.probe;
      drop_r <= dropped;
      if (drop_valid_r) begin
        dropped_r <= dropped_r + FIGURE_W'(drop_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= 1'b0;
      probes_r <= '0;
    end else if (i_comp_start) begin
      probe_valid_r <= 1'b0;
      probes_r <= '0;
    end else begin
      probe_valid_r <= answer_pop & answer.probe & (answer_head != '0);
      if (probe_valid_r) begin
        probes_r <= probes_r + 1'b1;
      end
    end
  end

  assign o_probes = probes_r;

  // Write every T-CONT back
  assign o_wb = valid_r[WRITE_STAGE] & ~i_freeze;
  assign o_wb_index = index_r[WRITE_STAGE];

  // Form the new state at the write-back
  // The answer stage has no time left for the deficit returns and clamps, so they are taken
  // from the registered answer figures in the write-back clock cycle.
  assign o_state = next_state(
      wb_entry_r, wb_placed_r, wb_back_na_r, wb_back_be_r, wb_carry_r, wb_cycle_r, wb_backlog_r
  );
  assign o_records_expected = expected_r;
  assign o_dropped = dropped_r;

  // Sum the backlog units above hi one clock cycle after the write-back
  // The list is done at least two clock cycles after the last write-back, so the total is
  // complete by then.
  assign fc_drop = (wb_backlog_r > BACKLOG_W'(wb_entry_r.hi)) ? wb_backlog_r - BACKLOG_W'(
      wb_entry_r.hi
  ) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_drop_valid_r <= 1'b0;
      fc_drop_r <= '0;
      fc_dropped_r <= '0;
    end else if (i_comp_start) begin
      fc_drop_valid_r <= 1'b0;
      fc_drop_r <= '0;
      fc_dropped_r <= '0;
    end else begin
      fc_drop_valid_r <= o_wb & wb_entry_r.forecast;
      fc_drop_r <= fc_drop;
      if (fc_drop_valid_r) begin
        fc_dropped_r <= fc_dropped_r + FIGURE_W'(fc_drop_r);
      end
    end
  end

  assign o_fc_dropped = fc_dropped_r;

`ifndef SYNTHESIS
  // Answers never overflow their queue and wait for their stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_valid |-> !answer_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_pop |-> !answer_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_start |-> answer_empty);

  // A probe comes alone, never with surplus or a hungry tier
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ANSWER_STAGE] && answer.probe |-> (answer.surplus == '0) && !answer.unserved);

  // No T-CONT gets more than its grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_pop |-> answer_head <= answer.grant);

  // A forecast frame's backlog never goes below zero and ends within hi
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ANSWER_STAGE] && !i_freeze && answer.forecast |->
      (answer_prep.backlog_base >= 0) && (answer_prep.backlog_keep - placed_wide >= 0 ||
      placed_wide < answer_prep.keep_limit));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb && wb_entry_r.forecast |-> o_state.fc_backlog <= wb_entry_r.hi &&
      o_state.unserved == '0);

  // Direct form of the shortfall split, kept for the checks only
  logic [UNIT_W-1:0] check_returned;
  logic [UNIT_W-1:0] check_returned_be;
  logic [ SUM_W-1:0] check_carry_sum;

  assign check_returned = (SUM_W'(shortfall) < answer.surplus) ? shortfall
      : UNIT_W'(answer.surplus);
  assign check_returned_be = (check_returned < answer.given_be) ? check_returned : answer.given_be;
  assign check_carry_sum = SUM_W'(answer.state.carry) + SUM_W'(shortfall - check_returned);

  // The surplus returned never exceeds what the rounds gave
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_pop |-> SUM_W'(check_returned) <= answer.surplus);

  // The split from the early operands equals the direct form
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ANSWER_STAGE] && !i_freeze && (placed <= answer.grant) |->
      (returned_be == check_returned_be) &&
      (returned_na == check_returned - check_returned_be) &&
      (carry_sum == check_carry_sum) &&
      (dropped == ((check_carry_sum > FRAME) ? check_carry_sum - FRAME : '0)));
`endif

endmodule
