// Surplus allocator

module cq_surplus_alloc
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int CHARGE_W = UNIT_W + 1,
    localparam int RECORDS_W = 2,
    localparam int TOTAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // Computation and estimate-pass marks
    input  logic                i_comp_start,
    input  logic                i_mark_valid,
    input  logic [  OIDX_W-1:0] i_mark_onu,
    input  logic [CHARGE_W-1:0] i_mark_charge,
    output logic [ TOTAL_W-1:0] o_overhead,

    // Round control
    input logic                 i_load,
    input logic [   UNIT_W-1:0] i_capacity,
    input logic [  COUNT_W-1:0] i_free_records,
    input logic                 i_round_start,
    input logic                 i_later,
    input logic [QUANTUM_W-1:0] i_quantum,

    // One T-CONT per clock cycle
    input logic                        i_stall,
    input logic                        i_valid,
    input logic        [  LOCAL_W-1:0] i_index,
    input logic                        i_active,
    input logic        [ WEIGHT_W-1:0] i_weight,
    input logic        [   UNIT_W-1:0] i_residual,
    input logic signed [DEFICIT_W-1:0] i_deficit,
    input logic        [   UNIT_W-1:0] i_grant,
    input logic        [RECORDS_W-1:0] i_records,
    input logic        [   OIDX_W-1:0] i_onu,
    input logic        [ CHARGE_W-1:0] i_charge,

    // Results
    output logic                        o_valid,
    output logic        [  LOCAL_W-1:0] o_index,
    output logic        [   UNIT_W-1:0] o_given,
    output logic        [   UNIT_W-1:0] o_grant,
    output logic        [RECORDS_W-1:0] o_records,
    output logic        [   UNIT_W-1:0] o_residual,
    output logic signed [DEFICIT_W-1:0] o_deficit,
    output logic                        o_unmet,

    // Held figures
    output logic [      UNIT_W-1:0] o_capacity,
    output logic [     COUNT_W-1:0] o_free_records,
    output logic [WEIGHT_SUM_W-1:0] o_later_weight,
    output logic                    o_unmet_any,
    output logic [     LOCAL_W-1:0] o_first_unmet,
    output logic [      UNIT_W-1:0] o_charged
);

  // Operand widths
  localparam int QUANTUM_HALF_W = QUANTUM_W / 2;
  localparam int PART_W = QUANTUM_HALF_W + WEIGHT_W;
  localparam int PRODUCT_W = QUANTUM_W + WEIGHT_W;
  localparam int CREDIT_W = PRODUCT_W + 2;
  localparam int CREDIT_UNITS_W = CREDIT_W - DEFICIT_FRAC;
  localparam int SHARE_W = PRODUCT_W - DEFICIT_FRAC;
  localparam int NEED_W = CHARGE_W + 1;
  localparam int SPEND_W = DEFICIT_W + 11;
  localparam int LAST = SURPLUS_LATENCY - 1;

  // Grant steps of one, two and three records
  localparam logic [UNIT_W:0] SPLIT = (UNIT_W + 1)'(split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_TWICE = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_THRICE = (UNIT_W + 1)'(3 * split_units(VARIANT));
  localparam logic signed [SPEND_W-1:0] DEFICIT_MAX = SPEND_W'((1 << (DEFICIT_W - 1)) - 1);
  localparam logic signed [SPEND_W-1:0] DEFICIT_MIN = -SPEND_W'(1 << (DEFICIT_W - 1));

  // Records that a grant needs
  function automatic logic [RECORDS_W-1:0] records_for(input logic [UNIT_W:0] amount);
    if (amount == '0) begin
      return RECORDS_W'(0);
    end else if (amount <= SPLIT) begin
      return RECORDS_W'(1);
    end else if (amount <= SPLIT_TWICE) begin
      return RECORDS_W'(2);
    end
    return RECORDS_W'(3);
  endfunction

  // Room left in a T-CONT's records
  function automatic logic [UNIT_W-1:0] room_in(input logic [RECORDS_W-1:0] records,
                                                input logic [UNIT_W-1:0] grant);
    logic [UNIT_W:0] top;
    case (records)
      2'd1: top = SPLIT;
      2'd2: top = SPLIT_TWICE;
      2'd3: top = SPLIT_THRICE;
      default: top = '0;
    endcase
    return ({1'b0, grant} < top) ? UNIT_W'(top - {1'b0, grant}) : '0;
  endfunction

  // Pipeline payload, grouped by the stage that first sets each field
  typedef struct packed {
    logic [LOCAL_W-1:0]          index;
    logic                        active;
    logic [WEIGHT_W-1:0]         weight;
    logic [UNIT_W-1:0]           residual;
    logic signed [DEFICIT_W-1:0] deficit;
    logic [UNIT_W-1:0]           grant;
    logic [RECORDS_W-1:0]        records;
    logic [OIDX_W-1:0]           onu;
    logic [CHARGE_W-1:0]         charge;
    // stage 1
    logic [PART_W-1:0]           part_low;
    logic [PART_W-1:0]           part_high;
    logic [UNIT_W-1:0]           room;
    logic [UNIT_W-1:0]           reach;
    logic                        hungry;
    // stage 2
    logic signed [CREDIT_W-1:0]  credit;
    logic [UNIT_W-1:0]           share;
    logic                        handled;
    logic [RECORDS_W-1:0]        reach_records;
    logic                        past_one;
    logic                        past_two;
    logic [UNIT_W-1:0]           below_one;
    logic [UNIT_W-1:0]           below_two;
    // stage 3
    logic [UNIT_W-1:0]           want;
    logic [RECORDS_W-1:0]        extra;
    logic [NEED_W-1:0]           want_charge;
    logic [UNIT_W-1:0]           keep;
    logic                        holds;
    // stage 4
    logic [UNIT_W-1:0]           given;
    // stage 5
    logic                        unmet;
  } stage_t;

  // Round figures
  logic later_r;
  logic [QUANTUM_W-1:0] quantum_r;
  logic [UNIT_W-1:0] capacity_r;
  logic [UNIT_W-1:0] capacity_nxt;
  logic [COUNT_W-1:0] free_r;
  logic [COUNT_W-1:0] free_nxt;
  logic [WEIGHT_SUM_W-1:0] later_weight_r;
  logic unmet_any_r;
  logic [LOCAL_W-1:0] first_unmet_r;
  logic [UNIT_W-1:0] charged_r;
  logic [DEFICIT_FRAC-1:0] fraction_r;

  // ONU flags and overhead
  logic [ONUS_PER_PORT-1:0] holds_r;
  logic mark_new_r;
  logic [CHARGE_W-1:0] mark_charge_r;
  logic [TOTAL_W-1:0] overhead_r;

  // Pipeline
  logic [LAST:0] valid_r;
  stage_t stage_r[SURPLUS_LATENCY];
  stage_t stage_nxt[SURPLUS_LATENCY];

  // Stage 1 to 5 working values
  logic [UNIT_W-1:0] headroom;
  // The product's top bits above the credit range are always zero
  logic [PRODUCT_W-1:0] product;
  logic [PRODUCT_W-1:0] product_share;
  logic [CREDIT_UNITS_W-1:0] credit_units;
  logic [SHARE_W-1:0] share_units;
  logic [UNIT_W-1:0] want;
  logic [UNIT_W:0] grant_wanted;
  logic [UNIT_W:0] grant_reach;
  logic [UNIT_W:0] grant_share;
  logic [RECORDS_W-1:0] credit_records;
  logic [RECORDS_W-1:0] want_records;

  // Decision
  logic [CHARGE_W-1:0] charge_due;
  logic [NEED_W-1:0] take_need;
  logic fits;
  logic takes;
  logic keeps;
  logic [NEED_W-1:0] capacity_wide;
  logic [UNIT_W-1:0] capacity_after_take;
  logic [UNIT_W-1:0] capacity_after_keep;
  logic [NEED_W-1:0] left_after_charge;

  // Results
  logic [UNIT_W:0] grant_after;
  logic [UNIT_W-1:0] residual_after;
  logic signed [SPEND_W-1:0] deficit_base;
  logic signed [SPEND_W-1:0] deficit_spent;
  logic signed [DEFICIT_W-1:0] deficit_after;
  logic later_add;

  always_comb begin
    // Register the inputs
    stage_nxt[0] = '0;
    stage_nxt[0].index = i_index;
    stage_nxt[0].active = i_active;
    stage_nxt[0].weight = i_weight;
    stage_nxt[0].residual = i_residual;
    stage_nxt[0].deficit = i_deficit;
    stage_nxt[0].grant = i_grant;
    stage_nxt[0].records = i_records;
    stage_nxt[0].onu = i_onu;
    stage_nxt[0].charge = i_charge;

    // Start q x w, find the room left in the records and the reach of a grant
    stage_nxt[1] = stage_r[0];
    stage_nxt[1].part_low = quantum_r[QUANTUM_HALF_W-1:0] * stage_r[0].weight;
    stage_nxt[1].part_high = quantum_r[QUANTUM_W-1:QUANTUM_HALF_W] * stage_r[0].weight;
    stage_nxt[1].room = room_in(stage_r[0].records, stage_r[0].grant);
    headroom = UNIT_W'(SPLIT_THRICE - {1'b0, stage_r[0].grant});
    stage_nxt[1].reach = (headroom < stage_r[0].residual) ? headroom : stage_r[0].residual;
    stage_nxt[1].hungry = stage_r[0].active & (stage_r[0].weight != '0)
        & (stage_r[0].residual != '0);

    // Sum q x w, add the deficit, bound a later round's share
    // A later round adds the remainder it carries, which stays 0 in a first round.
    stage_nxt[2] = stage_r[1];
    product = PRODUCT_W'(stage_r[1].part_low)
        + PRODUCT_W'({stage_r[1].part_high, QUANTUM_HALF_W'(0)});
    product_share = PRODUCT_W'(stage_r[1].part_low)
        + PRODUCT_W'({stage_r[1].part_high, QUANTUM_HALF_W'(0)}) + PRODUCT_W'(fraction_r);
    stage_nxt[2].credit = CREDIT_W'(stage_r[1].deficit) + $signed({2'b00, product});
    share_units = product_share[PRODUCT_W-1:DEFICIT_FRAC];
    stage_nxt[2].share = stage_r[1].residual;
    if (stage_r[1].room < stage_nxt[2].share) begin
      stage_nxt[2].share = stage_r[1].room;
    end
    if (SHARE_W'(stage_nxt[2].share) > share_units) begin
      stage_nxt[2].share = UNIT_W'(share_units);
    end
    stage_nxt[2].handled = stage_r[1].hungry;

    // Count the records of the grant and its reach, and the room below each record step
    // Records grow with the amount, so the records of the grant and the want are the fewer of
    // those for the reach and for the credit, and the credit is compared with the steps directly.
    grant_reach = {1'b0, stage_r[1].grant} + {1'b0, stage_r[1].reach};
    stage_nxt[2].reach_records = records_for(grant_reach);
    stage_nxt[2].past_one = {1'b0, stage_r[1].grant} > SPLIT;
    stage_nxt[2].past_two = {1'b0, stage_r[1].grant} > SPLIT_TWICE;
    stage_nxt[2].below_one = UNIT_W'(SPLIT - {1'b0, stage_r[1].grant});
    stage_nxt[2].below_two = UNIT_W'(SPLIT_TWICE - {1'b0, stage_r[1].grant});
    if (later_r) begin
      stage_nxt[2].handled = stage_r[1].hungry & (stage_r[1].records != '0)
          & (stage_r[1].room != '0);
    end

    // Bound the first round's want, count its extra records
    stage_nxt[3] = stage_r[2];
    credit_units = stage_r[2].credit[CREDIT_W-1] ? '0 : stage_r[2].credit[CREDIT_W-1:DEFICIT_FRAC];
    want = stage_r[2].reach;
    if (CREDIT_UNITS_W'(want) > credit_units) begin
      want = UNIT_W'(credit_units);
    end
    if (later_r) begin
      want = stage_r[2].share;
    end
    grant_wanted   = {1'b0, stage_r[2].grant} + {1'b0, want};
    credit_records = RECORDS_W'(1);
    if ((stage_r[2].grant == '0) && (credit_units == '0)) begin
      credit_records = RECORDS_W'(0);
    end else if (stage_r[2].past_two || (credit_units > CREDIT_UNITS_W'(stage_r[2].below_two))) begin
      credit_records = RECORDS_W'(3);
    end else if (stage_r[2].past_one || (credit_units > CREDIT_UNITS_W'(stage_r[2].below_one))) begin
      credit_records = RECORDS_W'(2);
    end
    want_records = (credit_records < stage_r[2].reach_records) ? credit_records
        : stage_r[2].reach_records;
    grant_share = {1'b0, stage_r[2].grant} + {1'b0, stage_r[2].share};
    if (later_r) begin
      want_records = records_for(grant_share);
    end
    stage_nxt[3].want = want;
    stage_nxt[3].extra = want_records - stage_r[2].records;
    stage_nxt[3].want_charge = NEED_W'(want) + NEED_W'(stage_r[2].charge);
    stage_nxt[3].keep = (stage_r[2].room < want) ? stage_r[2].room : want;

    // A taking in this clock cycle reaches the T-CONT behind it here
    stage_nxt[3].holds = holds_r[stage_r[2].onu] | (takes & (stage_r[2].onu == stage_r[3].onu));

    // Keep the decision, pick the figure the taking is spent from
    // From stage 4 on the credit field holds the deficit in a later round, so the spend in the
    // next stage does not wait on the round flag.
    stage_nxt[4] = stage_r[3];
    if (later_r) begin
      stage_nxt[4].credit = CREDIT_W'(stage_r[3].deficit);
    end
    stage_nxt[4].given = '0;
    if (takes) begin
      stage_nxt[4].given = (NEED_W'(stage_r[3].want) < left_after_charge) ? stage_r[3].want
          : UNIT_W'(left_after_charge);
    end else if (keeps) begin
      stage_nxt[4].given = (stage_r[3].keep < capacity_r) ? stage_r[3].keep : capacity_r;
    end

    // Update the T-CONT's figures
    stage_nxt[5] = stage_r[4];
    grant_after = {1'b0, stage_r[4].grant} + {1'b0, stage_r[4].given};
    residual_after = stage_r[4].residual - stage_r[4].given;
    deficit_base = SPEND_W'(stage_r[4].credit);
    deficit_spent = deficit_base - $signed(SPEND_W'({stage_r[4].given, DEFICIT_FRAC'(0)}));
    if (deficit_spent > DEFICIT_MAX) begin
      deficit_after = DEFICIT_MAX[DEFICIT_W-1:0];
    end else if (deficit_spent < DEFICIT_MIN) begin
      deficit_after = DEFICIT_MIN[DEFICIT_W-1:0];
    end else begin
      deficit_after = deficit_spent[DEFICIT_W-1:0];
    end
    if (stage_r[4].handled) begin
      stage_nxt[5].grant = grant_after[UNIT_W-1:0];
      stage_nxt[5].records = records_for(grant_after);
      stage_nxt[5].residual = residual_after;
      stage_nxt[5].deficit = (residual_after == '0) ? '0 : deficit_after;
    end
    stage_nxt[5].unmet = stage_r[4].handled & ~later_r & (stage_r[4].given < stage_r[4].want);
    later_add = stage_r[4].handled & ~later_r & (residual_after != '0)
        & (grant_after != '0) & (grant_after != SPLIT) & (grant_after != SPLIT_TWICE)
        & (grant_after != SPLIT_THRICE);
  end

  // Decide one T-CONT against the remaining capacity and records
  assign charge_due = stage_r[3].holds ? '0 : stage_r[3].charge;
  assign take_need = stage_r[3].holds ? NEED_W'(stage_r[3].want) : stage_r[3].want_charge;
  assign capacity_wide = NEED_W'(capacity_r);
  assign fits = (COUNT_W'(stage_r[3].extra) <= free_r) & (capacity_wide > NEED_W'(charge_due));
  assign takes = valid_r[3] & stage_r[3].handled & ~later_r & (stage_r[3].want != '0) & fits;
  assign keeps = valid_r[3] & stage_r[3].handled & ~takes
      & (later_r | ((stage_r[3].want != '0) & (stage_r[3].records != '0)));
  assign left_after_charge = capacity_wide - NEED_W'(charge_due);

  // The capacity loop closes on a saturating subtract of prepared figures
  assign capacity_after_take = (capacity_wide > take_need) ? UNIT_W'(capacity_wide - take_need)
      : '0;
  assign capacity_after_keep = (capacity_r > stage_r[3].keep) ? capacity_r - stage_r[3].keep : '0;

  always_comb begin
    capacity_nxt = capacity_r;
    free_nxt = free_r;
    if (takes) begin
      capacity_nxt = capacity_after_take;
      free_nxt = free_r - COUNT_W'(stage_r[3].extra);
    end else if (keeps) begin
      capacity_nxt = capacity_after_keep;
    end
  end

  // Hold the round figures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_r <= 1'b0;
      quantum_r <= '0;
      capacity_r <= '0;
      free_r <= '0;
    end else begin
      if (i_round_start) begin
        later_r   <= i_later;
        quantum_r <= i_quantum;
      end
      if (i_load) begin
        capacity_r <= i_capacity;
        free_r <= i_free_records;
      end else if (!i_stall) begin
        capacity_r <= capacity_nxt;
        free_r <= free_nxt;
      end
    end
  end

  // Sum the charges of a first round's takings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
    end else if (i_round_start) begin
      charged_r <= '0;
    end else if (!i_stall && takes) begin
      charged_r <= charged_r + UNIT_W'(charge_due);
    end
  end

  // Hand a later round's remainder on to the next T-CONT it gives to
  // The low bits of the share sum come from part_low alone, so this loop is an 8-bit add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fraction_r <= '0;
    end else if (i_round_start) begin
      fraction_r <= '0;
    end else if (!i_stall && valid_r[1] && later_r && stage_nxt[2].handled) begin
      fraction_r <= product_share[DEFICIT_FRAC-1:0];
    end
  end

  // Record the first unmet T-CONT and the later round's weight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_weight_r <= '0;
      unmet_any_r <= 1'b0;
      first_unmet_r <= '0;
    end else if (i_round_start) begin
      later_weight_r <= '0;
      unmet_any_r <= 1'b0;
      first_unmet_r <= '0;
    end else if (!i_stall && valid_r[4]) begin
      if (later_add) begin
        later_weight_r <= later_weight_r + WEIGHT_SUM_W'(stage_r[4].weight);
      end
      if (stage_nxt[5].unmet && !unmet_any_r) begin
        unmet_any_r   <= 1'b1;
        first_unmet_r <= stage_r[4].index;
      end
    end
  end

  // Mark ONUs, in the estimate pass and by each taking
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
      mark_new_r <= 1'b0;
      mark_charge_r <= '0;
      overhead_r <= '0;
    end else if (i_comp_start) begin
      holds_r <= '0;
      mark_new_r <= 1'b0;
      overhead_r <= '0;
    end else begin
      mark_new_r <= i_mark_valid & ~holds_r[i_mark_onu];
      mark_charge_r <= i_mark_charge;
      if (i_mark_valid) begin
        holds_r[i_mark_onu] <= 1'b1;
      end
      if (!i_stall && takes) begin
        holds_r[stage_r[3].onu] <= 1'b1;
      end
      if (mark_new_r) begin
        overhead_r <= overhead_r + TOTAL_W'(mark_charge_r);
      end
    end
  end

  // Advance valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!i_stall) begin
      valid_r <= {valid_r[LAST-1:0], i_valid};
    end
  end

  // Advance the payload
  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      for (int stage = 0; stage < SURPLUS_LATENCY; stage++) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
  end

  assign o_overhead = overhead_r;
  assign o_valid = valid_r[LAST];
  assign o_index = stage_r[LAST].index;
  assign o_given = stage_r[LAST].given;
  assign o_grant = stage_r[LAST].grant;
  assign o_records = stage_r[LAST].records;
  assign o_residual = stage_r[LAST].residual;
  assign o_deficit = stage_r[LAST].deficit;
  assign o_unmet = stage_r[LAST].unmet;
  assign o_capacity = capacity_r;
  assign o_free_records = free_r;
  assign o_later_weight = later_weight_r;
  assign o_unmet_any = unmet_any_r;
  assign o_first_unmet = first_unmet_r;
  assign o_charged = charged_r;

`ifndef SYNTHESIS
  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_valid, i_comp_start, i_mark_valid, i_load, i_round_start}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_active, i_weight, i_residual, i_grant, i_records, i_onu}
  ));

  // Control only while no T-CONT is inside
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start || i_load || i_round_start || i_mark_valid |-> !i_valid && valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> !i_load && !i_round_start && !i_mark_valid);

  // C never increases inside a round, Fr never goes below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> capacity_r <= $past(
      capacity_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> free_r <= $past(free_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes |-> COUNT_W'(stage_r[3].extra) <= free_r);

  // A taking pays the charge, nothing exceeds C or the want
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes |-> capacity_wide >= NEED_W'(charge_due) + NEED_W'(stage_nxt[4].given));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] && !i_stall |-> stage_nxt[4].given <= stage_r[3].want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] && !i_stall |-> stage_nxt[4].given <= capacity_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] && !i_stall |-> capacity_r - capacity_nxt >= stage_nxt[4].given);

  // Records only grow and cover the grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> {1'b0, o_grant} <= SPLIT_THRICE && o_records == records_for(
      {1'b0, o_grant}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && stage_r[2].handled |-> records_for(
      grant_wanted
  ) >= stage_r[2].records);

  // A later round gives only inside the records held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && later_r |-> !o_unmet);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] && later_r |-> !takes);

  // A first round carries no remainder
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !later_r |-> fraction_r == '0);
`endif

endmodule
