// SLA shadow sums, commit check and commit window

module cq_sla_ctrl
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic              i_sum_valid,
    input logic [PORT_W-1:0] i_sum_port,
    input logic [UNIT_W-1:0] i_sum_sub_fixed,
    input logic [UNIT_W-1:0] i_sum_sub_assured,
    input logic              i_sum_sub_guaranteed,
    input logic [UNIT_W-1:0] i_sum_add_fixed,
    input logic [UNIT_W-1:0] i_sum_add_assured,
    input logic              i_sum_add_guaranteed,
    input logic [ ONU_W-1:0] i_sum_sub_onu,
    input logic [ ONU_W-1:0] i_sum_add_onu,

    input logic                 i_index_valid,
    input logic [   PORT_W-1:0] i_index_port,
    input logic [    ONU_W-1:0] i_index_onu,
    input logic [PROFILE_W-1:0] i_index_profile,

    input logic [NUM_PORTS-1:0][      UNIT_W-1:0]              i_guar_cap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][ UNIT_W-1:0] i_shadow_gap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] i_shadow_shift,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0]              i_shadow_fec,

    input logic                             i_commit_valid,
    input logic [NUM_PORTS-1:0]             i_commit_ports,
    input logic [NUM_PORTS-1:0]             i_commit_taken,
    input logic [          1:0]             i_copy_done,
    input logic [          1:0][PORT_W-1:0] i_copy_port,

    output logic                              o_checking,
    output logic [NUM_PORTS-1:0]              o_pending,
    output logic [NUM_PORTS-1:0]              o_armed,
    output logic [NUM_PORTS-1:0][SCALE_W-1:0] o_pending_scale,
    output logic [NUM_PORTS-1:0]              o_refused,
    output logic [NUM_PORTS-1:0]              o_scaled,
    output logic                              o_irq_refused,
    output logic                              o_irq_scaled,
    output logic [NUM_PORTS-1:0]              o_shadow_busy,

    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][ UNIT_W-1:0] o_pending_gap,
    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] o_pending_shift,
    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0]              o_pending_fec
);

  localparam int SUM_W = 26;
  localparam int WORD_ADDR_W = $clog2(ONUS_PER_PORT) - 1;
  localparam int ONU_SUM_W = $clog2(TCONTS_PER_PORT) + UNIT_W + 1;
  localparam int WORD_W = 2 * (PROFILE_W + ONU_SUM_W);
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);

  // Check of a fixed number of clock cycles, the sets taken in cycle 1
  localparam int CHECK_CYCLES = NUM_PORTS * (ONUS_PER_PORT + CHECK_CYCLES_PER_PORT);
  localparam int CYCLE_W = $clog2(CHECK_CYCLES + 1);
  localparam logic [CYCLE_W-1:0] CYCLE_CAPTURE = CYCLE_W'(1);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(CHECK_CYCLES - 1);

  typedef logic [NUM_PROFILES-1:0][UNIT_W-1:0] gap_set_t;
  typedef logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shift_set_t;
  typedef logic [NUM_PROFILES-1:0] fec_set_t;

  // Shadow sums and ONU words
  logic init_done;
  logic [NUM_PORTS-1:0][SUM_W-1:0] fixed_sum;
  logic [NUM_PORTS-1:0][SUM_W-1:0] assured_sum;
  logic [NUM_PORTS-1:0][WORD_W-1:0] word_data;
  logic walk_read;
  logic [PORT_W-1:0] walk_port;
  logic [WORD_ADDR_W-1:0] walk_word;
  logic walk_soon;
  logic [PORT_W-1:0] walk_soon_port;

  // Check control
  logic checking_r;
  logic [NUM_PORTS-1:0] set_r;
  logic [CYCLE_W-1:0] cycle_r;
  logic check_start;
  logic capture;
  logic publish;

  // Profile sets: taken in cycle 1 of the check, pending after it, read by the sequencer
  gap_set_t [NUM_PORTS-1:0] check_gap_r;
  shift_set_t [NUM_PORTS-1:0] check_shift_r;
  fec_set_t [NUM_PORTS-1:0] check_fec_r;
  gap_set_t [NUM_PORTS-1:0] pending_gap_r;
  shift_set_t [NUM_PORTS-1:0] pending_shift_r;
  fec_set_t [NUM_PORTS-1:0] pending_fec_r;

  // Results of the check
  logic [NUM_PORTS-1:0] result_refused;
  logic [NUM_PORTS-1:0] result_scaled;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] result_scale;

  // Published results and commit window
  logic [NUM_PORTS-1:0] armed_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] pending_scale_r;
  logic [NUM_PORTS-1:0] refused_r;
  logic [NUM_PORTS-1:0] scaled_r;
  logic irq_refused_r;
  logic irq_scaled_r;
  logic [NUM_PORTS-1:0] copy_wait_r;
  logic [NUM_PORTS-1:0] copy_done_port;

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("cq_sla_ctrl needs NUM_PORTS from 2 to MAX_PORTS");
  end
  if (ONUS_PER_PORT < 4 || ONUS_PER_PORT > TCONTS_PER_PORT) begin : g_onus_check
    $error("cq_sla_ctrl needs ONUS_PER_PORT from 4 to TCONTS_PER_PORT");
  end

  cq_sla_sums #(
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT)
  ) u_sums (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_init_done         (init_done),
      .i_sum_valid         (i_sum_valid),
      .i_sum_port          (i_sum_port),
      .i_sum_sub_fixed     (i_sum_sub_fixed),
      .i_sum_sub_assured   (i_sum_sub_assured),
      .i_sum_sub_guaranteed(i_sum_sub_guaranteed),
      .i_sum_add_fixed     (i_sum_add_fixed),
      .i_sum_add_assured   (i_sum_add_assured),
      .i_sum_add_guaranteed(i_sum_add_guaranteed),
      .i_sum_sub_onu       (i_sum_sub_onu),
      .i_sum_add_onu       (i_sum_add_onu),
      .i_index_valid       (i_index_valid),
      .i_index_port        (i_index_port),
      .i_index_onu         (i_index_onu),
      .i_index_profile     (i_index_profile),
      .i_walk_read         (walk_read),
      .i_walk_port         (walk_port),
      .i_walk_word         (walk_word),
      .i_walk_soon         (walk_soon),
      .i_walk_soon_port    (walk_soon_port),
      .o_fixed_sum         (fixed_sum),
      .o_assured_sum       (assured_sum),
      .o_word_data         (word_data)
  );

  // Run the check for a fixed number of clock cycles
  assign check_start = i_commit_valid & ~checking_r;
  assign capture = checking_r & (cycle_r == CYCLE_CAPTURE);
  assign publish = checking_r & (cycle_r == CYCLE_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
      set_r <= '0;
      cycle_r <= '0;
    end else if (check_start) begin
      checking_r <= 1'b1;
      set_r <= i_commit_ports;
      cycle_r <= CYCLE_W'(1);
    end else if (checking_r) begin
      cycle_r <= cycle_r + 1'b1;
      if (publish) begin
        checking_r <= 1'b0;
      end
    end
  end

  // Take the checked ports' shadow profile sets in cycle 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_gap_r   <= '0;
      check_shift_r <= '0;
      check_fec_r   <= '0;
    end else if (capture) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (set_r[p]) begin
          check_gap_r[p]   <= i_shadow_gap[p];
          check_shift_r[p] <= i_shadow_shift[p];
          check_fec_r[p]   <= i_shadow_fec[p];
        end
      end
    end
  end

  cq_sla_check #(
      .VARIANT        (VARIANT),
      .NUM_PORTS      (NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .i_checking      (checking_r),
      .i_cycle         (cycle_r),
      .i_set           (set_r),
      .i_gap           (check_gap_r),
      .i_shift         (check_shift_r),
      .i_fec           (check_fec_r),
      .i_fixed_sum     (fixed_sum),
      .i_assured_sum   (assured_sum),
      .i_guar_cap      (i_guar_cap),
      .o_walk_read     (walk_read),
      .o_walk_port     (walk_port),
      .o_walk_word     (walk_word),
      .o_walk_soon     (walk_soon),
      .o_walk_soon_port(walk_soon_port),
      .i_word_data     (word_data),
      .o_refused       (result_refused),
      .o_scaled        (result_scaled),
      .o_scale         (result_scale)
  );

  // Match copy completions to ports
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      copy_done_port[p] = (i_copy_done[0] && i_copy_port[0] == PORT_W'(p)) ||
          (i_copy_done[1] && i_copy_port[1] == PORT_W'(p));
    end
  end

  // Publish every checked port at once, then track the commit window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      pending_scale_r <= {NUM_PORTS{SCALE_ONE}};
      pending_gap_r <= '0;
      pending_shift_r <= '0;
      pending_fec_r <= '0;
      refused_r <= '0;
      scaled_r <= '0;
      irq_refused_r <= 1'b0;
      irq_scaled_r <= 1'b0;
      copy_wait_r <= '0;
    end else begin
      irq_refused_r <= publish & |(set_r & result_refused);
      irq_scaled_r  <= publish & |(set_r & result_scaled);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (publish && set_r[p]) begin
          armed_r[p]   <= ~result_refused[p];
          refused_r[p] <= result_refused[p];
          scaled_r[p]  <= result_scaled[p];
          if (!result_refused[p]) begin
            pending_scale_r[p] <= result_scale[p];
            pending_gap_r[p]   <= check_gap_r[p];
            pending_shift_r[p] <= check_shift_r[p];
            pending_fec_r[p]   <= check_fec_r[p];
          end
        end else if (i_commit_taken[p]) begin
          armed_r[p] <= 1'b0;
        end
        if (i_commit_taken[p]) begin
          copy_wait_r[p] <= 1'b1;
        end else if (copy_done_port[p]) begin
          copy_wait_r[p] <= 1'b0;
        end
      end
    end
  end

  assign o_init_done = init_done;
  assign o_checking = checking_r;
  assign o_pending = ({NUM_PORTS{checking_r}} & set_r) | armed_r;
  assign o_armed = armed_r;
  assign o_pending_scale = pending_scale_r;
  assign o_pending_gap = pending_gap_r;
  assign o_pending_shift = pending_shift_r;
  assign o_pending_fec = pending_fec_r;
  assign o_refused = refused_r;
  assign o_scaled = scaled_r;
  assign o_irq_refused = irq_refused_r;
  assign o_irq_scaled = irq_scaled_r;
  assign o_shadow_busy = ({NUM_PORTS{checking_r}} & set_r) | armed_r | copy_wait_r;

`ifndef SYNTHESIS
  // After cycle 1 a checked port takes deactivations only, the table engine answering busy
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_window_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checking_r && set_r[p] && cycle_r > CYCLE_CAPTURE |->
        !(i_index_valid && i_index_port == PORT_W'(p)) &&
        !(i_sum_valid && i_sum_add_guaranteed && i_sum_port == PORT_W'(p)));
  end

  // Results exactly CHECK_CYCLES clock cycles after the commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start |=> o_checking [* (CHECK_CYCLES - 1)] ##1 !o_checking);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start && |i_commit_ports |-> ##CHECK_CYCLES (o_armed | o_refused) != '0);

  // A commit is taken only while armed, and a copy only follows a taken commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_commit_taken & ~armed_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (copy_done_port & ~copy_wait_r) == '0);

  // The pending set changes only with the results
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !publish |=> $stable(
      pending_gap_r
  ) && $stable(
      pending_shift_r
  ) && $stable(
      pending_fec_r
  ));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_commit_valid, i_commit_taken, i_copy_done}
  ));
`endif

endmodule
