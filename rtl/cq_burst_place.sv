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
  localparam logic [UNIT_W-1:0] FRAME_UNITS = UNIT_W'(frame_units(VARIANT));
  localparam logic [UNIT_W-1:0] PLOAM_UNITS = UNIT_W'(ploamu_units(VARIANT));
  localparam logic [UNIT_W-1:0] SPLIT_UNITS = UNIT_W'(split_units(VARIANT));
  localparam logic [UNIT_W:0] TWO_SPLITS = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam int ROOM_END = frame_units(VARIANT);
  localparam int ROOM_END_PLOAM = frame_units(VARIANT) - ploamu_units(VARIANT);
  localparam int WHOLE_W = SUM_W + 2;

  // Cursor bound below which more than splits records of SPLIT fit
  function automatic logic [SUM_W-1:0] room_limit(input int room_end, input int splits);
    int limit;
    limit = room_end - splits * split_units(VARIANT);
    return (limit > 0) ? SUM_W'(limit) : '0;
  endfunction

  // Units in all but the last of a grant's records
  function automatic logic [UNIT_W:0] split_total(input logic [1:0] records);
    case (records)
      2'd2: return {1'b0, SPLIT_UNITS};
      2'd3: return TWO_SPLITS;
      default: return '0;
    endcase
  endfunction

  // Placement stage
  logic place_valid_r;
  logic [OIDX_W-1:0] place_onu_r;
  logic [UNIT_W-1:0] place_units_r;
  logic [SUM_W-1:0] place_units_ploam_r;
  logic [1:0] place_records_r;
  logic [ALLOC_ID_W-1:0] place_alloc_id_r;
  logic place_dbru_r;
  logic [UNIT_W-1:0] place_first_r;
  logic [UNIT_W-1:0] place_first_ploam_r;
  logic [UNIT_W-1:0] place_last_r;
  logic [WHOLE_W-1:0] place_room_r;
  logic [WHOLE_W-1:0] place_room_ploam_r;
  logic [UNIT_W-1:0] input_first;
  logic [UNIT_W-1:0] input_split_total;
  logic [WHOLE_W-1:0] input_room;
  logic place_burst;
  logic place_open;
  logic [UNIT_W-1:0] place_ploam_units;
  logic [UNIT_W-1:0] place_first_size;
  logic [SUM_W-1:0] place_end_plain;
  logic [SUM_W-1:0] place_end_ploam;
  logic [SUM_W-1:0] place_whole_end;
  logic place_whole;
  logic [UNIT_W-1:0] room_one_limit;
  logic room_one;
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
  logic last_whole_r;
  logic [UNIT_W-1:0] last_whole_size_r;
  logic [UNIT_W-1:0] last_cursor_r;
  logic last_ploam_r;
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

  // Size the records and the room for the whole grant ahead of the read
  // The work table read leaves no time to add the grant to the cursor, so the sums are taken
  // on the placement inputs and only compared with the cursor after the read.
  always_comb begin
    input_first = (i_place_records > 2'd1) ? SPLIT_UNITS : i_place_units;
    input_split_total = UNIT_W'(split_total(i_place_records));
    input_room = WHOLE_W'(FRAME_UNITS) - WHOLE_W'(i_place_units);
  end

  always_ff @(posedge i_clk) begin
    if (i_place_valid) begin
      place_onu_r <= i_place_onu;
      place_units_r <= i_place_units;
      place_units_ploam_r <= SUM_W'(i_place_units) + SUM_W'(PLOAM_UNITS);
      place_records_r <= i_place_records;
      place_alloc_id_r <= i_place_alloc_id;
      place_dbru_r <= i_place_dbru;
      place_first_r <= input_first;
      place_first_ploam_r <= input_first + PLOAM_UNITS;
      place_last_r <= i_place_units - input_split_total;
      place_room_r <= input_room;
      place_room_ploam_r <= input_room - WHOLE_W'(PLOAM_UNITS);
    end
  end

  // Check whether the whole grant fits before the frame end
  always_comb begin
    place_burst = i_work_holds && !i_work_read.deferred && (place_records_r != '0);
    place_ploam_units = i_work_read.ploam_owed ? PLOAM_UNITS : '0;
    place_first_size = i_work_read.ploam_owed ? place_first_ploam_r : place_first_r;
    // Add and compare both ways, then pick by the PLOAMu owed, which arrives with the cursor
    place_end_plain = i_work_read.units_cursor + SUM_W'(place_units_r);
    place_end_ploam = i_work_read.units_cursor + place_units_ploam_r;
    place_whole_end = i_work_read.ploam_owed ? place_end_ploam : place_end_plain;
    place_whole = i_work_read.ploam_owed
        ? !place_room_ploam_r[WHOLE_W-1]
          && (WHOLE_W'(i_work_read.units_cursor) <= place_room_ploam_r)
        : !place_room_r[WHOLE_W-1] && (WHOLE_W'(i_work_read.units_cursor) <= place_room_r);
  end

  // Compare the cursor with the room left before the frame end
  always_comb begin
    room_one_limit = i_work_read.ploam_owed ? UNIT_W'(ROOM_END_PLOAM) : UNIT_W'(ROOM_END);
    room_one = i_work_read.ploam_owed ? (i_work_read.units_cursor < SUM_W'(ROOM_END_PLOAM))
        : (i_work_read.units_cursor < SUM_W'(ROOM_END));
    room_two = i_work_read.ploam_owed ? (i_work_read.units_cursor < room_limit(ROOM_END_PLOAM, 1)) :
        (i_work_read.units_cursor < room_limit(ROOM_END, 1));
    room_three = i_work_read.ploam_owed ? (i_work_read.units_cursor < room_limit(ROOM_END_PLOAM, 2))
        : (i_work_read.units_cursor < room_limit(ROOM_END, 2));
  end

  // Size the records of a trimmed grant
  always_comb begin
    trim_records = room_three ? 2'd3 : (room_two ? 2'd2 : 2'd1);
    trim_units = room_one_limit - i_work_read.units_cursor[UNIT_W-1:0];
    trim_first_size = room_two ? SPLIT_UNITS + place_ploam_units
        : FRAME_UNITS - i_work_read.units_cursor[UNIT_W-1:0];
  end

  // Size the last record of a split grant from the figures kept at its placement
  // The last record leaves a clock cycle or more after the table read, so its size is formed
  // then and stays off the read path.
  always_comb begin
    if (last_ploam_r) begin
      trim_last_size = UNIT_W'(ROOM_END_PLOAM - split_units(VARIANT)) - last_cursor_r;
      if (last_three_r) begin
        trim_last_size = UNIT_W'(ROOM_END_PLOAM - 2 * split_units(VARIANT)) - last_cursor_r;
      end
    end else begin
      trim_last_size = UNIT_W'(ROOM_END - split_units(VARIANT)) - last_cursor_r;
      if (last_three_r) begin
        trim_last_size = UNIT_W'(ROOM_END - 2 * split_units(VARIANT)) - last_cursor_r;
      end
    end
    last_size = last_whole_r ? last_whole_size_r : trim_last_size;
  end

  // Place the whole grant or what fits of it
  always_comb begin
    place_open = place_burst && room_one;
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
    place_entry.units_cursor = place_whole ? place_whole_end : SUM_W'(FRAME_UNITS);
    place_entry.records_slot = place_whole ? place_slot_whole
        : (room_one ? place_slot_trim : i_work_read.records_slot);
    place_entry.ploam_owed = 1'b0;
  end


  // Hand the work table its read and write
  assign o_read = place_valid_r;
  assign o_read_onu = place_onu_r;
  assign o_write = place_valid_r & place_burst;
  assign o_write_entry = place_entry;
  assign o_open = place_open;
  assign o_trimmed = place_valid_r & place_burst & ~place_whole;

  // Emit the first record, then the split records
  always_comb begin
    rec_valid_nxt = 1'b0;
    rec_slot_nxt = rec_slot_r;
    rec_nxt = rec_r;
    extra_nxt = '0;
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
    end else if (extra_r != '0) begin
      rec_valid_nxt = 1'b1;
      rec_slot_nxt = rec_slot_r + 1'b1;
      rec_nxt.start = rec_r.start + rec_r.size;
      rec_nxt.size = (extra_r > 2'd1) ? SPLIT_UNITS : last_size;
      rec_nxt.dbru = 1'b0;
      rec_nxt.ploam = 1'b0;
      extra_nxt = extra_r - 2'd1;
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
  end

  // Keep the figures of the last record
  always_ff @(posedge i_clk) begin
    if (place_valid_r && place_open) begin
      last_whole_r <= place_whole;
      last_whole_size_r <= place_last_r;
      last_cursor_r <= i_work_read.units_cursor[UNIT_W-1:0];
      last_ploam_r <= i_work_read.ploam_owed;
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
`endif

endmodule
