// Pass controller mutant miter

module cq_pass_ctrl_mutant_miter
  import cq_pkg::*;
#(
    parameter  int VARIANT           = VARIANT_XGS,
    parameter  int ENGINE            = 0,
    parameter  int NUM_PORTS         = 8,
    parameter  int TCONTS_PER_PORT   = 1024,
    parameter  int ONUS_PER_PORT     = 256,
    // Stages as the engine counts them
    localparam int FEED_STAGE        = RAM_LATENCY + 1,
    localparam int EST_WRITE_STAGE   = OBS_LATENCY + 1 + PI_LATENCY + DBRU_LATENCY + GUAR_LATENCY,
    localparam int PLACE_WRITE_STAGE = FEED_STAGE + PLACE_LATENCY + 2,
    localparam int ROUND_WRITE_STAGE = FEED_STAGE + SURPLUS_LATENCY,
    localparam int ROUND_LEAD        = FEED_STAGE + 1,
    localparam int PPE               = NUM_PORTS / 2,
    localparam int PIE_W             = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int LIDX_W            = $clog2(TCONTS_PER_PORT),
    localparam int EIDX_W            = $clog2(PPE) + LIDX_W,
    localparam int OIDX_W            = $clog2(ONUS_PER_PORT),
    localparam int CAPACITY_W        = 32
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_init_done,
    input cq_request_t           i_req,
    input logic                  i_req_valid,
    input logic                  i_refused_any,
    input logic [    LIDX_W-1:0] i_first_refused,
    input logic [CAPACITY_W-1:0] i_charges,
    input logic [   COUNT_W-1:0] i_records_taken,
    input logic [COST_SUM_W-1:0] i_weight_na,
    input logic [COST_SUM_W-1:0] i_weight_be,
    input logic [    UNIT_W-1:0] i_capacity_left,
    input logic                  i_round_hold,
    input logic [COST_SUM_W-1:0] i_later_weight,
    input logic                  i_unmet_any,
    input logic [    LIDX_W-1:0] i_first_unmet,
    input logic [    UNIT_W-1:0] i_charged,
    input logic                  i_layout_done,
    input logic                  i_place_feed,
    input logic [           1:0] i_place_records,
    input logic                  i_records_complete,
    input logic                  i_slot_req,
    input logic                  i_slot_shadow,
    input logic [    EIDX_W-1:0] i_slot_index
);

  // Outputs of one copy
  typedef struct packed {
    logic                  req_pop;
    cq_request_t           req;
    logic [PIE_W-1:0]      port_in_engine;
    logic                  comp_start;
    logic                  active_bank;
    logic [OIDX_W-1:0]     onu_start;
    logic [COUNT_W-1:0]    budget;
    logic [UNIT_W-1:0]     grant_cap;
    logic [CAPACITY_W-1:0] capacity_base;
    logic                  est_running;
    logic                  place_running;
    logic                  issue;
    logic [LIDX_W-1:0]     issue_index;
    logic                  est_first;
    logic                  freeze;
    logic                  est_done;
    logic                  alloc_load;
    logic [UNIT_W-1:0]     capacity;
    logic [COUNT_W-1:0]    free_records;
    logic                  round_start;
    logic                  round_later;
    logic                  round_tier_be;
    logic [QUANTUM_W-1:0]  quantum;
    logic                  round_running;
    logic                  layout_start;
    logic                  finish;
    logic                  slot_go;
    logic                  slot_bank;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // Drive both copies from the same inputs
  cq_pass_ctrl #(
      .VARIANT          (VARIANT),
      .ENGINE           (ENGINE),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .EST_WRITE_STAGE  (EST_WRITE_STAGE),
      .PLACE_WRITE_STAGE(PLACE_WRITE_STAGE),
      .ROUND_WRITE_STAGE(ROUND_WRITE_STAGE),
      .ROUND_LEAD       (ROUND_LEAD)
  ) u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (i_init_done),
      .i_req             (i_req),
      .i_req_valid       (i_req_valid),
      .o_req_pop         (gold.req_pop),
      .o_req             (gold.req),
      .o_port_in_engine  (gold.port_in_engine),
      .o_comp_start      (gold.comp_start),
      .o_active_bank     (gold.active_bank),
      .o_onu_start       (gold.onu_start),
      .o_budget          (gold.budget),
      .o_grant_cap       (gold.grant_cap),
      .o_capacity_base   (gold.capacity_base),
      .o_est_running     (gold.est_running),
      .o_place_running   (gold.place_running),
      .o_issue           (gold.issue),
      .o_issue_index     (gold.issue_index),
      .o_est_first       (gold.est_first),
      .o_freeze          (gold.freeze),
      .i_refused_any     (i_refused_any),
      .i_first_refused   (i_first_refused),
      .o_est_done        (gold.est_done),
      .i_charges         (i_charges),
      .i_records_taken   (i_records_taken),
      .i_weight_na       (i_weight_na),
      .i_weight_be       (i_weight_be),
      .o_alloc_load      (gold.alloc_load),
      .o_capacity        (gold.capacity),
      .o_free_records    (gold.free_records),
      .i_capacity_left   (i_capacity_left),
      .o_round_start     (gold.round_start),
      .o_round_later     (gold.round_later),
      .o_round_tier_be   (gold.round_tier_be),
      .o_quantum         (gold.quantum),
      .o_round_running   (gold.round_running),
      .i_round_hold      (i_round_hold),
      .i_later_weight    (i_later_weight),
      .i_unmet_any       (i_unmet_any),
      .i_first_unmet     (i_first_unmet),
      .i_charged         (i_charged),
      .o_layout_start    (gold.layout_start),
      .i_layout_done     (i_layout_done),
      .i_place_feed      (i_place_feed),
      .i_place_records   (i_place_records),
      .i_records_complete(i_records_complete),
      .o_finish          (gold.finish),
      .i_slot_req        (i_slot_req),
      .i_slot_shadow     (i_slot_shadow),
      .i_slot_index      (i_slot_index),
      .o_slot_go         (gold.slot_go),
      .o_slot_bank       (gold.slot_bank)
  );

  cq_pass_ctrl_mutant #(
      .VARIANT          (VARIANT),
      .ENGINE           (ENGINE),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .EST_WRITE_STAGE  (EST_WRITE_STAGE),
      .PLACE_WRITE_STAGE(PLACE_WRITE_STAGE),
      .ROUND_WRITE_STAGE(ROUND_WRITE_STAGE),
      .ROUND_LEAD       (ROUND_LEAD)
  ) u_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (i_init_done),
      .i_req             (i_req),
      .i_req_valid       (i_req_valid),
      .o_req_pop         (mutant.req_pop),
      .o_req             (mutant.req),
      .o_port_in_engine  (mutant.port_in_engine),
      .o_comp_start      (mutant.comp_start),
      .o_active_bank     (mutant.active_bank),
      .o_onu_start       (mutant.onu_start),
      .o_budget          (mutant.budget),
      .o_grant_cap       (mutant.grant_cap),
      .o_capacity_base   (mutant.capacity_base),
      .o_est_running     (mutant.est_running),
      .o_place_running   (mutant.place_running),
      .o_issue           (mutant.issue),
      .o_issue_index     (mutant.issue_index),
      .o_est_first       (mutant.est_first),
      .o_freeze          (mutant.freeze),
      .i_refused_any     (i_refused_any),
      .i_first_refused   (i_first_refused),
      .o_est_done        (mutant.est_done),
      .i_charges         (i_charges),
      .i_records_taken   (i_records_taken),
      .i_weight_na       (i_weight_na),
      .i_weight_be       (i_weight_be),
      .o_alloc_load      (mutant.alloc_load),
      .o_capacity        (mutant.capacity),
      .o_free_records    (mutant.free_records),
      .i_capacity_left   (i_capacity_left),
      .o_round_start     (mutant.round_start),
      .o_round_later     (mutant.round_later),
      .o_round_tier_be   (mutant.round_tier_be),
      .o_quantum         (mutant.quantum),
      .o_round_running   (mutant.round_running),
      .i_round_hold      (i_round_hold),
      .i_later_weight    (i_later_weight),
      .i_unmet_any       (i_unmet_any),
      .i_first_unmet     (i_first_unmet),
      .i_charged         (i_charged),
      .o_layout_start    (mutant.layout_start),
      .i_layout_done     (i_layout_done),
      .i_place_feed      (i_place_feed),
      .i_place_records   (i_place_records),
      .i_records_complete(i_records_complete),
      .o_finish          (mutant.finish),
      .i_slot_req        (i_slot_req),
      .i_slot_shadow     (i_slot_shadow),
      .i_slot_index      (i_slot_index),
      .o_slot_go         (mutant.slot_go),
      .o_slot_bank       (mutant.slot_bank)
  );

