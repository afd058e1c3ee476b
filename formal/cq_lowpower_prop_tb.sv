// Low-power grant harness under random stimulus

module cq_lowpower_prop_tb
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int CYCLES = 40000,
    parameter int SEED = 1
);

  localparam int SPLIT = split_units(VARIANT);
  localparam int GRANT_CAP_MAX = frame_units(VARIANT) - ploamu_units(VARIANT);

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_stall;
  logic i_pass_start;
  logic [COUNT_W-1:0] i_surplus_reserve;
  logic [UNIT_W-1:0] i_grant_cap;
  logic [UNIT_W-1:0] i_probe_size;
  logic i_valid;
  logic [LOCAL_W-1:0] i_index;
  logic i_active;
  logic [UNIT_W-1:0] i_fixed_size;
  logic [2:0] i_fixed_interval;
  logic [2:0] i_countdown;
  logic [UNIT_W-1:0] i_assured_grant;
  logic [UNIT_W-1:0] i_demand;
  logic [UNIT_W-1:0] i_carry;
  logic [UNIT_W-1:0] i_poll_size;
  logic [POLL_W-1:0] i_poll_interval;
  logic [POLL_W-1:0] i_poll_countdown;
  logic [CARRY_AGE_W-1:0] i_carry_age;
  logic i_view_lowpower;
  logic i_view_doze;
  logic i_view_probe_frame;
  logic i_probe_bit;
  logic i_fc_hit;
  int left;
  int passes;
  int probes_taken;
  int probes_refused;
  int probes_in_reserve;
  int carries_held;
  int forecasts_taken;
  int refusals;
  int seed;

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  cq_lowpower_prop #(
      .VARIANT(VARIANT)
  ) u_prop (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (i_stall),
      .i_pass_start      (i_pass_start),
      .i_surplus_reserve (i_surplus_reserve),
      .i_grant_cap       (i_grant_cap),
      .i_probe_size      (i_probe_size),
      .i_valid           (i_valid),
      .i_index           (i_index),
      .i_active          (i_active),
      .i_fixed_size      (i_fixed_size),
      .i_fixed_interval  (i_fixed_interval),
      .i_countdown       (i_countdown),
      .i_assured_grant   (i_assured_grant),
      .i_demand          (i_demand),
      .i_carry           (i_carry),
      .i_poll_size       (i_poll_size),
      .i_poll_interval   (i_poll_interval),
      .i_poll_countdown  (i_poll_countdown),
      .i_carry_age       (i_carry_age),
      .i_view_lowpower   (i_view_lowpower),
      .i_view_doze       (i_view_doze),
      .i_view_probe_frame(i_view_probe_frame),
      .i_probe_bit       (i_probe_bit),
      .i_fc_hit          (i_fc_hit)
  );

  // Count probes taken, refused and taken past the budget, held carries, dozing forecast
  // takings and refusals at the budget
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes <= 0;
      probes_taken <= 0;
      probes_refused <= 0;
      probes_in_reserve <= 0;
      carries_held <= 0;
      forecasts_taken <= 0;
      refusals <= 0;
    end else begin
      passes <= passes + int'(i_pass_start);
      if (u_prop.leave && u_prop.check_lowpower) begin
        probes_taken <= probes_taken + int'(u_prop.o_took);
        probes_refused <= probes_refused + int'(u_prop.check_refused);
        probes_in_reserve <= probes_in_reserve + int'(u_prop.o_took && !u_prop.check_budget);
        carries_held <= carries_held + int'(u_prop.out_r.carry != '0);
      end
      if (u_prop.leave && !u_prop.out_r.lowpower) begin
        forecasts_taken <= forecasts_taken + int'(u_prop.o_took && u_prop.out_r.forecast);
        refusals <= refusals + int'(u_prop.check_refused);
      end
    end
  end

  // Pick a unit figure, often 0 and often near a record boundary
  function automatic logic [UNIT_W-1:0] pick_units(input int limit);
    case ($urandom % 4)
      0: return '0;
      1: return UNIT_W'($urandom % (SPLIT / 4));
      2: return UNIT_W'(SPLIT - 8 + $urandom % 16);
      default: return UNIT_W'($urandom % (limit + 1));
    endcase
  endfunction

  // Start a pass with random figures, once the allocator is empty
  task automatic start_pass();
    i_pass_start = 1'b1;
    i_valid = 1'b0;
    case ($urandom % 8)
      0: i_surplus_reserve = COUNT_W'(RECORDS_PER_FRAME - 4 + $urandom % 520);
      1: i_surplus_reserve = '0;
      default: i_surplus_reserve = COUNT_W'($urandom % 48);
    endcase
    i_grant_cap = (($urandom % 4) == 0) ? UNIT_W'(GRANT_CAP_MAX - $urandom % 64)
        : UNIT_W'($urandom % (GRANT_CAP_MAX + 1));
    i_probe_size = pick_units(3 * SPLIT);
    left = 300 + $urandom % 700;
  endtask

  // Drive one T-CONT with a legal view: doze and the probe frame only in low power
  task automatic drive_tcont();
    i_valid = 1'b1;
    i_index = LOCAL_W'($urandom);
    i_active = ($urandom % 10) != 0;
    i_fixed_size = (($urandom % 3) == 0) ? pick_units(SPLIT) : '0;
    i_fixed_interval = 3'($urandom);
    i_countdown = 3'($urandom);
    i_demand = pick_units(2 * SPLIT);
    i_assured_grant = UNIT_W'($urandom % (int'(i_demand) + 1));
    i_carry = (($urandom % 2) == 0) ? '0 : pick_units(frame_units(VARIANT));
    i_poll_size = pick_units(SPLIT);
    i_poll_interval = POLL_W'($urandom % 4);
    i_poll_countdown = POLL_W'($urandom % 4);
    i_carry_age = CARRY_AGE_W'($urandom);
    i_view_lowpower = ($urandom % 5) < 2;
    i_view_doze = i_view_lowpower && (($urandom % 2) == 0);
    i_view_probe_frame = i_view_lowpower && (($urandom % 2) == 0);
    i_probe_bit = ($urandom % 2) == 0;
    i_fc_hit = ($urandom % 4) == 0;
    left = left - 1;
  endtask

  // Drive legal random stimulus after the clock edge, holding a T-CONT through a stall
  task automatic drive();
    logic held;
    held = i_valid && i_stall;
    i_stall = ($urandom % 8) == 0;
    i_pass_start = 1'b0;
    if (held) begin
      return;
    end
    i_valid = 1'b0;
    if (left == 0) begin
      if (!u_prop.first_r.valid && !u_prop.out_r.valid && (($urandom % 4) == 0)) begin
        start_pass();
      end
    end else if (($urandom % 6) != 0) begin
      drive_tcont();
    end
  endtask

  initial begin
    seed = SEED;
    void'($urandom(seed));
    i_stall = 1'b0;
    i_pass_start = 1'b0;
    i_surplus_reserve = '0;
    i_grant_cap = '0;
    i_probe_size = '0;
    i_valid = 1'b0;
    i_index = '0;
    i_active = 1'b0;
    i_fixed_size = '0;
    i_fixed_interval = '0;
    i_countdown = '0;
    i_assured_grant = '0;
    i_demand = '0;
    i_carry = '0;
    i_poll_size = '0;
    i_poll_interval = '0;
    i_poll_countdown = '0;
    i_carry_age = '0;
    i_view_lowpower = 1'b0;
    i_view_doze = 1'b0;
    i_view_probe_frame = 1'b0;
    i_probe_bit = 1'b0;
    i_fc_hit = 1'b0;
    left = 0;
    repeat (4) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      #0.5 drive();
      if (cycle % 10000 == 0) $display("cycle %0d", cycle);
    end
    @(posedge i_clk);
    #0.5 i_valid = 1'b0;
    i_stall = 1'b0;
    i_pass_start = 1'b0;
    repeat (4) @(posedge i_clk);
    $display("%0d passes, %0d probes taken, %0d refused, %0d past the budget", passes,
             probes_taken, probes_refused, probes_in_reserve);
    $display("%0d held carries, %0d dozing forecasts taken, %0d refusals at the budget",
             carries_held, forecasts_taken, refusals);
    if (passes == 0 || probes_taken == 0 || probes_refused == 0 || probes_in_reserve == 0
        || carries_held == 0 || forecasts_taken == 0 || refusals == 0) begin
      $fatal(1, "harness not exercised");
    end
    $finish;
  end

endmodule
