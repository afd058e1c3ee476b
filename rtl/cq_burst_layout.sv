// Burst packer layout

module cq_burst_layout
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int TOTAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // Computation parameters, the profile figures already sampled
    input logic                                 i_comp_start,
    input logic [NUM_PROFILES-1:0][ UNIT_W-1:0] i_gap,
    input logic [NUM_PROFILES-1:0][SHIFT_W-1:0] i_shift,
    input logic [NUM_PROFILES-1:0]              i_fec,
    input logic [      UNIT_W-1:0]              i_quiet_start,
    input logic [      UNIT_W-1:0]              i_quiet_end,
    input logic [      UNIT_W-1:0]              i_spill,
    input logic [      OIDX_W-1:0]              i_onu_start,

    // Work table read of the walk, addressed a clock cycle ahead, and the ONU's sums
    output logic                    o_walk_read,
    output logic [      OIDX_W-1:0] o_walk_onu,
    input  logic [   PROFILE_W-1:0] i_walk_profile,
    input  logic                    i_walk_ploam,
    input  logic [WORK_UNITS_W-1:0] i_work_units,
    input  logic [     COUNT_W-1:0] i_work_records,
    input  logic                    i_work_holds,

    // Work table write
    output logic                        o_write,
    output logic           [OIDX_W-1:0] o_write_onu,
    output cq_work_entry_t              o_write_entry,

    // Layout
    input  logic               i_layout_start,
    output logic               o_layout_done,
    output logic [COUNT_W-1:0] o_deferred_count,
    output logic [TOTAL_W-1:0] o_gap_total,
    output logic [COUNT_W-1:0] o_records_used
);

  // o_layout_done comes ONUS_PER_PORT + LAYOUT_TURNAROUND clock cycles after
  // i_layout_start, plus TRIM_CYCLES when a burst with FEC is trimmed, which happens at most
  // once a layout. The last work table write lands in the clock cycle of o_layout_done.
  localparam int LAYOUT_TURNAROUND = 6;
  localparam int TRIM_CYCLES = 4;

  localparam int SUM_W = WORK_UNITS_W;
  localparam int BURST_W = 18;
  localparam int DATA_W = SUM_W + 1;
  localparam int DIV_SHIFT_W = (VARIANT == VARIANT_50G) ? SHIFT_W : 1;
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int DATA_Q_W = $clog2(((1 << UNIT_W) - 1) / DATA_BASE + 1);
  localparam int DATA_R_W = $clog2(DATA_BASE) + (1 << DIV_SHIFT_W) - 1;
  localparam logic [UNIT_W-1:0] FRAME_UNITS = UNIT_W'(frame_units(VARIANT));
  localparam logic [UNIT_W-1:0] PLOAM_UNITS = UNIT_W'(ploamu_at(VARIANT, 0));
  localparam logic [COUNT_W:0] RECORD_LIMIT = (COUNT_W + 1)'(RECORDS_PER_FRAME);
  localparam logic [OIDX_W-1:0] LAST_ONU = OIDX_W'(ONUS_PER_PORT - 1);

  // Layout parameters
  logic [UNIT_W-1:0] quiet_start_r;
  logic [UNIT_W-1:0] quiet_end_r;
  logic [UNIT_W-1:0] spill_r;
  logic [OIDX_W-1:0] onu_start_r;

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

  // Layout codeword count
  logic count_valid_r;
  logic count_last_r;
  logic [OIDX_W-1:0] count_onu_r;
  logic count_holds_r;
  logic [COUNT_W-1:0] count_records_r;
  logic [PROFILE_W-1:0] count_profile_r;
  logic count_ploam_r;
  logic [SHIFT_W-1:0] count_shift_r;
  logic count_fec_r;
  logic [UNIT_W-1:0] count_gap_r;
  logic [SUM_W-1:0] count_data_r;
  logic [BURST_W-1:0] count_base_r;
  logic [SUM_W-1:0] count_head_r;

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

  // Layout burst length
  logic burst_valid_r;
  logic burst_last_r;
  logic [OIDX_W-1:0] burst_onu_r;
  logic burst_holds_r;
  logic [COUNT_W-1:0] burst_records_r;
  logic [PROFILE_W-1:0] burst_profile_r;
  logic burst_ploam_r;
  logic [SHIFT_W-1:0] burst_shift_r;
  logic burst_fec_r;
  logic [UNIT_W-1:0] burst_gap_r;
  logic [SUM_W-1:0] burst_data_r;
  logic [SUM_W-1:0] burst_head_r;
  logic [BURST_W-1:0] burst_length_r;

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
  logic [BURST_W:0] burst_late_end;
  logic [SUM_W:0] burst_late_head_end;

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
  logic [SUM_W-1:0] trim_fit;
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
    walk_gap = i_gap[i_walk_profile];
    walk_shift = (VARIANT == VARIANT_50G) ? i_shift[i_walk_profile] : '0;
    walk_fec = i_fec[i_walk_profile];
    walk_first = i_walk_ploam ? PLOAM_UNITS << walk_shift : '0;
    walk_parity = walk_fec ? UNIT_W'(PARITY_BASE) << walk_shift : '0;
    walk_head = SUM_W'(walk_gap) + SUM_W'(walk_first) + SUM_W'(walk_parity);
    walk_data = DATA_W'(i_work_units) + DATA_W'(walk_first);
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
    size_holds_r <= i_work_holds;
    size_records_r <= i_work_records;
    size_profile_r <= i_walk_profile;
    size_ploam_r <= i_walk_ploam;
    size_shift_r <= walk_shift;
    size_fec_r <= walk_fec;
    size_gap_r <= walk_gap;
    size_data_r <= SUM_W'(walk_data);
    size_base_r <= walk_base;
    size_head_r <= walk_head;
    size_dividend_r <= walk_dividend;
  end

  // Count the codewords of the burst's data
  // The multiply runs a stage after the table read and the correction in the next, each with a
  // register after it. Data above 65,535 units is divided as 65,535, whose burst is already
  // longer than a frame.
  assign size_div_shift = DIV_SHIFT_W'(size_shift_r);

  cq_fec_divmod #(
      .WIDTH  (UNIT_W),
      .DIVISOR(DATA_BASE),
      .SHIFT_W(DIV_SHIFT_W),
      .LATENCY(2)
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
      count_valid_r <= 1'b0;
      count_last_r  <= 1'b0;
    end else begin
      count_valid_r <= size_valid_r;
      count_last_r  <= size_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    count_onu_r <= size_onu_r;
    count_holds_r <= size_holds_r;
    count_records_r <= size_records_r;
    count_profile_r <= size_profile_r;
    count_ploam_r <= size_ploam_r;
    count_shift_r <= size_shift_r;
    count_fec_r <= size_fec_r;
    count_gap_r <= size_gap_r;
    count_data_r <= size_data_r;
    count_base_r <= size_base_r;
    count_head_r <= size_head_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fig_valid_r <= 1'b0;
      fig_last_r  <= 1'b0;
    end else begin
      fig_valid_r <= count_valid_r;
      fig_last_r  <= count_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fig_onu_r <= count_onu_r;
    fig_holds_r <= count_holds_r;
    fig_records_r <= count_records_r;
    fig_profile_r <= count_profile_r;
    fig_ploam_r <= count_ploam_r;
    fig_shift_r <= count_shift_r;
    fig_fec_r <= count_fec_r;
    fig_gap_r <= count_gap_r;
    fig_data_r <= count_data_r;
    fig_base_r <= count_base_r;
    fig_head_r <= count_head_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_valid_r <= 1'b0;
      burst_last_r  <= 1'b0;
    end else begin
      burst_valid_r <= fig_valid_r;
      burst_last_r  <= fig_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    burst_onu_r <= fig_onu_r;
    burst_holds_r <= fig_holds_r;
    burst_records_r <= fig_records_r;
    burst_profile_r <= fig_profile_r;
    burst_ploam_r <= fig_ploam_r;
    burst_shift_r <= fig_shift_r;
    burst_fec_r <= fig_fec_r;
    burst_gap_r <= fig_gap_r;
    burst_data_r <= fig_data_r;
    burst_head_r <= fig_head_r;
    burst_length_r <= fig_burst;
  end

  // Turn the burst into limits on the cursor
  // The limits take a stage of their own after the burst length, since the correction, the
  // parity and the limits together leave too little of the clock cycle.
  assign burst_late_end = (BURST_W + 1)'(quiet_end_r) + (BURST_W + 1)'(burst_length_r);
  assign burst_late_head_end = (SUM_W + 1)'(quiet_end_r) + (SUM_W + 1)'(burst_head_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lim_valid_r <= 1'b0;
      lim_last_r  <= 1'b0;
    end else begin
      lim_valid_r <= burst_valid_r;
      lim_last_r  <= burst_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lim_onu_r <= burst_onu_r;
    lim_holds_r <= burst_holds_r;
    lim_records_r <= burst_records_r;
    lim_profile_r <= burst_profile_r;
    lim_ploam_r <= burst_ploam_r;
    lim_shift_r <= burst_shift_r;
    lim_fec_r <= burst_fec_r;
    lim_gap_r <= burst_gap_r;
    lim_data_r <= burst_data_r;
    lim_burst_r <= burst_length_r;
    lim_cross_any_r <= burst_length_r > BURST_W'(quiet_start_r);
    lim_cross_limit_r <= quiet_start_r - burst_length_r[UNIT_W-1:0];
    lim_frame_ok_r <= burst_length_r <= BURST_W'(FRAME_UNITS);
    lim_frame_limit_r <= FRAME_UNITS - burst_length_r[UNIT_W-1:0];
    lim_late_fits_r <= burst_late_end <= (BURST_W + 1)'(FRAME_UNITS);
    lim_late_end_r <= burst_late_end[UNIT_W-1:0];
    lim_head_ok_r <= burst_head_r < SUM_W'(FRAME_UNITS);
    lim_head_limit_r <= FRAME_UNITS - burst_head_r[UNIT_W-1:0];
    lim_late_head_fits_r <= burst_late_head_end < (SUM_W + 1)'(FRAME_UNITS);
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
  // A trim moves the cursor to the frame end, so every later burst is deferred without the limit
  // and at most one trim runs in a layout. The limit is ready four clock cycles after the trim.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_seen_r <= 1'b0;
    end else if (i_comp_start || i_layout_start) begin
      trim_seen_r <= 1'b0;
    end else if (trim_fec) begin
      trim_seen_r <= 1'b1;
    end
  end

  cq_burst_trim #(
      .VARIANT(VARIANT)
  ) u_trim (
      .i_clk  (i_clk),
      .i_trim (trim_fec),
      .i_room (loop_room),
      .i_shift(lim_shift_r),
      .o_fit  (trim_fit)
  );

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


  // Put the data limit into the trimmed burst's entry
  always_comb begin
    trim_write_entry = trim_entry_r;
    trim_write_entry.room = trim_fit;
  end

  // Hand the work table the trimmed entry or the write-back
  assign o_write = trim_write_r | (put_valid_r & put_holds_r & ~put_trim_r);
  assign o_write_onu = trim_write_r ? trim_onu_r : put_onu_r;
  assign o_write_entry = trim_write_r ? trim_write_entry : put_entry;

  // Address the walk's read a clock cycle ahead
  assign o_walk_read = i_layout_start | (walk_r & (walk_index_r != LAST_ONU));
  assign o_walk_onu = walk_onu_nxt;

