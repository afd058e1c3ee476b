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

    // ONU config port
    input  logic                           i_onu_we,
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

  // o_layout_done comes ONUS_PER_PORT + LAYOUT_TURNAROUND clock cycles after
  // i_layout_start, plus TRIM_CYCLES when a burst with FEC is trimmed, which happens at most
  // once a layout. The last work table write lands in the clock cycle of o_layout_done.
  // Record k of a placed T-CONT leaves PLACE_LATENCY + k clock cycles after
  // its i_place_valid, and o_granted_units counts it one clock cycle later.
  localparam int LAYOUT_TURNAROUND = 4;
  localparam int TRIM_CYCLES = 4;

  localparam int SUM_W = WORK_UNITS_W;
  localparam int BURST_W = 18;
  localparam int DATA_W = SUM_W + 1;
  localparam int DIV_SHIFT_W = (VARIANT == VARIANT_50G) ? SHIFT_W : 1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int WORD_BASE = DATA_BASE + PARITY_BASE;
  localparam int DATA_Q_W = $clog2(((1 << UNIT_W) - 1) / DATA_BASE + 1);
  localparam int DATA_R_W = $clog2(DATA_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam int WORD_Q_W = $clog2(((1 << UNIT_W) - 1) / WORD_BASE + 1);
  localparam int WORD_R_W = $clog2(WORD_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam logic [UNIT_W-1:0] FRAME_UNITS = UNIT_W'(frame_units(VARIANT));
  localparam logic [UNIT_W-1:0] PLOAM_UNITS = UNIT_W'(ploamu_at(VARIANT, 0));
  localparam logic [COUNT_W:0] RECORD_LIMIT = (COUNT_W + 1)'(RECORDS_PER_FRAME);
  localparam logic [OIDX_W-1:0] LAST_ONU = OIDX_W'(ONUS_PER_PORT - 1);



  // Placement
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

  // Layout parameters
  logic [UNIT_W-1:0] quiet_start_r;
  logic [UNIT_W-1:0] quiet_end_r;
  logic [UNIT_W-1:0] spill_r;
  logic [OIDX_W-1:0] onu_start_r;

  // Work table
  cq_work_entry_t work_r[ONUS_PER_PORT];
  logic [ONUS_PER_PORT-1:0] holds_r;
  logic [OIDX_W-1:0] work_read_onu;
  logic [OIDX_W-1:0] read_onu_nxt;
  logic [OIDX_W-1:0] read_onu_r;
  logic [ONUS_PER_PORT-1:0] read_select_nxt;
  logic [ONUS_PER_PORT-1:0] read_select_r;
  logic ploam_read_nxt;
  logic ploam_read_r;
  cq_work_entry_t work_read;
  cq_work_entry_t table_read;
  logic place_write_r;
  logic [OIDX_W-1:0] place_write_onu_r;
  cq_work_entry_t place_write_entry_r;
  logic place_forward_r;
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

  // Layout walk
  logic walk_r;
  logic [OIDX_W-1:0] walk_index_r;
  logic [OIDX_W-1:0] walk_onu_r;
  logic [OIDX_W-1:0] walk_onu_nxt;

  // Layout burst size
  logic size_valid_r;
  logic size_last_r;
  logic [OIDX_W-1:0] size_onu_r;
  logic size_holds_r;
  logic [COUNT_W-1:0] size_records_r;
  logic [PROFILE_W-1:0] size_profile_r;
  logic size_ploam_r;
  logic [SHIFT_W-1:0] size_shift_r;
  logic size_fec_r;
  logic [UNIT_W-1:0] size_gap_r;
  logic [SUM_W-1:0] size_data_r;
  logic [BURST_W-1:0] size_base_r;
  logic [SUM_W-1:0] size_head_r;
  logic [UNIT_W-1:0] size_dividend_r;
  logic [DIV_SHIFT_W-1:0] size_div_shift;

  // Layout burst figures
  logic fig_valid_r;
  logic fig_last_r;
  logic [OIDX_W-1:0] fig_onu_r;
  logic fig_holds_r;
  logic [COUNT_W-1:0] fig_records_r;
  logic [PROFILE_W-1:0] fig_profile_r;
  logic fig_ploam_r;
  logic [SHIFT_W-1:0] fig_shift_r;
  logic fig_fec_r;
  logic [UNIT_W-1:0] fig_gap_r;
  logic [SUM_W-1:0] fig_data_r;
  logic [BURST_W-1:0] fig_base_r;
  logic [SUM_W-1:0] fig_head_r;
  logic [SHIFT_W-1:0] walk_shift;
  logic walk_fec;
  logic [UNIT_W-1:0] walk_gap;
  logic [UNIT_W-1:0] walk_first;
  logic [UNIT_W-1:0] walk_parity;
  logic [SUM_W-1:0] walk_head;
  logic [DATA_W-1:0] walk_data;
  logic [UNIT_W-1:0] walk_dividend;
  logic [BURST_W-1:0] walk_base;
  logic [DATA_Q_W-1:0] fig_words;
  logic [DATA_R_W-1:0] fig_fill;
  logic [BURST_W-1:0] fig_parity;
  logic [BURST_W-1:0] fig_burst;

  // Layout limits
  logic lim_valid_r;
  logic lim_last_r;
  logic [OIDX_W-1:0] lim_onu_r;
  logic lim_holds_r;
  logic [COUNT_W-1:0] lim_records_r;
  logic [PROFILE_W-1:0] lim_profile_r;
  logic lim_ploam_r;
  logic [SHIFT_W-1:0] lim_shift_r;
  logic lim_fec_r;
  logic [UNIT_W-1:0] lim_gap_r;
  logic [SUM_W-1:0] lim_data_r;
  logic [BURST_W-1:0] lim_burst_r;
  logic lim_cross_any_r;
  logic [UNIT_W-1:0] lim_cross_limit_r;
  logic lim_frame_ok_r;
  logic [UNIT_W-1:0] lim_frame_limit_r;
  logic lim_late_fits_r;
  logic [UNIT_W-1:0] lim_late_end_r;
  logic lim_head_ok_r;
  logic [UNIT_W-1:0] lim_head_limit_r;
  logic lim_late_head_fits_r;
  logic [BURST_W:0] fig_late_end;
  logic [SUM_W:0] fig_late_head_end;

  // Layout loop
  logic [UNIT_W-1:0] cursor_r;
  logic [UNIT_W-1:0] cursor_nxt;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] used_nxt;
  logic [COUNT_W:0] used_sum;
  logic loop_crosses;
  logic loop_fits_whole;
  logic loop_head_fits;
  logic loop_fits_frame;
  logic loop_fits_records;
  logic [UNIT_W-1:0] loop_whole_end;
  logic loop_place;
  logic loop_defer;
  logic [UNIT_W-1:0] loop_start;
  logic [UNIT_W-1:0] loop_room;
  logic [SUM_W-1:0] loop_data_limit;
  logic [COUNT_W-1:0] deferred_count_r;
  logic [TOTAL_W-1:0] gap_total_r;

  // Trim of a burst with FEC
  logic trim_fec;
  logic trim_seen_r;
  logic [UNIT_W-1:0] trim_room_r;
  logic [SHIFT_W-1:0] trim_shift_r;
  logic [DIV_SHIFT_W-1:0] trim_div_shift;
  logic [WORD_Q_W-1:0] trim_words;
  logic [WORD_R_W-1:0] trim_rest;
  logic [UNIT_W-1:0] trim_parity;
  logic [SUM_W-1:0] trim_fit;
  logic [SUM_W-1:0] trim_fit_r;
  logic [OIDX_W-1:0] trim_onu_r;
  cq_work_entry_t trim_entry_r;
  cq_work_entry_t trim_write_entry;
  logic [2:0] tail_count_r;
  logic trim_write_r;

  // Layout write-back
  logic put_valid_r;
  logic put_trim_r;
  logic [OIDX_W-1:0] put_onu_r;
  logic put_holds_r;
  logic put_defer_r;
  logic [UNIT_W-1:0] put_start_r;
  logic [UNIT_W-1:0] put_gap_r;
  logic [COUNT_W-1:0] put_base_r;
  logic [PROFILE_W-1:0] put_profile_r;
  logic put_ploam_r;
  logic [SHIFT_W-1:0] put_shift_r;
  logic put_fec_r;
  logic [SUM_W-1:0] put_room_r;
  cq_work_entry_t put_entry;
  logic layout_done_r;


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
      .i_onu_re      (i_onu_re),
      .i_onu_addr    (i_onu_addr),
      .i_onu_wdata   (i_onu_wdata),
      .o_onu_rdata   (o_onu_rdata),
      .i_comp_start  (i_comp_start),
      .i_commit      (i_commit),
      .i_port        (i_port),
      .i_gap         (i_gap),
      .i_shift       (i_shift),
      .i_fec         (i_fec),
      .o_gap         (profile_gap),
      .o_shift       (profile_shift),
      .o_fec         (profile_fec),
      .i_charge_en   (i_charge_en),
      .i_charge_onu  (i_charge_onu),
      .o_onu_view    (o_onu_view),
      .i_walk_onu    (walk_onu_nxt),
      .o_walk_profile(walk_profile),
      .o_walk_ploam  (walk_ploam)
  );

  // Sample the layout parameters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_start_r <= '0;
      quiet_end_r <= '0;
      spill_r <= '0;
      onu_start_r <= '0;
    end else if (i_comp_start) begin
      quiet_start_r <= i_quiet_start;
      quiet_end_r <= i_quiet_end;
      spill_r <= i_spill;
      onu_start_r <= i_onu_start;
    end
  end

  // Share one work table read port between the phases
  // The address is formed a clock cycle early from the inputs of the placement, walk and
  // accumulate registers, so the table's read mux starts at a register. The phases never
  // overlap, and the accumulate ONU holds the port whenever no placement or walk runs.
  always_comb begin
    read_onu_nxt = i_acc_valid ? i_acc_onu : acc_onu;
    if (i_place_valid) begin
      read_onu_nxt = i_place_onu;
    end else if (i_layout_start) begin
      read_onu_nxt = onu_start_r;
    end else if (walk_r && (walk_index_r != LAST_ONU)) begin
      read_onu_nxt = walk_onu_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_onu_r <= read_onu_nxt;
  end

  assign work_read_onu = read_onu_r;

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

  // Read the PLOAMu owed a clock cycle early, taking over a write that lands with the read
  // The owed flag picks the room, the burst end and the record sizes of a placement, so it leaves
  // a register of its own instead of the table read, ahead of its fan-out.
  always_comb begin
    ploam_read_nxt = 1'b0;
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      ploam_read_nxt |= read_select_nxt[onu] & work_r[onu].ploam_owed;
    end
    if (work_write && (work_write_onu == read_onu_nxt)) begin
      ploam_read_nxt = work_write_data.ploam_owed;
    end
  end

  always_ff @(posedge i_clk) begin
    ploam_read_r <= ploam_read_nxt;
  end

  // Read the table, or the placement write that has not landed yet
  // A placement writes its entry a clock cycle after its read, which keeps the table's write
  // fan-out off the read path. The next placement may read the same ONU in that clock cycle.
  always_comb begin
    table_read = '0;
    work_read_holds = 1'b0;
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      table_read |= read_select_r[onu] ? work_r[onu] : '0;
      work_read_holds |= read_select_r[onu] & holds_r[onu];
    end
    table_read.ploam_owed = ploam_read_r;
  end

  assign work_read = place_forward_r ? place_write_entry_r : table_read;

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

  // Walk the ONUs of the port
  always_comb begin
    walk_onu_nxt = walk_onu_r;
    if (i_layout_start) begin
      walk_onu_nxt = onu_start_r;
    end else if (walk_r) begin
      walk_onu_nxt = walk_onu_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      walk_index_r <= '0;
      walk_onu_r <= '0;
    end else if (i_layout_start) begin
      walk_r <= 1'b1;
      walk_index_r <= '0;
      walk_onu_r <= onu_start_r;
    end else if (walk_r) begin
      walk_r <= walk_index_r != LAST_ONU;
      walk_index_r <= walk_index_r + 1'b1;
      walk_onu_r <= walk_onu_r + 1'b1;
    end
  end

  // Size the burst without its parity
  // The head is the gap, the PLOAMu and, with FEC, one parity: a burst whose start leaves no
  // more than the head before the frame end has no room for data beyond the PLOAMu.
  always_comb begin
    walk_gap = profile_gap[walk_profile];
    walk_shift = (VARIANT == VARIANT_50G) ? profile_shift[walk_profile] : '0;
    walk_fec = profile_fec[walk_profile];
    walk_first = walk_ploam ? PLOAM_UNITS << walk_shift : '0;
    walk_parity = walk_fec ? UNIT_W'(PARITY_BASE) << walk_shift : '0;
    walk_head = SUM_W'(walk_gap) + SUM_W'(walk_first) + SUM_W'(walk_parity);
    walk_data = DATA_W'(work_read.units_cursor) + DATA_W'(walk_first);
    walk_base = BURST_W'(walk_gap) + BURST_W'(walk_data);
    walk_dividend = (walk_data > DATA_W'({UNIT_W{1'b1}})) ? '1 : UNIT_W'(walk_data);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_valid_r <= 1'b0;
      size_last_r  <= 1'b0;
    end else begin
      size_valid_r <= walk_r;
      size_last_r  <= walk_r && (walk_index_r == LAST_ONU);
    end
  end

  always_ff @(posedge i_clk) begin
    size_onu_r <= walk_onu_r;
    size_holds_r <= work_read_holds;
    size_records_r <= work_read.records_slot;
    size_profile_r <= walk_profile;
    size_ploam_r <= walk_ploam;
    size_shift_r <= walk_shift;
    size_fec_r <= walk_fec;
    size_gap_r <= walk_gap;
    size_data_r <= SUM_W'(walk_data);
    size_base_r <= walk_base;
    size_head_r <= walk_head;
    size_dividend_r <= walk_dividend;
  end

  // Count the codewords of the burst's data
  // The multiply runs a stage after the table read and the correction in the next. Data above
  // 65,535 units is divided as 65,535, whose burst is already longer than a frame.
  assign size_div_shift = DIV_SHIFT_W'(size_shift_r);

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(1)
  ) u_data_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (size_dividend_r),
      .i_shift    (size_div_shift),
      .o_quotient (fig_words),
      .o_remainder(fig_fill)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fig_valid_r <= 1'b0;
      fig_last_r  <= 1'b0;
    end else begin
      fig_valid_r <= size_valid_r;
      fig_last_r  <= size_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fig_onu_r <= size_onu_r;
    fig_holds_r <= size_holds_r;
    fig_records_r <= size_records_r;
    fig_profile_r <= size_profile_r;
    fig_ploam_r <= size_ploam_r;
    fig_shift_r <= size_shift_r;
    fig_fec_r <= size_fec_r;
    fig_gap_r <= size_gap_r;
    fig_data_r <= size_data_r;
    fig_base_r <= size_base_r;
    fig_head_r <= size_head_r;
  end

  // Add the parity, ceil(D / K) x P
  always_comb begin
    fig_parity = '0;
    if (fig_fec_r) begin
      fig_parity = BURST_W'(((BURST_W'(fig_words) + BURST_W'(fig_fill != '0)) * BURST_W'(PARITY_BASE))
          << fig_shift_r);
    end
    fig_burst = fig_base_r + fig_parity;
  end

  // Turn the burst into limits on the cursor
  assign fig_late_end = (BURST_W + 1)'(quiet_end_r) + (BURST_W + 1)'(fig_burst);
  assign fig_late_head_end = (SUM_W + 1)'(quiet_end_r) + (SUM_W + 1)'(fig_head_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lim_valid_r <= 1'b0;
      lim_last_r  <= 1'b0;
    end else begin
      lim_valid_r <= fig_valid_r;
      lim_last_r  <= fig_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lim_onu_r <= fig_onu_r;
    lim_holds_r <= fig_holds_r;
    lim_records_r <= fig_records_r;
    lim_profile_r <= fig_profile_r;
    lim_ploam_r <= fig_ploam_r;
    lim_shift_r <= fig_shift_r;
    lim_fec_r <= fig_fec_r;
    lim_gap_r <= fig_gap_r;
    lim_data_r <= fig_data_r;
    lim_burst_r <= fig_burst;
    lim_cross_any_r <= fig_burst > BURST_W'(quiet_start_r);
    lim_cross_limit_r <= quiet_start_r - fig_burst[UNIT_W-1:0];
    lim_frame_ok_r <= fig_burst <= BURST_W'(FRAME_UNITS);
    lim_frame_limit_r <= FRAME_UNITS - fig_burst[UNIT_W-1:0];
    lim_late_fits_r <= fig_late_end <= (BURST_W + 1)'(FRAME_UNITS);
    lim_late_end_r <= fig_late_end[UNIT_W-1:0];
    lim_head_ok_r <= fig_head_r < SUM_W'(FRAME_UNITS);
    lim_head_limit_r <= FRAME_UNITS - fig_head_r[UNIT_W-1:0];
    lim_late_head_fits_r <= fig_late_head_end < (SUM_W + 1)'(FRAME_UNITS);
  end

  // Place, trim or defer one burst per clock cycle
  always_comb begin
    loop_crosses = (cursor_r < quiet_end_r) && (lim_cross_any_r || (cursor_r > lim_cross_limit_r));
    loop_fits_whole = loop_crosses ? lim_late_fits_r :
        (lim_frame_ok_r && (cursor_r <= lim_frame_limit_r));
    loop_head_fits = loop_crosses ? lim_late_head_fits_r :
        (lim_head_ok_r && (cursor_r < lim_head_limit_r));
    loop_fits_frame = loop_fits_whole || loop_head_fits;
    loop_whole_end = cursor_r + lim_burst_r[UNIT_W-1:0];
    used_sum = {1'b0, used_r} + {1'b0, lim_records_r};
    loop_fits_records = used_sum <= RECORD_LIMIT;
    loop_place = lim_valid_r && lim_holds_r && loop_fits_frame && loop_fits_records;
    loop_defer = lim_valid_r && lim_holds_r && !(loop_fits_frame && loop_fits_records);
    loop_start = loop_crosses ? quiet_end_r : cursor_r;
    loop_room = FRAME_UNITS - loop_start - lim_gap_r;
    trim_fec = loop_place && !loop_fits_whole && lim_fec_r;
    loop_data_limit = lim_data_r;
    if (!loop_fits_whole) begin
      loop_data_limit = SUM_W'(loop_room);
    end
    cursor_nxt = cursor_r;
    used_nxt   = used_r;
    if (i_layout_start) begin
      cursor_nxt = spill_r;
      used_nxt   = '0;
    end else if (loop_place) begin
      if (!loop_fits_whole) begin
        cursor_nxt = FRAME_UNITS;
      end else if (loop_crosses) begin
        cursor_nxt = lim_late_end_r;
      end else begin
        cursor_nxt = loop_whole_end;
      end
      used_nxt = used_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r <= '0;
      used_r <= '0;
      deferred_count_r <= '0;
      gap_total_r <= '0;
    end else if (i_comp_start) begin
      cursor_r <= '0;
      used_r <= '0;
      deferred_count_r <= '0;
      gap_total_r <= '0;
    end else begin
      cursor_r <= cursor_nxt;
      used_r   <= used_nxt;
      if (i_layout_start) begin
        deferred_count_r <= '0;
        gap_total_r <= '0;
      end else if (lim_valid_r && lim_holds_r) begin
        deferred_count_r <= deferred_count_r + COUNT_W'(loop_defer);
        gap_total_r <= gap_total_r + TOTAL_W'(lim_gap_r);
      end
    end
  end

  // Fit the data of a trimmed burst with FEC while the walk goes on
  // The room R = FRAME - start - gap holds n = floor(R / (K + P)) whole codewords and m units
  // more, and the data limit is n x K + max(m - P, 0). A trim moves the cursor to the frame end,
  // so every later burst is deferred without the limit and at most one trim runs in a layout.
  // The limit is ready four clock cycles after the trim.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_seen_r <= 1'b0;
    end else if (i_comp_start || i_layout_start) begin
      trim_seen_r <= 1'b0;
    end else if (trim_fec) begin
      trim_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trim_fec) begin
      trim_room_r  <= loop_room;
      trim_shift_r <= lim_shift_r;
    end
  end

  assign trim_div_shift = DIV_SHIFT_W'(trim_shift_r);

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(WORD_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
  ) u_word_div (
      .i_clk      (i_clk),
      .i_enable   (1'b1),
      .i_dividend (trim_room_r),
      .i_shift    (trim_div_shift),
      .o_quotient (trim_words),
      .o_remainder(trim_rest)
  );

  always_comb begin
    trim_parity = UNIT_W'(PARITY_BASE) << trim_shift_r;
    trim_fit = SUM_W'((SUM_W'(trim_words) * SUM_W'(DATA_BASE)) << trim_shift_r);
    if (UNIT_W'(trim_rest) > trim_parity) begin
      trim_fit += SUM_W'(trim_rest) - SUM_W'(trim_parity);
    end
  end

  always_ff @(posedge i_clk) begin
    trim_fit_r <= trim_fit;
  end

  // Write the burst back to its ONU
  // The entry of a burst with FEC that is trimmed waits for its data limit and is written
  // TRIM_CYCLES clock cycles after the walk's last write-back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      put_valid_r   <= 1'b0;
      put_trim_r    <= 1'b0;
      tail_count_r  <= '0;
      trim_write_r  <= 1'b0;
      layout_done_r <= 1'b0;
    end else begin
      put_valid_r  <= lim_valid_r;
      put_trim_r   <= trim_fec;
      trim_write_r <= tail_count_r == 3'd1;
      if (lim_valid_r && lim_last_r && (trim_seen_r || trim_fec)) begin
        tail_count_r <= 3'(TRIM_CYCLES);
      end else if (tail_count_r != '0) begin
        tail_count_r <= tail_count_r - 1'b1;
      end
      layout_done_r <= (lim_valid_r && lim_last_r && !(trim_seen_r || trim_fec)) ||
          (tail_count_r == 3'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    put_onu_r <= lim_onu_r;
    put_holds_r <= lim_holds_r;
    put_defer_r <= loop_defer;
    put_start_r <= loop_start;
    put_gap_r <= lim_gap_r;
    put_base_r <= used_r;
    put_profile_r <= lim_profile_r;
    put_ploam_r <= lim_ploam_r;
    put_shift_r <= lim_shift_r;
    put_fec_r <= lim_fec_r;
    put_room_r <= loop_data_limit;
  end

  // Keep the trimmed burst's entry until its data limit is ready
  always_ff @(posedge i_clk) begin
    if (put_trim_r) begin
      trim_onu_r   <= put_onu_r;
      trim_entry_r <= put_entry;
    end
  end

  always_comb begin
    put_entry = '0;
    put_entry.units_cursor = SUM_W'(put_start_r) + SUM_W'(put_gap_r);
    put_entry.records_slot = put_base_r;
    put_entry.deferred = put_defer_r;
    put_entry.ploam_owed = put_ploam_r;
    put_entry.profile = put_profile_r;
    put_entry.room = put_room_r;
    put_entry.shift = put_shift_r;
    put_entry.fec = put_fec_r;
  end

  assign o_layout_done = layout_done_r;
  assign o_deferred_count = deferred_count_r;
  assign o_gap_total = gap_total_r;
  assign o_records_used = used_r;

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
      .o_read          (place_read),
      .o_read_onu      (place_onu),
      .i_work_read     (work_read),
      .i_work_holds    (work_read_holds),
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
  // Its ONU is compared with the next read address here, so the forward select of the next
  // clock cycle leaves a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_write_r   <= 1'b0;
      place_forward_r <= 1'b0;
    end else begin
      place_write_r   <= place_read & place_write;
      place_forward_r <= place_read & place_write & (place_onu == read_onu_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_read) begin
      place_write_onu_r   <= place_onu;
      place_write_entry_r <= place_entry;
    end
  end

  // Put the data limit into the trimmed burst's entry
  always_comb begin
    trim_write_entry = trim_entry_r;
    trim_write_entry.room = trim_fit_r;
  end

  // Pick the one work table writer of this clock cycle
  always_comb begin
    work_write = 1'b0;
    work_write_onu = put_onu_r;
    work_write_data = put_entry;
    if (acc_write) begin
      work_write = 1'b1;
      work_write_onu = acc_write_onu;
      work_write_data = acc_entry;
    end else if (place_write_r) begin
      work_write = 1'b1;
      work_write_onu = place_write_onu_r;
      work_write_data = place_write_entry_r;
    end else if (trim_write_r) begin
      work_write = 1'b1;
      work_write_onu = trim_onu_r;
      work_write_data = trim_write_entry;
    end else if (put_valid_r) begin
      work_write = put_holds_r && !put_trim_r;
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
  // Burst bounds kept for the checks only
  logic [UNIT_W-1:0] check_burst_first[ONUS_PER_PORT];
  logic [BURST_W:0] check_burst_end[ONUS_PER_PORT];
  logic [COUNT_W:0] check_slot_end[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_parity[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_data_unit[ONUS_PER_PORT];
  logic [BURST_W:0] check_record_end[ONUS_PER_PORT];
  logic [UNIT_W-1:0] check_record_size[ONUS_PER_PORT];
  logic [OIDX_W-1:0] check_rec_onu_r;
  logic check_place;
  logic [BURST_W:0] loop_end;
  logic [BURST_W:0] loop_placed_end;
  logic [BURST_W:0] loop_head_end;
  logic [UNIT_W-1:0] loop_parity;
  logic [BURST_W:0] rec_end;
  logic [BURST_W:0] rec_space;
  logic [BURST_W:0] check_previous_end_r;
  logic [BURST_W:0] check_trim_end;
  int check_layout_cycles_r;
  logic check_layout_r;
  logic layout_busy;

  assign check_place = loop_place;
  assign layout_busy = walk_r | size_valid_r | fig_valid_r | lim_valid_r | put_valid_r |
      (tail_count_r != '0) | trim_write_r;
  assign loop_parity = lim_fec_r ? UNIT_W'(PARITY_BASE) << lim_shift_r : '0;
  assign loop_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_burst_r);
  assign loop_placed_end = loop_fits_whole ? loop_end : (BURST_W + 1)'(FRAME_UNITS);
  assign loop_head_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_gap_r) +
      (lim_ploam_r ? (BURST_W + 1)'(PLOAM_UNITS) << lim_shift_r : '0) + (BURST_W + 1)'(loop_parity);
  assign rec_end = (BURST_W + 1)'(o_rec.start) + (BURST_W + 1)'(o_rec.size);
  assign rec_space = (BURST_W + 1)'(o_rec.start) - check_record_end[check_rec_onu_r];

  // End a trimmed burst with FEC m units before the frame end when m <= P
  assign check_trim_end = (UNIT_W'(trim_rest) <= trim_parity) ?
      (BURST_W + 1)'(FRAME_UNITS) - (BURST_W + 1)'(trim_rest) : (BURST_W + 1)'(FRAME_UNITS);

  // Hold the cursor after the last placed burst, the spill before the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      check_previous_end_r <= '0;
    end else if (i_layout_start) begin
      check_previous_end_r <= (BURST_W + 1)'(spill_r);
    end else if (check_place) begin
      check_previous_end_r <= loop_placed_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_place) begin
      check_burst_first[lim_onu_r] <= loop_start + lim_gap_r;
      check_burst_end[lim_onu_r] <= loop_placed_end;
      check_slot_end[lim_onu_r] <= used_sum;
      check_parity[lim_onu_r] <= loop_parity;
      check_data_unit[lim_onu_r] <= UNIT_W'(DATA_BASE) << lim_shift_r;
      check_record_end[lim_onu_r] <= (BURST_W + 1)'(loop_start + lim_gap_r);
      check_record_size[lim_onu_r] <= '0;
    end
    if (trim_write_r) begin
      check_burst_end[trim_onu_r] <= check_trim_end;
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

  // Count the layout's clock cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_layout_r <= 1'b0;
      check_layout_cycles_r <= 0;
    end else if (i_layout_start) begin
      check_layout_r <= 1'b1;
      check_layout_cycles_r <= 0;
    end else if (check_layout_r) begin
      check_layout_cycles_r <= check_layout_cycles_r + 1;
      check_layout_r <= !o_layout_done;
    end
  end

  // The early read address is the ONU of the phase that reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_read | place_read | walk_r) |-> work_read_onu == (place_read ? place_onu
      : (walk_r ? walk_onu_r : acc_onu)));

  // The one-hot select matches the read address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_read | place_read | walk_r) |-> read_select_r == ONUS_PER_PORT'(1) << read_onu_r);

  // The PLOAMu owed read ahead is the table's, where a placement reads an ONU that holds records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_read && work_read_holds |-> ploam_read_r == work_r[read_onu_r].ploam_owed);

  // The forward select is the held write's ONU against the read address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_forward_r == (place_write_r && (place_write_onu_r == work_read_onu)));

  // A held placement write and the trimmed burst's write meet no other writer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write_r |-> !acc_write && !put_valid_r && !trim_write_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_write_r |-> !acc_write && !put_valid_r && trim_seen_r);

  // One phase uses the work table at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {acc_read | acc_write, place_read, layout_busy}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !layout_busy);

  // The last accumulation is written before the walk reads the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !acc_read);

  // The layout takes its stated length, longer only after a trim with FEC
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_layout_done |-> check_layout_r && (check_layout_cycles_r + 1 ==
      ONUS_PER_PORT + LAYOUT_TURNAROUND + (trim_seen_r ? TRIM_CYCLES : 0)));

  // A trim leaves the cursor at the frame end, so no later burst is trimmed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_seen_r |-> cursor_r == FRAME_UNITS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_fec |-> !trim_seen_r);

  // A trimmed grant ends its burst at the frame end, or with FEC less than a parity before it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_trimmed |-> (check_burst_end[place_onu] <= (BURST_W + 1)'(FRAME_UNITS)) &&
      (check_burst_end[place_onu] + (BURST_W + 1)'(check_parity[place_onu]) >=
      (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write && (work_read.units_cursor == SUM_W'(check_burst_first[place_onu])) |-> place_open);

  // Placed bursts do not overlap, end at or before the frame end and keep room for the head
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_place |-> (loop_start >= cursor_r) && (cursor_r >= spill_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_place |-> ((BURST_W + 1)'(cursor_nxt) == loop_placed_end) &&
      (loop_placed_end <= (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_place |-> (loop_end <= (BURST_W + 1)'(FRAME_UNITS)) ||
      (loop_head_end < (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_defer && loop_fits_records |->
      (loop_end > (BURST_W + 1)'(FRAME_UNITS)) && (loop_head_end >= (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_place |-> !((loop_start < quiet_end_r) && (loop_placed_end > (BURST_W + 1)'(quiet_start_r))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_place |-> used_sum <= RECORD_LIMIT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_place |-> (BURST_W + 1)'(loop_start) >= check_previous_end_r);

  // A trimmed burst with FEC keeps more data than its PLOAMu
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_write_r |-> trim_fit_r >
      (trim_entry_r.ploam_owed ? SUM_W'(PLOAM_UNITS) << trim_entry_r.shift : '0));

  // Records stay inside their burst and slot range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write |->
      (work_read.units_cursor >= SUM_W'(check_burst_first[place_onu])) &&
      ((BURST_W + 1)'(place_entry.units_cursor) <= check_burst_end[place_onu]) &&
      ((COUNT_W + 1)'(place_entry.records_slot) <= check_slot_end[place_onu]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> (o_rec.size != '0) && (rec_end <= (BURST_W + 1)'(FRAME_UNITS)) &&
      (rec_end <= check_burst_end[check_rec_onu_r]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec.start >= spill_r);

  // Records of a burst do not overlap, and only the parity of the codewords that the previous
  // record completed lies between them
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> ((BURST_W + 1)'(o_rec.start) >= check_record_end[check_rec_onu_r]) &&
      (32'(rec_space) * 32'(check_data_unit[check_rec_onu_r]) <=
      (32'(check_record_size[check_rec_onu_r]) + 32'(check_data_unit[check_rec_onu_r]) - 32'd1) *
      32'(check_parity[check_rec_onu_r])));
`endif

`ifdef FORMAL
  // Start from reset and keep the computation order
  logic formal_started_r = 1'b0;
  logic formal_layout_busy;
  logic formal_place;
  logic [BURST_W:0] formal_whole_end;
  logic [BURST_W:0] formal_end;
  logic [BURST_W:0] formal_head_end;
  logic [BURST_W:0] formal_previous_end_r;

  assign formal_layout_busy = walk_r | size_valid_r | fig_valid_r | lim_valid_r | put_valid_r |
      (tail_count_r != '0) | trim_write_r;
  assign formal_place = loop_place;
  assign formal_whole_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_burst_r);
  assign formal_end = loop_fits_whole ? formal_whole_end : (BURST_W + 1)'(FRAME_UNITS);
  assign formal_head_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_gap_r) +
      (lim_ploam_r ? (BURST_W + 1)'(PLOAM_UNITS) << lim_shift_r : '0) +
      (lim_fec_r ? (BURST_W + 1)'(UNIT_W'(PARITY_BASE) << lim_shift_r) : '0);

  always_ff @(posedge i_clk) begin
    formal_started_r <= 1'b1;
  end

  always_comb begin
    if (!formal_started_r) begin
      assume (!i_rst_n);
    end
    if (formal_layout_busy) begin
      assume (!i_comp_start && !i_layout_start);
    end
  end

  // Hold the cursor after the last placed burst, the spill before the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      formal_previous_end_r <= '0;
    end else if (i_layout_start) begin
      formal_previous_end_r <= (BURST_W + 1)'(spill_r);
    end else if (formal_place) begin
      formal_previous_end_r <= formal_end;
    end
  end

  // The cursor is the end of the last placed burst, or the frame end after a trim, which the
  // induction cannot see through a long run of ONUs without records
  always_ff @(posedge i_clk) begin
    if (formal_started_r && i_rst_n) begin
      assert ((BURST_W + 1)'(cursor_r) == formal_previous_end_r);
      if (trim_seen_r) begin
        assert (cursor_r == FRAME_UNITS);
      end
    end
  end

  // At most one burst with FEC is trimmed in a layout, and its entry is written alone
  always_ff @(posedge i_clk) begin
    if (formal_started_r && i_rst_n) begin
      if (trim_fec) begin
        assert (!trim_seen_r);
      end
      if (trim_write_r) begin
        assert (trim_seen_r && !put_valid_r && !lim_valid_r);
      end
      if (tail_count_r != '0) begin
        assert (trim_seen_r && !walk_r && !size_valid_r && !fig_valid_r && !lim_valid_r);
      end
    end
  end

  // Single-expression forms of the non-overlap and bounds checks
  always_ff @(posedge i_clk) begin
    if (formal_started_r && i_rst_n && formal_place) begin
      assert (loop_start >= cursor_r);
      assert ((BURST_W + 1)'(loop_start) >= formal_previous_end_r);
      assert ((BURST_W + 1)'(cursor_nxt) == formal_end);
      assert (formal_end <= (BURST_W + 1)'(FRAME_UNITS));
      assert ((formal_whole_end <= (BURST_W + 1)'(FRAME_UNITS)) ||
              (formal_head_end < (BURST_W + 1)'(FRAME_UNITS)));
      assert (!((loop_start < quiet_end_r) && (formal_end > (BURST_W + 1)'(quiet_start_r))));
    end
  end
`endif

endmodule
