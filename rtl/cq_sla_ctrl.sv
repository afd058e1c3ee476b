// SLA shadow sums and commit check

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
    // ONU numbers past ONUS_PER_PORT alias onto the low bits, as in the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ ONU_W-1:0] i_sum_sub_onu,
    input logic [ ONU_W-1:0] i_sum_add_onu,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                 i_index_valid,
    input logic [   PORT_W-1:0] i_index_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    ONU_W-1:0] i_index_onu,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int DELTA_W = UNIT_W + 1;
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // Guaranteed sum and shadow profile index per ONU, two ONUs to a word of the port's RAM
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int LANE_W = 1;
  localparam int LANES = 1 << LANE_W;
  localparam int WORDS = ONUS_PER_PORT / LANES;
  localparam int WORD_ADDR_W = OIDX_W - LANE_W;
  localparam int ONU_SUM_W = $clog2(TCONTS_PER_PORT) + UNIT_W + 1;
  localparam int AMOUNT_W = UNIT_W + 1;
  localparam int ONU_DELTA_W = AMOUNT_W + 2;
  localparam int LANE_DATA_W = PROFILE_W + ONU_SUM_W;
  localparam int WORD_W = LANES * LANE_DATA_W;
  localparam logic [WORD_ADDR_W-1:0] SWEEP_LAST = WORD_ADDR_W'(WORDS - 1);

  // Overhead of one ONU and of the port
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
  localparam int CHECK_CYCLES = NUM_PORTS * (ONUS_PER_PORT + CHECK_CYCLES_PER_PORT);
  localparam int WALK_GAP = 13;
  localparam int SLOT = ONUS_PER_PORT + WALK_GAP;
  localparam int ONU_LATENCY = 4;
  localparam int TAIL = RAM_LATENCY + LANES - 1 + ONU_LATENCY + 3 + QUO_W + 1;
  localparam int FIRST_READ = CHECK_CYCLES - 1 - (NUM_PORTS - 1) * SLOT - (ONUS_PER_PORT - LANES) -
      TAIL;
  localparam int CYCLE_W = $clog2(CHECK_CYCLES + 1);
  localparam int WALK_LEAD = 3;
  localparam int PHASE_W = $clog2(SLOT);
  localparam logic [CYCLE_W-1:0] CYCLE_CAPTURE = CYCLE_W'(1);
  localparam logic [CYCLE_W-1:0] CYCLE_WALK = CYCLE_W'(FIRST_READ - WALK_LEAD - 1);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(CHECK_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT - 1);
  localparam logic [PHASE_W-1:0] PHASE_READ_END = PHASE_W'(2 * WORDS - WORDS % 2);
  localparam logic [PHASE_W-1:0] PHASE_READ_LAST = PHASE_W'(4 * ((WORDS - 1) / 2) + (WORDS - 1) % 2);
  localparam logic [PORT_W-1:0] PORT_LAST = PORT_W'(NUM_PORTS - 1);

  // Updates come at least four clock cycles apart, and one by cycle 1 of the check has written
  // its words by cycle 6
  localparam int SUM_SPACING = 4;
  localparam int UPDATE_LANDED = 7;

  typedef logic [NUM_PROFILES-1:0][UNIT_W-1:0] gap_set_t;
  typedef logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shift_set_t;
  typedef logic [NUM_PROFILES-1:0] fec_set_t;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    logic [ONU_SUM_W-1:0] sum;
  } lane_t;

  // Read-modify-write of one RAM word, and its write-back with the change of each lane
  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [WORD_ADDR_W-1:0] word;
    logic [LANES-1:0]       sub_lanes;
    logic [LANES-1:0]       add_lanes;
    logic [AMOUNT_W-1:0]    sub_amount;
    logic [AMOUNT_W-1:0]    add_amount;
    logic [LANES-1:0]       set_profile;
    logic [PROFILE_W-1:0]   profile;
  } word_op_t;

  typedef struct packed {
    logic                              valid;
    logic [NUM_PORTS-1:0]              port_select;
    logic                              from_written;
    logic [PORT_W-1:0]                 port;
    logic [WORD_ADDR_W-1:0]            word;
    logic [LANES-1:0][ONU_DELTA_W-1:0] delta;
    logic [LANES-1:0]                  set_profile;
    logic [PROFILE_W-1:0]              profile;
  } word_change_t;

  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [WORD_ADDR_W-1:0] word;
    logic [WORD_W-1:0]      data;
  } word_write_t;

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

  // Shadow sums
  logic [NUM_PORTS-1:0][SUM_W-1:0] fixed_sum_r;
  logic [NUM_PORTS-1:0][SUM_W-1:0] assured_sum_r;
  logic sum_valid_r;
  logic [PORT_W-1:0] sum_port_r;
  logic signed [DELTA_W-1:0] fixed_delta_r;
  logic signed [DELTA_W-1:0] assured_delta_r;
  logic [SUM_W-1:0] fixed_read;
  logic [SUM_W-1:0] assured_read;
  logic [SUM_W-1:0] fixed_selected;
  logic [SUM_W-1:0] assured_selected;
  logic [SUM_W+1:0] fixed_total;
  logic [SUM_W+1:0] assured_total;
  logic [SUM_W-1:0] fixed_sum_nxt;
  logic [SUM_W-1:0] assured_sum_nxt;

  // Word updates
  logic sub_need;
  logic add_need;
  logic [OIDX_W-1:0] sub_onu;
  logic [OIDX_W-1:0] add_onu;
  logic [OIDX_W-1:0] index_onu;
  logic [AMOUNT_W-1:0] sub_amount;
  logic [AMOUNT_W-1:0] add_amount;
  logic same_word;
  word_op_t first_op;
  word_op_t second_op;
  word_op_t second_d1_r;
  word_op_t held_op_r;
  word_op_t read_op;
  word_op_t read_op_d1_r;
  logic [NUM_PORTS-1:0] port_free;
  logic first_free;
  logic held_free;
  logic issue_first;
  logic issue_held;
  logic first_wait;
  word_change_t change_nxt;
  word_change_t change_r;
  logic [WORD_W-1:0] word_read;
  lane_t [LANES-1:0] old_lanes;
  word_write_t write_nxt;
  word_write_t write_r;
  logic [WORD_W-1:0] written_data_r;

  // Per-port RAMs
  logic sweep_r;
  logic [WORD_ADDR_W-1:0] sweep_addr_r;
  logic [NUM_PORTS-1:0] ram_en;
  logic [NUM_PORTS-1:0] ram_we;
  logic [NUM_PORTS-1:0][WORD_ADDR_W-1:0] ram_addr;
  logic [NUM_PORTS-1:0][WORD_W-1:0] ram_wdata;
  logic [NUM_PORTS-1:0][WORD_W-1:0] ram_rdata;
  logic [NUM_PORTS-1:0] op_reads;
  logic [NUM_PORTS-1:0] op_writes;
  logic [NUM_PORTS-1:0] walk_reads;
  logic [NUM_PORTS-1:0] walk_reads_soon;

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
  if (FIRST_READ < UPDATE_LANDED || SLOT < QUO_W + 1) begin : g_walk_check
    $error("cq_sla_ctrl check walk does not fit CHECK_CYCLES_PER_PORT");
  end

  // Register the sum update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= i_sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      sum_port_r <= i_sum_port;
      fixed_delta_r <= $signed({1'b0, i_sum_add_fixed}) - $signed({1'b0, i_sum_sub_fixed});
      assured_delta_r <= $signed({1'b0, i_sum_add_assured}) - $signed({1'b0, i_sum_sub_assured});
    end
  end

  // Select the updated port's sums a clock cycle ahead
  // A change of the same port in that clock cycle is taken from the adder, so the sums are the
  // ones a read in the update's own clock cycle would give.
  always_comb begin
    fixed_read   = '0;
    assured_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_sum_port == PORT_W'(p)) begin
        fixed_read   = fixed_sum_r[p];
        assured_read = assured_sum_r[p];
      end
    end
    if (sum_valid_r && (sum_port_r == i_sum_port)) begin
      fixed_read   = fixed_sum_nxt;
      assured_read = assured_sum_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      fixed_selected   <= fixed_read;
      assured_selected <= assured_read;
    end
  end

  // Apply the change, clamped to the sum range
  assign fixed_total = $unsigned($signed({2'b00, fixed_selected}) + (SUM_W + 2)'(fixed_delta_r));
  assign assured_total = $unsigned(
      $signed({2'b00, assured_selected}) + (SUM_W + 2)'(assured_delta_r)
  );

  always_comb begin
    fixed_sum_nxt = fixed_total[SUM_W-1:0];
    if (fixed_total[SUM_W+1]) begin
      fixed_sum_nxt = '0;
    end else if (fixed_total[SUM_W]) begin
      fixed_sum_nxt = SUM_MAX;
    end
    assured_sum_nxt = assured_total[SUM_W-1:0];
    if (assured_total[SUM_W+1]) begin
      assured_sum_nxt = '0;
    end else if (assured_total[SUM_W]) begin
      assured_sum_nxt = SUM_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_sum_r   <= '0;
      assured_sum_r <= '0;
    end else if (sum_valid_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sum_port_r == PORT_W'(p)) begin
          fixed_sum_r[p]   <= fixed_sum_nxt;
          assured_sum_r[p] <= assured_sum_nxt;
        end
      end
    end
  end

  // Split an update into at most two word operations
  assign sub_need = i_sum_valid & i_sum_sub_guaranteed;
  assign add_need = i_sum_valid & i_sum_add_guaranteed;
  assign sub_onu = i_sum_sub_onu[OIDX_W-1:0];
  assign add_onu = i_sum_add_onu[OIDX_W-1:0];
  assign index_onu = i_index_onu[OIDX_W-1:0];
  assign sub_amount = AMOUNT_W'(i_sum_sub_fixed) + AMOUNT_W'(i_sum_sub_assured);
  assign add_amount = AMOUNT_W'(i_sum_add_fixed) + AMOUNT_W'(i_sum_add_assured);
  assign same_word = sub_onu[OIDX_W-1:LANE_W] == add_onu[OIDX_W-1:LANE_W];

  always_comb begin
    first_op = '0;
    first_op.port = i_sum_port;
    first_op.word = sub_need ? sub_onu[OIDX_W-1:LANE_W] : add_onu[OIDX_W-1:LANE_W];
    first_op.valid = sub_need | add_need;
    first_op.sub_amount = sub_amount;
    first_op.add_amount = add_amount;
    if (sub_need) begin
      first_op.sub_lanes[sub_onu[LANE_W-1:0]] = 1'b1;
    end
    if (add_need && (!sub_need || same_word)) begin
      first_op.add_lanes[add_onu[LANE_W-1:0]] = 1'b1;
    end

    // Take a shadow index as a word operation of its own
    if (i_index_valid) begin
      first_op.valid = 1'b1;
      first_op.port = i_index_port;
      first_op.word = index_onu[OIDX_W-1:LANE_W];
      first_op.set_profile[index_onu[LANE_W-1:0]] = 1'b1;
      first_op.profile = i_index_profile;
    end

    second_op = '0;
    second_op.port = i_sum_port;
    second_op.word = add_onu[OIDX_W-1:LANE_W];
    second_op.valid = sub_need & add_need & ~same_word;
    second_op.add_amount = add_amount;
    second_op.add_lanes[add_onu[LANE_W-1:0]] = 1'b1;
  end

  // Read the first word at once and the second one two clock cycles later
  // A word is written back three clock cycles after its read. A read waits while its port's RAM
  // takes a walk read or a write-back in its clock cycle, or a walk read in that of its own
  // write-back. Only a deactivation's single operation meets the walk, and it waits at most three
  // clock cycles.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_free[p] = !walk_reads[p] && !walk_reads_soon[p] && !op_writes[p];
    end
    first_free = 1'b0;
    held_free  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (first_op.port == PORT_W'(p)) first_free = port_free[p];
      if (held_op_r.port == PORT_W'(p)) held_free = port_free[p];
    end
  end

  assign issue_held  = held_op_r.valid & held_free;
  assign issue_first = first_op.valid & ~held_op_r.valid & first_free;
  assign first_wait  = first_op.valid & ~issue_first;

  always_comb begin
    read_op = '0;
    if (issue_held) begin
      read_op = held_op_r;
    end else if (issue_first) begin
      read_op = first_op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_d1_r <= '0;
      held_op_r   <= '0;
    end else begin
      second_d1_r <= second_op;
      if (held_op_r.valid && !issue_held) begin
        held_op_r <= held_op_r;
      end else if (first_wait) begin
        held_op_r <= first_op;
      end else begin
        held_op_r <= second_d1_r;
      end
    end
  end

  // Net the lanes' changes and match earlier write-backs of the word while the read is in flight
  always_comb begin
    change_nxt.valid = read_op_d1_r.valid;
    change_nxt.port = read_op_d1_r.port;
    change_nxt.word = read_op_d1_r.word;
    change_nxt.set_profile = read_op_d1_r.set_profile;
    change_nxt.profile = read_op_d1_r.profile;
    for (int p = 0; p < NUM_PORTS; p++) begin
      change_nxt.port_select[p] = read_op_d1_r.port == PORT_W'(p);
    end
    change_nxt.from_written = write_r.valid && (write_r.port == read_op_d1_r.port) &&
        (write_r.word == read_op_d1_r.word);
    for (int l = 0; l < LANES; l++) begin
      change_nxt.delta[l] = (read_op_d1_r.add_lanes[l] ? ONU_DELTA_W'(read_op_d1_r.add_amount) : '0) -
          (read_op_d1_r.sub_lanes[l] ? ONU_DELTA_W'(read_op_d1_r.sub_amount) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_op_d1_r <= '0;
      change_r <= '0;
    end else begin
      read_op_d1_r <= read_op;
      change_r <= change_nxt;
    end
  end

  // Clear the RAMs after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == SWEEP_LAST) begin
        sweep_r <= 1'b0;
      end
    end
  end

  // Take the word read two clock cycles ago, or a write-back of it that the read missed
  // Reads of one port are at least two clock cycles apart, so only the write-back of a read two
  // clock cycles earlier can fall between a read and its data.
  always_comb begin
    word_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      word_read |= ram_rdata[p] & {WORD_W{change_r.port_select[p]}};
    end
    if (change_r.from_written) begin
      word_read = written_data_r;
    end
  end

  // Update the lanes and register the word for its write-back
  always_comb begin
    old_lanes = word_read;
    write_nxt.valid = change_r.valid;
    write_nxt.port = change_r.port;
    write_nxt.word = change_r.word;
    for (int l = 0; l < LANES; l++) begin
      lane_t new_lane;
      new_lane.sum = old_lanes[l].sum + {
        {(ONU_SUM_W - ONU_DELTA_W) {change_r.delta[l][ONU_DELTA_W-1]}}, change_r.delta[l]
      };
      new_lane.profile = change_r.set_profile[l] ? change_r.profile : old_lanes[l].profile;
      write_nxt.data[l*LANE_DATA_W+:LANE_DATA_W] = new_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= write_nxt;
    end
  end

  // Keep the last word written for a read that missed it
  always_ff @(posedge i_clk) begin
    if (write_r.valid) begin
      written_data_r <= write_r.data;
    end
  end

  // Share each port's RAM between the sweep, the updates and the walk
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      op_reads[p] = read_op.valid && (read_op.port == PORT_W'(p));
      op_writes[p] = write_r.valid && (write_r.port == PORT_W'(p));
      walk_reads[p] = walk_now_r.read && (walk_now_r.port == PORT_W'(p));
      walk_reads_soon[p] = walk_early.valid && (walk_early.port == PORT_W'(p));
      ram_en[p] = sweep_r | op_reads[p] | op_writes[p] | walk_reads[p];
      ram_we[p] = sweep_r | op_writes[p];
      ram_wdata[p] = sweep_r ? '0 : write_r.data;
      if (sweep_r) begin
        ram_addr[p] = sweep_addr_r;
      end else if (op_writes[p]) begin
        ram_addr[p] = write_r.word;
      end else if (op_reads[p]) begin
        ram_addr[p] = read_op.word;
      end else begin
        ram_addr[p] = walk_now_r.word;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ram
    cq_ram_1rw #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_onus (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[p]),
        .i_we   (ram_we[p]),
        .i_addr (ram_addr[p]),
        .i_wdata(ram_wdata[p]),
        .o_rdata(ram_rdata[p])
    );
  end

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

  // Step through the ports, one slot each, scheduling a read WALK_LEAD clock cycles ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_on_r <= 1'b0;
      walk_port_r <= '0;
      walk_phase_r <= '0;
    end else if (checking_r && cycle_r == CYCLE_WALK) begin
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
        walk_early.valid = walk_on_r && set_r[p] && !walk_phase_r[1] &&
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
      walk_d1_r.read <= walk_early.read & ~sweep_r;
      walk_d2_r <= walk_d1_r;
      walk_d2_r.read <= walk_d1_r.read & ~sweep_r;
      walk_now_r <= walk_d2_r;
      walk_now_r.read <= walk_d2_r.read & ~sweep_r;
      walk_d3_r <= walk_now_r;
      walk_data_r <= walk_d3_r;
    end
  end

  always_comb begin
    walk_word = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (walk_data_r.port == PORT_W'(p) && walk_data_r.read) walk_word = ram_rdata[p];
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
        onu_gap   = check_gap_r[p][onu_lane.profile];
        onu_shift = check_shift_r[p][onu_lane.profile];
        onu_fec   = check_fec_r[p][onu_lane.profile];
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

  // Add the fixed sum, then compare against the capacity
  always_comb begin
    fixed_check = '0;
    assured_check = '0;
    cap_check = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (overhead_port_r == PORT_W'(p)) begin
        fixed_check = fixed_sum_r[p];
        assured_check = assured_sum_r[p];
        cap_check = i_guar_cap[p];
      end
    end
  end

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
      total_r <= TOTAL_W'(overhead_r) + TOTAL_W'(fixed_check);
      total_port_r <= overhead_port_r;
      total_assured_r <= assured_check;
      total_cap_r <= cap_check;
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
      irq_refused_r <= publish & |(set_r & stage_refused_r);
      irq_scaled_r  <= publish & |(set_r & stage_scaled_r);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (publish && set_r[p]) begin
          armed_r[p]   <= ~stage_refused_r[p];
          refused_r[p] <= stage_refused_r[p];
          scaled_r[p]  <= stage_scaled_r[p];
          if (!stage_refused_r[p]) begin
            pending_scale_r[p] <= stage_scale_nxt[p];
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

  assign o_init_done = ~sweep_r;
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
  // Updates follow the init sweep, one kind at a time, spaced for the word pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid || i_index_valid |->
      !sweep_r && !(i_sum_valid && i_index_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid || i_index_valid |=> !(i_sum_valid || i_index_valid) [* (SUM_SPACING - 1)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> {1'b0, i_sum_port} < (PORT_W + 1)'(NUM_PORTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_index_valid |-> {1'b0, i_index_port} < (PORT_W + 1)'(NUM_PORTS));

  // Sums never go below zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid_r |-> !fixed_total[SUM_W+1] && !assured_total[SUM_W+1]);

  // An ONU's sum stays between zero and its port's T-CONTs at their largest figures
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    logic signed [ONU_SUM_W+1:0] lane_result;
    assign lane_result = $signed(
        {2'b00, old_lanes[l].sum}
    ) + (ONU_SUM_W + 2)'($signed(
        change_r.delta[l]
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        change_r.valid |-> lane_result >= 0 && lane_result < (ONU_SUM_W + 2)'(1 << ONU_SUM_W));
  end

  // A shadow index or a shadow write never reaches a port whose ONUs the walk reads, so a
  // delayed word operation has no second one behind it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> !second_op.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> !i_index_valid);

  // A waiting operation is never displaced, a second word is read two clock cycles after the
  // first, and reads of one port are never in back-to-back clock cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_op_r.valid && !issue_held |-> !first_op.valid && !second_d1_r.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> ##[1:3] issue_held);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_d1_r.valid |=> issue_held);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_op.valid && read_op_d1_r.valid |-> read_op.port != read_op_d1_r.port);

  // After cycle 1 a checked port takes deactivations only, the table engine answering busy
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_window_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checking_r && set_r[p] && cycle_r > CYCLE_CAPTURE |->
        !(i_index_valid && i_index_port == PORT_W'(p)) &&
        !(i_sum_valid && i_sum_add_guaranteed && i_sum_port == PORT_W'(p)));
  end

  // Each RAM takes one access per clock cycle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ram_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {sweep_r, op_reads[p], op_writes[p], walk_reads[p]}
    ));
  end

  // Walk reads come in pairs of two clock cycles at most, from cycle UPDATE_LANDED on
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_now_r.valid ##1 walk_now_r.valid |=> !walk_now_r.valid ##1 !walk_now_r.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_now_r.valid |-> checking_r && cycle_r >= CYCLE_W'(UPDATE_LANDED));

  // Each ONU's charge leaves the pipeline ONU_LATENCY clock cycles after its data
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      onu_valid |-> ##ONU_LATENCY charge_valid && charge_tag == $past(
      onu_tag, ONU_LATENCY
  ));

  // The sets are taken in cycle 1, before any charge
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      onu_valid |-> checking_r && cycle_r > CYCLE_CAPTURE);

  // Results exactly CHECK_CYCLES clock cycles after the commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start |=> o_checking [* (CHECK_CYCLES - 1)] ##1 !o_checking);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start && |i_commit_ports |-> ##CHECK_CYCLES (o_armed | o_refused) != '0);

  // Every division ends by the results, and the divider is free when one starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_done |-> checking_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      publish |-> !divide_busy && !compare_valid_r && !total_valid_r && !overhead_done_r &&
      !charge_valid && !onu_valid);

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
      {i_sum_valid, i_index_valid, i_commit_valid, i_commit_taken, i_copy_done}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> !$isunknown(
      {i_sum_sub_guaranteed, i_sum_add_guaranteed}
  ));
`endif

endmodule
