// =============================================================================
// pbr_reference_quote_checker.sv : quote table against a shadow model
// =============================================================================

module pbr_reference_quote_checker
  import pbr_pkg::*;
#(
    // Cycles from acceptance to the table write, not counting cycles in
    // which an invalidate holds the ingest slots
    parameter int unsigned WRITE_BOUND = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic   [   TIME_W-1:0] tod,
    input logic                   s_ref_tvalid,
    input logic                   s_ref_tready,
    input logic   [    REF_W-1:0] s_ref_tdata,
    input logic                   invalidate,
    input logic                   clear_quote,
    input logic   [SYM_IDX_W-1:0] invalidate_index,
    input logic                   sweep,
    input logic   [  SWEEP_W-1:0] sweep_addr,
    input logic                   lookup,
    input logic   [SYM_IDX_W-1:0] lookup_index,
    input quote_t                 entry_quote,
    input logic                   quote_we,
    input logic   [SYM_IDX_W-1:0] quote_waddr,
    input quote_t                 quote_wdata
);

  localparam int unsigned OWED = 4;
  localparam int unsigned OWED_W = 3;
  localparam int unsigned STAMP_W = 32;
  localparam logic signed [63:0] BID_MAX = 64'((64'(1) << (PRICE_W - 1)) - 1);

  typedef struct packed {
    logic [SYM_IDX_W-1:0] index;
    quote_t               word;
    logic [STAMP_W-1:0]   stamp;
  } owed_t;

  // ---------------------------------------------------------------------------
  // Port events
  // ---------------------------------------------------------------------------
  logic               accept_quote;
  logic        [31:0] raw_index;
  logic signed [63:0] raw_bid;
  quote_t             incoming_word;
  logic               sweep_write;
  logic               clear_write;
  logic               path_write;

  assign raw_index = s_ref_tdata[31:0];
  assign raw_bid = s_ref_tdata[127:64];
  assign accept_quote = s_ref_tvalid && s_ref_tready
      && s_ref_tdata[REF_KIND_LSB+:REF_KIND_W] == REF_KIND_QUOTE && raw_index < N_SYMBOLS;

  always_comb begin
    incoming_word.seen       = 1'b1;
    incoming_word.restricted = s_ref_tdata[REF_RESTRICT_BIT];
    incoming_word.bid_valid  = (raw_bid > 0);
    incoming_word.written    = tod;
    if (raw_bid <= 0) incoming_word.bid = '0;
    else if (raw_bid > BID_MAX) incoming_word.bid = PRICE_W'(BID_MAX);
    else incoming_word.bid = PRICE_W'(raw_bid);
  end

  assign sweep_write = sweep && 32'(sweep_addr) < N_SYMBOLS;
  assign clear_write = !sweep && clear_quote;
  assign path_write  = quote_we && !sweep && !clear_quote;

  // ---------------------------------------------------------------------------
  // Owed quotes
  // ---------------------------------------------------------------------------
  // Accepted quotes not yet written, in arrival order, with their stamps in
  // cycles not held by an invalidate
  owed_t                owed            [OWED];
  logic   [ OWED_W-1:0] owed_count;
  logic   [STAMP_W-1:0] free_cycles;
  owed_t                owed_next       [OWED];
  logic   [ OWED_W-1:0] owed_count_next;
  logic                 match_found;
  quote_t               match_word;
  logic                 owed_late;
  logic                 clear_hits;

  always_comb begin
    automatic int unsigned kept = 0;
    automatic logic taken = 1'b0;

    match_found = 1'b0;
    match_word  = '0;
    owed_late   = 1'b0;
    clear_hits  = 1'b0;
    owed_next   = '{default: '0};

    for (int i = 0; i < OWED; i++) begin
      if (OWED_W'(i) < owed_count) begin
        if (free_cycles - owed[i].stamp >= STAMP_W'(WRITE_BOUND)) owed_late = 1'b1;
        if (path_write && !taken && owed[i].index == quote_waddr) begin
          taken       = 1'b1;
          match_found = 1'b1;
          match_word  = owed[i].word;
        end else if (clear_quote && owed[i].index == invalidate_index) begin
          clear_hits = 1'b1;
        end else begin
          owed_next[kept] = owed[i];
          kept++;
        end
      end
    end

    if (accept_quote && !(clear_quote && SYM_IDX_W'(raw_index) == invalidate_index)
        && kept < OWED) begin
      owed_next[kept] = '{index: SYM_IDX_W'(raw_index), word: incoming_word, stamp: free_cycles};
      kept++;
    end

    owed_count_next = OWED_W'(kept);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_count  <= '0;
      free_cycles <= '0;
    end else begin
      owed        <= owed_next;
      owed_count  <= owed_count_next;
      free_cycles <= free_cycles + STAMP_W'(!invalidate);
    end
  end

  // ---------------------------------------------------------------------------
  // Stored words
  // ---------------------------------------------------------------------------
  // A word is known once the sweep, a clear or a quote has written it. An
  // index is clean from its clear until its next accepted quote.
  quote_t stored[N_SYMBOLS];
  logic   known [N_SYMBOLS];
  logic   clean [N_SYMBOLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N_SYMBOLS; i++) begin
        known[i] <= 1'b0;
        clean[i] <= 1'b0;
      end
    end else begin
      if (sweep_write) begin
        stored[SYM_IDX_W'(sweep_addr)] <= '0;
        known[SYM_IDX_W'(sweep_addr)]  <= 1'b1;
      end else if (clear_write) begin
        stored[invalidate_index] <= '0;
        known[invalidate_index]  <= 1'b1;
      end else if (path_write && match_found) begin
        stored[quote_waddr] <= match_word;
        known[quote_waddr]  <= 1'b1;
      end

      if (accept_quote) clean[SYM_IDX_W'(raw_index)] <= 1'b0;
      if (clear_quote) clean[invalidate_index] <= 1'b1;
    end
  end

  // Stream opened after reset
  logic opened;

  always_ff @(posedge clk) begin
    if (!rst_n) opened <= 1'b0;
    else if (s_ref_tready) opened <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Entries that the cycle touches
  // ---------------------------------------------------------------------------
  // The shadow entries at the lookup and write indices are registered, and the
  // properties read only these registers, because Verilator copies every
  // array that an assertion reads at each clock edge
  logic   lookup_checked;
  quote_t lookup_word;
  logic   path_written;
  logic   write_clean;

  always_ff @(posedge clk) begin
    lookup_checked <= rst_n && lookup && known[lookup_index];
    lookup_word    <= stored[lookup_index];
    path_written   <= rst_n && path_write;
    write_clean    <= clean[quote_waddr];
  end

  // ---------------------------------------------------------------------------
  // Table contents
  // ---------------------------------------------------------------------------
  property p_lookup_word;
    @(posedge clk) disable iff (!rst_n) lookup_checked |-> entry_quote == lookup_word;
  endproperty
  a_lookup_word :
  assert property (p_lookup_word);

  // ---------------------------------------------------------------------------
  // Writers
  // ---------------------------------------------------------------------------
  // The zero writes of the sweep and of a clear, and a clear only with an
  // invalidate, are asserted in pbr_reference_checker
  property p_write_in_order;
    @(posedge clk) disable iff (!rst_n) path_write |-> match_found && quote_wdata == match_word;
  endproperty
  a_write_in_order :
  assert property (p_write_in_order);

  property p_no_write_after_clear;
    @(posedge clk) disable iff (!rst_n) path_written |-> !write_clean;
  endproperty
  a_no_write_after_clear :
  assert property (p_no_write_after_clear);

  property p_invalidate_keeps;
    @(posedge clk) disable iff (!rst_n)
        invalidate && !clear_quote && !sweep && quote_we |-> quote_wdata.seen;
  endproperty
  a_invalidate_keeps :
  assert property (p_invalidate_keeps);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  property p_written_in_bound;
    @(posedge clk) disable iff (!rst_n) !owed_late;
  endproperty
  a_written_in_bound :
  assert property (p_written_in_bound);

  property p_owed_room;
    @(posedge clk) disable iff (!rst_n) owed_count < OWED_W'(OWED);
  endproperty
  a_owed_room :
  assert property (p_owed_room);

  property p_ready_hold;
    @(posedge clk) disable iff (!rst_n) opened && !s_ref_tready |-> $past(
        invalidate || sweep
    );
  endproperty
  a_ready_hold :
  assert property (p_ready_hold);

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_clear_discards :
  cover property (@(posedge clk) disable iff (!rst_n) clear_hits);
  c_invalidate_write :
  cover property (@(posedge clk) disable iff (!rst_n) invalidate && !clear_quote && path_write);
  c_capped_bid :
  cover property (@(posedge clk) disable iff (!rst_n)
      path_write && quote_wdata.bid_valid && quote_wdata.bid == PRICE_W'(BID_MAX));

endmodule

bind pbr_reference pbr_reference_quote_checker u_pbr_reference_quote_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tod             (tod),
    .s_ref_tvalid    (s_ref_tvalid),
    .s_ref_tready    (s_ref_tready),
    .s_ref_tdata     (s_ref_tdata),
    .invalidate      (invalidate),
    .clear_quote     (clear_quote),
    .invalidate_index(invalidate_index),
    .sweep           (sweep),
    .sweep_addr      (sweep_addr),
    .lookup          (lookup),
    .lookup_index    (lookup_index),
    .entry_quote     (entry_quote),
    .quote_we        (quote_we),
    .quote_waddr     (quote_waddr),
    .quote_wdata     (quote_wdata)
);
