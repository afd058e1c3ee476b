// Burst packer

module cq_burst_packer
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int PPE = 4,
    parameter int ONUS_PER_PORT = 256,
    localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int TOTAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // ONU config port, i_onu_mode with i_onu_we writing the mode alone
    input  logic                           i_onu_we,
    input  logic                           i_onu_mode,
    input  logic                           i_onu_re,
    input  logic        [PIE_W+OIDX_W-1:0] i_onu_addr,
    // The active index of a write is read only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_onu_cfg_t                    i_onu_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output cq_onu_cfg_t                    o_onu_rdata,

    // Computation parameters, the ONUs of the port taking their shadow profiles with i_commit
    input logic                                 i_comp_start,
    input logic                                 i_commit,
    input logic [       PIE_W-1:0]              i_port,
    input logic [ FRAME_NUM_W-1:0]              i_frame,
    input logic [PROBE_LOG2_W-1:0]              i_doze_log2,
    input logic [PROBE_LOG2_W-1:0]              i_sleep_log2,
    input logic [NUM_PROFILES-1:0][ UNIT_W-1:0] i_gap,
    input logic [NUM_PROFILES-1:0][SHIFT_W-1:0] i_shift,
    input logic [NUM_PROFILES-1:0]              i_fec,
    input logic [      UNIT_W-1:0]              i_quiet_start,
    input logic [      UNIT_W-1:0]              i_quiet_end,
    input logic [      UNIT_W-1:0]              i_spill,
    input logic [      OIDX_W-1:0]              i_onu_start,

    // Figures in force of an ONU
    input  logic                      i_charge_en,
    input  logic         [OIDX_W-1:0] i_charge_onu,
    output cq_onu_view_t              o_onu_view,

    // Wake of an ONU of the running computation's port
    input  logic              i_wake,
    input  logic [OIDX_W-1:0] i_wake_onu,
    output logic              o_wake_event,
    output logic [ PIE_W-1:0] o_wake_port,

    // Accumulate
    input logic              i_acc_valid,
    input logic [OIDX_W-1:0] i_acc_onu,
    input logic [UNIT_W-1:0] i_acc_units,
    input logic [       1:0] i_acc_records,
    input logic              i_acc_surplus,

    // Layout
    input  logic               i_layout_start,
    output logic               o_layout_done,
    output logic [COUNT_W-1:0] o_deferred_count,
    output logic [TOTAL_W-1:0] o_gap_total,
    output logic [COUNT_W-1:0] o_records_used,

    // Placement
    input  logic                        i_place_valid,
    input  logic       [    OIDX_W-1:0] i_place_onu,
    input  logic       [    UNIT_W-1:0] i_place_units,
    input  logic       [           1:0] i_place_records,
    input  logic       [ALLOC_ID_W-1:0] i_place_alloc_id,
    input  logic                        i_place_dbru,
    output logic                        o_place_valid,
    output logic                        o_place_deferred,
    output logic       [    UNIT_W-1:0] o_place_units,
    output logic                        o_rec_valid,
    output logic       [    SLOT_W-1:0] o_rec_slot,
    output cq_record_t                  o_rec,
    output logic       [   TOTAL_W-1:0] o_granted_units
);

  // Record k of a placed T-CONT leaves PLACE_LATENCY + k clock cycles after
  // its i_place_valid, and o_granted_units counts it one clock cycle later.
  localparam int SUM_W = WORK_UNITS_W;
  localparam int BURST_W = 18;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam logic [UNIT_W-1:0] FRAME_UNITS = UNIT_W'(frame_units(VARIANT));

  // Placement
  logic place_address;
  logic [OIDX_W-1:0] place_address_onu;
  logic place_fetch;
  logic [OIDX_W-1:0] place_fetch_onu;
  logic fetch_placed;
  logic fetch_held;
  cq_work_entry_t fetch_entry;
  logic fetch_ploam;
  cq_work_entry_t place_work_r;
  logic place_holds_r;
  logic place_read;
  logic [OIDX_W-1:0] place_onu;
  logic place_write;
  cq_work_entry_t place_entry;
  logic place_open;
  logic place_trimmed;

  // Profile figures and walk config
  logic [NUM_PROFILES-1:0][UNIT_W-1:0] profile_gap;
  logic [NUM_PROFILES-1:0][SHIFT_W-1:0] profile_shift;
  logic [NUM_PROFILES-1:0] profile_fec;
  logic [PROFILE_W-1:0] walk_profile;
  logic walk_ploam;

  // Work table
  cq_work_entry_t work_r[ONUS_PER_PORT];
  logic [ONUS_PER_PORT-1:0] holds_r;
  logic [OIDX_W-1:0] read_onu_nxt;
  logic [ONUS_PER_PORT-1:0] read_select_nxt;
  logic [ONUS_PER_PORT-1:0] read_select_r;
  cq_work_entry_t work_read;
  logic place_write_r;
  logic [OIDX_W-1:0] place_write_onu_r;
  cq_work_entry_t place_write_entry_r;
  logic work_read_holds;
  logic work_write;
  logic [OIDX_W-1:0] work_write_onu;
  cq_work_entry_t work_write_data;

  // Accumulate
  logic acc_read;
  logic [OIDX_W-1:0] acc_onu;
  logic acc_write;
  logic [OIDX_W-1:0] acc_write_onu;
  cq_work_entry_t acc_entry;

  // Layout
  logic walk_read;
  logic [OIDX_W-1:0] walk_onu;
  logic layout_write;
  logic [OIDX_W-1:0] layout_write_onu;
  cq_work_entry_t layout_write_entry;

  if (ONUS_PER_PORT < 4 || ONUS_PER_PORT > 256 || (1 << OIDX_W) != ONUS_PER_PORT)
  begin : g_onus_check
    $error("cq_burst_packer needs ONUS_PER_PORT a power of two from 4 to 256");
  end

  if (PPE < 1 || PPE > MAX_PORTS / 2) begin : g_ppe_check
    $error("cq_burst_packer needs PPE from 1 to %0d", MAX_PORTS / 2);
  end

  cq_packer_config #(
      .PPE          (PPE),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_config (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_onu_we      (i_onu_we),
      .i_onu_mode    (i_onu_mode),
      .i_onu_re      (i_onu_re),
      .i_onu_addr    (i_onu_addr),
      .i_onu_wdata   (i_onu_wdata),
      .o_onu_rdata   (o_onu_rdata),
      .i_comp_start  (i_comp_start),
      .i_commit      (i_commit),
      .i_port        (i_port),
      .i_frame       (i_frame),
      .i_doze_log2   (i_doze_log2),
      .i_sleep_log2  (i_sleep_log2),
      .i_gap         (i_gap),
      .i_shift       (i_shift),
      .i_fec         (i_fec),
      .o_gap         (profile_gap),
      .o_shift       (profile_shift),
      .o_fec         (profile_fec),
      .i_charge_en   (i_charge_en),
      .i_charge_onu  (i_charge_onu),
      .o_onu_view    (o_onu_view),
      .i_walk_onu    (walk_onu),
      .o_walk_profile(walk_profile),
      .o_walk_ploam  (walk_ploam),
      .i_wake        (i_wake),
      .i_wake_onu    (i_wake_onu),
      .o_wake_event  (o_wake_event),
      .o_wake_port   (o_wake_port)
  );

  // Share one work table read port between the phases
  // The address is formed a clock cycle early from the placement's input stage, the walk and
  // the accumulate registers, so the table's read mux starts at a register. The phases never
  // overlap, and the accumulate ONU holds the port whenever no placement or walk runs.
  always_comb begin
    read_onu_nxt = i_acc_valid ? i_acc_onu : acc_onu;
    if (place_address) begin
      read_onu_nxt = place_address_onu;
    end else if (walk_read) begin
      read_onu_nxt = walk_onu;
    end
  end

  // Decode the read address into a one-hot select a clock cycle early
  // Each select bit drives the gates of one entry only, so the table read is an AND-OR tree
  // that starts at a register, with neither the address decode nor its fan-out on the path.
  always_comb begin
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      read_select_nxt[onu] = read_onu_nxt == OIDX_W'(onu);
    end
  end

  always_ff @(posedge i_clk) begin
    read_select_r <= read_select_nxt;
  end

  // Read the table
  always_comb begin
    work_read = '0;
    work_read_holds = 1'b0;
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      work_read |= read_select_r[onu] ? work_r[onu] : '0;
      work_read_holds |= read_select_r[onu] & holds_r[onu];
    end
  end

  // Fetch the placed ONU's entry into a register, taking over the writes not landed yet
  // The placement reads its entry from this register a clock cycle after the table read, so
  // neither the table read nor a forward select lies on its path. The placement of the clock
  // cycle writes its entry a clock cycle later than the held write, and both land after the
  // table read, so the fetch takes the newer of the two where its ONU matches.
  assign fetch_placed = place_read && place_write && (place_onu == place_fetch_onu);
  assign fetch_held   = place_write_r && (place_write_onu_r == place_fetch_onu);

  assign fetch_entry  = fetch_placed ? place_entry : (fetch_held ? place_write_entry_r : work_read);

  // Hand the placement the fetched entry's rate shift and PLOAMu owed from the table read
  // The shift of an ONU's entry does not change during the placement, and a placement clears the
  // PLOAMu owed of the entry it writes, so neither waits for the placement of this clock cycle.
  assign fetch_ploam  = work_read.ploam_owed & ~fetch_placed & ~fetch_held;

  always_ff @(posedge i_clk) begin
    if (place_fetch) begin
      place_work_r  <= fetch_entry;
      place_holds_r <= work_read_holds;
    end
  end

  cq_packer_acc #(
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_acc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_acc_valid  (i_acc_valid),
      .i_acc_onu    (i_acc_onu),
      .i_acc_units  (i_acc_units),
      .i_acc_records(i_acc_records),
      .i_acc_surplus(i_acc_surplus),
      .o_read       (acc_read),
      .o_read_onu   (acc_onu),
      .i_work_read  (work_read),
      .i_work_holds (work_read_holds),
      .o_write      (acc_write),
      .o_write_onu  (acc_write_onu),
      .o_write_entry(acc_entry)
  );

  cq_burst_layout #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_layout (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_comp_start    (i_comp_start),
      .i_gap           (profile_gap),
      .i_shift         (profile_shift),
      .i_fec           (profile_fec),
      .i_quiet_start   (i_quiet_start),
      .i_quiet_end     (i_quiet_end),
      .i_spill         (i_spill),
      .i_onu_start     (i_onu_start),
      .o_walk_read     (walk_read),
      .o_walk_onu      (walk_onu),
      .i_walk_profile  (walk_profile),
      .i_walk_ploam    (walk_ploam),
      .i_work_units    (work_read.units_cursor),
      .i_work_records  (work_read.records_slot),
      .i_work_holds    (work_read_holds),
      .o_write         (layout_write),
      .o_write_onu     (layout_write_onu),
      .o_write_entry   (layout_write_entry),
      .i_layout_start  (i_layout_start),
      .o_layout_done   (o_layout_done),
      .o_deferred_count(o_deferred_count),
      .o_gap_total     (o_gap_total),
      .o_records_used  (o_records_used)
  );

  cq_burst_place #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_comp_start    (i_comp_start),
      .i_place_valid   (i_place_valid),
      .i_place_onu     (i_place_onu),
      .i_place_units   (i_place_units),
      .i_place_records (i_place_records),
      .i_place_alloc_id(i_place_alloc_id),
      .i_place_dbru    (i_place_dbru),
      .o_address       (place_address),
      .o_address_onu   (place_address_onu),
      .o_fetch         (place_fetch),
      .o_fetch_onu     (place_fetch_onu),
      .i_fetch_shift   (work_read.shift),
      .i_fetch_ploam   (fetch_ploam),
      .i_fetch_placed  (fetch_placed),
      .i_fetch_room    (fetch_held ? place_write_entry_r.room : work_read.room),
      .o_read          (place_read),
      .o_read_onu      (place_onu),
      .i_work_read     (place_work_r),
      .i_work_holds    (place_holds_r),
      .o_write         (place_write),
      .o_write_entry   (place_entry),
      .o_open          (place_open),
      .o_trimmed       (place_trimmed),
      .o_place_valid   (o_place_valid),
      .o_place_deferred(o_place_deferred),
      .o_place_units   (o_place_units),
      .o_rec_valid     (o_rec_valid),
      .o_rec_slot      (o_rec_slot),
      .o_rec           (o_rec),
      .o_granted_units (o_granted_units)
  );

  // Hold the placement's write for a clock cycle
  // The table's write fan-out stays off the placement's path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_write_r <= 1'b0;
    end else begin
      place_write_r <= place_read & place_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_read) begin
      place_write_onu_r   <= place_onu;
      place_write_entry_r <= place_entry;
    end
  end

  // Pick the one work table writer of this clock cycle
  always_comb begin
    work_write = layout_write;
    work_write_onu = layout_write_onu;
    work_write_data = layout_write_entry;
    if (acc_write) begin
      work_write = 1'b1;
      work_write_onu = acc_write_onu;
      work_write_data = acc_entry;
    end else if (place_write_r) begin
      work_write = 1'b1;
      work_write_onu = place_write_onu_r;
      work_write_data = place_write_entry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_write) begin
      work_r[work_write_onu] <= work_write_data;
    end
  end

  // Clear the valid vector at the computation start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
    end else if (i_comp_start) begin
      holds_r <= '0;
    end else if (acc_read) begin
      holds_r[acc_onu] <= 1'b1;
    end
  end


