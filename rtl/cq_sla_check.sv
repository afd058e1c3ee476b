// SLA commit check walk and compare

module cq_sla_check
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    localparam int SUM_W = 26,
    localparam int WORD_ADDR_W = $clog2(ONUS_PER_PORT) - 1,
    localparam int ONU_SUM_W = $clog2(TCONTS_PER_PORT) + UNIT_W + 1,
    localparam int WORD_W = 2 * (PROFILE_W + ONU_SUM_W),
    localparam int CHECK_CYCLES = NUM_PORTS * (ONUS_PER_PORT + CHECK_CYCLES_PER_PORT),
    localparam int CYCLE_W = $clog2(CHECK_CYCLES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Check running, its clock cycle and its ports
    input logic                 i_checking,
    input logic [  CYCLE_W-1:0] i_cycle,
    input logic [NUM_PORTS-1:0] i_set,

    // Profile sets taken in cycle 1, port sums and capacities
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][ UNIT_W-1:0] i_gap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] i_shift,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0]              i_fec,
    input logic [NUM_PORTS-1:0][       SUM_W-1:0]              i_fixed_sum,
    input logic [NUM_PORTS-1:0][       SUM_W-1:0]              i_assured_sum,
    input logic [NUM_PORTS-1:0][      UNIT_W-1:0]              i_guar_cap,

    // Walk reads of the ONU words and their data
    output logic                               o_walk_read,
    output logic [     PORT_W-1:0]             o_walk_port,
    output logic [WORD_ADDR_W-1:0]             o_walk_word,
    output logic                               o_walk_soon,
    output logic [     PORT_W-1:0]             o_walk_soon_port,
    input  logic [  NUM_PORTS-1:0][WORD_W-1:0] i_word_data,

    // Result of each port, the quotient in its done cycle
    output logic [NUM_PORTS-1:0]              o_refused,
    output logic [NUM_PORTS-1:0]              o_scaled,
    output logic [NUM_PORTS-1:0][SCALE_W-1:0] o_scale
);

  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);

  // Guaranteed sum and shadow profile index per ONU, two ONUs to a word
  localparam int LANE_W = 1;
  localparam int LANES = 1 << LANE_W;
  localparam int WORDS = ONUS_PER_PORT / LANES;
  localparam int LANE_DATA_W = PROFILE_W + ONU_SUM_W;

  // Overhead of one ONU and of the port
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int CHARGE_W = 19;
  localparam int OVERHEAD_W = CHARGE_W + OIDX_W;
  localparam int TOTAL_W = SUM_W + 2;

  // Check walk: each port has a slot of ONUS_PER_PORT + WALK_GAP clock cycles and reads two words
  // in every four, so the RAM is free for a deactivation's update in between. A port's charges
  // leave the pipeline ONU_LATENCY clock cycles after its last word, then take the total, the
  // compare and the division. The first read is placed so that the last port's quotient lands in
  // the clock cycle before the results.
  localparam int QUO_W = SCALE_FRAC;
  localparam int NUM_W = UNIT_W + SCALE_FRAC;
  localparam int WALK_GAP = 13;
  localparam int SLOT = ONUS_PER_PORT + WALK_GAP;
  localparam int ONU_LATENCY = 5;
  localparam int TAIL = RAM_LATENCY + LANES - 1 + ONU_LATENCY + 3 + QUO_W + 1;
  localparam int FIRST_READ = CHECK_CYCLES - 1 - (NUM_PORTS - 1) * SLOT - (ONUS_PER_PORT - LANES) -
      TAIL;
  localparam int WALK_LEAD = 3;
  localparam int PHASE_W = $clog2(SLOT);
  localparam logic [CYCLE_W-1:0] CYCLE_CAPTURE = CYCLE_W'(1);
  localparam logic [CYCLE_W-1:0] CYCLE_WALK = CYCLE_W'(FIRST_READ - WALK_LEAD - 1);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(CHECK_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT - 1);
  localparam logic [PHASE_W-1:0] PHASE_READ_END = PHASE_W'(2 * WORDS - WORDS % 2);
  localparam logic [PHASE_W-1:0] PHASE_READ_LAST = PHASE_W'(4 * ((WORDS - 1) / 2) + (WORDS - 1) % 2);
  localparam logic [PORT_W-1:0] PORT_LAST = PORT_W'(NUM_PORTS - 1);

  // An update by cycle 1 of the check has written its words by cycle 6
  localparam int UPDATE_LANDED = 7;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    logic [ONU_SUM_W-1:0] sum;
  } lane_t;

  // One step of the walk, from the read schedule to the RAM data
  typedef struct packed {
    logic                   valid;
    logic                   read;
    logic [PORT_W-1:0]      port;
    logic [WORD_ADDR_W-1:0] word;
    logic                   first;
    logic                   last;
    logic                   late;
  } walk_step_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              first;
    logic              last;
  } onu_tag_t;

  // Walk schedule and RAM data
  logic walk_on_r;
  logic [PORT_W-1:0] walk_port_r;
  logic [PHASE_W-1:0] walk_phase_r;
  walk_step_t walk_early;
  walk_step_t walk_d1_r;
  walk_step_t walk_d2_r;
  walk_step_t walk_now_r;
  walk_step_t walk_d3_r;
  // The word address has been used by the time a step reaches its data
  /* verilator lint_off UNUSEDSIGNAL */
  walk_step_t walk_data_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] walk_word;
  logic late_valid_r;
  onu_tag_t late_tag_r;
  logic [WORD_W-1:0] late_word_r;
  logic lead_valid;
  onu_tag_t lead_tag;
  logic [WORD_W-1:0] lead_word;
  logic lane_high_r;
  onu_tag_t lane_high_tag_r;
  lane_t lane_high_r_data;

  // Charge of each ONU and the port's overhead
  logic onu_valid;
  onu_tag_t onu_tag;
  lane_t onu_lane;
  logic [UNIT_W-1:0] onu_gap;
  logic [SHIFT_W-1:0] onu_shift;
  logic onu_fec;
  logic charge_valid;
  onu_tag_t charge_tag;
  logic [CHARGE_W-1:0] charge;
  logic [OVERHEAD_W-1:0] overhead_r;
  logic overhead_done_r;
  logic [PORT_W-1:0] overhead_port_r;

  // Total, compare and divide
  logic [SUM_W-1:0] fixed_check;
  logic [SUM_W-1:0] assured_check;
  logic [UNIT_W-1:0] cap_check;
  logic [SUM_W-1:0] fixed_check_r;
  logic [SUM_W-1:0] assured_check_r;
  logic [UNIT_W-1:0] cap_check_r;
  logic total_valid_r;
  logic [PORT_W-1:0] total_port_r;
  logic [TOTAL_W-1:0] total_r;
  logic [SUM_W-1:0] total_assured_r;
  logic [UNIT_W-1:0] total_cap_r;
  logic [TOTAL_W:0] demand_total;
  logic compare_valid_r;
  logic [PORT_W-1:0] compare_port_r;
  logic compare_refused_r;
  logic compare_over_r;
  logic [UNIT_W-1:0] compare_room_r;
  logic [SUM_W-1:0] compare_assured_r;

  // Divider
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [QUO_W-1:0] divide_quotient;
  logic [PORT_W-1:0] divide_port_r;

  // Results held until the end of the check
  logic [NUM_PORTS-1:0] stage_refused_r;
  logic [NUM_PORTS-1:0] stage_scaled_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] stage_scale_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] stage_scale_nxt;

  if (FIRST_READ < UPDATE_LANDED || SLOT < QUO_W + 1) begin : g_walk_check
    $error("cq_sla_check walk does not fit CHECK_CYCLES_PER_PORT");
  end

  // Step through the ports, one slot each, scheduling a read WALK_LEAD clock cycles ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_on_r <= 1'b0;
      walk_port_r <= '0;
      walk_phase_r <= '0;
    end else if (i_checking && i_cycle == CYCLE_WALK) begin
      walk_on_r <= 1'b1;
      walk_port_r <= '0;
      walk_phase_r <= '0;
    end else if (walk_on_r) begin
      if (walk_phase_r != PHASE_LAST) begin
        walk_phase_r <= walk_phase_r + 1'b1;
      end else begin
        walk_phase_r <= '0;
        walk_port_r  <= walk_port_r + 1'b1;
        if (walk_port_r == PORT_LAST) begin
          walk_on_r <= 1'b0;
        end
      end
    end
  end

  // Read two words in four clock cycles, in back-to-back pairs
  // The pairs leave every fourth clock cycle free for a read whose write-back falls into the next
  // gap, which every-other-cycle reads would not allow with a three-cycle read-modify-write.
  always_comb begin
    walk_early = '0;
    walk_early.port = walk_port_r;
    walk_early.word = WORD_ADDR_W'({walk_phase_r[PHASE_W-1:2], walk_phase_r[0]});
    walk_early.first = walk_phase_r == '0;
    walk_early.last = walk_phase_r == PHASE_READ_LAST;
    walk_early.late = walk_phase_r[0];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (walk_port_r == PORT_W'(p)) begin
        walk_early.valid = walk_on_r && i_set[p] && !walk_phase_r[1] &&
            (walk_phase_r < PHASE_READ_END);
      end
    end
    walk_early.read = walk_early.valid;
  end

  // Read the RAM, held off by the sweep after a reset, and carry the step to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_d1_r   <= '0;
      walk_d2_r   <= '0;
      walk_now_r  <= '0;
      walk_d3_r   <= '0;
      walk_data_r <= '0;
    end else begin
      walk_d1_r <= walk_early;
      walk_d1_r.read <= walk_early.read & i_init_done;
      walk_d2_r <= walk_d1_r;
      walk_d2_r.read <= walk_d1_r.read & i_init_done;
      walk_now_r <= walk_d2_r;
      walk_now_r.read <= walk_d2_r.read & i_init_done;
      walk_d3_r <= walk_now_r;
      walk_data_r <= walk_d3_r;
    end
  end

  assign o_walk_read = walk_now_r.read;
  assign o_walk_port = walk_now_r.port;
  assign o_walk_word = walk_now_r.word;
  assign o_walk_soon = walk_early.valid;
  assign o_walk_soon_port = walk_early.port;

  always_comb begin
    walk_word = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (walk_data_r.port == PORT_W'(p) && walk_data_r.read) walk_word = i_word_data[p];
    end
  end

  // Hold the second word of a pair while the first one's high lane goes out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
    end else begin
      late_valid_r <= walk_data_r.valid & walk_data_r.late;
    end
  end

  always_ff @(posedge i_clk) begin
    late_tag_r  <= '{port: walk_data_r.port, first: walk_data_r.first, last: walk_data_r.last};
    late_word_r <= walk_word;
  end

  always_comb begin
    lead_valid = (walk_data_r.valid & ~walk_data_r.late) | late_valid_r;
    if (late_valid_r) begin
      lead_tag  = late_tag_r;
      lead_word = late_word_r;
    end else begin
      lead_tag  = '{port: walk_data_r.port, first: walk_data_r.first, last: walk_data_r.last};
      lead_word = walk_word;
    end
  end

  // Hand the ONUs of a word to the charge one per clock cycle, the low lane first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_high_r <= 1'b0;
    end else begin
      lane_high_r <= lead_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    lane_high_tag_r  <= '{port: lead_tag.port, first: 1'b0, last: lead_tag.last};
    lane_high_r_data <= lane_t'(lead_word[LANE_DATA_W+:LANE_DATA_W]);
  end

  always_comb begin
    onu_valid = lead_valid | lane_high_r;
    if (lead_valid) begin
      onu_tag  = '{port: lead_tag.port, first: lead_tag.first, last: 1'b0};
      onu_lane = lane_t'(lead_word[0+:LANE_DATA_W]);
    end else begin
      onu_tag  = lane_high_tag_r;
      onu_lane = lane_high_r_data;
    end
  end

  // Look up the ONU's profile in its port's set as the check took it
  always_comb begin
    onu_gap   = '0;
    onu_shift = '0;
    onu_fec   = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (onu_tag.port == PORT_W'(p)) begin
        onu_gap   = i_gap[p][onu_lane.profile];
        onu_shift = i_shift[p][onu_lane.profile];
        onu_fec   = i_fec[p][onu_lane.profile];
      end
    end
  end

  cq_sla_charge #(
      .VARIANT  (VARIANT),
      .ONU_SUM_W(ONU_SUM_W),
      .TAG_W    ($bits(onu_tag_t)),
      .CHARGE_W (CHARGE_W)
  ) u_charge (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (onu_valid),
      .i_tag   (onu_tag),
      .i_sum   (onu_lane.sum),
      .i_gap   (onu_gap),
      .i_shift (onu_shift),
      .i_fec   (onu_fec),
      .o_valid (charge_valid),
      .o_tag   (charge_tag),
      .o_charge(charge)
  );

  // Add up the port's overhead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overhead_done_r <= 1'b0;
    end else begin
      overhead_done_r <= charge_valid & charge_tag.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_valid) begin
      overhead_r <= (charge_tag.first ? '0 : overhead_r) + OVERHEAD_W'(charge);
      overhead_port_r <= charge_tag.port;
    end
  end

  // Take the port's sums and capacity with its last charge
  always_comb begin
    fixed_check = '0;
    assured_check = '0;
    cap_check = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (charge_tag.port == PORT_W'(p)) begin
        fixed_check = i_fixed_sum[p];
        assured_check = i_assured_sum[p];
        cap_check = i_guar_cap[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_valid && charge_tag.last) begin
      fixed_check_r <= fixed_check;
      assured_check_r <= assured_check;
      cap_check_r <= cap_check;
    end
  end

  // Add the fixed sum, then compare against the capacity

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_valid_r   <= 1'b0;
      compare_valid_r <= 1'b0;
    end else begin
      total_valid_r   <= overhead_done_r;
      compare_valid_r <= total_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (overhead_done_r) begin
      total_r <= TOTAL_W'(overhead_r) + TOTAL_W'(fixed_check_r);
      total_port_r <= overhead_port_r;
      total_assured_r <= assured_check_r;
      total_cap_r <= cap_check_r;
    end
  end

  assign demand_total = {1'b0, total_r} + (TOTAL_W + 1)'(total_assured_r);

  always_ff @(posedge i_clk) begin
    if (total_valid_r) begin
      compare_port_r <= total_port_r;
      compare_refused_r <= total_r > TOTAL_W'(total_cap_r);
      compare_over_r <= demand_total > (TOTAL_W + 1)'(total_cap_r);
      compare_room_r <= total_cap_r - total_r[UNIT_W-1:0];
      compare_assured_r <= total_assured_r;
    end
  end

  // Divide the room left by the assured sum
  assign divide_start = compare_valid_r & ~compare_refused_r & compare_over_r;

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      divide_port_r <= compare_port_r;
    end
  end

  cq_div_serial #(
      .NUM_W(NUM_W),
      .DEN_W(SUM_W),
      .QUO_W(QUO_W)
  ) u_divide (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_num     ({compare_room_r, SCALE_FRAC'(0)}),
      .i_den     (compare_assured_r),
      .o_busy    (divide_busy),
      .o_done    (divide_done),
      .o_quotient(divide_quotient)
  );

  // Stage each port's result, the quotient in its done cycle
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stage_scale_nxt[p] = stage_scale_r[p];
      if (divide_done && divide_port_r == PORT_W'(p)) begin
        stage_scale_nxt[p] = SCALE_W'(divide_quotient);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_refused_r <= '0;
      stage_scaled_r  <= '0;
      stage_scale_r   <= '0;
    end else begin
      stage_scale_r <= stage_scale_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (compare_valid_r && compare_port_r == PORT_W'(p)) begin
          stage_refused_r[p] <= compare_refused_r;
          stage_scaled_r[p]  <= ~compare_refused_r & compare_over_r;
          stage_scale_r[p]   <= SCALE_ONE;
        end
      end
    end
  end

  assign o_refused = stage_refused_r;
  assign o_scaled  = stage_scaled_r;
  assign o_scale   = stage_scale_nxt;

`ifndef SYNTHESIS
  // Walk reads come in pairs of two clock cycles at most, from cycle UPDATE_LANDED on
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_now_r.valid ##1 walk_now_r.valid |=> !walk_now_r.valid ##1 !walk_now_r.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_now_r.valid |-> i_checking && i_cycle >= CYCLE_W'(UPDATE_LANDED));

  // Each ONU's charge leaves the pipeline ONU_LATENCY clock cycles after its data
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      onu_valid |-> ##ONU_LATENCY charge_valid && charge_tag == $past(
      onu_tag, ONU_LATENCY
  ));

  // The sets are taken in cycle 1, before any charge
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      onu_valid |-> i_checking && i_cycle > CYCLE_CAPTURE);

  // Every division ends by the results, and the divider is free when one starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_done |-> i_checking);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_checking && i_cycle == CYCLE_LAST |-> !divide_busy && !compare_valid_r && !total_valid_r &&
      !overhead_done_r && !charge_valid && !onu_valid);
`endif

endmodule
