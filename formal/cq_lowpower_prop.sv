// Low-power grant proof harness

module cq_lowpower_prop
  import cq_pkg::*;
#(
    parameter  int VARIANT    = VARIANT_XGS,
    localparam int INTERVAL_W = 3,
    localparam int RECORDS_W  = 2,
    localparam int TOTAL_W    = UNIT_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stall,

    // Pass start with the port's figures, which hold for the whole pass
    input logic               i_pass_start,
    input logic [COUNT_W-1:0] i_surplus_reserve,
    input logic [ UNIT_W-1:0] i_grant_cap,
    input logic [ UNIT_W-1:0] i_probe_size,

    // T-CONT as the estimate pass presents it to the allocator
    input logic                   i_valid,
    input logic [    LOCAL_W-1:0] i_index,
    input logic                   i_active,
    input logic [     UNIT_W-1:0] i_fixed_size,
    input logic [ INTERVAL_W-1:0] i_fixed_interval,
    input logic [ INTERVAL_W-1:0] i_countdown,
    input logic [     UNIT_W-1:0] i_assured_grant,
    input logic [     UNIT_W-1:0] i_demand,
    input logic [     UNIT_W-1:0] i_carry,
    input logic [     UNIT_W-1:0] i_poll_size,
    input logic [     POLL_W-1:0] i_poll_interval,
    input logic [     POLL_W-1:0] i_poll_countdown,
    input logic [CARRY_AGE_W-1:0] i_carry_age,

    // ONU view, SLA probe bit and calendar hit at the forecast stage
    input logic i_view_lowpower,
    input logic i_view_doze,
    input logic i_view_probe_frame,
    input logic i_probe_bit,
    input logic i_fc_hit
);

  localparam int TAKEN_W = COUNT_W + 2;
  localparam logic [TAKEN_W-1:0] RECORDS_ALL = TAKEN_W'(RECORDS_PER_FRAME);
  localparam logic [UNIT_W-1:0] SPLIT = UNIT_W'(split_units(VARIANT));
  localparam int CAP_MAX = frame_units(VARIANT) - ploamu_units(VARIANT);
  localparam logic [UNIT_W-1:0] GRANT_CAP_MAX = UNIT_W'(CAP_MAX);
  localparam logic [UNIT_W:0] SPLIT_TWICE = (UNIT_W + 1)'(2 * split_units(VARIANT));

  // A T-CONT in flight, as the interface specification serves it
  typedef struct packed {
    logic                   valid;
    logic                   active;
    logic                   lowpower;
    logic                   probed;
    logic                   forecast;
    logic [UNIT_W-1:0]      carry;
    logic [CARRY_AGE_W-1:0] carry_age;
  } flight_t;

  // Forecast-stage decisions
  logic fc_lowpower;
  logic fc_probe;
  logic fc_forecast;

  // Allocator outputs
  logic o_valid;
  logic [UNIT_W-1:0] o_grant;
  logic [RECORDS_W-1:0] o_records;
  logic o_took;
  logic [UNIT_W-1:0] o_carry;
  logic [UNIT_W-1:0] o_last_grant;
  logic [CARRY_AGE_W-1:0] o_carry_age;
  logic [TOTAL_W-1:0] o_dropped;

  // Pass figures and records taken
  logic in_pass_r;
  logic [UNIT_W-1:0] grant_cap_r;
  logic [UNIT_W-1:0] probe_size_r;
  logic [COUNT_W-1:0] reserve_r;
  logic [COUNT_W-1:0] budget;
  logic [TAKEN_W-1:0] taken_r;

  // Records in flight and the figures of the one leaving
  flight_t entry;
  flight_t first_r;
  flight_t out_r;
  logic leave;
  logic [UNIT_W-1:0] probe_grant;
  logic [TAKEN_W-1:0] taken_after;
  logic [TAKEN_W-1:0] budget_limit;

  // Read by the formal checks and the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic check_lowpower;
  logic check_took;
  logic check_records;
  logic check_refused;
  logic check_grant;
  logic check_last_grant;
  logic check_carry;
  logic check_dropped;
  logic check_total;
  logic check_budget;
  logic check_refusal;
  /* verilator lint_on UNUSEDSIGNAL */

  // Records of a grant, one for each SPLIT units begun
  function automatic logic [RECORDS_W-1:0] records_for(input logic [UNIT_W-1:0] grant);
    if (grant == '0) begin
      return RECORDS_W'(0);
    end else if (grant <= SPLIT) begin
      return RECORDS_W'(1);
    end else if ((UNIT_W + 1)'(grant) <= SPLIT_TWICE) begin
      return RECORDS_W'(2);
    end
    return RECORDS_W'(3);
  endfunction

  // Budget of a pass, 512 - SURPLUS_RESERVE or 0 where that is negative
  function automatic logic [COUNT_W-1:0] budget_of(input logic [COUNT_W-1:0] reserve);
    if ({1'b0, reserve} > (COUNT_W + 1)'(RECORDS_PER_FRAME)) begin
      return '0;
    end
    return COUNT_W'(RECORDS_PER_FRAME - int'(reserve));
  endfunction

  // Load the budget as the pass controller derives it
  assign budget = budget_of(i_surplus_reserve);

  // Hold the port's figures through the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pass_r <= 1'b0;
    end else if (i_pass_start) begin
      in_pass_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pass_start) begin
      grant_cap_r  <= i_grant_cap;
      probe_size_r <= i_probe_size;
      reserve_r    <= i_surplus_reserve;
    end
  end

  cq_power_gate u_power_gate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_fc_valid         (i_valid),
      .i_write_valid      (1'b0),
      .i_opens_cycle      (1'b0),
      .i_wake_threshold   ('0),
      .i_read_known       (1'b0),
      .i_read_lp_last     (1'b0),
      .i_read_lp_prior    (1'b0),
      .i_read_lp_cycle    (1'b0),
      .i_read_awake_cycle (1'b0),
      .i_read_lp_edge     (1'b0),
      .i_read_dbru_seq    ('0),
      .i_read_obs_invalid (1'b0),
      .i_read_obs_data    ('0),
      .i_read_report      ('0),
      .o_read_hold        (),
      .o_read_evidence    (),
      .i_fc_known         (i_active),
      .i_fc_evidence      (1'b0),
      .i_fc_lowpower      (i_view_lowpower),
      .i_fc_doze          (i_view_doze),
      .i_fc_probe_frame   (i_view_probe_frame),
      .i_fc_probe         (i_probe_bit),
      .i_fc_hit           (i_fc_hit),
      .i_fc_units         ('0),
      .o_fc_lowpower      (fc_lowpower),
      .o_fc_probe         (fc_probe),
      .o_fc_forecast      (fc_forecast),
      .o_fc_wake          (),
      .i_write_lowpower   (1'b0),
      .i_write_lp_last    (1'b0),
      .i_write_lp_cycle   (1'b0),
      .i_write_awake_cycle(1'b0),
      .i_write_lp_edge    (1'b0),
      .o_write_lp_last    (),
      .o_write_lp_prior   (),
      .o_write_lp_cycle   (),
      .o_write_awake_cycle(),
      .o_write_lp_edge    ()
  );

  // The decisions ride with the T-CONT from the forecast stage, so they enter with it here
  /* verilator lint_off PINCONNECTEMPTY */
  cq_guar_alloc #(
      .VARIANT(VARIANT)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_stall),
      .i_pass_start    (i_pass_start),
      .i_budget        (budget),
      .i_valid         (i_valid),
      .i_index         (i_index),
      .i_active        (i_active),
      .i_fixed_size    (i_fixed_size),
      .i_fixed_interval(i_fixed_interval),
      .i_countdown     (i_countdown),
      .i_assured_grant (i_assured_grant),
      .i_demand        (i_demand),
      .i_forecast      (fc_forecast),
      .i_carry         (i_carry),
      .i_grant_cap     (grant_cap_r),
      .i_poll_size     (i_poll_size),
      .i_poll_interval (i_poll_interval),
      .i_poll_countdown(i_poll_countdown),
      .i_carry_age     (i_carry_age),
      .i_lowpower      (fc_lowpower),
      .i_probe         (fc_probe),
      .i_probe_size    (probe_size_r),
      .o_valid         (o_valid),
      .o_index         (),
      .o_countdown     (),
      .o_grant         (o_grant),
      .o_records       (o_records),
      .o_took          (o_took),
      .o_carry         (o_carry),
      .o_last_grant    (o_last_grant),
      .o_poll_countdown(),
      .o_carry_age     (o_carry_age),
      .o_dropped       (o_dropped),
      .o_refused_any   (),
      .o_first_refused ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Record each T-CONT from the view, the probe bit and the hit
  // An ONU in low power is served so unless it dozes and the frame is a forecast frame of the
  // T-CONT, and a T-CONT served so is probed when it has the probe bit in a probe frame. The
  // dozing forecast frame is recorded for the testbench's counts.
  always_comb begin
    entry.valid = i_valid;
    entry.active = i_active;
    entry.lowpower = i_view_lowpower & ~(i_view_doze & i_fc_hit);
    entry.probed = entry.lowpower & i_probe_bit & i_view_probe_frame;
    entry.forecast = i_view_lowpower & i_view_doze & i_fc_hit;
    entry.carry = i_carry;
    entry.carry_age = i_carry_age;
  end

  // Move the records with the allocator's stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r.valid <= 1'b0;
      out_r.valid   <= 1'b0;
    end else if (!i_stall) begin
      first_r <= entry;
      out_r   <= first_r;
    end
  end

  // Count the records taken in the pass as each T-CONT leaves
  assign leave = o_valid & !i_stall;
  assign taken_after = taken_r + TAKEN_W'(o_records);
  assign budget_limit = TAKEN_W'(budget_of(reserve_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      taken_r <= '0;
    end else if (leave && o_took) begin
      taken_r <= taken_after;
    end
  end

  // Form the checks on the T-CONT leaving the allocator
  // In low power the guaranteed total is the probe size for a probed T-CONT and 0 otherwise, and
  // the grant is that total up to the cap. A probe takes from the frame's 512 records and every
  // other taking from the budget, 512 - SURPLUS_RESERVE, both counted from the records taken.
  assign probe_grant = (probe_size_r < grant_cap_r) ? probe_size_r : grant_cap_r;

  always_comb begin
    check_lowpower = o_valid & out_r.lowpower;
    check_grant = o_grant == ((out_r.active && out_r.probed) ? probe_grant : '0);
    check_took = o_took == ((o_grant != '0) && (taken_after <= RECORDS_ALL));
    check_last_grant = o_last_grant == (o_took ? o_grant : '0);
    check_carry = (o_carry == out_r.carry) && (o_carry_age == out_r.carry_age);
    check_dropped = o_dropped == '0;
    if (out_r.active) begin
      check_records = o_records == records_for(o_grant);
    end else begin
      check_records = (o_grant == '0) && !o_took;
    end
    check_total   = taken_after <= RECORDS_ALL;
    check_budget  = taken_after <= budget_limit;
    check_refused = out_r.active && (o_records != '0) && !o_took;
    check_refusal = taken_after > budget_limit;
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Constrain the environment
  // A pass starts only with no T-CONT in the allocator, T-CONTs come only inside a pass, and
  // the cap is FRAME - GMAX - PLOAMU, at most FRAME - PLOAMU.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_pass_start) begin
      assume (!i_valid && !first_r.valid && !out_r.valid);
      assume (i_grant_cap <= GRANT_CAP_MAX);
    end
    if (i_valid) begin
      assume (in_pass_r);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  logic [TAKEN_W-1:0] taken_unit;
  logic [TAKEN_W-1:0] budget_unit;

  // Count the records the allocator holds as taken, the leaving T-CONT's included
  assign taken_unit = taken_r + ((u_alloc.out_valid_r && u_alloc.out_took_r)
      ? TAKEN_W'(u_alloc.out_records_r) : '0);
  assign budget_unit = (taken_unit > budget_limit) ? '0 : budget_limit - taken_unit;

  // Prove the lemmas that make the checks inductive
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (u_alloc.valid_r == first_r.valid);
      assert (u_alloc.out_valid_r == out_r.valid);
      assert (in_pass_r || (!first_r.valid && !out_r.valid));
      assert (!first_r.valid || !first_r.probed || first_r.lowpower);
      assert (!out_r.valid || !out_r.probed || out_r.lowpower);
      if (in_pass_r) begin
        assert (grant_cap_r <= GRANT_CAP_MAX);
        assert (taken_unit <= RECORDS_ALL);
        assert (u_alloc.free_r == COUNT_W'(RECORDS_ALL - taken_unit));
        assert (u_alloc.budget_r == COUNT_W'(budget_unit));
      end
      if (first_r.valid) begin
        assert (u_alloc.active_r == first_r.active);
        assert (u_alloc.lowpower_r == first_r.lowpower);
        assert (u_alloc.probe_r == first_r.probed);
        assert (u_alloc.grant_cap_r == grant_cap_r);
        assert (u_alloc.cap_frame_r == TOTAL_W'(grant_cap_r) + TOTAL_W'(frame_units(VARIANT)));
        assert (u_alloc.cap_records_r == records_for(grant_cap_r));
        assert (u_alloc.poll_records_r == records_for(u_alloc.poll_size_r));
        assert (u_alloc.poll_under_cap_r == (u_alloc.poll_size_r < grant_cap_r));
      end
      if (first_r.valid && first_r.lowpower) begin
        assert (u_alloc.sum_r == '0);
        assert (u_alloc.poll_due_r == first_r.probed);
        assert (u_alloc.poll_size_r == probe_size_r);
        assert (u_alloc.carry_in_r == first_r.carry);
        assert (u_alloc.carry_age_r == first_r.carry_age);
        assert (u_alloc.aged_dropped_r == '0);
      end
    end
  end
`endif

  // Check each T-CONT leaving the allocator against its record
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (o_valid == out_r.valid);
      if (o_valid) begin
        assert (check_records);
      end
      if (check_lowpower) begin
        assert (check_grant);
        assert (check_took);
        assert (!o_took || out_r.probed);
        assert (check_last_grant);
        assert (check_carry);
        assert (check_dropped);
      end
      if (o_valid && o_took) begin
        assert (check_total);
      end
      if (o_valid && o_took && !out_r.lowpower) begin
        assert (check_budget);
      end
      if (o_valid && !out_r.lowpower && check_refused) begin
        assert (check_refusal);
      end
    end
  end
`else
  // A T-CONT leaves exactly when its record does, with its records those of its grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == out_r.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> check_records);

  // In low power only a probe takes records, at most its probe size and the cap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_lowpower |-> check_grant && check_took && (!o_took || out_r.probed));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_lowpower |-> check_last_grant);

  // In low power the carry and its age pass through and nothing is dropped
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_lowpower |-> check_carry && check_dropped);

  // Every taking stays within the frame's records, and every other than a probe in the budget
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_took |-> check_total);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_took && !out_r.lowpower |-> check_budget);

  // A T-CONT outside low power is refused only past the budget
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !out_r.lowpower && check_refused |-> check_refusal);
`endif

endmodule
