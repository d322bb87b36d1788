// =============================================================================
// pbr_reference_quote_formal.sv : quote path proof harness
// =============================================================================

module pbr_reference_quote_formal
  import pbr_pkg::*;
#(
    // Cycles from acceptance to the table write, not counting cycles in
    // which an invalidate holds the ingest slots
    parameter int unsigned WRITE_BOUND = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   TIME_W-1:0] tod,
    input logic                 s_ref_tvalid,
    input logic [    REF_W-1:0] s_ref_tdata,
    input logic                 invalidate,
    input logic                 clear_quote,
    input logic [SYM_IDX_W-1:0] invalidate_index,
    input logic                 sweep,
    input logic [  SWEEP_W-1:0] sweep_addr,
    input logic                 lookup,
    input logic [SYM_IDX_W-1:0] lookup_index,
    // Index followed by the shadow model
    input logic [SYM_IDX_W-1:0] tracked
);

  localparam int unsigned OWED = 4;
  localparam int unsigned OWED_W = 3;
  localparam int unsigned AGE_W = 4;
  localparam logic signed [63:0] BID_MAX = 64'((64'(1) << (PRICE_W - 1)) - 1);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                 s_ref_tready;
  logic                 ref_dropped;
  logic                 entry_valid;
  logic [  PRICE_W-1:0] entry_upper;
  logic [  PRICE_W-1:0] entry_lower;
  logic [   TIME_W-1:0] entry_time;
  quote_t               entry_quote;

  pbr_reference dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tod             (tod),
      .s_ref_tvalid    (s_ref_tvalid),
      .s_ref_tready    (s_ref_tready),
      .s_ref_tdata     (s_ref_tdata),
      .ref_dropped     (ref_dropped),
      .invalidate      (invalidate),
      .clear_quote     (clear_quote),
      .invalidate_index(invalidate_index),
      .sweep           (sweep),
      .sweep_addr      (sweep_addr),
      .lookup          (lookup),
      .lookup_index    (lookup_index),
      .entry_valid     (entry_valid),
      .entry_upper     (entry_upper),
      .entry_lower     (entry_lower),
      .entry_time      (entry_time),
      .entry_quote     (entry_quote)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Control runs the init sweep once from reset and commits nothing before
  // it ends. An insert clear always comes with an invalidate of its index.
  // Time of day rises every cycle, so each quote's word is its own.
  logic                 started = 1'b0;
  logic                 sweep_ended;
  logic                 sweep_over;
  logic [   TIME_W-1:0] tod_last;
  logic [SYM_IDX_W-1:0] tracked_last;
  logic                 reset_last;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    tod_last     <= tod;
    tracked_last <= tracked;
    reset_last   <= !rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_ended <= 1'b0;
      sweep_over  <= 1'b0;
    end else begin
      if (!sweep) sweep_ended <= 1'b1;
      sweep_over <= sweep_ended;
    end
  end

  always_comb begin
    assume (started || !rst_n);
    assume (!started || tracked == tracked_last);
    assume (!started || tod > tod_last);
    assume (!(rst_n && reset_last) || sweep);
    assume (!(sweep_ended && sweep));
    assume (!invalidate || sweep_ended);
    assume (!clear_quote || invalidate);
  end

  // ---------------------------------------------------------------------------
  // Tracked quotes at the ports
  // ---------------------------------------------------------------------------
  logic               accept;
  logic               accept_tracked;
  logic               clear_tracked;
  logic               invalidate_only;
  logic               sweep_tracked;
  logic signed [63:0] raw_bid;
  quote_t             incoming_word;

  assign accept = s_ref_tvalid && s_ref_tready;
  assign accept_tracked = accept && s_ref_tdata[REF_KIND_LSB+:REF_KIND_W] == REF_KIND_QUOTE
      && s_ref_tdata[31:0] == 32'(tracked);
  assign clear_tracked = invalidate && clear_quote && invalidate_index == tracked;
  assign invalidate_only = invalidate && !clear_quote;
  assign sweep_tracked = sweep && 32'(sweep_addr) == 32'(tracked);

  assign raw_bid = s_ref_tdata[127:64];

  always_comb begin
    incoming_word.seen       = 1'b1;
    incoming_word.restricted = s_ref_tdata[REF_RESTRICT_BIT];
    incoming_word.bid_valid  = (raw_bid > 0);
    incoming_word.written    = tod;
    if (raw_bid <= 0) incoming_word.bid = '0;
    else if (raw_bid > BID_MAX) incoming_word.bid = PRICE_W'(BID_MAX);
    else incoming_word.bid = PRICE_W'(raw_bid);
  end

  // ---------------------------------------------------------------------------
  // Tracked writes at the quote table
  // ---------------------------------------------------------------------------
  logic   table_write;
  quote_t table_word;
  quote_t table_stored;
  logic   path_write;

  assign table_write  = dut.u_quotes.we && dut.u_quotes.waddr == tracked;
  assign table_word   = dut.u_quotes.wdata;
  assign table_stored = dut.u_quotes.g_flops.mem[tracked];
  assign path_write   = table_write && !sweep && !clear_tracked;

  // ---------------------------------------------------------------------------
  // Shadow model
  // ---------------------------------------------------------------------------
  // Quotes of the tracked index accepted and not yet written, oldest first,
  // with their ages in cycles not held by an invalidate
  quote_t                owed_word   [OWED];
  logic   [ AGE_W-1:0] owed_age    [OWED];
  logic   [OWED_W-1:0] owed_count;
  quote_t              stored;
  logic                stored_known;
  logic                cleared;
  logic   [TIME_W-1:0] cleared_at;
  logic                clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_count   <= '0;
      stored_known <= 1'b0;
      cleared      <= 1'b0;
      clean        <= 1'b0;
    end else if (sweep_tracked) begin
      stored       <= '0;
      stored_known <= 1'b1;
    end else if (clear_tracked) begin
      owed_count   <= '0;
      stored       <= '0;
      stored_known <= 1'b1;
      cleared      <= 1'b1;
      cleared_at   <= tod;
      clean        <= 1'b1;
    end else begin
      automatic logic [OWED_W-1:0] count = owed_count;

      if (path_write && count != '0) begin
        stored       <= owed_word[0];
        stored_known <= 1'b1;
        for (int i = 0; i < OWED - 1; i++) begin
          owed_word[i] <= owed_word[i+1];
          owed_age[i]  <= owed_age[i+1] + AGE_W'(!invalidate);
        end
        count = count - 1'b1;
      end else begin
        for (int i = 0; i < OWED; i++) begin
          owed_age[i] <= owed_age[i] + AGE_W'(!invalidate);
        end
      end

      if (accept_tracked) clean <= 1'b0;

      if (accept_tracked && count != OWED_W'(OWED)) begin
        owed_word[count[1:0]] <= incoming_word;
        owed_age[count[1:0]]  <= '0;
        count = count + 1'b1;
      end

      owed_count <= count;
    end
  end

  // Lookup of the tracked index, checked when the word arrives
  logic   lookup_check;
  quote_t lookup_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_check <= 1'b0;
    end else begin
      lookup_check    <= lookup && lookup_index == tracked && stored_known;
      lookup_expected <= stored;
    end
  end

  // ---------------------------------------------------------------------------
  // Quotes held in the unit
  // ---------------------------------------------------------------------------
  // Live tracked quotes in the write stage, the head slot and the spare slot,
  // oldest first, for the strengthening invariants
  logic   stage_live;
  logic   head_live;
  logic   spare_live;
  quote_t stage_word;
  quote_t head_word;
  quote_t spare_word;
  quote_t              held_word      [3];
  logic   [ AGE_W-1:0] held_age_limit [3];
  logic   [OWED_W-1:0] held_count;

  assign stage_live = dut.quote_valid && dut.quote_index == tracked;
  assign head_live = dut.head_valid && !dut.head.drop && dut.head.quote && dut.head.index == tracked;
  assign spare_live = dut.spare_valid && !dut.spare.drop && dut.spare.quote
      && dut.spare.index == tracked;

  assign stage_word = dut.quote_word;
  assign head_word = '{
          seen: 1'b1,
          restricted: dut.head.restricted,
          bid_valid: dut.head.bid_valid,
          bid: PRICE_W'(dut.head.price),
          written: dut.head.accepted
      };
  assign spare_word = '{
          seen: 1'b1,
          restricted: dut.spare.restricted,
          bid_valid: dut.spare.bid_valid,
          bid: PRICE_W'(dut.spare.price),
          written: dut.spare.accepted
      };

  always_comb begin
    automatic int unsigned n = 0;
    held_word = '{default: '0};
    held_age_limit = '{default: '0};
    if (stage_live) begin
      held_word[n] = stage_word;
      held_age_limit[n] = AGE_W'(2);
      n++;
    end
    if (head_live) begin
      held_word[n] = head_word;
      held_age_limit[n] = AGE_W'(1);
      n++;
    end
    if (spare_live) begin
      held_word[n] = spare_word;
      held_age_limit[n] = AGE_W'(0);
      n++;
    end
    held_count = OWED_W'(n);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Table word after each write, seen through a lookup
      a_lookup_word : assert (!lookup_check || entry_quote == lookup_expected);
      // Every write to the tracked index is the oldest quote still owed
      a_write_in_order :
      assert (!path_write || (owed_count != '0 && table_word == owed_word[0]));
      // No quote accepted in or before a clear of its index is written
      a_no_write_before_clear : assert (!path_write || !cleared || table_word.written > cleared_at);
      a_no_write_after_clear : assert (!path_write || !clean);
      a_clear_writes_zero : assert (!clear_tracked || (table_write && table_word == '0));
      a_sweep_writes_zero : assert (!sweep_tracked || (table_write && table_word == '0));
      // An invalidate without the clear writes no zero and drops no quote
      a_invalidate_keeps :
      assert (!invalidate_only || !table_write || (table_word.seen && path_write));
      // Progress
      a_written_in_bound :
      assert (owed_count == '0 || owed_age[0] < AGE_W'(WRITE_BOUND));
      a_owed_room : assert (owed_count < OWED_W'(OWED));
      // Ready is held low only in the cycle after an invalidate or clear
      a_ready_hold : assert (!sweep_over || s_ref_tready || $past(invalidate));
    end
  end

  a_closed_in_reset :
  assert property (@(posedge clk) rst_n || !s_ref_tready);

  // Strengthening invariants
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_spare_behind_head : assert (!dut.spare_valid || dut.head_valid);
      h_held_count : assert (held_count == owed_count);
      h_clean_owes_nothing : assert (!clean || owed_count == '0);
      h_clear_in_past : assert (!cleared || cleared_at < tod);
      h_stored : assert (!stored_known || table_stored == stored);
      h_quiet_before_sweep : assert (sweep_ended || owed_count == '0);
      h_slots_empty_before_open :
      assert (dut.sweep_done || !(dut.head_valid || dut.spare_valid || dut.quote_valid));
      h_open_after_sweep : assert (!sweep_over || dut.sweep_done);
      h_open_only_after_sweep : assert (!dut.sweep_done || sweep_ended);
    end
  end

  for (genvar i = 0; i < 3; i++) begin : g_owed
    logic owed;

    assign owed = OWED_W'(i) < owed_count;

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_held_word : assert (!owed || held_word[i] == owed_word[i]);
        h_held_age : assert (!owed || owed_age[i] <= held_age_limit[i]);
        h_after_clear : assert (!owed || !cleared || owed_word[i].written > cleared_at);
        h_before_now : assert (!owed || owed_word[i].written < tod);
        h_owed_form :
        assert (!owed || (owed_word[i].seen && owed_word[i].bid_valid == (owed_word[i].bid != '0)
                          && !owed_word[i].bid[PRICE_W-1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_three_owed : cover (owed_count == 3'd3);
      c_clear_discards : cover (clear_tracked && owed_count == 3'd2 && accept_tracked);
      c_invalidate_write : cover (invalidate_only && invalidate_index == tracked && path_write);
      c_ready_held : cover (sweep_over && !s_ref_tready);
      c_capped_bid : cover (path_write && table_word.bid_valid && table_word.bid == PRICE_W'(BID_MAX));
      c_slowest_write : cover (path_write && owed_age[0] == AGE_W'(WRITE_BOUND - 1));
      c_lookup_after_clear : cover (lookup_check && cleared && entry_quote == '0 && owed_count != '0);
    end
  end

endmodule
