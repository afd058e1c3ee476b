// Burst packer record placement

module cq_burst_place
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int TOTAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_comp_start,

    // Placement
    input logic                  i_place_valid,
    input logic [    OIDX_W-1:0] i_place_onu,
    input logic [    UNIT_W-1:0] i_place_units,
    input logic [           1:0] i_place_records,
    input logic [ALLOC_ID_W-1:0] i_place_alloc_id,
    input logic                  i_place_dbru,

    // Work table read of the placed ONU: addressed, fetched into the entry register, then read
    output logic                              o_address,
    output logic           [      OIDX_W-1:0] o_address_onu,
    output logic                              o_fetch,
    output logic           [      OIDX_W-1:0] o_fetch_onu,
    input  logic           [     SHIFT_W-1:0] i_fetch_shift,
    input  logic                              i_fetch_ploam,
    input  logic                              i_fetch_placed,
    input  logic           [WORK_UNITS_W-1:0] i_fetch_room,
    output logic                              o_read,
    output logic           [      OIDX_W-1:0] o_read_onu,
    input  cq_work_entry_t                    i_work_read,
    input  logic                              i_work_holds,
    output logic                              o_write,
    output cq_work_entry_t                    o_write_entry,
    output logic                              o_open,
    output logic                              o_trimmed,

    // Answers and records
    output logic                     o_place_valid,
    output logic                     o_place_deferred,
    output logic       [ UNIT_W-1:0] o_place_units,
    output logic                     o_rec_valid,
    output logic       [ SLOT_W-1:0] o_rec_slot,
    output cq_record_t               o_rec,
    output logic       [TOTAL_W-1:0] o_granted_units
);

  // Record k of a placed T-CONT leaves PLACE_LATENCY + k clock cycles after
  // its i_place_valid, and o_granted_units counts it one clock cycle later.
  localparam int SUM_W = WORK_UNITS_W;
  localparam int SHIFTS = rate_shift_max(VARIANT) + 1;
  localparam int DIV_SHIFT_W = 1;
  localparam logic [UNIT_W-1:0] SPLIT_UNITS = UNIT_W'(split_units(VARIANT));
  localparam logic [UNIT_W:0] TWO_SPLITS = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int GRANT_Q_W = $clog2(((1 << UNIT_W) - 1) / DATA_BASE + 1);
  localparam int GRANT_R_W = $clog2(DATA_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam int FILL_W = FEC_REM_W + 2;

  // Units in all but the last of a grant's records
  function automatic logic [UNIT_W:0] split_total(input logic [1:0] records);
    case (records)
      2'd2: return {1'b0, SPLIT_UNITS};
      2'd3: return TWO_SPLITS;
      default: return '0;
    endcase
  endfunction

  // Codewords that a record of SPLIT units, and one with the PLOAMu, fills at a shift
  function automatic int split_words(input int shift, input bit ploam);
    return (split_units(VARIANT) + (ploam ? ploamu_at(VARIANT, shift) : 0)) /
        fec_data(VARIANT, shift);
  endfunction

  function automatic int split_fill(input int shift, input bit ploam);
    return (split_units(VARIANT) + (ploam ? ploamu_at(VARIANT, shift) : 0)) %
        fec_data(VARIANT, shift);
  endfunction

  // Input stage
  logic input_valid_r;
  logic [OIDX_W-1:0] input_onu_r;
  logic [UNIT_W-1:0] input_units_r;
  logic [1:0] input_records_r;
  logic [ALLOC_ID_W-1:0] input_alloc_id_r;
  logic input_dbru_r;
  logic [GRANT_Q_W-1:0] grant_words_base;
  logic [GRANT_R_W-1:0] grant_fill_base;

  // Fetch stage
  logic fetch_valid_r;
  logic [OIDX_W-1:0] fetch_onu_r;
  logic [UNIT_W-1:0] fetch_units_r;
  logic [1:0] fetch_records_r;
  logic [ALLOC_ID_W-1:0] fetch_alloc_id_r;
  logic fetch_dbru_r;
  logic [GRANT_Q_W-1:0] fetch_words_r;
  logic [GRANT_R_W-1:0] fetch_fill_r;
  logic [UNIT_W-1:0] fetch_first;
  logic [UNIT_W-1:0] fetch_split_total;
  logic [GRANT_Q_W-1:0] fetch_shift_words[SHIFTS];
  logic [FILL_W-1:0] fetch_shift_fill[SHIFTS];
  logic [SHIFT_W-1:0] fetch_shift;
  logic [UNIT_W-1:0] fetch_ploam_units[SHIFTS][2];
  logic [SUM_W-1:0] fetch_need[SHIFTS][2];
  logic [UNIT_W-1:0] fetch_first_size[SHIFTS][2];
  logic [FILL_W-1:0] fetch_fill[SHIFTS][2];
  logic signed [FILL_W:0] fetch_over_one[SHIFTS][2];
  logic signed [FILL_W:0] fetch_over_two[SHIFTS][2];
  logic [SUM_W-1:0] fetch_reach[SHIFTS][2];
  logic [UNIT_W-1:0] pick_ploam_units;
  logic [SUM_W-1:0] pick_need;
  logic [UNIT_W-1:0] pick_first_size;
  logic [FILL_W-1:0] pick_fill;
  logic signed [FILL_W:0] pick_over_one;
  logic signed [FILL_W:0] pick_over_two;
  logic fetch_fits[SHIFTS][2];
  logic fetch_opens[SHIFTS][2];
  logic [SUM_W-1:0] shift_need;
  logic [SUM_W:0] pair_need;
  logic fetch_whole;
  logic fetch_room_open;
  logic [SUM_W-1:0] pick_reach;

  // Placement stage, the figures of each rate shift and PLOAMu taken ahead of the read
  logic place_valid_r;
  logic [OIDX_W-1:0] place_onu_r;
  logic [UNIT_W-1:0] place_units_r;
  logic [1:0] place_records_r;
  logic [ALLOC_ID_W-1:0] place_alloc_id_r;
  logic place_dbru_r;
  logic [UNIT_W-1:0] place_last_r;
  logic [SUM_W-1:0] place_need_r;
  logic [UNIT_W-1:0] place_first_size_r;
  logic [UNIT_W-1:0] place_first_units_r;
  logic [FILL_W-1:0] place_fill_r;
  logic signed [FILL_W:0] place_over_one_r;
  logic signed [FILL_W:0] place_over_two_r;
  logic place_whole_r;
  logic place_room_open_r;
  logic [SUM_W-1:0] place_reach_fec_r;
  logic [UNIT_W-1:0] place_data_r;
  logic [UNIT_W-1:0] place_parity_r;

  // Whole or trimmed grant
  logic place_burst;
  logic place_open;
  logic place_whole;
  logic [SUM_W-1:0] trim_room;
  logic room_two;
  logic room_three;
  logic [1:0] trim_records;
  logic [UNIT_W-1:0] trim_units;
  logic [UNIT_W-1:0] trim_first_size;
  logic [UNIT_W-1:0] trim_last_size;
  logic [1:0] place_records;
  logic [UNIT_W-1:0] place_units;
  logic [COUNT_W-1:0] place_slot_whole;
  logic [COUNT_W-1:0] place_slot_one;
  logic [COUNT_W-1:0] place_slot_two;
  logic [COUNT_W-1:0] place_slot_three;
  logic [COUNT_W-1:0] place_slot_trim;
  cq_work_entry_t place_entry;

  // Codewords the whole grant completes
  logic [SUM_W-1:0] grant_reach;
  logic [FILL_W-1:0] fill_sum;
  logic [1:0] fill_carry;
  logic [FILL_W-1:0] fill_left;
  logic [SUM_W-1:0] carry_end[3];
  logic [SUM_W-1:0] place_whole_end;

  // Record output
  logic place_done_r;
  logic place_deferred_r;
  logic [UNIT_W-1:0] placed_units_r;
  logic rec_valid_r;
  logic rec_valid_nxt;
  logic [SLOT_W-1:0] rec_slot_r;
  logic [SLOT_W-1:0] rec_slot_nxt;
  cq_record_t rec_r;
  cq_record_t rec_nxt;
  logic [1:0] extra_r;
  logic [1:0] extra_nxt;
  logic [FEC_REM_W-1:0] rec_fill_r;
  logic [FEC_REM_W-1:0] rec_fill_nxt;
  logic [SHIFT_W-1:0] rec_shift_r;
  logic [SHIFT_W-1:0] rec_shift_nxt;
  logic rec_fec_r;
  logic rec_fec_nxt;
  logic [FILL_W-1:0] rec_split_fill_nxt;
  logic signed [FILL_W:0] rec_split_over_nxt;
  logic signed [FILL_W:0] rec_split_over_r;
  logic [FILL_W-1:0] rec_split_left_nxt[2];
  logic [FILL_W-1:0] rec_split_left_r[2];
  logic [UNIT_W-1:0] rec_split_gap_nxt;
  logic [UNIT_W-1:0] rec_split_gap_r;
  logic [UNIT_W-1:0] rec_parity_nxt;
  logic [UNIT_W-1:0] rec_parity_r;
  logic split_carry;
  logic [UNIT_W-1:0] split_start[2];
  logic last_whole_r;
  logic [UNIT_W-1:0] last_whole_size_r;
  logic [UNIT_W-1:0] last_trim_units_r;
  logic last_three_r;
  logic [UNIT_W-1:0] last_size;
  logic [TOTAL_W-1:0] granted_r;

  // Register placement inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      place_valid_r <= 1'b0;
    end else begin
      input_valid_r <= i_place_valid;
      fetch_valid_r <= input_valid_r;
      place_valid_r <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_place_valid) begin
      input_onu_r <= i_place_onu;
      input_units_r <= i_place_units;
      input_records_r <= i_place_records;
      input_alloc_id_r <= i_place_alloc_id;
      input_dbru_r <= i_place_dbru;
    end
  end

  // Divide the grant by the codeword data of the smallest shift
  // The product is taken on the input and corrected in the next clock cycle.
  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(1)
  ) u_grant_div (
      .i_clk      (i_clk),
      .i_enable   (i_place_valid),
      .i_dividend (i_place_units),
      .i_shift    (1'b0),
      .o_quotient (grant_words_base),
      .o_remainder(grant_fill_base)
  );

  always_ff @(posedge i_clk) begin
    if (input_valid_r) begin
      fetch_onu_r <= input_onu_r;
      fetch_units_r <= input_units_r;
      fetch_records_r <= input_records_r;
      fetch_alloc_id_r <= input_alloc_id_r;
      fetch_dbru_r <= input_dbru_r;
      fetch_words_r <= grant_words_base;
      fetch_fill_r <= grant_fill_base;
    end
  end

  // Count the codewords that the whole grant completes at each shift
  // floor(g / (K x 2^s)) is floor(g / K) >> s, and the bits shifted out return K each to the
  // remainder.
  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      fetch_shift_words[shift] = fetch_words_r >> shift;
      fetch_shift_fill[shift]  = FILL_W'(fetch_fill_r);
      for (int bit_index = 0; bit_index < shift; bit_index++) begin
        if (fetch_words_r[bit_index]) begin
          fetch_shift_fill[shift] += FILL_W'(DATA_BASE << bit_index);
        end
      end
    end
  end

  // Size the first and last records
  always_comb begin
    fetch_first = (fetch_records_r > 2'd1) ? SPLIT_UNITS : fetch_units_r;
    fetch_split_total = UNIT_W'(split_total(fetch_records_r));
  end

  // Form the figures of every rate shift with and without the PLOAMu, and pick the ONU's
  // The table read gives the ONU's rate shift and PLOAMu owed late in the clock cycle, so the
  // figures are formed beside it and the read only picks one. The reach is the units and the
  // parity of the codewords that the grant completes by itself, so the placement adds only the
  // cursor and the parity of the codewords its fill completes. A placement of the same ONU
  // ahead has cleared the PLOAMu owed of the entry fetched.
  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      for (int ploam = 0; ploam < 2; ploam++) begin
        fetch_ploam_units[shift][ploam] = (ploam == 1) ? UNIT_W'(ploamu_at(VARIANT, shift)) : '0;
        fetch_need[shift][ploam] = SUM_W'(fetch_units_r) + SUM_W'(fetch_ploam_units[shift][ploam]);
        fetch_first_size[shift][ploam] = fetch_first + fetch_ploam_units[shift][ploam];
        fetch_fill[shift][ploam] = fetch_shift_fill[shift] +
            FILL_W'(fetch_ploam_units[shift][ploam]);
        fetch_over_one[shift][ploam] = (FILL_W + 1)'(fec_data(VARIANT, shift)) -
            (FILL_W + 1)'(fetch_fill[shift][ploam]);
        fetch_over_two[shift][ploam] = (FILL_W + 1)'(2 * fec_data(VARIANT, shift)) -
            (FILL_W + 1)'(fetch_fill[shift][ploam]);
        fetch_reach[shift][ploam] = fetch_need[shift][ploam] +
            SUM_W'(SUM_W'(fetch_shift_words[shift]) * SUM_W'(fec_parity(VARIANT, shift)));
      end
    end
    fetch_shift = '0;
    pick_ploam_units = fetch_ploam_units[0][i_fetch_ploam];
    pick_need = fetch_need[0][i_fetch_ploam];
    pick_first_size = fetch_first_size[0][i_fetch_ploam];
    pick_fill = fetch_fill[0][i_fetch_ploam];
    pick_over_one = fetch_over_one[0][i_fetch_ploam];
    pick_over_two = fetch_over_two[0][i_fetch_ploam];
    pick_reach = fetch_reach[0][i_fetch_ploam];
    for (int shift = 1; shift < SHIFTS; shift++) begin
      if (i_fetch_shift == SHIFT_W'(shift)) begin
        fetch_shift = SHIFT_W'(shift);
        pick_ploam_units = fetch_ploam_units[shift][i_fetch_ploam];
        pick_need = fetch_need[shift][i_fetch_ploam];
        pick_first_size = fetch_first_size[shift][i_fetch_ploam];
        pick_fill = fetch_fill[shift][i_fetch_ploam];
        pick_over_one = fetch_over_one[shift][i_fetch_ploam];
        pick_over_two = fetch_over_two[shift][i_fetch_ploam];
        pick_reach = fetch_reach[shift][i_fetch_ploam];
      end
    end
  end

  // Compare the grant with the room of the entry fetched
  // The room comes late from the table read, so it is compared with the units needed at every
  // rate shift with and without the PLOAMu, and the entry's shift and owed flag pick one compare.
  // An entry that the placement of this clock cycle writes has the room that placement leaves,
  // the room read less its units where it places the whole grant and none where it trims it, and
  // no PLOAMu owed. Its compares are formed from the figures of both grants, so the room left
  // stays off them.
  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      for (int ploam = 0; ploam < 2; ploam++) begin
        fetch_fits[shift][ploam]  = fetch_need[shift][ploam] <= i_fetch_room;
        fetch_opens[shift][ploam] = i_fetch_room > SUM_W'(fetch_ploam_units[shift][ploam]);
      end
    end
    shift_need = fetch_need[0][0];
    fetch_whole = fetch_fits[0][i_fetch_ploam];
    fetch_room_open = fetch_opens[0][i_fetch_ploam];
    for (int shift = 1; shift < SHIFTS; shift++) begin
      if (i_fetch_shift == SHIFT_W'(shift)) begin
        shift_need = fetch_need[shift][0];
        fetch_whole = fetch_fits[shift][i_fetch_ploam];
        fetch_room_open = fetch_opens[shift][i_fetch_ploam];
      end
    end
    pair_need = (SUM_W + 1)'(place_need_r) + (SUM_W + 1)'(shift_need);
    if (i_fetch_placed) begin
      fetch_whole = place_whole ? (pair_need <= (SUM_W + 1)'(i_work_read.room)) :
          (shift_need == '0);
      fetch_room_open = place_whole && (i_work_read.room > place_need_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r) begin
      place_onu_r <= fetch_onu_r;
      place_units_r <= fetch_units_r;
      place_records_r <= fetch_records_r;
      place_alloc_id_r <= fetch_alloc_id_r;
      place_dbru_r <= fetch_dbru_r;
      place_last_r <= fetch_units_r - fetch_split_total;
      place_need_r <= pick_need;
      place_first_size_r <= pick_first_size;
      place_first_units_r <= pick_ploam_units;
      place_fill_r <= pick_fill;
      place_over_one_r <= pick_over_one;
      place_over_two_r <= pick_over_two;
      place_whole_r <= fetch_whole;
      place_room_open_r <= fetch_room_open;
      place_reach_fec_r <= pick_reach;
      place_data_r <= UNIT_W'(fec_data(VARIANT, 0)) << fetch_shift;
      place_parity_r <= UNIT_W'(fec_parity(VARIANT, 0)) << fetch_shift;
    end
  end

  // Check whether the whole grant fits in the room of the burst
  always_comb begin
    place_burst = i_work_holds && !i_work_read.deferred && (place_records_r != '0);
    place_whole = place_whole_r;
    trim_room   = i_work_read.room - SUM_W'(place_first_units_r);
  end

  // Size the records of a trimmed grant
  always_comb begin
    room_two = trim_room > SUM_W'(SPLIT_UNITS);
    room_three = trim_room > SUM_W'(TWO_SPLITS);
    trim_records = room_three ? 2'd3 : (room_two ? 2'd2 : 2'd1);
    trim_units = UNIT_W'(trim_room);
    trim_first_size = room_two ? SPLIT_UNITS + place_first_units_r : UNIT_W'(i_work_read.room);
  end

  // Count the codewords that the fill of the open codeword completes
  // The fill, the grant's remainder and the PLOAMu are each below K x 2^s, so at most two more
  // codewords complete. The fill is compared with K and 2K less the grant's fill, formed at the
  // fetch, and the grant's end is formed for none, one and two codewords beside the compares,
  // which then pick one, so neither the compares nor the adders wait for a sum.
  always_comb begin
    grant_reach = i_work_read.fec ? place_reach_fec_r : place_need_r;
    fill_sum = FILL_W'(i_work_read.codeword_fill) + place_fill_r;
    fill_carry = {1'b0, $signed((FILL_W + 1)'(i_work_read.codeword_fill)) >= place_over_one_r} +
        {1'b0, $signed((FILL_W + 1)'(i_work_read.codeword_fill)) >= place_over_two_r};
    fill_left = fill_sum - ((fill_carry == 2'd2) ? (FILL_W'(place_data_r) << 1) :
        ((fill_carry == 2'd1) ? FILL_W'(place_data_r) : '0));
    for (int carry = 0; carry < 3; carry++) begin
      carry_end[carry] = i_work_read.units_cursor + grant_reach +
          SUM_W'(SUM_W'(carry) * SUM_W'(place_parity_r));
    end
    place_whole_end = carry_end[0];
    if (i_work_read.fec && (fill_carry != 2'd0)) begin
      place_whole_end = (fill_carry == 2'd2) ? carry_end[2] : carry_end[1];
    end
  end

  // Place the whole grant or what fits of it
  always_comb begin
    place_open = place_burst && place_room_open_r;
    place_records = '0;
    place_units = '0;
    if (place_open) begin
      place_records = place_whole ? place_records_r : trim_records;
      place_units   = place_whole ? place_units_r : trim_units;
    end
    // Form the slot sums of every record count before the room compares pick one
    place_slot_whole = i_work_read.records_slot + COUNT_W'(place_records_r);
    place_slot_one = i_work_read.records_slot + COUNT_W'(1);
    place_slot_two = i_work_read.records_slot + COUNT_W'(2);
    place_slot_three = i_work_read.records_slot + COUNT_W'(3);
    place_slot_trim = room_three ? place_slot_three : (room_two ? place_slot_two : place_slot_one);
    place_entry = i_work_read;
    place_entry.units_cursor = place_whole ? place_whole_end
        : i_work_read.units_cursor + i_work_read.room;
    place_entry.records_slot = place_whole ? place_slot_whole
        : (place_open ? place_slot_trim : i_work_read.records_slot);
    place_entry.room = place_whole ? i_work_read.room - place_need_r : '0;
    place_entry.codeword_fill = place_whole ? FEC_REM_W'(fill_left) : i_work_read.codeword_fill;
    place_entry.ploam_owed = 1'b0;
  end


  // Hand the work table its read and write
  assign o_address = input_valid_r;
  assign o_address_onu = input_onu_r;
  assign o_fetch = fetch_valid_r;
  assign o_fetch_onu = fetch_onu_r;
  assign o_read = place_valid_r;
  assign o_read_onu = place_onu_r;
  assign o_write = place_valid_r & place_burst;
  assign o_write_entry = place_entry;
  assign o_open = place_open;
  assign o_trimmed = place_valid_r & place_burst & ~place_whole;

  // Take the figures of the record's rate shift and PLOAMu as it is formed
  // A record followed by another is SPLIT units, plus the PLOAMu when it carries it, so the fill
  // it adds, K less that fill and the parity of the codewords it completes are constants of each
  // rate shift.
  always_comb begin
    rec_split_fill_nxt = '0;
    rec_split_gap_nxt  = '0;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      if (rec_shift_nxt == SHIFT_W'(shift)) begin
        rec_split_fill_nxt = rec_nxt.ploam ? FILL_W'(split_fill(shift, 1'b1)) :
            FILL_W'(split_fill(shift, 1'b0));
        rec_split_gap_nxt = rec_nxt.ploam ?
            UNIT_W'(split_words(shift, 1'b1) * fec_parity(VARIANT, shift)) :
            UNIT_W'(split_words(shift, 1'b0) * fec_parity(VARIANT, shift));
      end
    end
    rec_split_over_nxt = (FILL_W + 1)'(UNIT_W'(fec_data(VARIANT, 0)) << rec_shift_nxt) -
        (FILL_W + 1)'(rec_split_fill_nxt);
    rec_split_left_nxt[0] = rec_split_fill_nxt;
    rec_split_left_nxt[1] = rec_split_fill_nxt -
        FILL_W'(UNIT_W'(fec_data(VARIANT, 0)) << rec_shift_nxt);
    rec_parity_nxt = UNIT_W'(fec_parity(VARIANT, 0)) << rec_shift_nxt;
    if (!rec_fec_nxt) begin
      rec_split_gap_nxt = '0;
      rec_parity_nxt = '0;
    end
  end

  // Find the parity between a split record and the next
  // The fill is compared with K less the record's fill, and the next start is formed with and
  // without one more codeword beside the compare.
  always_comb begin
    split_carry = $signed((FILL_W + 1)'(rec_fill_r)) >= rec_split_over_r;
    split_start[0] = rec_r.start + rec_r.size + rec_split_gap_r;
    split_start[1] = rec_r.start + rec_r.size + rec_split_gap_r + rec_parity_r;
  end

  // Size the last record of a split grant from the figures kept at its placement
  // The last record leaves a clock cycle or more after the table read, so its size is formed
  // then and stays off the read path.
  always_comb begin
    trim_last_size = last_trim_units_r - SPLIT_UNITS;
    if (last_three_r) begin
      trim_last_size = last_trim_units_r - UNIT_W'(TWO_SPLITS);
    end
    last_size = last_whole_r ? last_whole_size_r : trim_last_size;
  end

  // Emit the first record, then the split records
  always_comb begin
    rec_valid_nxt = 1'b0;
    rec_slot_nxt = rec_slot_r;
    rec_nxt = rec_r;
    extra_nxt = '0;
    rec_fill_nxt = rec_fill_r;
    rec_shift_nxt = rec_shift_r;
    rec_fec_nxt = rec_fec_r;
    if (place_valid_r && place_open) begin
      rec_valid_nxt = 1'b1;
      rec_slot_nxt = i_work_read.records_slot[SLOT_W-1:0];
      rec_nxt = '0;
      rec_nxt.alloc_id = place_alloc_id_r;
      rec_nxt.start = i_work_read.units_cursor[UNIT_W-1:0];
      rec_nxt.size = place_whole ? place_first_size_r : trim_first_size;
      rec_nxt.dbru = place_dbru_r;
      rec_nxt.ploam = i_work_read.ploam_owed;
      rec_nxt.profile = i_work_read.profile;
      extra_nxt = place_records - 2'd1;
      rec_fill_nxt = i_work_read.codeword_fill;
      rec_shift_nxt = (SHIFTS > 1) ? i_work_read.shift : '0;
      rec_fec_nxt = i_work_read.fec;
    end else if (extra_r != '0) begin
      rec_valid_nxt = 1'b1;
      rec_slot_nxt = rec_slot_r + 1'b1;
      rec_nxt.start = split_carry ? split_start[1] : split_start[0];
      rec_nxt.size = (extra_r > 2'd1) ? SPLIT_UNITS : last_size;
      rec_nxt.dbru = 1'b0;
      rec_nxt.ploam = 1'b0;
      extra_nxt = extra_r - 2'd1;
      rec_fill_nxt = FEC_REM_W'(FILL_W'(rec_fill_r) + rec_split_left_r[split_carry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_done_r <= 1'b0;
      place_deferred_r <= 1'b0;
      placed_units_r <= '0;
      rec_valid_r <= 1'b0;
      extra_r <= '0;
    end else begin
      place_done_r <= place_valid_r;
      place_deferred_r <= place_valid_r && !place_burst;
      placed_units_r <= place_units;
      rec_valid_r <= rec_valid_nxt;
      extra_r <= extra_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_slot_r <= rec_slot_nxt;
    rec_r <= rec_nxt;
    rec_fill_r <= rec_fill_nxt;
    rec_shift_r <= rec_shift_nxt;
    rec_fec_r <= rec_fec_nxt;
    rec_split_over_r <= rec_split_over_nxt;
    rec_split_left_r <= rec_split_left_nxt;
    rec_split_gap_r <= rec_split_gap_nxt;
    rec_parity_r <= rec_parity_nxt;
  end

  // Keep the figures of the last record
  always_ff @(posedge i_clk) begin
    if (place_valid_r && place_open) begin
      last_whole_r <= place_whole;
      last_whole_size_r <= place_last_r;
      last_trim_units_r <= trim_units;
      last_three_r <= room_three;
    end
  end

  // Sum the sizes of the records sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
    end else if (i_comp_start) begin
      granted_r <= '0;
    end else if (rec_valid_r) begin
      granted_r <= granted_r + TOTAL_W'(rec_r.size);
    end
  end

  assign o_place_valid = place_done_r;
  assign o_place_deferred = place_deferred_r;
  assign o_place_units = placed_units_r;
  assign o_rec_valid = rec_valid_r;
  assign o_rec_slot = rec_slot_r;
  assign o_rec = rec_r;
  assign o_granted_units = granted_r;

`ifndef SYNTHESIS
  logic [FILL_W-1:0] check_split_fill;
  logic [UNIT_W-1:0] check_split_gap;
  logic [  FILL_W:0] check_split_data;
  logic [  UNIT_W:0] check_split_total;
  logic [  UNIT_W:0] place_split_total;

  assign check_split_total = split_total(place_records);
  assign place_split_total = split_total(place_records_r);

  // Placement spacing and record counts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_valid_r |-> extra_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r |-> i_work_holds && (place_records_r != '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r && place_burst |->
      ({1'b0, place_units_r} > place_split_total) &&
      ({1'b0, place_units_r} <= place_split_total + (UNIT_W + 1)'(SPLIT_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_valid |-> ##PLACE_LATENCY o_place_valid);

  // A trimmed grant keeps what fits and never needs more records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r |-> (place_units <= place_units_r) && (place_records <= place_records_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r && place_open |->
      ({1'b0, place_units} > check_split_total) &&
      ({1'b0, place_units} <= check_split_total + (UNIT_W + 1)'(SPLIT_UNITS)));

  // The open codeword stays below K, and a burst without FEC adds no parity
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r && place_burst |-> (SUM_W'(i_work_read.codeword_fill) < SUM_W'(place_data_r)) &&
      (FILL_W'(fill_left) < FILL_W'(place_data_r)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r && place_burst && !i_work_read.fec |->
      place_whole_end == i_work_read.units_cursor + place_need_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid_r && (extra_r != '0) && !rec_fec_r |->
      (rec_split_gap_r == '0) && (rec_parity_r == '0));

  // The compares formed at the fetch are those of the entry read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r |-> (place_whole_r == (place_need_r <= i_work_read.room)) &&
      (place_room_open_r == (i_work_read.room > SUM_W'(place_first_units_r))));

  // The split figures taken with the record are those of its rate shift and PLOAMu
  always_comb begin
    check_split_fill = '0;
    check_split_gap  = '0;
    check_split_data = (FILL_W + 1)'(fec_data(VARIANT, 0)) << rec_shift_r;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      if (rec_shift_r == SHIFT_W'(shift)) begin
        check_split_fill = FILL_W'(split_fill(shift, rec_r.ploam));
        check_split_gap  = UNIT_W'(split_words(shift, rec_r.ploam) * fec_parity(VARIANT, shift));
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid_r && (extra_r != '0) |->
      (rec_split_left_r[0] == check_split_fill) &&
      (rec_split_over_r == (FILL_W + 1)'(check_split_data) - (FILL_W + 1)'(check_split_fill)) &&
      (rec_split_gap_r == (rec_fec_r ? check_split_gap : '0)));
`endif

endmodule