`ifndef SYNTHESIS
  logic check_place;
  logic [BURST_W:0] loop_end;
  logic [BURST_W:0] loop_placed_end;
  logic [BURST_W:0] loop_head_end;
  logic [UNIT_W-1:0] loop_parity;
  logic [BURST_W:0] check_previous_end_r;
  int check_layout_cycles_r;
  logic check_layout_r;
  logic check_walk_read_r;
  logic [OIDX_W-1:0] check_walk_onu_r;
  logic layout_busy;

  assign check_place = loop_place;
  assign layout_busy = walk_r | size_valid_r | count_valid_r | fig_valid_r | burst_valid_r |
      lim_valid_r | put_valid_r | (tail_count_r != '0) | trim_write_r;
  assign loop_parity = lim_fec_r ? UNIT_W'(PARITY_BASE) << lim_shift_r : '0;
  assign loop_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_burst_r);
  assign loop_placed_end = loop_fits_whole ? loop_end : (BURST_W + 1)'(FRAME_UNITS);
  assign loop_head_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_gap_r) +
      (lim_ploam_r ? (BURST_W + 1)'(PLOAM_UNITS) << lim_shift_r : '0) + (BURST_W + 1)'(loop_parity);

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

  // Follow the read that the walk addressed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_walk_read_r <= 1'b0;
    end else begin
      check_walk_read_r <= o_walk_read;
    end
  end

  always_ff @(posedge i_clk) begin
    check_walk_onu_r <= o_walk_onu;
  end

  // The walk reads the ONU it addressed a clock cycle ahead
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r == check_walk_read_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> walk_onu_r == check_walk_onu_r);

  // The trimmed burst's write meets no write-back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_write_r |-> !put_valid_r && trim_seen_r);

  // No computation or layout starts while the layout runs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !layout_busy);

  // The layout takes its stated length, longer only after a trim with FEC
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_layout_done |-> check_layout_r && (check_layout_cycles_r + 1 ==
      ONUS_PER_PORT + LAYOUT_TURNAROUND + (trim_seen_r ? TRIM_CYCLES : 0)));

  // A trim leaves the cursor at the frame end, so no later burst is trimmed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_seen_r |-> cursor_r == FRAME_UNITS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_fec |-> !trim_seen_r);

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
      trim_write_r |-> trim_fit >
      (trim_entry_r.ploam_owed ? SUM_W'(PLOAM_UNITS) << trim_entry_r.shift : '0));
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

  assign formal_layout_busy = walk_r | size_valid_r | count_valid_r | fig_valid_r |
      burst_valid_r | lim_valid_r | put_valid_r | (tail_count_r != '0) | trim_write_r;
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
        assert (trim_seen_r && !walk_r && !size_valid_r && !count_valid_r && !fig_valid_r &&
            !burst_valid_r && !lim_valid_r);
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
