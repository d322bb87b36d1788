// =============================================================================
// tb_band.sv : reference ingest and band bounds against wide arithmetic
// =============================================================================

module tb_band;

  import pbr_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SERIAL_UPDATES = 3000;
  localparam int unsigned VISIBLE_AFTER = 16;
  localparam int unsigned INVALIDATE_BASE = 0;
  localparam int unsigned INVALIDATE_SET = 32;
  localparam int unsigned STREAM_BASE = 64;
  localparam int unsigned RACE_BASE = 40;
  localparam int RACE_FIRST = -3;
  localparam int RACE_LAST = 12;
  localparam int unsigned RACE_SETTLE = 32;

  typedef logic [127:0] wide_t;

  typedef struct {
    logic            valid;
    wide_t           upper;
    wide_t           lower;
    longint unsigned accepted;
  } model_t;

  typedef struct {
    logic [31:0] index;
    logic [15:0] bps;
    logic [63:0] price;
  } update_t;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic [   TIME_W-1:0] tod;
  logic                 s_ref_tvalid;
  logic                 s_ref_tready;
  logic [    REF_W-1:0] s_ref_tdata;
  logic                 ref_dropped;
  logic                 invalidate;
  logic [SYM_IDX_W-1:0] invalidate_index;
  logic                 sweep;
  logic [  SWEEP_W-1:0] sweep_addr;
  logic                 lookup;
  logic [SYM_IDX_W-1:0] lookup_index;
  logic                 entry_valid;
  logic [  PRICE_W-1:0] entry_upper;
  logic [  PRICE_W-1:0] entry_lower;
  logic [   TIME_W-1:0] entry_time;

  pbr_reference dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tod             (tod),
      .s_ref_tvalid    (s_ref_tvalid),
      .s_ref_tready    (s_ref_tready),
      .s_ref_tdata     (s_ref_tdata),
      .ref_dropped     (ref_dropped),
      .invalidate      (invalidate),
      .invalidate_index(invalidate_index),
      .sweep           (sweep),
      .sweep_addr      (sweep_addr),
      .lookup          (lookup),
      .lookup_index    (lookup_index),
      .entry_valid     (entry_valid),
      .entry_upper     (entry_upper),
      .entry_lower     (entry_lower),
      .entry_time      (entry_time)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cycle count, acceptances and drops
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned     accepted;
  int unsigned     dropped_seen;
  int unsigned     errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      tod          <= '0;
      accepted     <= 0;
      dropped_seen <= 0;
    end else begin
      cycle <= cycle + 1;
      tod   <= TIME_W'(cycle + 1);
      if (s_ref_tvalid && s_ref_tready) accepted <= accepted + 1;
      if (ref_dropped) dropped_seen <= dropped_seen + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  model_t      model            [int unsigned];
  int unsigned dropped_expected;

  function automatic logic is_dropped(update_t u);
    logic signed [63:0] price;
    price = u.price;
    return (u.index >= N_SYMBOLS) || (price <= 0) || (price > ((64'sd1 <<< (PRICE_W - 1)) - 1));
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

  function automatic update_t bad_update(int unsigned index);
    update_t u;
    u.index = index;
    u.bps   = random_bps();
    u.price = random_price();
    case ($urandom_range(
        5
    ))
      0: u.index = N_SYMBOLS;
      1: u.index = 32'hFFFF_FFFF;
      2: u.price = 0;
      3: u.price = 64'hFFFF_FFFF_FFFF_FFFF;
      4: u.price = 64'h8000_0000_0000_0000;
      default: u.price = 64'd1 << (PRICE_W - 1);
    endcase
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic send(update_t u, output longint unsigned accepted_at);
    s_ref_tvalid <= 1'b1;
    s_ref_tdata  <= {u.price, 16'h0, u.bps, u.index};
    do @(posedge clk); while (!s_ref_tready);
    accepted_at = cycle;
    s_ref_tvalid <= 1'b0;
  endtask

  task automatic read_entry(int unsigned index, output logic valid, output wide_t upper,
                            output wide_t lower, output longint unsigned written);
    lookup       <= 1'b1;
    lookup_index <= SYM_IDX_W'(index);
    @(posedge clk);
    lookup <= 1'b0;
    @(negedge clk);
    valid   = entry_valid;
    upper   = wide_t'(entry_upper);
    lower   = wide_t'(entry_lower);
    written = longint'(entry_time);
    @(posedge clk);
  endtask

  task automatic compare(int unsigned index);
    logic            valid;
    wide_t           upper;
    wide_t           lower;
    longint unsigned written;
    read_entry(index, valid, upper, lower, written);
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
  endtask

  // Invalidates at random while the stream runs, or at scheduled cycles
  logic            invalidating;
  longint unsigned scheduled_cycle[2];
  int unsigned     scheduled_index[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      invalidate       <= 1'b0;
      invalidate_index <= '0;
    end else if (invalidating) begin
      automatic int unsigned index = INVALIDATE_BASE + $urandom_range(INVALIDATE_SET - 1);
      invalidate       <= ($urandom_range(3) == 0);
      invalidate_index <= SYM_IDX_W'(index);
    end else begin
      invalidate <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (cycle + 1 == scheduled_cycle[k]) begin
          invalidate       <= 1'b1;
          invalidate_index <= SYM_IDX_W'(scheduled_index[k]);
        end
      end
    end
    if (rst_n && invalidate && model.exists(int'(invalidate_index))) begin
      model[int'(invalidate_index)].valid = 1'b0;
    end
  end

  // An update accepted in cycle a and an invalidate of its index in cycle
  // a + offset. The update must survive only an earlier invalidate.
  task automatic race(int offset);
    update_t         u;
    longint unsigned at;
    longint unsigned start;
    int unsigned     index;
    index   = RACE_BASE + $urandom_range(7);
    u.index = index;
    u.bps   = random_bps();
    u.price = random_price();
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + longint'(offset);
    scheduled_index[0] = index;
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
    first.index  = RACE_BASE + 8;
    first.bps    = random_bps();
    first.price  = random_price();
    second.index = RACE_BASE + 9;
    second.bps   = random_bps();
    second.price = random_price();
    @(posedge clk);
    start              = cycle + 3;
    scheduled_cycle[0] = start + 1;
    scheduled_index[0] = kill_first ? first.index : RACE_BASE + 10;
    scheduled_cycle[1] = start + 2;
    scheduled_index[1] = second.index;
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
    dropped_expected   = 0;
    invalidating       = 1'b0;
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
    for (int k = 0; k < 64; k++) compare($urandom_range(N_SYMBOLS - 1));

    // One update at a time, visible 16 cycles after its transfer
    for (int n = 0; n < SERIAL_UPDATES; n++) begin
      index = (n < 2 * INVALIDATE_SET) ? n % INVALIDATE_SET : $urandom_range(N_SYMBOLS - 1);
      if ($urandom_range(7) == 0) begin
        u = bad_update(index);
      end else begin
        u.index = index;
        u.bps   = random_bps();
        u.price = random_price();
      end
      send(u, at);
      if (is_dropped(u)) begin
        dropped_expected++;
      end else begin
        model[index] = expected_entry(u, at);
      end
      repeat (VISIBLE_AFTER) @(posedge clk);
      if (!is_dropped(u)) compare(index);
      else if (u.index < N_SYMBOLS) compare(u.index);
    end

    // Updates racing invalidates of their own index
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) race(offset);
    race_buffered(1'b0);
    race_buffered(1'b1);

    // Back to back, one distinct index each, with invalidates taking the port
    invalidating = 1'b1;
    for (int n = STREAM_BASE; n < N_SYMBOLS; n++) begin
      u.index = n;
      u.bps   = random_bps();
      u.price = random_price();
      if ($urandom_range(9) == 0) u = bad_update(n);
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= {u.price, 16'h0, u.bps, u.index};
      do @(posedge clk); while (!s_ref_tready);
      if (is_dropped(u)) dropped_expected++;
      else model[n] = expected_entry(u, cycle);
    end
    s_ref_tvalid <= 1'b0;

    // Repeated indices with random gaps
    for (int n = 0; n < 4000; n++) begin
      s_ref_tvalid <= 1'b0;
      repeat ($urandom_range(2) == 0 ? $urandom_range(1, 3) : 0) @(posedge clk);
      index   = STREAM_BASE + $urandom_range(31);
      u.index = index;
      u.bps   = random_bps();
      u.price = random_price();
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= {u.price, 16'h0, u.bps, u.index};
      do @(posedge clk); while (!s_ref_tready);
      if (is_dropped(u)) dropped_expected++;
      else model[index] = expected_entry(u, cycle);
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
    $display("%0d updates accepted, %0d dropped, %0d errors", accepted, dropped_seen, errors);
    if (errors == 0 && dropped_expected > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
