// Engine computation sequencer and slot arbiter

module cq_pass_ctrl
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ENGINE = 0,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int EST_WRITE_STAGE = 25,
    parameter int PLACE_WRITE_STAGE = 7,
    parameter int ROUND_WRITE_STAGE = 13,
    parameter int ROUND_LEAD = 4,
    localparam int PPE = NUM_PORTS / 2,
    localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int EIDX_W = $clog2(PPE) + LIDX_W,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int CAPACITY_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Requests
    input  cq_request_t             i_req,
    input  logic                    i_req_valid,
    output logic                    o_req_pop,
    output cq_request_t             o_req,
    output logic        [PIE_W-1:0] o_port_in_engine,

    // Figures of the running computation
    output logic                  o_comp_start,
    output logic                  o_active_bank,
    output logic [    OIDX_W-1:0] o_onu_start,
    output logic [   COUNT_W-1:0] o_budget,
    output logic [    UNIT_W-1:0] o_grant_cap,
    output logic [CAPACITY_W-1:0] o_capacity_base,

    // Passes
    output logic              o_est_running,
    output logic              o_place_running,
    output logic              o_issue,
    output logic [LIDX_W-1:0] o_issue_index,
    output logic              o_est_first,
    output logic              o_freeze,
    input  logic              i_refused_any,
    input  logic [LIDX_W-1:0] i_first_refused,
    output logic              o_est_done,

    // Surplus rounds
    input  logic [CAPACITY_W-1:0] i_charges,
    input  logic [   COUNT_W-1:0] i_records_taken,
    input  logic [COST_SUM_W-1:0] i_weight_na,
    input  logic [COST_SUM_W-1:0] i_weight_be,
    output logic                  o_alloc_load,
    output logic [    UNIT_W-1:0] o_capacity,
    output logic [   COUNT_W-1:0] o_free_records,
    input  logic [    UNIT_W-1:0] i_capacity_left,
    output logic                  o_round_start,
    output logic                  o_round_later,
    output logic                  o_round_tier_be,
    output logic [ QUANTUM_W-1:0] o_quantum,
    output logic                  o_round_running,
    input  logic                  i_round_hold,
    input  logic [COST_SUM_W-1:0] i_later_weight,
    input  logic                  i_unmet_any,
    input  logic [    LIDX_W-1:0] i_first_unmet,
    input  logic [    UNIT_W-1:0] i_charged,

    output logic       o_layout_start,
    input  logic       i_layout_done,
    input  logic       i_place_feed,
    input  logic [1:0] i_place_records,
    input  logic       i_records_complete,
    output logic       o_finish,

    // Software slot
    input  logic              i_slot_req,
    input  logic              i_slot_shadow,
    input  logic [EIDX_W-1:0] i_slot_index,
    output logic              o_slot_go,
    output logic              o_slot_bank
);

  localparam int TICK_W = $clog2(TCONTS_PER_PORT + EST_WRITE_STAGE + 1);
  localparam int INFLIGHT_W = LIDX_W + 1;
  localparam logic [TICK_W-1:0] PASS_ITEMS = TICK_W'(TCONTS_PER_PORT);
  localparam logic [TICK_W-1:0] EST_DEPTH = TICK_W'(EST_WRITE_STAGE);
  localparam logic [TICK_W-1:0] PLACE_DEPTH = TICK_W'(PLACE_WRITE_STAGE);
  localparam logic [TICK_W-1:0] EST_LAST = TICK_W'(TCONTS_PER_PORT + EST_WRITE_STAGE - 1);
  localparam logic [TICK_W-1:0] PLACE_LAST = TICK_W'(TCONTS_PER_PORT + PLACE_WRITE_STAGE - 1);
  localparam logic [TICK_W-1:0] ROUND_DEPTH = TICK_W'(ROUND_WRITE_STAGE);
  localparam logic [TICK_W-1:0] ROUND_LAST = TICK_W'(TCONTS_PER_PORT + ROUND_WRITE_STAGE - 1);
  localparam logic [COUNT_W-1:0] RECORDS_ALL = COUNT_W'(RECORDS_PER_FRAME);
  localparam int QUANTUM_SCALE = DEFICIT_FRAC + COST_FRAC;
  localparam int DIVIDEND_W = UNIT_W + QUANTUM_SCALE;
  localparam int DIVIDE_STEPS = QUANTUM_W + 1;
  localparam int WAIT_W = $clog2(DIVIDE_STEPS);
  localparam logic [WAIT_W-1:0] DIVIDE_WAIT = WAIT_W'(DIVIDE_STEPS - ROUND_LEAD - 1);
  localparam logic [1:0] ROUND_LAST_INDEX = 2'd3;
  localparam logic [UNIT_W:0] GRANT_ROOM = (UNIT_W + 1)'(frame_units(
      VARIANT
  ) - ploamu_units(
      VARIANT
  ));
  localparam logic [COUNT_W:0] RECORD_BUDGET = (COUNT_W + 1)'(RECORDS_PER_FRAME);
  localparam logic [CAPACITY_W-1:0] FRAME = CAPACITY_W'(frame_units(VARIANT));
  localparam int GUARD_W = 4;
  localparam logic [GUARD_W-1:0] SLOT_GUARD = GUARD_W'(14);
  localparam int SLOT_BUSY_STAGES = 3;
  localparam int DRAIN_W = 3;
  localparam logic [PIE_W:0] PORT_END = (PIE_W + 1)'(PPE);
  localparam int ENGINE_BASE = ENGINE * PPE;
  localparam int PORT_ENTRIES = 1 << PIE_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PREP,
    ST_EST,
    ST_EST_END,
    ST_SUM,
    ST_LOAD,
    ST_PICK,
    ST_DIVIDE,
    ST_ROUND,
    ST_ROUND_END,
    ST_LAYOUT_GO,
    ST_LAYOUT,
    ST_PLACE,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  state_e state_r;
  state_e state_nxt;
  cq_request_t req_r;
  logic [PIE_W-1:0] pie_r;

  // Per-port pointers, a power of two of entries so every index is defined
  logic [PORT_ENTRIES-1:0] bank_sel_r;
  logic [PORT_ENTRIES-1:0][LIDX_W-1:0] start_r;
  logic [PORT_ENTRIES-1:0][OIDX_W-1:0] onu_start_r;
  logic [PORT_ENTRIES-1:0][LIDX_W-1:0] na_start_r;
  logic [PORT_ENTRIES-1:0][LIDX_W-1:0] be_start_r;
  logic [PORT_ENTRIES-1:0][UNIT_W-1:0] na_charged_r;
  logic [PORT_ENTRIES-1:0][UNIT_W-1:0] be_charged_r;

  // Surplus rounds
  logic sum_settled_r;
  logic [UNIT_W-1:0] capacity;
  logic [1:0] round_r;
  logic [COST_SUM_W-1:0] later_weight_r;
  logic [COST_SUM_W-1:0] round_weight;
  logic [WAIT_W-1:0] divide_wait_r;
  logic [UNIT_W-1:0] last_charged;
  logic [UNIT_W-1:0] round_base;
  logic round_runs;
  logic round_last;
  logic divide_start;
  logic divide_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // The divider is started only from ST_PICK, so its busy flag is only checked
  logic divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUANTUM_W-1:0] quotient;
  logic [LIDX_W-1:0] round_visit;
  logic [LIDX_W-1:0] next_visit;
  logic pass_running;
  logic pass_near;

  // Setup figures
  logic [UNIT_W-1:0] gap_pair_r[2];
  logic [UNIT_W-1:0] gap_max;
  logic [UNIT_W:0] grant_room;
  logic [COUNT_W-1:0] budget_r;
  logic [UNIT_W-1:0] grant_cap_r;
  logic [CAPACITY_W-1:0] frame_less_spill_r;
  logic [UNIT_W:0] end_past_spill;
  logic [UNIT_W-1:0] window_past_spill;
  logic [CAPACITY_W-1:0] window_past_spill_r;
  logic [CAPACITY_W-1:0] capacity_base_r;

  // Pass progress
  logic running;
  logic advance;
  logic pass_end;
  logic [TICK_W-1:0] tick_r;
  logic [LIDX_W-1:0] visit_start_r;
  logic [TICK_W-1:0] write_depth;
  logic [TICK_W-1:0] last_tick;
  logic issue;
  logic retire;
  logic [LIDX_W-1:0] issue_index_r;
  logic [LIDX_W-1:0] oldest_r;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [1:0] idle_count_r;
  logic [DRAIN_W-1:0] drain_count_r;

  // Slot arbitration
  logic [PIE_W-1:0] slot_pie;
  logic [LIDX_W-1:0] slot_local;
  logic [LIDX_W-1:0] slot_offset;
  logic slot_hit;
  logic slot_busy;
  logic slot_ready;
  logic slot_go_r;
  logic [SLOT_BUSY_STAGES-1:0] slot_stage_r;
  logic [GUARD_W-1:0] guard_r;

  // Sequence the computation
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (i_req_valid && i_init_done) state_nxt = ST_SETUP;
      ST_SETUP: state_nxt = ST_PREP;
      ST_PREP: state_nxt = ST_EST;
      ST_EST: if (pass_end) state_nxt = ST_EST_END;
      ST_EST_END: state_nxt = ST_SUM;
      ST_SUM: if (sum_settled_r) state_nxt = ST_LOAD;
      ST_LOAD: state_nxt = ST_PICK;
      ST_PICK: begin
        if (round_runs) begin
          state_nxt = ST_DIVIDE;
        end else if (round_last) begin
          state_nxt = ST_LAYOUT_GO;
        end
      end
      ST_DIVIDE: if (divide_wait_r == '0) state_nxt = ST_ROUND;
      ST_ROUND: if (pass_end) state_nxt = ST_ROUND_END;
      ST_ROUND_END: state_nxt = round_last ? ST_LAYOUT_GO : ST_PICK;
      ST_LAYOUT_GO: state_nxt = ST_LAYOUT;
      ST_LAYOUT: if (i_layout_done) state_nxt = ST_PLACE;
      ST_PLACE: if (pass_end) state_nxt = ST_DRAIN;
      ST_DRAIN: if (i_records_complete || drain_count_r == '1) state_nxt = ST_FINISH;
      ST_FINISH: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Take the request
  assign o_req_pop = (state_r == ST_IDLE) & i_req_valid & i_init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      pie_r <= '0;
    end else if (o_req_pop) begin
      req_r <= i_req;
      pie_r <= PIE_W'(i_req.port - PORT_W'(ENGINE_BASE));
    end
  end

  // Flip the banks, move the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_sel_r <= '0;
      start_r <= '0;
      onu_start_r <= '0;
      na_start_r <= '0;
      be_start_r <= '0;
    end else begin
      if (state_r == ST_SETUP && req_r.commit) begin
        bank_sel_r[pie_r] <= ~bank_sel_r[pie_r];
      end
      if (state_r == ST_EST_END && i_refused_any) begin
        start_r[pie_r] <= i_first_refused;
      end
      if (state_r == ST_FINISH) begin
        onu_start_r[pie_r] <= onu_start_r[pie_r] + 1'b1;
      end
      if (state_r == ST_ROUND_END && !round_r[0] && i_unmet_any) begin
        if (round_r[1]) begin
          be_start_r[pie_r] <= i_first_unmet;
        end else begin
          na_start_r[pie_r] <= i_first_unmet;
        end
      end
    end
  end

  // Derive budget, grant cap and capacity base
  assign gap_max = (gap_pair_r[0] > gap_pair_r[1]) ? gap_pair_r[0] : gap_pair_r[1];
  assign grant_room = GRANT_ROOM - (UNIT_W + 1)'(gap_max);

  // Count the window only where it lies past the spill, so the quiet length is their union
  assign end_past_spill = {1'b0, req_r.quiet_end} - {1'b0, req_r.spill};

  always_comb begin
    if (req_r.quiet_start > req_r.spill) begin
      window_past_spill = req_r.quiet_end - req_r.quiet_start;
    end else if (end_past_spill[UNIT_W]) begin
      window_past_spill = '0;
    end else begin
      window_past_spill = end_past_spill[UNIT_W-1:0];
    end
  end

  // Both passes visit from the start pointer the computation began with
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_start_r <= '0;
    end else if (state_r == ST_SETUP) begin
      visit_start_r <= start_r[pie_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      gap_pair_r[0] <= (req_r.cfg.gap[0] > req_r.cfg.gap[1]) ? req_r.cfg.gap[0] : req_r.cfg.gap[1];
      gap_pair_r[1] <= (req_r.cfg.gap[2] > req_r.cfg.gap[3]) ? req_r.cfg.gap[2] : req_r.cfg.gap[3];
      budget_r <= ({1'b0, req_r.cfg.surplus_reserve} > RECORD_BUDGET) ? '0
          : COUNT_W'(RECORD_BUDGET - {1'b0, req_r.cfg.surplus_reserve});
      frame_less_spill_r <= FRAME - CAPACITY_W'(req_r.spill);
      window_past_spill_r <= CAPACITY_W'(window_past_spill);
    end
    if (state_r == ST_PREP) begin
      grant_cap_r <= grant_room[UNIT_W] ? '0 : grant_room[UNIT_W-1:0];
      capacity_base_r <= frame_less_spill_r - window_past_spill_r;
    end
  end

  // Size the capacity and records left for surplus
  // The charges of the last takings settle in the two clock cycles of ST_SUM, so the capacity is
  // formed from them as it is loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_settled_r <= 1'b0;
    end else begin
      sum_settled_r <= (state_r == ST_SUM) & ~sum_settled_r;
    end
  end

  assign capacity = (capacity_base_r[CAPACITY_W-1] || (capacity_base_r <= i_charges)) ? '0
      : UNIT_W'(capacity_base_r - i_charges);

  // Pick the round's weight, skip a round with no capacity or weight
  always_comb begin
    case (round_r)
      2'd0: round_weight = i_weight_na;
      2'd2: round_weight = i_weight_be;
      default: round_weight = later_weight_r;
    endcase
  end

  assign round_runs = (i_capacity_left != '0) & (round_weight != '0);

  // Leave the tier's last charges out of a first round's quantum
  assign last_charged = round_r[1] ? be_charged_r[pie_r] : na_charged_r[pie_r];
  assign round_base = round_r[0] ? i_capacity_left
      : (i_capacity_left > last_charged) ? i_capacity_left - last_charged : '0;

  // Keep each tier's first-round charges for the port's next computation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      na_charged_r <= '0;
      be_charged_r <= '0;
    end else if (!round_r[0]) begin
      if (state_r == ST_ROUND_END) begin
        if (round_r[1]) begin
          be_charged_r[pie_r] <= i_charged;
        end else begin
          na_charged_r[pie_r] <= i_charged;
        end
      end else if (state_r == ST_PICK && !round_runs) begin
        if (round_r[1]) begin
          be_charged_r[pie_r] <= '0;
        end else begin
          na_charged_r[pie_r] <= '0;
        end
      end
    end
  end

  assign round_last   = round_r == ROUND_LAST_INDEX;
  assign divide_start = (state_r == ST_PICK) & round_runs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= '0;
      later_weight_r <= '0;
    end else begin
      if (state_r == ST_LOAD) begin
        round_r <= '0;
      end
      if ((state_r == ST_PICK && !round_runs) || state_r == ST_ROUND_END) begin
        round_r <= round_r + 1'b1;
      end

      // A first round that does not run leaves its later round no weight
      if (state_r == ST_PICK && !round_runs && !round_r[0]) begin
        later_weight_r <= '0;
      end
      if (state_r == ST_ROUND_END && !round_r[0]) begin
        later_weight_r <= i_later_weight;
      end
    end
  end

  // Issue the round's first T-CONTs in the last clock cycles of the division
  // They reach the quantum's product only after the quotient is loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divide_wait_r <= '0;
    end else if (divide_start) begin
      divide_wait_r <= DIVIDE_WAIT;
    end else if (divide_wait_r != '0) begin
      divide_wait_r <= divide_wait_r - 1'b1;
    end
  end

  cq_div_serial #(
      .NUM_W(DIVIDEND_W),
      .DEN_W(COST_SUM_W),
      .QUO_W(QUANTUM_W)
  ) u_quantum_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_num     ({round_base, QUANTUM_SCALE'(0)}),
      .i_den     (round_weight),
      .o_busy    (divide_busy),
      .o_done    (divide_done),
      .o_quotient(quotient)
  );

  // Visit a round from its tier's pointer
  assign round_visit = round_r[1] ? be_start_r[pie_r] : na_start_r[pie_r];
  assign next_visit = (state_r == ST_DIVIDE) ? round_visit : visit_start_r;

  // Count the cycles of a pass; rounds hold only for the allocator
  assign pass_running = (state_r == ST_EST) | (state_r == ST_PLACE);
  assign running = pass_running | (state_r == ST_ROUND);
  assign advance = pass_running ? ~o_freeze : running & ~i_round_hold;

  always_comb begin
    write_depth = PLACE_DEPTH;
    last_tick   = PLACE_LAST;
    if (state_r == ST_EST) begin
      write_depth = EST_DEPTH;
      last_tick   = EST_LAST;
    end else if (state_r == ST_ROUND) begin
      write_depth = ROUND_DEPTH;
      last_tick   = ROUND_LAST;
    end
  end

  assign issue = advance & (tick_r < PASS_ITEMS);
  assign retire = advance & (tick_r >= write_depth);
  assign pass_end = advance & (tick_r == last_tick);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
      issue_index_r <= '0;
      oldest_r <= '0;
      inflight_r <= '0;
    end else if (!running) begin
      tick_r <= '0;
      issue_index_r <= next_visit;
      oldest_r <= next_visit;
      inflight_r <= '0;
    end else begin
      if (advance) begin
        tick_r <= tick_r + 1'b1;
      end
      if (issue) begin
        issue_index_r <= issue_index_r + 1'b1;
      end
      if (retire) begin
        oldest_r <= oldest_r + 1'b1;
      end
      inflight_r <= inflight_r + INFLIGHT_W'(issue) - INFLIGHT_W'(retire);
    end
  end

  // Leave idle cycles after a placed T-CONT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_count_r <= '0;
    end else if (i_place_feed) begin
      idle_count_r <= i_place_records - 1'b1;
    end else if (idle_count_r != '0) begin
      idle_count_r <= idle_count_r - 1'b1;
    end
  end

  // Bound the wait for the last records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
    end else if (state_r == ST_DRAIN) begin
      drain_count_r <= drain_count_r + 1'b1;
    end else begin
      drain_count_r <= '0;
    end
  end

  assign o_freeze = slot_go_r | (idle_count_r != '0);

  // Hold a slot on an entry between read and write-back
  assign slot_pie = PIE_W'({1'b0, i_slot_index} >> LIDX_W);
  assign slot_local = i_slot_index[LIDX_W-1:0];
  assign slot_offset = slot_local - oldest_r;
  assign slot_hit = pass_running & (slot_pie == pie_r) & ({1'b0, slot_offset} <= inflight_r);

  // Grant one slot in sixteen cycles during a pass. The spacing also holds in the clock cycle
  // before a pass starts, because a slot granted there lands inside the pass.
  assign pass_near = pass_running | (state_r == ST_PREP) | (state_r == ST_LAYOUT);

  assign slot_busy = slot_go_r | (|slot_stage_r);
  assign slot_ready = i_slot_req & i_init_done & ~slot_busy & ~slot_hit
      & (~pass_near | (guard_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_go_r <= 1'b0;
      slot_stage_r <= '0;
      guard_r <= '0;
    end else begin
      slot_go_r <= slot_ready;
      slot_stage_r <= {slot_stage_r[SLOT_BUSY_STAGES-2:0], slot_go_r};
      if (slot_go_r) begin
        guard_r <= SLOT_GUARD;
      end else if (guard_r != '0) begin
        guard_r <= guard_r - 1'b1;
      end
    end
  end

  // Drive the outputs
  assign o_req = req_r;
  assign o_port_in_engine = pie_r;
  assign o_comp_start = state_r == ST_PREP;
  assign o_active_bank = bank_sel_r[pie_r];
  assign o_onu_start = onu_start_r[pie_r];
  assign o_budget = budget_r;
  assign o_grant_cap = grant_cap_r;
  assign o_capacity_base = capacity_base_r;
  assign o_est_running = state_r == ST_EST;
  assign o_est_first = (state_r == ST_EST) & issue & (tick_r == '0);
  assign o_place_running = state_r == ST_PLACE;
  assign o_issue = issue;
  assign o_issue_index = issue_index_r;
  assign o_est_done = state_r == ST_EST_END;
  assign o_alloc_load = state_r == ST_LOAD;
  assign o_capacity = capacity;
  assign o_free_records = RECORDS_ALL - i_records_taken;
  assign o_round_start = divide_done;
  assign o_round_later = round_r[0];
  assign o_round_tier_be = round_r[1];
  assign o_quantum = quotient;
  assign o_round_running = state_r == ST_ROUND;
  assign o_layout_start = state_r == ST_LAYOUT_GO;
  assign o_finish = state_r == ST_FINISH;
  assign o_slot_go = slot_go_r;
  assign o_slot_bank = bank_sel_r[slot_pie] ^ i_slot_shadow;

`ifndef SYNTHESIS
  // The estimate pass issues its first T-CONT once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_est_first |-> o_issue_index == visit_start_r);

  // Pop only a waiting request
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_pop |-> i_req_valid);

  // Requests of this engine only
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_pop |-> ({1'b0, PIE_W'(i_req.port - PORT_W'(ENGINE_BASE))} < PORT_END)
      && (int'(i_req.port) >= ENGINE_BASE));

  // Slot on a port of this engine
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_req |-> {1'b0, slot_pie} < PORT_END);

  // No granted slot on an entry in flight
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go_r && pass_running && slot_pie == pie_r |-> {1'b0, slot_offset} >= inflight_r);

  // Slots spaced during a pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_go_r && pass_running |-> ##1 (!slot_go_r || !pass_running) [* 15]);

  // Rounds run only with capacity and weight, the frame's records never run out
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_round_start |-> i_capacity_left != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_LOAD |-> i_records_taken <= RECORDS_ALL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DIVIDE |-> !divide_start);

  // The quotient arrives in the round's first clock cycles, before any hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done |-> state_r == ST_ROUND && tick_r == TICK_W'(ROUND_LEAD - 1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_round_hold |-> state_r == ST_ROUND && tick_r >= TICK_W'(ROUND_LEAD));

  // Placement spacing respected
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_feed |-> !o_freeze);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_feed |-> i_place_records != '0);

  // Records of the list complete at its end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_DRAIN && state_nxt == ST_FINISH |-> i_records_complete);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_req_valid, i_slot_req, i_layout_done, i_place_feed}
  ));
`endif

endmodule