`ifdef FORMAL
  logic started_r = 1'b0;
  logic same;
  logic same_window;

  // Note the first clock cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Compare every register of the copies but the quiet length past the spill
  assign same = (u_mutant.state_r == u_gold.state_r)
      && (u_mutant.req_r == u_gold.req_r)
      && (u_mutant.pie_r == u_gold.pie_r)
      && (u_mutant.bank_sel_r == u_gold.bank_sel_r)
      && (u_mutant.start_r == u_gold.start_r)
      && (u_mutant.onu_start_r == u_gold.onu_start_r)
      && (u_mutant.na_start_r == u_gold.na_start_r)
      && (u_mutant.be_start_r == u_gold.be_start_r)
      && (u_mutant.na_charged_r == u_gold.na_charged_r)
      && (u_mutant.be_charged_r == u_gold.be_charged_r)
      && (u_mutant.sum_settled_r == u_gold.sum_settled_r)
      && (u_mutant.round_r == u_gold.round_r)
      && (u_mutant.later_weight_r == u_gold.later_weight_r)
      && (u_mutant.divide_wait_r == u_gold.divide_wait_r)
      && (u_mutant.gap_pair_r[0] == u_gold.gap_pair_r[0])
      && (u_mutant.gap_pair_r[1] == u_gold.gap_pair_r[1])
      && (u_mutant.budget_r == u_gold.budget_r)
      && (u_mutant.grant_cap_r == u_gold.grant_cap_r)
      && (u_mutant.frame_less_spill_r == u_gold.frame_less_spill_r)
      && (u_mutant.capacity_base_r == u_gold.capacity_base_r)
      && (u_mutant.visit_start_r == u_gold.visit_start_r)
      && (u_mutant.tick_r == u_gold.tick_r)
      && (u_mutant.issue_index_r == u_gold.issue_index_r)
      && (u_mutant.oldest_r == u_gold.oldest_r)
      && (u_mutant.inflight_r == u_gold.inflight_r)
      && (u_mutant.idle_count_r == u_gold.idle_count_r)
      && (u_mutant.drain_count_r == u_gold.drain_count_r)
      && (u_mutant.slot_go_r == u_gold.slot_go_r)
      && (u_mutant.slot_stage_r == u_gold.slot_stage_r)
      && (u_mutant.guard_r == u_gold.guard_r)
      && (u_mutant.u_quantum_div.busy_r == u_gold.u_quantum_div.busy_r)
      && (u_mutant.u_quantum_div.done_r == u_gold.u_quantum_div.done_r)
      && (u_mutant.u_quantum_div.step_r == u_gold.u_quantum_div.step_r)
      && (u_mutant.u_quantum_div.den_r == u_gold.u_quantum_div.den_r)
      && (u_mutant.u_quantum_div.remainder_r == u_gold.u_quantum_div.remainder_r)
      && (u_mutant.u_quantum_div.shift_r == u_gold.u_quantum_div.shift_r)
      && (u_mutant.u_quantum_div.excess_r == u_gold.u_quantum_div.excess_r)
      && (u_mutant.u_quantum_div.overflow_r == u_gold.u_quantum_div.overflow_r);
  assign same_window = u_mutant.window_past_spill_r == u_gold.window_past_spill_r;

  // Start both copies in one state, the power-up state of every register being free, and reset
  // them together in the first clock cycle
  // Reset may come again at any time, and every other input is free in every clock cycle but the
  // quiet window of a waiting request.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (same);
      assume (same_window);
    end
  end

  // Order the quiet window of a waiting request
  // The frame sequencer offers either an all-zero request or one of its request registers, which
  // reset to zero and take a snapshot with no window (both ends zero) or one that starts inside
  // the frame and ends at start + length or at the frame end, with a length above zero.
  always_comb begin
    if (i_req_valid) begin
      assume (i_req.quiet_start <= i_req.quiet_end);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  // Prove the lemmas that make the comparison inductive
  // The copies differ only where the window starts at the spill and ends before it starts. After
  // reset the taken request holds an ordered window, so the setup loads the same length, and the
  // length is read only in the clock cycle after the setup, the one that starts the computation.
  always_comb begin
    assert (same);
    if (started_r) begin
      assert (u_gold.req_r.quiet_start <= u_gold.req_r.quiet_end);
      if (gold.comp_start) begin
        assert (same_window);
      end
    end
  end
`endif

  // Compare every output in every clock cycle
  always_comb begin
    assert (mutant == gold);
  end
`endif

endmodule
