// =============================================================================
// tb_band.sv : reference ingest, bounds and quotes against wide arithmetic
// =============================================================================

module tb_band;

  import pbr_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SERIAL_UPDATES = 3000;
  localparam int unsigned VISIBLE_AFTER = 16;
  localparam int unsigned QUOTE_VISIBLE_AFTER = 3;
  localparam int unsigned INVALIDATE_BASE = 0;
  localparam int unsigned INVALIDATE_SET = 32;
  localparam int unsigned STREAM_BASE = 64;
  localparam int unsigned RACE_BASE = 40;
  localparam int RACE_FIRST = -3;
  localparam int RACE_LAST = 12;
  localparam int unsigned RACE_SETTLE = 32;
  localparam int unsigned QUOTE_RACE_BASE = 52;
  localparam int unsigned BURST_INDEX = 60;
  localparam int unsigned BURST_LENGTH = 8;
  localparam int unsigned BUFFERED_BASE = 62;

  typedef logic [127:0] wide_t;

  typedef struct {
    logic            valid;
    wide_t           upper;
    wide_t           lower;
    longint unsigned accepted;
  } model_t;

  typedef struct {
    logic [3:0]  kind;
    logic [31:0] index;
    logic [15:0] bps;
    logic [63:0] price;
    logic        restricted;
    logic [10:0] ignored;
  } update_t;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic   [   TIME_W-1:0] tod;
  logic                   s_ref_tvalid;
  logic                   s_ref_tready;
  logic   [    REF_W-1:0] s_ref_tdata;
  logic                   ref_dropped;
  logic                   invalidate;
  logic                   clear_quote;
  logic   [SYM_IDX_W-1:0] invalidate_index;
  logic                   sweep;
  logic   [  SWEEP_W-1:0] sweep_addr;
  logic                   lookup;
  logic   [SYM_IDX_W-1:0] lookup_index;
  logic                   entry_valid;
  logic   [  PRICE_W-1:0] entry_upper;
  logic   [  PRICE_W-1:0] entry_lower;
  logic   [   TIME_W-1:0] entry_time;
  quote_t                 entry_quote;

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

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cycle count, acceptances, drops and held cycles
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned     accepted;
  int unsigned     dropped_seen;
  int unsigned     errors;
  int unsigned     held_cycles;
  logic            ready_expected;
  logic            invalidate_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      tod          <= '0;
      accepted     <= 0;
      dropped_seen <= 0;
      held_cycles  <= 0;
      invalidate_q <= 1'b0;
    end else begin
      cycle        <= cycle + 1;
      tod          <= TIME_W'(cycle + 1);
      invalidate_q <= invalidate;
      if (s_ref_tvalid && s_ref_tready) accepted <= accepted + 1;
      if (ref_dropped) dropped_seen <= dropped_seen + 1;

      // Only the cycle after an invalidate or clear may hold the stream
      if (ready_expected && !s_ref_tready) begin
        held_cycles <= held_cycles + 1;
        if (!invalidate_q) begin
          $error("cycle %0d: tready low with no invalidate in the cycle before", cycle);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  model_t      model            [int unsigned];
  quote_t      quote_model      [int unsigned];
  int unsigned dropped_expected;

  function automatic logic is_dropped(update_t u);
    logic signed [63:0] price;
    price = u.price;
    if (u.index >= N_SYMBOLS) return 1'b1;
    if (u.kind == 4'd1) return 1'b0;
    if (u.kind != 4'd0) return 1'b1;
    return (price <= 0) || (price > ((64'sd1 <<< (PRICE_W - 1)) - 1));
  endfunction

  function automatic model_t expected_entry(update_t u, longint unsigned accepted_at);
    model_t m;
    wide_t  bps;
    wide_t  band;
    bps        = (u.bps > 10000) ? 10000 : u.bps;
    band       = (wide_t'(u.price) * bps) / 10000;
    m.valid    = 1'b1;
    m.upper    = wide_t'(u.price) + band;
    m.lower    = wide_t'(u.price) - band;
    m.accepted = accepted_at;
    return m;
  endfunction

  function automatic quote_t expected_quote(update_t u, longint unsigned accepted_at);
    quote_t             q;
    logic signed [63:0] bid;
    logic signed [63:0] top;
    bid          = u.price;
    top          = (64'sd1 <<< (PRICE_W - 1)) - 1;
    q.seen       = 1'b1;
    q.restricted = u.restricted;
    q.bid_valid  = (bid > 0);
    if (bid <= 0) q.bid = '0;
    else if (bid > top) q.bid = PRICE_W'(top);
    else q.bid = PRICE_W'(bid);
    q.written = TIME_W'(accepted_at);
    return q;
  endfunction

  // Applies an accepted record to the model
  task automatic accept_record(update_t u, longint unsigned accepted_at);
    if (is_dropped(u)) dropped_expected++;
    else if (u.kind == 4'd1) quote_model[u.index] = expected_quote(u, accepted_at);
    else model[u.index] = expected_entry(u, accepted_at);
  endtask

  function automatic logic [63:0] random_price();
    logic [63:0] top;
    top = (64'd1 << (PRICE_W - 1)) - 1;
    case ($urandom_range(
        9
    ))
      0: return 1;
      1: return top;
      2: return top - 64'($urandom_range(3));
      3: return 64'($urandom_range(1, 10000));
      4: return (({$urandom, $urandom} & top) >> $urandom_range(PRICE_W - 2)) | 64'd1;
      default: return ({$urandom, $urandom} & top) | 64'd1;
    endcase
  endfunction

  function automatic logic [63:0] random_bid();
    logic [63:0] top;
    top = (64'd1 << (PRICE_W - 1)) - 1;
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 64'hFFFF_FFFF_FFFF_FFFF;
      2: return 64'h8000_0000_0000_0000;
      3: return top;
      4: return top + 1;
      5: return {$urandom, $urandom};
      6: return 64'd1;
      default: return random_price();
    endcase
  endfunction

  function automatic logic [15:0] random_bps();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return 9999;
      3: return 10000;
      4: return 10001;
      5: return 16'hFFFF;
      6: return 16'($urandom_range(1, 500));
      default: return 16'($urandom_range(0, 12000));
    endcase
  endfunction

  function automatic update_t last_sale(int unsigned index);
    update_t u;
    u.kind       = 4'd0;
    u.index      = index;
    u.bps        = random_bps();
    u.price      = random_price();
    u.restricted = 1'($urandom_range(1));
    u.ignored    = 11'($urandom);
    return u;
  endfunction

  function automatic update_t quote(int unsigned index);
    update_t u;
    u.kind       = 4'd1;
    u.index      = index;
    u.bps        = 16'($urandom);
    u.price      = random_bid();
    u.restricted = 1'($urandom_range(1));
    u.ignored    = 11'($urandom);
    return u;
  endfunction

  function automatic update_t bad_update(int unsigned index);
    update_t u;
    u = last_sale(index);
    case ($urandom_range(
        8
    ))
      0:       u.index = N_SYMBOLS;
      1:       u.index = 32'hFFFF_FFFF;
      2:       u.price = 0;
      3:       u.price = 64'hFFFF_FFFF_FFFF_FFFF;
      4:       u.price = 64'h8000_0000_0000_0000;
      5: begin
        u       = quote(index);
        u.index = N_SYMBOLS + $urandom_range(3);
      end
      6:       u.kind = 4'($urandom_range(2, 15));
      7: begin
        u      = quote(index);
        u.kind = 4'($urandom_range(2, 15));
      end
      default: u.price = 64'd1 << (PRICE_W - 1);
    endcase
    return u;
  endfunction

  function automatic update_t random_update(int unsigned index);
    case ($urandom_range(
        9
    ))
      0: return bad_update(index);
      1, 2, 3, 4: return quote(index);
      default: return last_sale(index);
    endcase
  endfunction

  function automatic wide_t encode(update_t u);
    return {u.price, u.ignored[10:4], u.restricted, u.ignored[3:0], u.kind, u.bps, u.index};
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic send(update_t u, output longint unsigned accepted_at);
    s_ref_tvalid <= 1'b1;
    s_ref_tdata  <= encode(u);
    do @(posedge clk); while (!s_ref_tready);
    accepted_at = cycle;
    s_ref_tvalid <= 1'b0;
  endtask

  task automatic read_entry(int unsigned index, output logic valid, output wide_t upper,
                            output wide_t lower, output longint unsigned written,
                            output quote_t stored);
    lookup       <= 1'b1;
    lookup_index <= SYM_IDX_W'(index);
    @(posedge clk);
    lookup <= 1'b0;
    @(negedge clk);
    valid   = entry_valid;
    upper   = wide_t'(entry_upper);
    lower   = wide_t'(entry_lower);
    written = longint'(entry_time);
    stored  = entry_quote;
    @(posedge clk);
  endtask

  task automatic compare(int unsigned index);
    logic            valid;
    wide_t           upper;
    wide_t           lower;
    longint unsigned written;
    quote_t          stored;
    quote_t          want;
    read_entry(index, valid, upper, lower, written, stored);
    if (!model.exists(index)) begin
      if (valid) begin
        $error("index %0d valid without an update", index);
        errors++;
      end
    end else if (valid !== model[index].valid) begin
      $error("index %0d valid %b expected %b", index, valid, model[index].valid);
      errors++;
    end else if (valid) begin
      if (upper !== model[index].upper || lower !== model[index].lower) begin
        $error("index %0d bounds %0d..%0d expected %0d..%0d", index, lower, upper,
               model[index].lower, model[index].upper);
        errors++;
      end
      if (written != model[index].accepted) begin
        $error("index %0d written at %0d, accepted at %0d", index, written, model[index].accepted);
        errors++;
      end
    end
    want = quote_model.exists(index) ? quote_model[index] : '0;
    if (stored !== want) begin
      $error("index %0d quote %b/%b/%b bid %0d at %0d, expected %b/%b/%b bid %0d at %0d", index,
             stored.seen, stored.restricted, stored.bid_valid, stored.bid, stored.written,
             want.seen, want.restricted, want.bid_valid, want.bid, want.written);
      errors++;
    end
  endtask

  // Invalidates and clears at random while the stream runs, or at scheduled
  // cycles
  logic            invalidating;
  longint unsigned scheduled_cycle[2];
  int unsigned     scheduled_index[2];
  logic            scheduled_clear[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      invalidate       <= 1'b0;
      clear_quote      <= 1'b0;
      invalidate_index <= '0;
    end else if (invalidating) begin
      automatic int unsigned index = INVALIDATE_BASE + $urandom_range(INVALIDATE_SET - 1);
      automatic logic any = ($urandom_range(3) == 0);
      invalidate       <= any;
      clear_quote      <= any && ($urandom_range(1) == 0);
      invalidate_index <= SYM_IDX_W'(index);
    end else begin
      invalidate  <= 1'b0;
      clear_quote <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (cycle + 1 == scheduled_cycle[k]) begin
          invalidate       <= 1'b1;
          clear_quote      <= scheduled_clear[k];
          invalidate_index <= SYM_IDX_W'(scheduled_index[k]);
        end
      end
    end
    if (rst_n && invalidate && model.exists(int'(invalidate_index))) begin
      model[int'(invalidate_index)].valid = 1'b0;
    end
    if (rst_n && clear_quote) quote_model[int'(invalidate_index)] = '0;
  end

  // A last sale accepted in cycle a and an invalidate of its index in cycle
  // a + offset. The update must survive only an earlier invalidate.
  task automatic race(int offset);
    update_t         u;
    longint unsigned at;
    longint unsigned start;
    int unsigned     index;
    index = RACE_BASE + $urandom_range(7);
    u     = last_sale(index);
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + longint'(offset);
    scheduled_index[0] = index;
    scheduled_clear[0] = 1'($urandom_range(1));
    repeat (2) @(posedge clk);
    send(u, at);
    if (at != start) begin
      $error("race update accepted at %0d, planned for %0d", at, start);
      errors++;
    end
    repeat (RACE_SETTLE) @(posedge clk);
    model[index] = expected_entry(u, at);
    if (offset >= 0) model[index].valid = 1'b0;
    compare(index);
    scheduled_cycle[0] = 0;
  endtask

  // Two updates back to back while invalidates hold the pipeline, so the
  // second waits in the spare slot when its own invalidate arrives.
  task automatic race_buffered(logic kill_first);
    update_t         first;
    update_t         second;
    longint unsigned at;
    longint unsigned start;
    first  = last_sale(RACE_BASE + 8);
    second = last_sale(RACE_BASE + 9);
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + 1;
    scheduled_index[0] = kill_first ? first.index : RACE_BASE + 10;
    scheduled_clear[0] = 1'b0;
    scheduled_cycle[1] = start + 2;
    scheduled_index[1] = second.index;
    scheduled_clear[1] = 1'b0;
    repeat (2) @(posedge clk);
    send(first, at);
    if (at != start) begin
      $error("first update accepted at %0d, planned for %0d", at, start);
      errors++;
    end
    model[first.index] = expected_entry(first, at);
    send(second, at);
    if (at != start + 1) begin
      $error("second update accepted at %0d, planned for %0d", at, start + 1);
      errors++;
    end
    repeat (RACE_SETTLE) @(posedge clk);
    if (kill_first) model[first.index].valid = 1'b0;
    model[second.index]       = expected_entry(second, at);
    model[second.index].valid = 1'b0;
    compare(first.index);
    compare(second.index);
    scheduled_cycle[0] = 0;
    scheduled_cycle[1] = 0;
  endtask

  // A quote accepted in cycle a and an invalidate or insert clear of its
  // index in cycle a + offset. An invalidate never touches the quote, and a
  // clear discards it unless the clear came first.
  task automatic race_quote(int offset, logic clear);
    update_t         u;
    longint unsigned at;
    longint unsigned start;
    int unsigned     index;
    index = QUOTE_RACE_BASE + $urandom_range(7);
    u     = quote(index);
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + longint'(offset);
    scheduled_index[0] = index;
    scheduled_clear[0] = clear;
    repeat (2) @(posedge clk);
    send(u, at);
    if (at != start) begin
      $error("race quote accepted at %0d, planned for %0d", at, start);
      errors++;
    end
    repeat (RACE_SETTLE) @(posedge clk);
    quote_model[index] = (clear && offset >= 0) ? '0 : expected_quote(u, at);
    compare(index);
    scheduled_cycle[0] = 0;
  endtask

  // Two quotes back to back while the first one's invalidate or clear holds
  // the pipeline, so the second waits in the spare slot when its own
  // invalidate or clear arrives
  task automatic race_quote_buffered(logic clear_first, logic clear_second);
    update_t         first;
    update_t         second;
    longint unsigned at;
    longint unsigned start;
    first  = quote(BUFFERED_BASE);
    second = quote(BUFFERED_BASE + 1);
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + 1;
    scheduled_index[0] = first.index;
    scheduled_clear[0] = clear_first;
    scheduled_cycle[1] = start + 2;
    scheduled_index[1] = second.index;
    scheduled_clear[1] = clear_second;
    repeat (2) @(posedge clk);
    send(first, at);
    if (at != start) begin
      $error("first quote accepted at %0d, planned for %0d", at, start);
      errors++;
    end
    quote_model[first.index] = clear_first ? '0 : expected_quote(first, at);
    send(second, at);
    if (at != start + 1) begin
      $error("second quote accepted at %0d, planned for %0d", at, start + 1);
      errors++;
    end
    repeat (RACE_SETTLE) @(posedge clk);
    quote_model[second.index] = clear_second ? '0 : expected_quote(second, at);
    compare(first.index);
    compare(second.index);
    scheduled_cycle[0] = 0;
    scheduled_cycle[1] = 0;
  endtask

  // Quotes of two indices on every cycle with a clear of the first among
  // them. Quotes of the cleared index accepted up to the clear's cycle are
  // discarded, and every other quote is stored in order.
  task automatic quote_burst(longint unsigned clear_after);
    update_t         u;
    longint unsigned at;
    longint unsigned start;
    int unsigned     held_before;
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + clear_after;
    scheduled_index[0] = BURST_INDEX;
    scheduled_clear[0] = 1'b1;
    held_before        = held_cycles;
    repeat (2) @(posedge clk);
    for (int n = 0; n < BURST_LENGTH; n++) begin
      u = quote(BURST_INDEX + $urandom_range(1));
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= encode(u);
      do @(posedge clk); while (!s_ref_tready);
      at = cycle;
      if (u.index != BURST_INDEX || at > start + clear_after) begin
        quote_model[u.index] = expected_quote(u, at);
      end
    end
    s_ref_tvalid <= 1'b0;
    if (at > start + longint'(BURST_LENGTH)) begin
      $error("burst of %0d quotes ended at %0d, started at %0d", BURST_LENGTH, at, start);
      errors++;
    end
    repeat (RACE_SETTLE) @(posedge clk);
    if (held_cycles > held_before + 1) begin
      $error("one clear held the stream %0d cycles", held_cycles - held_before);
      errors++;
    end
    compare(BURST_INDEX);
    compare(BURST_INDEX + 1);
    scheduled_cycle[0] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    update_t         u;
    longint unsigned at;
    int unsigned     index;

    errors             = 0;
    scheduled_cycle[0] = 0;
    scheduled_cycle[1] = 0;
    scheduled_clear[0] = 1'b0;
    scheduled_clear[1] = 1'b0;
    dropped_expected   = 0;
    invalidating       = 1'b0;
    ready_expected     = 1'b0;
    rst_n              = 1'b0;
    s_ref_tvalid       = 1'b0;
    s_ref_tdata        = '0;
    sweep              = 1'b0;
    sweep_addr         = '0;
    lookup             = 1'b0;
    lookup_index       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Offered during the sweep, nothing may be taken
    s_ref_tvalid <= 1'b1;
    s_ref_tdata <= {64'd100, 16'h0, 16'd100, 32'd3};
    @(posedge clk);
    for (int a = 0; a < SWEEP_DEPTH; a++) begin
      sweep      <= 1'b1;
      sweep_addr <= SWEEP_W'(a);
      @(posedge clk);
    end
    sweep        <= 1'b0;
    s_ref_tvalid <= 1'b0;
    @(posedge clk);
    if (accepted != 0) begin
      $error("%0d updates accepted before the sweep ended", accepted);
      errors++;
    end
    @(posedge clk);
    ready_expected = 1'b1;
    for (int k = 0; k < 64; k++) compare($urandom_range(N_SYMBOLS - 1));

    // One record at a time, visible 16 cycles after its transfer. A quote
    // must also be read back by a lookup three cycles after its transfer.
    for (int n = 0; n < SERIAL_UPDATES; n++) begin
      index = (n < 2 * INVALIDATE_SET) ? n % INVALIDATE_SET : $urandom_range(N_SYMBOLS - 1);
      u = random_update(index);
      send(u, at);
      accept_record(u, at);
      if (u.kind == 4'd1 && !is_dropped(u)) begin
        repeat (QUOTE_VISIBLE_AFTER - 1) @(posedge clk);
        compare(u.index);
      end
      repeat (VISIBLE_AFTER) @(posedge clk);
      if (u.index < N_SYMBOLS) compare(u.index);
    end

    // Records racing invalidates and clears of their own index
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) race(offset);
    race_buffered(1'b0);
    race_buffered(1'b1);
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      race_quote(offset, 1'b0);
      race_quote(offset, 1'b1);
    end
    for (int k = 0; k < 4; k++) race_quote_buffered(k[1], k[0]);
    for (int k = 0; k < BURST_LENGTH; k++) quote_burst(k);

    // Back to back, one distinct index each, with invalidates and clears
    // taking the port
    invalidating = 1'b1;
    for (int n = STREAM_BASE; n < N_SYMBOLS; n++) begin
      u = random_update(n);
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= encode(u);
      do @(posedge clk); while (!s_ref_tready);
      accept_record(u, cycle);
    end
    s_ref_tvalid <= 1'b0;

    // Repeated indices with random gaps
    for (int n = 0; n < 4000; n++) begin
      s_ref_tvalid <= 1'b0;
      repeat ($urandom_range(2) == 0 ? $urandom_range(1, 3) : 0) @(posedge clk);
      u = random_update(STREAM_BASE + $urandom_range(31));
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= encode(u);
      do @(posedge clk); while (!s_ref_tready);
      accept_record(u, cycle);
    end
    s_ref_tvalid <= 1'b0;
    repeat (4) @(posedge clk);
    invalidating = 1'b0;
    repeat (VISIBLE_AFTER) @(posedge clk);

    for (int n = 0; n < N_SYMBOLS; n++) compare(n);

    if (dropped_seen != dropped_expected) begin
      $error("%0d drops reported, %0d expected", dropped_seen, dropped_expected);
      errors++;
    end
    if (held_cycles == 0) begin
      $error("the stream was never held");
      errors++;
    end
    $display("%0d records accepted, %0d dropped, %0d held cycles, %0d errors", accepted,
             dropped_seen, held_cycles, errors);
    if (errors == 0 && dropped_expected > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
