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

    // Work table entry of the placed ONU
    output logic                        o_read,
    output logic           [OIDX_W-1:0] o_read_onu,
    input  cq_work_entry_t              i_work_read,
    input  logic                        i_work_holds,
    output logic                        o_write,
    output cq_work_entry_t              o_write_entry,
    output logic                        o_open,
    output logic                        o_trimmed,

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
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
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

  // Placement stage
  logic place_valid_r;
  logic [OIDX_W-1:0] place_onu_r;
  logic [UNIT_W-1:0] place_units_r;
  logic [SUM_W-1:0] place_units_ploam_r[SHIFTS];
  logic [1:0] place_records_r;
  logic [ALLOC_ID_W-1:0] place_alloc_id_r;
  logic place_dbru_r;
  logic [UNIT_W-1:0] place_first_r;
  logic [UNIT_W-1:0] place_first_ploam_r[SHIFTS];
  logic [UNIT_W-1:0] place_last_r;
  logic [UNIT_W-1:0] input_first;
  logic [UNIT_W-1:0] input_split_total;
  logic [GRANT_Q_W-1:0] grant_words_base;
  logic [GRANT_R_W-1:0] grant_fill_base;

  // Figures of the ONU's profile
  logic [SHIFT_W-1:0] entry_shift;
  logic [UNIT_W-1:0] entry_data;
  logic [UNIT_W-1:0] entry_ploam_units;

  // Whole or trimmed grant
  logic place_burst;
  logic place_open;
  logic [UNIT_W-1:0] place_first_units;
  logic [SUM_W-1:0] place_need;
  logic [SUM_W-1:0] place_need_ploam;
  logic [UNIT_W-1:0] place_first_ploam;
  logic place_whole;
  logic [UNIT_W-1:0] place_first_size;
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
  logic [GRANT_Q_W-1:0] grant_words;
  logic [FILL_W-1:0] grant_fill;
  logic [FILL_W-1:0] fill_sum;
  logic [1:0] fill_carry;
  logic [FILL_W-1:0] fill_left;
  logic [SUM_W-1:0] parity_passed;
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
  logic [FILL_W-1:0] split_fill_sum;
  logic split_carry;
  logic [UNIT_W-1:0] split_parity;
  logic last_whole_r;
  logic [UNIT_W-1:0] last_whole_size_r;
  logic [UNIT_W-1:0] last_trim_units_r;
  logic last_three_r;
  logic [UNIT_W-1:0] last_size;
  logic [TOTAL_W-1:0] granted_r;

  // Register placement inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= i_place_valid;
    end
  end

  // Size the first and last records ahead of the read
  always_comb begin
    input_first = (i_place_records > 2'd1) ? SPLIT_UNITS : i_place_units;
    input_split_total = UNIT_W'(split_total(i_place_records));
  end

  always_ff @(posedge i_clk) begin
    if (i_place_valid) begin
      place_onu_r <= i_place_onu;
      place_units_r <= i_place_units;
      place_records_r <= i_place_records;
      place_alloc_id_r <= i_place_alloc_id;
      place_dbru_r <= i_place_dbru;
      place_first_r <= input_first;
      place_last_r <= i_place_units - input_split_total;
      for (int shift = 0; shift < SHIFTS; shift++) begin
        place_units_ploam_r[shift] <= SUM_W'(i_place_units) + SUM_W'(ploamu_at(VARIANT, shift));
        place_first_ploam_r[shift] <= input_first + UNIT_W'(ploamu_at(VARIANT, shift));
      end
    end
  end

  // Divide the grant by the codeword data of the smallest shift
  // The product is taken on the input and corrected beside the work table read.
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

  // Pick the figures of the ONU's shift
  always_comb begin
    entry_shift = (SHIFTS > 1) ? i_work_read.shift : '0;
    entry_data = UNIT_W'(fec_data(VARIANT, 0)) << entry_shift;
    entry_ploam_units = UNIT_W'(ploamu_at(VARIANT, 0)) << entry_shift;
  end

  // Check whether the whole grant fits in the room of the burst
  always_comb begin
    place_burst = i_work_holds && !i_work_read.deferred && (place_records_r != '0);
    place_first_units = i_work_read.ploam_owed ? entry_ploam_units : '0;
    place_need_ploam = place_units_ploam_r[0];
    place_first_ploam = place_first_ploam_r[0];
    for (int shift = 1; shift < SHIFTS; shift++) begin
      if (entry_shift == SHIFT_W'(shift)) begin
        place_need_ploam  = place_units_ploam_r[shift];
        place_first_ploam = place_first_ploam_r[shift];
      end
    end
    place_need = i_work_read.ploam_owed ? place_need_ploam : SUM_W'(place_units_r);
    place_first_size = i_work_read.ploam_owed ? place_first_ploam : place_first_r;
    place_whole = place_need <= i_work_read.room;
    trim_room = i_work_read.room - SUM_W'(place_first_units);
  end

  // Size the records of a trimmed grant
  always_comb begin
    room_two = trim_room > SUM_W'(SPLIT_UNITS);
    room_three = trim_room > SUM_W'(TWO_SPLITS);
    trim_records = room_three ? 2'd3 : (room_two ? 2'd2 : 2'd1);
    trim_units = UNIT_W'(trim_room);
    trim_first_size = room_two ? SPLIT_UNITS + place_first_units : UNIT_W'(i_work_read.room);
  end

  // Count the codewords that the whole grant and the PLOAMu complete
  // floor(g / (K x 2^s)) is floor(g / K) >> s, and the bits shifted out return K each to the
  // remainder. The fill of the open codeword, the remainder and the PLOAMu are each below
  // K x 2^s, so at most two more codewords complete.
  always_comb begin
    grant_words = grant_words_base >> entry_shift;
    grant_fill  = FILL_W'(grant_fill_base);
    for (int bit_index = 0; bit_index < SHIFT_W; bit_index++) begin
      if ((bit_index < int'(entry_shift)) && grant_words_base[bit_index]) begin
        grant_fill += FILL_W'(DATA_BASE << bit_index);
      end
    end
    fill_sum = FILL_W'(i_work_read.codeword_fill) + grant_fill + FILL_W'(place_first_units);
    fill_carry = {1'b0, fill_sum >= FILL_W'(entry_data)} +
        {1'b0, fill_sum >= (FILL_W'(entry_data) << 1)};
    fill_left = fill_sum - ((fill_carry == 2'd2) ? (FILL_W'(entry_data) << 1) :
        ((fill_carry == 2'd1) ? FILL_W'(entry_data) : '0));
    parity_passed = i_work_read.fec
        ? ((SUM_W'(grant_words) + SUM_W'(fill_carry)) * SUM_W'(PARITY_BASE)) << entry_shift : '0;
    place_whole_end = i_work_read.units_cursor + place_need + parity_passed;
  end

  // Place the whole grant or what fits of it
  always_comb begin
    place_open = place_burst && (i_work_read.room > SUM_W'(place_first_units));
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
    place_entry.room = place_whole ? i_work_read.room - place_need : '0;
    place_entry.codeword_fill = place_whole ? FEC_REM_W'(fill_left) : i_work_read.codeword_fill;
    place_entry.ploam_owed = 1'b0;
  end


  // Hand the work table its read and write
  assign o_read = place_valid_r;
  assign o_read_onu = place_onu_r;
  assign o_write = place_valid_r & place_burst;
  assign o_write_entry = place_entry;
  assign o_open = place_open;
  assign o_trimmed = place_valid_r & place_burst & ~place_whole;

  // Find the parity between a split record and the next
  // A record followed by another is SPLIT units, plus the PLOAMu when it carries it.
  always_comb begin
    split_fill_sum = FILL_W'(rec_fill_r);
    split_parity   = '0;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      if (rec_shift_r == SHIFT_W'(shift)) begin
        split_fill_sum = FILL_W'(rec_fill_r) +
            (rec_r.ploam ? FILL_W'(split_fill(shift, 1'b1)) : FILL_W'(split_fill(shift, 1'b0)));
        split_parity = rec_r.ploam ? UNIT_W'(split_words(shift, 1'b1) * fec_parity(VARIANT, shift))
            : UNIT_W'(split_words(shift, 1'b0) * fec_parity(VARIANT, shift));
      end
    end
    split_carry = split_fill_sum >= FILL_W'(fec_data(VARIANT, 0) << rec_shift_r);
    if (split_carry) begin
      split_parity += UNIT_W'(fec_parity(VARIANT, 0)) << rec_shift_r;
    end
    if (!rec_fec_r) begin
      split_parity = '0;
    end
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
      rec_nxt.size = place_whole ? place_first_size : trim_first_size;
      rec_nxt.dbru = place_dbru_r;
      rec_nxt.ploam = i_work_read.ploam_owed;
      rec_nxt.profile = i_work_read.profile;
      extra_nxt = place_records - 2'd1;
      rec_fill_nxt = i_work_read.codeword_fill;
      rec_shift_nxt = entry_shift;
      rec_fec_nxt = i_work_read.fec;
    end else if (extra_r != '0) begin
      rec_valid_nxt = 1'b1;
      rec_slot_nxt = rec_slot_r + 1'b1;
      rec_nxt.start = rec_r.start + rec_r.size + split_parity;
      rec_nxt.size = (extra_r > 2'd1) ? SPLIT_UNITS : last_size;
      rec_nxt.dbru = 1'b0;
      rec_nxt.ploam = 1'b0;
      extra_nxt = extra_r - 2'd1;
      rec_fill_nxt = FEC_REM_W'(split_carry ? split_fill_sum -
                                FILL_W'(fec_data(VARIANT, 0) << rec_shift_r) : split_fill_sum);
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
  logic [UNIT_W:0] check_split_total;
  logic [UNIT_W:0] place_split_total;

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
      place_valid_r && place_burst |-> (SUM_W'(i_work_read.codeword_fill) < SUM_W'(entry_data)) &&
      (FILL_W'(fill_left) < FILL_W'(entry_data)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_valid_r && place_burst && !i_work_read.fec |-> parity_passed == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid_r && (extra_r != '0) && !rec_fec_r |-> split_parity == '0);
`endif

endmodule