`ifndef SYNTHESIS
  // Burst bounds of the layout's writes, kept for the checks only
  logic [UNIT_W-1:0] check_burst_first[ONUS_PER_PORT];
  logic [BURST_W:0] check_burst_end[ONUS_PER_PORT];
  logic [COUNT_W:0] check_slot_end[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_parity[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_data_unit[ONUS_PER_PORT];
  logic [BURST_W:0] check_record_end[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_record_size[ONUS_PER_PORT];
  logic [OIDX_W-1:0] check_rec_onu_r;
  logic check_burst;
  logic [UNIT_W-1:0] check_spill_r;
  logic check_walk_r;
  logic [OIDX_W-1:0] check_walk_onu_r;
  logic check_layout_r;
  logic [OIDX_W-1:0] check_read_onu_r;
  logic [BURST_W:0] rec_end;
  logic [BURST_W:0] rec_space;

  // End a burst after its data limit and the parity of the codewords that the limit fills
  // The data limit of a trimmed burst with FEC leaves it m units before the frame end when the
  // room's last m units hold no more than a parity, and at the frame end otherwise.
  function automatic logic [BURST_W:0] burst_end(input logic [SUM_W-1:0] first,
                                                 input logic [SUM_W-1:0] limit,
                                                 input logic [SHIFT_W-1:0] shift, input logic fec);
    int data_unit;
    int words;
    data_unit = DATA_BASE << shift;
    words = (int'(limit) + data_unit - 1) / data_unit;
    return (BURST_W + 1)'(int'(first) + int'(limit) + (fec ? words * (PARITY_BASE << shift) : 0));
  endfunction

  assign check_burst = layout_write && !layout_write_entry.deferred;
  assign rec_end = (BURST_W + 1)'(o_rec.start) + (BURST_W + 1)'(o_rec.size);
  assign rec_space = (BURST_W + 1)'(o_rec.start) - check_record_end[check_rec_onu_r];

  // Keep the bounds of each burst the layout places, its slot end from the ONU's records
  always_ff @(posedge i_clk) begin
    if (check_burst) begin
      check_burst_first[layout_write_onu] <= UNIT_W'(layout_write_entry.units_cursor);
      check_burst_end[layout_write_onu] <= burst_end(
          layout_write_entry.units_cursor,
          layout_write_entry.room,
          layout_write_entry.shift,
          layout_write_entry.fec
      );
      check_slot_end[layout_write_onu] <= (COUNT_W + 1)'(layout_write_entry.records_slot) +
          (COUNT_W + 1)'(work_r[layout_write_onu].records_slot);
      check_parity[layout_write_onu] <= layout_write_entry.fec ?
          UNIT_W'(PARITY_BASE) << layout_write_entry.shift : '0;
      check_data_unit[layout_write_onu] <= UNIT_W'(DATA_BASE) << layout_write_entry.shift;
      check_record_end[layout_write_onu] <= (BURST_W + 1)'(layout_write_entry.units_cursor);
      check_record_size[layout_write_onu] <= '0;
    end
    if (o_rec_valid) begin
      check_record_end[check_rec_onu_r]  <= rec_end;
      check_record_size[check_rec_onu_r] <= o_rec.size;
    end
  end

  // Follow the ONU of the records leaving
  always_ff @(posedge i_clk) begin
    if (place_read && place_open) begin
      check_rec_onu_r <= place_onu;
    end
  end

  // Follow the spill, the walk's reads and the layout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_spill_r  <= '0;
      check_walk_r   <= 1'b0;
      check_layout_r <= 1'b0;
    end else begin
      if (i_comp_start) begin
        check_spill_r <= i_spill;
      end
      check_walk_r <= walk_read;
      if (i_layout_start) begin
        check_layout_r <= 1'b1;
      end else if (o_layout_done) begin
        check_layout_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    check_walk_onu_r <= walk_onu;
    check_read_onu_r <= read_onu_nxt;
  end

  // The early read address is the ONU of the phase that reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_read | place_fetch | check_walk_r) |-> check_read_onu_r == (place_fetch ? place_fetch_onu
      : (check_walk_r ? check_walk_onu_r : acc_onu)));

  // The one-hot select matches the read address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_read | place_fetch | check_walk_r) |->
      read_select_r == ONUS_PER_PORT'(1) << check_read_onu_r);

  // The placement reads its ONU's latest entry, the held write where that has not landed yet
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_read |-> (place_holds_r == holds_r[place_onu]) &&
      (place_work_r == ((place_write_r && (place_write_onu_r == place_onu)) ?
      place_write_entry_r : work_r[place_onu])));

  // A held placement write meets no other writer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write_r |-> !acc_write && !check_layout_r);

  // One phase uses the work table at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {acc_read | acc_write, place_read, check_layout_r}
  ));

  // The last accumulation is written before the walk reads the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !acc_read);

  // A trimmed grant ends its burst at the frame end, or with FEC less than a parity before it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_trimmed |-> (check_burst_end[place_onu] <= (BURST_W + 1)'(FRAME_UNITS)) &&
      (check_burst_end[place_onu] + (BURST_W + 1)'(check_parity[place_onu]) >=
      (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write && (place_work_r.units_cursor == SUM_W'(check_burst_first[place_onu])) |-> place_open);

  // Records stay inside their burst and slot range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write |->
      (place_work_r.units_cursor >= SUM_W'(check_burst_first[place_onu])) &&
      ((BURST_W + 1)'(place_entry.units_cursor) <= check_burst_end[place_onu]) &&
      ((COUNT_W + 1)'(place_entry.records_slot) <= check_slot_end[place_onu]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> (o_rec.size != '0) && (rec_end <= (BURST_W + 1)'(FRAME_UNITS)) &&
      (rec_end <= check_burst_end[check_rec_onu_r]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec.start >= check_spill_r);

  // Records of a burst do not overlap, and only the parity of the codewords that the previous
  // record completed lies between them
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> ((BURST_W + 1)'(o_rec.start) >= check_record_end[check_rec_onu_r]) &&
      (32'(rec_space) * 32'(check_data_unit[check_rec_onu_r]) <=
      (32'(check_record_size[check_rec_onu_r]) + 32'(check_data_unit[check_rec_onu_r]) - 32'd1) *
      32'(check_parity[check_rec_onu_r])));
`endif

endmodule
